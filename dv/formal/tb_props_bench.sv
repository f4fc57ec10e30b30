// Property testbench clock and reset

module tb_props_bench #(
    parameter int unsigned Cycles = 20000,
    parameter int unsigned WatchdogCycles = Cycles + Cycles / 2,
    parameter int unsigned ResetCycles = 1,
    parameter int unsigned QuietCycles = 0,
    parameter int unsigned ReportCycles = 5000
) (
    output logic        clk_o,
    output logic        rst_no,
    output int unsigned cycles_o,
    output logic        quiet_o,
    output logic        done_o
);

  localparam int unsigned ResetAt = Cycles / 2;

  initial begin
    clk_o = 1'b0;
    forever #5 clk_o = ~clk_o;
  end

  // Count cycles and stop a hung run
  initial cycles_o = 0;

  always @(posedge clk_o) begin
    cycles_o++;
    if (cycles_o % ReportCycles == 0) $display("cycle %0d", cycles_o);
    if (cycles_o > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycles_o);
      $fatal(1, "TEST FAILED");
    end
  end

  // Reset at the start and once in mid-traffic
  // Drivers that run multi-cycle handshakes hold off while quiet_o is high, so that no
  // handshake spans the mid-run reset.
  initial begin
    rst_no  = 1'b0;
    quiet_o = 1'b0;
    done_o  = 1'b0;
    repeat (3) @(posedge clk_o);
    #2 rst_no = 1'b1;

    while (cycles_o + QuietCycles < ResetAt) @(posedge clk_o);
    quiet_o = QuietCycles != 0;
    while (cycles_o < ResetAt) @(posedge clk_o);
    $display("reset at cycle %0d", cycles_o);
    #2 rst_no = 1'b0;
    repeat (ResetCycles) @(posedge clk_o);
    #2 rst_no = 1'b1;
    while (cycles_o < ResetAt + QuietCycles) @(posedge clk_o);
    quiet_o = 1'b0;

    while (cycles_o < Cycles) @(posedge clk_o);
    done_o = 1'b1;
  end

  // End the run, failing it when the traffic missed a corner
  task automatic finish(input bit enough, input string corners);
    if (!enough) begin
      $error("%s", corners);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  endtask

endmodule
