// FIFO properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */

module gj_fifo_props #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             push_i,
    input logic [Width-1:0] data_i,
    input logic             pop_i
);

  typedef logic [Width-1:0] word_t;

  logic                  full;
  logic                  empty;
  logic  [CountBits-1:0] count;
  word_t                 data;

  gj_fifo #(
      .T    (word_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data),
      .empty_o(empty),
      .count_o(count)
  );

  // Reference queue, head at entry 0
  word_t [Depth-1:0] model_q;
  logic [CountBits-1:0] model_count_q;
  logic model_push;
  logic model_pop;

  assign model_push = push_i && model_count_q != CountBits'(Depth);
  assign model_pop  = pop_i && model_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountBits'(model_push) - CountBits'(model_pop);
    end
  end

  for (genvar i = 0; i < Depth; i++) begin : g_model
    logic [CountBits-1:0] slot;
    assign slot = CountBits'(i) + CountBits'(model_pop);

    always_ff @(posedge clk_i) begin
      if (model_push && model_count_q == slot) begin
        model_q[i] <= data_i;
      end else if (model_pop && i + 1 < Depth) begin
        model_q[i] <= model_q[(i+1)%Depth];
      end
    end
  end

  // Keep to the interface rules
  assume property (@(posedge clk_i) !rst_ni || !(push_i && full));
  assume property (@(posedge clk_i) !rst_ni || !(pop_i && empty));

`ifdef FORMAL
  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
`endif

  // Level and flags exact
  assert property (@(posedge clk_i) !rst_ni || count == model_count_q);
  assert property (@(posedge clk_i) !rst_ni || full == (model_count_q == CountBits'(Depth)));
  assert property (@(posedge clk_i) !rst_ni || empty == (model_count_q == '0));

  // Head matches the oldest word still held
  assert property (@(posedge clk_i) !rst_ni || empty || data == model_q[0]);

  // Fill and drain reachable
  cover property (@(posedge clk_i) rst_ni && full && pop_i);
  cover property (@(posedge clk_i) rst_ni && !empty && push_i && pop_i);
  cover property (@(posedge clk_i) rst_ni && count == CountBits'(Depth - 1) && push_i && !pop_i);

`ifdef GJ_SVA
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> empty);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_i && push_i && !pop_i |=> count == $past(
      count
  ) + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_i && pop_i && !push_i |=> count == $past(
      count
  ) - 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      full |-> count == CountBits'(Depth) && !empty);
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> count == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !empty |-> data == model_q[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_i && push_i && empty |=> data == $past(
      data_i
  ));
`endif

endmodule
