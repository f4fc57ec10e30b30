// Cover points of the host port

module gj_cover_host (
    input logic clk_i,
    input logic rst_ni,
    input logic aw_valid_i,
    input logic aw_ready_i,
    input logic w_valid_i,
    input logic b_valid_i,
    input logic b_ready_i,
    input logic ar_valid_i,
    input logic ar_ready_i,
    input logic r_valid_i
);

  // Write bursts accepted and not yet answered
  logic [4:0] writes_q;
  logic       ready_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q     <= '0;
      ready_seen_q <= 1'b0;
    end else begin
      writes_q <= writes_q + 5'(aw_valid_i && aw_ready_i) - 5'(b_valid_i && b_ready_i);
      if (aw_ready_i || ar_ready_i) ready_seen_q <= 1'b1;
    end
  end

  // Reset of the host port in mid-burst
  reset_in_write_burst: cover property (@(posedge clk_i)
    rst_ni && (writes_q != '0 || w_valid_i) ##1 !rst_ni);
  reset_in_read_burst: cover property (@(posedge clk_i)
    rst_ni && (ar_valid_i || r_valid_i) ##1 !rst_ni);

  // Transfer in the first cycle of ready after reset
  write_at_first_ready: cover property (@(posedge clk_i) disable iff (!rst_ni)
    !ready_seen_q && aw_valid_i && aw_ready_i);
  read_at_first_ready: cover property (@(posedge clk_i) disable iff (!rst_ni)
    !ready_seen_q && ar_valid_i && ar_ready_i);

endmodule

bind gj_host gj_cover_host u_cover_host (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .aw_valid_i(axi_req_i.aw_valid),
    .aw_ready_i(axi_rsp_o.aw_ready),
    .w_valid_i (axi_req_i.w_valid),
    .b_valid_i (axi_rsp_o.b_valid),
    .b_ready_i (axi_req_i.b_ready),
    .ar_valid_i(axi_req_i.ar_valid),
    .ar_ready_i(axi_rsp_o.ar_ready),
    .r_valid_i (axi_rsp_o.r_valid)
);
