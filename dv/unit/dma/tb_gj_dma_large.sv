// DMA testbench, large build

module tb_gj_dma_large;
  import gj_pkg::*;

  tb_gj_dma #(
      .Cfg  (GjLargeCfg),
      .req_t(gj_dma_req_large_t),
      .rsp_t(gj_dma_rsp_large_t)
  ) tb ();

endmodule
