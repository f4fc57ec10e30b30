// Round-robin arbiter testbench

module tb_gj_rr_arb;

  localparam int unsigned N = 5;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 50000;

  logic                clk_i;
  logic                rst_ni;
  logic        [N-1:0] req_i;
  logic        [N-1:0] gnt_o;
  logic                advance_i;

  int unsigned         pointer;
  int unsigned         cycles;
  int unsigned         errors;
  int unsigned         wins      [N];

  gj_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt_o),
      .advance_i(advance_i)
  );

`include "dv/unit/common/gj_unit_clock.svh"

  // Reference: first requester at or after the pointer, cyclically
  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests, int unsigned start);
    for (int unsigned offset = 0; offset < N; offset++) begin
      int unsigned index = (start + offset) % N;
      if (requests[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  task automatic step(input logic [N-1:0] requests, input bit advance);
    logic [N-1:0] expected;
    req_i     = requests;
    advance_i = advance;
    #1;
    expected = expected_grant(requests, pointer);
    if (gnt_o !== expected) begin
      errors++;
      $error("requests %b pointer %0d: grant %b, expected %b", requests, pointer, gnt_o, expected);
      if (errors > 10) $fatal(1, "TEST FAILED");
    end
    @(posedge clk_i);
    if (advance && expected != '0) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (expected[i]) begin
          pointer = (i + 1) % N;
          wins[i]++;
        end
      end
    end
    #1;
  endtask

  initial begin
    rst_ni    = 1'b0;
    req_i     = '0;
    advance_i = 1'b0;
    pointer   = 0;
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    // All requesting, each wins in turn
    $display("all requesting");
    for (int unsigned i = 0; i < 3 * N; i++) step('1, 1'b1);
    for (int unsigned i = 0; i < N; i++) begin
      if (wins[i] != 3) begin
        errors++;
        $error("requester %0d won %0d times of %0d", i, wins[i], 3);
      end
    end

    // Grants without advance keep the pointer
    $display("grant without advance");
    for (int unsigned i = 0; i < 20; i++) step(N'($urandom), 1'b0);

    // Random requests and advances
    $display("random traffic, %0d cycles", Cycles);
    for (int unsigned i = 0; i < Cycles; i++) step(N'($urandom), $urandom_range(3) != 0);

    // Reset returns the pointer to requester 0
    $display("reset");
    rst_ni = 1'b0;
    @(posedge clk_i);
    #1;
    rst_ni  = 1'b1;
    pointer = 0;
    step('1, 1'b1);

    $display("wins %p, %0d errors", wins, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
