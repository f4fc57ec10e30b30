// Round-robin arbiter property testbench

module tb_rr_arb_props;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 30000;
  localparam int unsigned NumSizes = 2;
  localparam int unsigned Sizes[NumSizes] = '{3, 5};

  logic        clk_i;
  logic        rst_ni;
  int unsigned cycles;
  int unsigned longest[NumSizes];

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

  for (genvar n = 0; n < NumSizes; n++) begin : g_size
    localparam int unsigned N = Sizes[n];

    logic [N-1:0] req;
    logic         advance;

    gj_rr_arb_props #(
        .N(N)
    ) u_props (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req),
        .advance_i(advance)
    );

    // Hold most requests until granted, add and drop some at random
    always @(negedge clk_i) begin
      for (int i = 0; i < N; i++) begin
        if (!rst_ni) begin
          req[i] = 1'b0;
        end else if (req[i] && u_props.gnt[i] && advance) begin
          req[i] = $urandom_range(0, 99) < 60;
        end else if (req[i]) begin
          req[i] = $urandom_range(0, 99) < 98;
        end else begin
          req[i] = $urandom_range(0, 99) < 40;
        end
      end
      advance = $urandom_range(0, 99) < 80;
    end

    // Track the longest wait seen
    always @(posedge clk_i) begin
      for (int i = 0; i < N; i++) begin
        if (rst_ni && 32'(u_props.passed_q[i]) > longest[n]) longest[n] = 32'(u_props.passed_q[i]);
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

    // The longest wait must reach its bound
    for (int n = 0; n < NumSizes; n++) begin
      $display("N %0d: longest wait %0d grants to others", Sizes[n], longest[n]);
      if (longest[n] != Sizes[n] - 1) begin
        $error("N %0d: bound of %0d never reached", Sizes[n], Sizes[n] - 1);
        $fatal(1, "TEST FAILED");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
