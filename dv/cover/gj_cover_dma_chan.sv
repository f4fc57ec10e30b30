// Cover points of how a DMA channel's transfer ends

module gj_cover_dma_chan (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             wr_en_i,
    input logic [      2:0] wr_idx_i,
    input logic [     31:0] wr_data_i,
    input logic             move_en_i,
    input logic [      2:0] move_idx_i,
    input logic [     31:0] move_data_i,
    input logic [7:0][31:0] regs_i,
    input logic             busy_i,
    input logic             outbound_i
);

  logic error, cfg_error, aborted;

  assign error = regs_i[1][2];
  assign cfg_error = regs_i[1][3];
  assign aborted = regs_i[1][4];

  // Aborts through the register port and by MTCR
  abort_by_register: cover property (@(posedge clk_i) disable iff (!rst_ni)
    busy_i && wr_en_i && wr_idx_i == 3'd0 && wr_data_i[1]);
  abort_by_mtcr: cover property (@(posedge clk_i) disable iff (!rst_ni)
    busy_i && move_en_i && move_idx_i == 3'd0 && move_data_i[1]);

  // Ends with an error, a refused descriptor or an abort, each direction
  error_inbound: cover property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(error) && !outbound_i);
  error_outbound: cover property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(error) && outbound_i);
  descriptor_refused: cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(cfg_error));
  aborted_inbound: cover property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(aborted) && !outbound_i);
  aborted_outbound: cover property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(aborted) && outbound_i);

endmodule

bind gj_dma_chan gj_cover_dma_chan u_cover_dma_chan (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .wr_en_i    (wr_en_i),
    .wr_idx_i   (wr_idx_i),
    .wr_data_i  (wr_data_i),
    .move_en_i  (move_en_i),
    .move_idx_i (move_idx_i),
    .move_data_i(move_data_i),
    .regs_i     (regs_o),
    .busy_i     (busy_o),
    .outbound_i (outbound_o)
);
