// Single-port RAM testbench

module tb_gj_ram_1rw #(
    parameter int unsigned Depth     = 512,
    parameter int unsigned Width     = 64,
    parameter bit          ByteWrite = 1'b1
);

  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned MaskBits = ByteWrite ? Width / 8 : 1;
  localparam int unsigned Accesses = 20000;
  localparam int unsigned WatchdogCycles = 100000;

  logic                       clk_i;
  logic                       req_i;
  logic                       we_i;
  logic        [AddrBits-1:0] addr_i;
  logic        [MaskBits-1:0] be_i;
  logic        [   Width-1:0] wdata_i;
  logic        [   Width-1:0] rdata_o;

  logic        [   Width-1:0] model          [int unsigned];
  logic        [   Width-1:0] expected_rdata;
  bit                         expected_known;
  int unsigned                cycles;
  int unsigned                errors;
  int unsigned                reads;
  int unsigned                writes;

  gj_ram_1rw #(
      .Depth    (Depth),
      .Width    (Width),
      .ByteWrite(ByteWrite)
  ) u_dut (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .be_i   (be_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

`include "dv/unit/common/gj_unit_clock.svh"

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned i = 0; i < Width; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  // Apply one request, then check the read data of the cycle after it
  task automatic access (input bit request, input bit write, input int unsigned address);
    logic [Width-1:0] mask;
    req_i   = request;
    we_i    = write;
    addr_i  = AddrBits'(address);
    be_i    = ByteWrite ? MaskBits'({$urandom, $urandom}) : '1;
    wdata_i = random_word();
    @(posedge clk_i);
    if (request && write) begin
      for (int unsigned i = 0; i < Width; i++) mask[i] = ByteWrite ? be_i[i/8] : 1'b1;
      if (!model.exists(address)) model[address] = random_word();
      model[address] = (model[address] & ~mask) | (wdata_i & mask);
      writes++;
    end else if (request) begin
      expected_known = 1'b1;
      expected_rdata = model.exists(address) ? model[address] : 'x;
      reads++;
    end
    #1;
    if (expected_known && !$isunknown(expected_rdata) && rdata_o !== expected_rdata) begin
      errors++;
      $error("address %0d: read %h, expected %h", address, rdata_o, expected_rdata);
      if (errors > 10) $fatal(1, "TEST FAILED");
    end
  endtask

  initial begin
    req_i          = 1'b0;
    we_i           = 1'b0;
    addr_i         = '0;
    be_i           = '0;
    wdata_i        = '0;
    expected_known = 1'b0;
    repeat (2) @(posedge clk_i);

    // Fill every word with full masks
    $display("fill %0d x %0d", Depth, Width);
    for (int unsigned address = 0; address < Depth; address++) begin
      req_i   = 1'b1;
      we_i    = 1'b1;
      addr_i  = AddrBits'(address);
      be_i    = '1;
      wdata_i = random_word();
      model[address] = wdata_i;
      @(posedge clk_i);
      #1;
    end

    // Read back in order
    $display("read back");
    for (int unsigned address = 0; address < Depth; address++) access (1'b1, 1'b0, address);

    // Random reads, masked writes and idle cycles; read data must hold across the last two
    $display("random traffic, %0d accesses", Accesses);
    for (int unsigned i = 0; i < Accesses; i++) begin
      access ($urandom_range(3) != 0, $urandom_range(1), $urandom_range(Depth - 1));
    end

    $display("%0d reads, %0d writes, %0d errors", reads, writes, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
