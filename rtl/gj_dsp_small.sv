// Gwangju-DSP small build

module gj_dsp_small
  import gj_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    output gj_dma_req_small_t                          dma_req_o,
    input  gj_dma_rsp_small_t                          dma_rsp_i,
    input  gj_host_req_t                               host_req_i,
    output gj_host_rsp_t                               host_rsp_o,
    input  gj_apb_req_t                                apb_req_i,
    output gj_apb_rsp_t                                apb_rsp_o,
    input  logic              [           NumIrqs-1:0] irq_i,
    output logic              [GjSmallCfg.threads-1:0] event_o
);

  gj_dsp #(
      .Cfg       (GjSmallCfg),
      .dma_req_t (gj_dma_req_small_t),
      .dma_rsp_t (gj_dma_rsp_small_t),
      .host_req_t(gj_host_req_t),
      .host_rsp_t(gj_host_rsp_t),
      .apb_req_t (gj_apb_req_t),
      .apb_rsp_t (gj_apb_rsp_t)
  ) u_dsp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .dma_req_o (dma_req_o),
      .dma_rsp_i (dma_rsp_i),
      .host_req_i(host_req_i),
      .host_rsp_o(host_rsp_o),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp_o),
      .irq_i     (irq_i),
      .event_o   (event_o)
  );

endmodule
