// FIFO property testbench

module tb_fifo_props;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 30000;
  localparam int unsigned Width = 8;
  localparam int unsigned NumDepths = 2;
  localparam int unsigned Depths[NumDepths] = '{3, 4};

  logic        clk_i;
  logic        rst_ni;
  int unsigned cycles;
  int unsigned fills  [NumDepths];
  int unsigned drains [NumDepths];
  int unsigned flushes[NumDepths];

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Stop a hung run
  always @(posedge clk_i) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycles);
      $fatal(1, "TEST FAILED");
    end
  end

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

  initial begin
    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    // Run with one reset in mid-traffic
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk_i);
      if (cycle == Cycles / 2) begin
        $display("reset at cycle %0d", cycle);
        #2 rst_ni = 1'b0;
        @(posedge clk_i);
        #2 rst_ni = 1'b1;
      end
      if (cycle % 5000 == 0) $display("cycle %0d", cycle);
    end

    // Require each corner a few times
    for (int d = 0; d < NumDepths; d++) begin
      $display("depth %0d: %0d pops when full, %0d pushes when empty, %0d flushes", Depths[d],
               fills[d], drains[d], flushes[d]);
      if (fills[d] < 10 || drains[d] < 10 || flushes[d] < 10) begin
        $error("depth %0d: corners not reached", Depths[d]);
        $fatal(1, "TEST FAILED");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
