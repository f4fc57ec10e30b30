// Top-level testbench wiring

  // Set GJ_TB_DUT to the design's module and parameters before the include
  `GJ_TB_DUT u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .dma_req_o (dma_req),
      .dma_rsp_i (dma_rsp),
      .host_req_i(host_req),
      .host_rsp_o(host_rsp),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .irq_i     (irq),
      .event_o   (events)
  );

  gj_axi_mem_bfm #(
      .DataBits(Cfg.axi_data_bits),
      .req_t   (dma_req_t),
      .rsp_t   (dma_rsp_t)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (dma_req),
      .rsp_o (dma_rsp)
  );

  gj_axi_host_bfm u_host (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (host_req),
      .rsp_i (host_rsp)
  );

  gj_apb_bfm u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  gj_irq_bfm u_irq (
      .clk_i (clk),
      .rst_ni(rst_n),
      .irq_o (irq)
  );

`undef GJ_TB_DUT
