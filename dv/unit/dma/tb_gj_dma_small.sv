// DMA testbench, small build

module tb_gj_dma_small;
  import gj_pkg::*;

  tb_gj_dma #(
      .Cfg  (GjSmallCfg),
      .req_t(gj_dma_req_small_t),
      .rsp_t(gj_dma_rsp_small_t)
  ) tb ();

endmodule
