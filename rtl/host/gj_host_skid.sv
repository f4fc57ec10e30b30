// Host port channel slice

module gj_host_skid #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  enable_i,
    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,
    output logic  valid_o,
    input  logic  ready_i,
    output data_t data_o
);

  // The front register takes the port and the back register holds the older beat. Both load
  // under enables that leave registers, so the late port valid and the consumer's ready reach
  // only the two full flags.
  logic  front_full_q;
  logic  back_full_q;
  data_t front_q;
  data_t back_q;
  logic  front_fill;
  logic  front_drain;
  logic  back_fill;
  logic  back_drain;

  // Accept while either register is free
  assign ready_o = enable_i && !(front_full_q && back_full_q);

  // Hand out the older beat first
  assign valid_o = front_full_q || back_full_q;
  assign data_o = back_full_q ? back_q : front_q;

  // Move the front beat on whenever the back register is free
  assign front_fill = valid_i && ready_o;
  assign front_drain = front_full_q && !back_full_q;
  assign back_fill = front_drain && !ready_i;
  assign back_drain = back_full_q && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_full_q <= 1'b0;
      back_full_q  <= 1'b0;
    end else begin
      front_full_q <= front_fill || (front_full_q && !front_drain);
      back_full_q  <= back_fill || (back_full_q && !back_drain);
    end
  end

  // Load the front from the port whenever it may, and the back from the front while it is free
  always_ff @(posedge clk_i) begin
    if (ready_o) front_q <= data_i;
    if (!back_full_q) back_q <= front_q;
  end

`ifndef SYNTHESIS
  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i |=> valid_o && $stable(
      data_o
  ));
  a_front_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_fill && front_full_q |-> front_drain);
`endif

endmodule
