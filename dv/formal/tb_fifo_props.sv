// FIFO property testbench

module tb_fifo_props;

  localparam int unsigned Width = 8;
  localparam int unsigned NumDepths = 2;
  localparam int unsigned Depths[NumDepths] = '{3, 4};

  int unsigned fills  [NumDepths];
  int unsigned drains [NumDepths];
  int unsigned flushes[NumDepths];

  `include "dv/formal/tb_props_bench.svh"

  for (genvar d = 0; d < NumDepths; d++) begin : g_depth
    logic             flush;
    logic             push;
    logic             pop;
    logic [Width-1:0] data;

    gj_fifo_props #(
        .Depth(Depths[d]),
        .Width(Width)
    ) u_props (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(flush),
        .push_i (push),
        .data_i (data),
        .pop_i  (pop)
    );

    // Drive random traffic within the interface rules
    always @(negedge clk_i) begin
      int unsigned push_weight;
      push_weight = (cycles / 1000) % 2 == 0 ? 70 : 30;
      flush = $urandom_range(0, 199) == 0;
      push = !u_props.full && $urandom_range(0, 99) < push_weight;
      pop = !u_props.empty && $urandom_range(0, 99) < 100 - push_weight;
      data = Width'($urandom);
    end

    // Count the corners reached
    always @(posedge clk_i) begin
      if (rst_ni) begin
        if (u_props.full && pop) fills[d]++;
        if (u_props.empty && push) drains[d]++;
        if (flush && !u_props.empty) flushes[d]++;
      end
    end
  end

  // Require each corner a few times
  initial begin
    logic enough;
    wait (done);
    enough = 1'b1;
    for (int d = 0; d < NumDepths; d++) begin
      $display("depth %0d: %0d pops when full, %0d pushes when empty, %0d flushes", Depths[d],
               fills[d], drains[d], flushes[d]);
      if (fills[d] < 10 || drains[d] < 10 || flushes[d] < 10) enough = 1'b0;
    end
    u_bench.finish(enough, "corners not reached at every depth");
  end

endmodule
