// Reset synchronizer

module gj_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] stages_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stages_q <= 2'b00;
    end else begin
      stages_q <= {stages_q[0], 1'b1};
    end
  end

  assign rst_no = stages_q[1];

`ifndef SYNTHESIS
  // Output is low while the input has been low for a cycle
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !rst_no);

  // Release takes two edges
  assert property (@(posedge clk_i) $past(!rst_ni) && rst_ni |=> !rst_no);
`endif

endmodule
