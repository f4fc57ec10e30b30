// Program memory pin monitor

module gj_pmem_mon
  import gj_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 req_i,
    input logic                                 we_i,
    input logic [$clog2(PmemPackets)-1:0]       addr_i,
    input logic [            PacketBits-1:0]    wdata_i
);

  // Count in picoseconds here, because the testbench top has a time unit of 1 ns and no finer
  // precision, so a reset inside the clock period needs delays declared in this module
  timeunit 1ns;
  timeprecision 1ps;

  realtime     edge_time = 0.0;
  logic        write_cycle = 1'b0;
  int unsigned writes = 0;
  int unsigned moves = 0;

  // Take the cycle's write enable once the edge's own updates have settled
  always @(posedge clk_i) begin
    edge_time = $realtime;
    if (req_i && we_i) writes++;
    #1ps;
    write_cycle = req_i && we_i;
  end

  // Flag a write address or data that moves between edges
  always @(addr_i or wdata_i) begin
    if (write_cycle && $realtime != edge_time) begin
      moves++;
      $error("program memory write address or data moved %0.0f ps after the edge, rst_ni %b",
             1000.0 * ($realtime - edge_time), rst_ni);
    end
  end

  // Return offset_ps after the edge of the nth write cycle, or of the cycle later edges after it
  task automatic wait_write(int unsigned nth, int unsigned later, int unsigned offset_ps);
    int unsigned seen = 0;
    while (seen < nth) begin
      @(posedge clk_i);
      #2ps;
      if (write_cycle) seen++;
    end
    if (later != 0) begin
      repeat (later) @(posedge clk_i);
      #(offset_ps * 1ps);
    end else begin
      #((offset_ps - 2) * 1ps);
    end
  endtask

endmodule
