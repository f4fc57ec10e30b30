// Cover points of the DMA bus port

module gj_cover_dma
  import gj_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       ar_valid_i,
    input logic       ar_ready_i,
    input logic [7:0] ar_len_i,
    input logic       aw_valid_i,
    input logic       aw_ready_i,
    input logic [7:0] aw_len_i,
    input logic       r_valid_i,
    input logic       r_ready_i,
    input logic [1:0] r_resp_i,
    input logic       r_last_i,
    input logic       b_valid_i,
    input logic       b_ready_i,
    input logic [1:0] b_resp_i,
    input logic       reg_valid_i
);

  logic r_beat, b_beat;

  assign r_beat = r_valid_i && r_ready_i;
  assign b_beat = b_valid_i && b_ready_i;

  // Error responses
  read_slave_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    r_beat && r_resp_i == AxiSlvErr);
  read_decode_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    r_beat && r_resp_i == AxiDecErr);
  write_slave_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    b_beat && b_resp_i == AxiSlvErr);
  write_decode_error: cover property (@(posedge clk_i) disable iff (!rst_ni)
    b_beat && b_resp_i == AxiDecErr);

  // Bursts longer than the reset value of MAX_LEN
  sr6_long_read_burst: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_i && ar_len_i > 8'd15);
  sr6_long_write_burst: cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_i && aw_len_i > 8'd15);

  // Bursts in flight, counted at the port
  logic [5:0] reads_q, writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      reads_q  <= reads_q + 6'(ar_valid_i && ar_ready_i) - 6'(r_beat && r_last_i);
      writes_q <= writes_q + 6'(aw_valid_i && aw_ready_i) - 6'(b_beat);
    end
  end

  // Reset of the DMA in mid-transfer and the first cycle after it
  reset_with_reads: cover property (@(posedge clk_i) rst_ni && reads_q != '0 ##1 !rst_ni);
  reset_with_writes: cover property (@(posedge clk_i) rst_ni && writes_q != '0 ##1 !rst_ni);
  register_access_after_reset: cover property (@(posedge clk_i) !rst_ni ##1 rst_ni && reg_valid_i);

endmodule

bind gj_dma gj_cover_dma u_cover_dma (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ar_valid_i (axi_req_o.ar_valid),
    .ar_ready_i (axi_rsp_i.ar_ready),
    .ar_len_i   (axi_req_o.ar.len),
    .aw_valid_i (axi_req_o.aw_valid),
    .aw_ready_i (axi_rsp_i.aw_ready),
    .aw_len_i   (axi_req_o.aw.len),
    .r_valid_i  (axi_rsp_i.r_valid),
    .r_ready_i  (axi_req_o.r_ready),
    .r_resp_i   (axi_rsp_i.r.resp),
    .r_last_i   (axi_rsp_i.r.last),
    .b_valid_i  (axi_rsp_i.b_valid),
    .b_ready_i  (axi_req_o.b_ready),
    .b_resp_i   (axi_rsp_i.b.resp),
    .reg_valid_i(reg_req_i.valid)
);
