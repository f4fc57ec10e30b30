// Unit testbench clock and watchdog

  // Declare clk_i, cycles and WatchdogCycles before the include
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
