// Round-robin arbiter properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */

module gj_rr_arb_props #(
    parameter int unsigned N = 4,
    localparam int unsigned CountBits = $clog2(N + 1)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  logic [N-1:0] gnt;

  gj_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .advance_i(advance_i)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
`endif

  // Grant shape
  assert property (@(posedge clk_i) !rst_ni || (gnt & (gnt - 1'b1)) == '0);
  assert property (@(posedge clk_i) !rst_ni || (gnt & ~req_i) == '0);
  assert property (@(posedge clk_i) !rst_ni || req_i == '0 || gnt != '0);

  // Count grants to others while a request waits
  logic [N-1:0][CountBits-1:0] passed_q;

  for (genvar i = 0; i < N; i++) begin : g_fair
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[i] <= '0;
      end else if (!req_i[i] || gnt[i]) begin
        passed_q[i] <= '0;
      end else if (advance_i && gnt != '0 && passed_q[i] != CountBits'(N)) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end

    assert property (@(posedge clk_i) !rst_ni || passed_q[i] < CountBits'(N));
    cover property (@(posedge clk_i) rst_ni && passed_q[i] == CountBits'(N - 1) && gnt[i]);

`ifdef GJ_SVA
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        passed_q[i] == CountBits'(N - 1) && req_i[i] && advance_i |-> gnt[i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt[i] |-> req_i[i]);
`endif
  end

`ifdef GJ_SVA
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> $onehot(gnt));
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i == '0 |-> gnt == '0);
`endif

endmodule
