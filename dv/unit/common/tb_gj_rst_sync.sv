// Reset synchronizer testbench

module tb_gj_rst_sync;

  localparam int unsigned Trials = 200;
  localparam int unsigned WatchdogCycles = 20000;

  logic        clk_i;
  logic        rst_ni;
  logic        rst_no;

  int unsigned cycles;
  int unsigned errors;

  gj_rst_sync u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

`include "dv/unit/common/gj_unit_clock.svh"

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Assert at a random phase, hold, then release and count edges to the output
  task automatic trial(input int unsigned hold_cycles, input int unsigned assert_delay);
    #(assert_delay);
    rst_ni = 1'b0;
    #1;
    check(rst_no == 1'b0, "output did not follow the asynchronous assertion");
    repeat (hold_cycles) @(posedge clk_i);

    // Release away from the clock edge
    @(negedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);
    #1;
    check(rst_no == 1'b0, "released after one edge");
    @(posedge clk_i);
    #1;
    check(rst_no == 1'b1, "not released after two edges");
    repeat ($urandom_range(5)) @(posedge clk_i);
    check(rst_no == 1'b1, "output dropped without reset");
  endtask

  initial begin
    rst_ni = 1'b0;
    #1;
    check(rst_no == 1'b0, "output released at the start");
    repeat (2) @(posedge clk_i);
    #2;

    $display("%0d reset pulses at random phases", Trials);
    for (int unsigned i = 0; i < Trials; i++) trial($urandom_range(4), $urandom_range(9));

    // A glitch shorter than a cycle still resets
    $display("short pulse");
    @(posedge clk_i);
    #3;
    rst_ni = 1'b0;
    #2;
    rst_ni = 1'b1;
    #1;
    check(rst_no == 1'b0, "short pulse did not reset");

    $display("%0d errors", errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
