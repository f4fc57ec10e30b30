// FIFO testbench

module tb_gj_fifo;

  typedef logic [11:0] word_t;

  localparam int unsigned Depth = 5;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned Operations = 20000;
  localparam int unsigned WatchdogCycles = 100000;

  logic                        clk_i;
  logic                        rst_ni;
  logic                        flush_i;
  logic                        push_i;
  word_t                       data_i;
  logic                        full_o;
  logic                        pop_i;
  word_t                       data_o;
  logic                        empty_o;
  logic        [CountBits-1:0] count_o;

  word_t                       model   [$];
  int unsigned                 cycles;
  int unsigned                 errors;
  int unsigned                 pushes;
  int unsigned                 pops;

  gj_fifo #(
      .T    (word_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_i),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full_o),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(empty_o),
      .count_o(count_o)
  );

`include "dv/unit/common/gj_unit_clock.svh"

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("%s", what);
      if (errors > 10) $fatal(1, "TEST FAILED");
    end
  endtask

  // Compare the outputs with the queue model before each edge
  task automatic check_outputs();
    check(count_o == CountBits'(model.size()), $sformatf(
          "count %0d, expected %0d", count_o, model.size()));
    check(empty_o == (model.size() == 0), "empty flag");
    check(full_o == (model.size() == Depth), "full flag");
    if (model.size() > 0) begin
      check(data_o == model[0], $sformatf("head %h, expected %h", data_o, model[0]));
    end
  endtask

  // Drive one cycle of random traffic, never past the flags
  task automatic step(input int unsigned push_percent, input int unsigned pop_percent,
                      input bit flush);
    push_i  = ($urandom_range(99) < push_percent) && model.size() < Depth;
    pop_i   = ($urandom_range(99) < pop_percent) && model.size() > 0;
    flush_i = flush;
    data_i  = word_t'($urandom);
    #1;
    check_outputs();
    @(posedge clk_i);
    if (flush) begin
      model.delete();
    end else begin
      if (pop_i) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_i) begin
        model.push_back(data_i);
        pushes++;
      end
    end
    #1;
  endtask

  initial begin
    rst_ni  = 1'b0;
    flush_i = 1'b0;
    push_i  = 1'b0;
    pop_i   = 1'b0;
    data_i  = '0;
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    check_outputs();

    // Fill and drain
    $display("fill and drain");
    repeat (Depth + 2) step(100, 0, 1'b0);
    check(full_o, "full after filling");
    repeat (Depth + 2) step(0, 100, 1'b0);
    check(empty_o, "empty after draining");

    // Random traffic at three fill biases
    $display("random traffic, %0d cycles", Operations);
    for (int unsigned i = 0; i < Operations; i++) begin
      case (i * 3 / Operations)
        0: step(70, 30, 1'b0);
        1: step(30, 70, 1'b0);
        default: step(50, 50, $urandom_range(199) == 0);
      endcase
    end

    // Push and pop together while full
    $display("push and pop while full");
    while (model.size() < Depth) step(100, 0, 1'b0);
    push_i = 1'b0;
    pop_i  = 1'b1;
    #1;
    check_outputs();
    @(posedge clk_i);
    void'(model.pop_front());
    #1;
    repeat (50) step(100, 100, 1'b0);

    // Reset in mid-traffic empties it
    $display("reset with data inside");
    while (model.size() < 3) step(100, 0, 1'b0);
    push_i = 1'b0;
    pop_i  = 1'b0;
    rst_ni = 1'b0;
    #1;
    model.delete();
    check_outputs();
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    step(100, 0, 1'b0);
    check(count_o == 1, "one entry after the first push behind reset");

    $display("%0d pushes, %0d pops, %0d errors", pushes, pops, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
