// APB4 manager

module gj_apb_bfm
  import gj_pkg::*;
#(
    parameter type req_t = gj_apb_req_t,
    parameter type rsp_t = gj_apb_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    output req_t req_o,
    input  rsp_t rsp_i
);

  localparam int unsigned TimeoutCycles = 2000;

  int unsigned protocol_errors = 0;
  int unsigned transfers = 0;

  // Name the package, because Verilator 5.052 finds no semaphore once some cover modules
  // with covergroups are compiled ahead of this file
  std::semaphore lock = new(1);

  // Set the request in one place, because Verilator 5.052 commits the nonblocking writes of
  // one task in source order, which dropped PSEL between back-to-back transfers
  req_t req_next = '0;

  initial req_o <= '0;

  always @(req_next) req_o <= req_next;

  function automatic void abandon();
    req_next = '0;
    lock     = new(1);
  endfunction

  // Setup then access phase, held until PREADY
  task automatic transfer(input logic [ApbAddrBits-1:0] addr, input logic write,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic error);
    int unsigned waited;
    lock.get();
    req_next.paddr   = addr;
    req_next.pwrite  = write;
    req_next.pwdata  = write ? wdata : 32'h0;
    req_next.pstrb   = write ? strb : 4'h0;
    req_next.pprot   = 3'b000;
    req_next.psel    = 1'b1;
    req_next.penable = 1'b0;
    @(posedge clk_i);
    req_next.penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      if (++waited > TimeoutCycles) begin
        protocol_errors++;
        $error("apb: no PREADY at %h", addr);
        break;
      end
    end while (!rsp_i.pready);
    rdata = rsp_i.prdata;
    error = rsp_i.pslverr;
    req_next.psel    = 1'b0;
    req_next.penable = 1'b0;
    transfers++;
    lock.put();
  endtask

  task automatic write(input logic [ApbAddrBits-1:0] addr, input logic [31:0] data,
                       output logic error);
    logic [31:0] unused;
    transfer(addr, 1'b1, data, 4'hf, unused, error);
  endtask

  task automatic read(input logic [ApbAddrBits-1:0] addr, output logic [31:0] data,
                      output logic error);
    transfer(addr, 1'b0, 32'h0, 4'h0, data, error);
  endtask

`ifndef SYNTHESIS
  // Access phase follows a one-cycle setup phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.psel && !req_o.penable |=> req_o.psel && req_o.penable);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_o.penable |-> req_o.psel);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.psel && req_o.penable && !rsp_i.pready |=>
      req_o.psel && req_o.penable && $stable(
      {req_o.paddr, req_o.pwrite, req_o.pwdata, req_o.pstrb}
  ));

  // Completer outputs are known when they count
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.psel && req_o.penable |-> !$isunknown(
      rsp_i.pready
  ))
  else $error("apb: unknown PREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.psel && req_o.penable && rsp_i.pready |-> !$isunknown(
      rsp_i.pslverr
  ))
  else $error("apb: unknown PSLVERR");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.psel && req_o.penable && rsp_i.pready && !req_o.pwrite && !rsp_i.pslverr |-> !$isunknown(
      rsp_i.prdata
  ))
  else $error("apb: unknown PRDATA");
`endif

endmodule
