// Round-robin arbiter

module gj_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         advance_i
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  // Lowest request at or above the pointer, else the lowest overall
  assign masked_req = req_i & mask_q;
  assign masked_gnt = masked_req & (~masked_req + N'(1));
  assign plain_gnt  = req_i & (~req_i + N'(1));
  assign gnt_o      = (|masked_req) ? masked_gnt : plain_gnt;

  // Move the pointer past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && |gnt_o) begin
      mask_q <= ~((gnt_o << 1) - N'(1));
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) |req_i |-> |gnt_o);

  // A held request wins within N - 1 advances of other winners
  int unsigned passed_over[N];

  for (genvar i = 0; i < N; i++) begin : g_fair
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_over[i] <= 0;
      end else if (!req_i[i] || gnt_o[i]) begin
        passed_over[i] <= 0;
      end else if (advance_i) begin
        passed_over[i] <= passed_over[i] + 1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_over[i] < N);
  end
`endif

endmodule
