// Two-port RAM testbench

module tb_gj_ram_1r1w #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 256
);

  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 100000;

  logic                       clk_i;
  logic                       re_i;
  logic        [AddrBits-1:0] raddr_i;
  logic        [   Width-1:0] rdata_o;
  logic                       we_i;
  logic        [AddrBits-1:0] waddr_i;
  logic        [   Width-1:0] wdata_i;

  logic        [   Width-1:0] model          [Depth];
  logic        [   Width-1:0] expected_rdata;
  bit                         expected_known;
  int unsigned                cycles;
  int unsigned                errors;
  int unsigned                same_address;

  gj_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

`include "dv/unit/common/gj_unit_clock.svh"

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned i = 0; i < Width; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  // One cycle on both ports; a read of the word being written sees the old value
  task automatic step(input bit read, input int unsigned read_address, input bit write,
                      input int unsigned write_address);
    re_i    = read;
    raddr_i = AddrBits'(read_address);
    we_i    = write;
    waddr_i = AddrBits'(write_address);
    wdata_i = random_word();
    @(posedge clk_i);
    if (read) begin
      expected_known = 1'b1;
      expected_rdata = model[read_address];
      if (write && read_address == write_address) same_address++;
    end
    if (write) model[write_address] = wdata_i;
    #1;
    if (expected_known && rdata_o !== expected_rdata) begin
      errors++;
      $error("read %0d: %h, expected %h", read_address, rdata_o, expected_rdata);
      if (errors > 10) $fatal(1, "TEST FAILED");
    end
  endtask

  initial begin
    re_i           = 1'b0;
    we_i           = 1'b0;
    raddr_i        = '0;
    waddr_i        = '0;
    wdata_i        = '0;
    expected_known = 1'b0;
    repeat (2) @(posedge clk_i);

    // Fill, then read back
    $display("fill %0d x %0d", Depth, Width);
    for (int unsigned address = 0; address < Depth; address++) step(1'b0, 0, 1'b1, address);
    for (int unsigned address = 0; address < Depth; address++) step(1'b1, address, 1'b0, 0);

    // Random traffic on both ports, often on one address
    $display("random traffic, %0d cycles", Cycles);
    for (int unsigned i = 0; i < Cycles; i++) begin
      int unsigned read_address = $urandom_range(Depth - 1);
      int unsigned write_address = $urandom_range(
          3
      ) == 0 ? read_address : $urandom_range(
          Depth - 1
      );
      step($urandom_range(2) != 0, read_address, $urandom_range(1), write_address);
    end

    $display("%0d reads of the word being written, %0d errors", same_address, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
