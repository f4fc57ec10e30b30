// AXI4 host manager, 64-bit

module gj_axi_host_bfm
  import gj_pkg::*;
#(
    parameter type req_t = gj_host_req_t,
    parameter type rsp_t = gj_host_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    output req_t req_o,
    input  rsp_t rsp_i
);

  localparam int unsigned DataBytes = HostDataBits / 8;
  localparam int unsigned TimeoutCycles = 20000;

  typedef logic [HostAddrBits-1:0] addr_t;
  typedef logic [HostDataBits-1:0] data_t;
  typedef logic [DataBytes-1:0] strb_t;

  // Knobs, set by the testbench
  int unsigned valid_gap_pct = 30;
  int unsigned ready_pct = 70;

  int unsigned protocol_errors = 0;

  // Name the package, because Verilator 5.052 finds no semaphore once some cover modules
  // with covergroups are compiled ahead of this file
  std::semaphore write_lock = new(1);
  std::semaphore read_lock = new(1);

  // Burst of the write in progress, set once the write lock is held. Verilator 5.052 turns the
  // locals that the AW and W branches of write() read into members of the calling object, so
  // two callers waiting on the lock overwrote the burst still on the bus.
  logic [HostIdBits-1:0] write_id;
  addr_t                 write_addr;
  logic [1:0]            write_burst;
  logic [2:0]            write_size;
  data_t                 write_data[$];
  strb_t                 write_strb[$];

  initial req_o = '0;

  // Drop every transfer, for a reset in mid-traffic once the caller has killed its tasks
  function automatic void abandon();
    req_o      = '0;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  task automatic idle_random();
    while ($urandom_range(99) < valid_gap_pct) @(posedge clk_i);
  endtask

  // Drive one write burst and return its response
  task automatic write(input addr_t addr, input logic [1:0] burst, input logic [2:0] size,
                       input data_t data[$], input strb_t strb[$], output logic [1:0] resp);
    int unsigned waited;
    write_lock.get();
    write_id    = HostIdBits'($urandom);
    write_addr  = addr;
    write_burst = burst;
    write_size  = size;
    write_data  = data;
    write_strb  = strb;
    fork
      begin
        idle_random();
        req_o.aw.id    <= write_id;
        req_o.aw.addr  <= write_addr;
        req_o.aw.len   <= 8'(write_data.size() - 1);
        req_o.aw.size  <= write_size;
        req_o.aw.burst <= write_burst;
        req_o.aw_valid <= 1'b1;
        do @(posedge clk_i); while (!rsp_i.aw_ready);
        req_o.aw_valid <= 1'b0;
      end
      begin
        for (int i = 0; i < write_data.size(); i++) begin
          int unsigned gap = 0;

          // Drop WVALID only for a real gap, because Verilator 5.052 commits the two writes of
          // WVALID in one time step in source order and would leave it low between beats
          while ($urandom_range(99) < valid_gap_pct) gap++;
          if (gap != 0) begin
            req_o.w_valid <= 1'b0;
            repeat (gap) @(posedge clk_i);
          end
          req_o.w.data  <= write_data[i];
          req_o.w.strb  <= write_strb[i];
          req_o.w.last  <= (i == write_data.size() - 1);
          req_o.w_valid <= 1'b1;
          do @(posedge clk_i); while (!rsp_i.w_ready);
        end
        req_o.w_valid <= 1'b0;
      end
    join
    waited = 0;
    forever begin
      req_o.b_ready <= ($urandom_range(99) < ready_pct);
      @(posedge clk_i);
      if (req_o.b_ready && rsp_i.b_valid) break;
      if (++waited > TimeoutCycles) begin
        protocol_errors++;
        $error("axi_host: no write response for %h", addr);
        break;
      end
    end
    req_o.b_ready <= 1'b0;
    if (rsp_i.b.id != write_id) begin
      protocol_errors++;
      $error("axi_host: BID %0d, expected %0d", rsp_i.b.id, write_id);
    end
    resp = rsp_i.b.resp;
    write_lock.put();
  endtask

  // Drive one read burst and collect its beats
  task automatic read(input addr_t addr, input logic [1:0] burst, input logic [2:0] size,
                      input int unsigned beats, output data_t data[$], output logic [1:0] resp);
    logic        [HostIdBits-1:0] id;
    int unsigned                  waited;
    read_lock.get();
    id = HostIdBits'($urandom);
    data.delete();
    resp = AxiOkay;
    idle_random();
    req_o.ar.id    <= id;
    req_o.ar.addr  <= addr;
    req_o.ar.len   <= 8'(beats - 1);
    req_o.ar.size  <= size;
    req_o.ar.burst <= burst;
    req_o.ar_valid <= 1'b1;
    do @(posedge clk_i); while (!rsp_i.ar_ready);
    req_o.ar_valid <= 1'b0;
    waited = 0;
    while (data.size() < beats) begin
      req_o.r_ready <= ($urandom_range(99) < ready_pct);
      @(posedge clk_i);
      if (req_o.r_ready && rsp_i.r_valid) begin
        data.push_back(rsp_i.r.data);
        if (rsp_i.r.resp != AxiOkay) resp = rsp_i.r.resp;
        if (rsp_i.r.id != id) begin
          protocol_errors++;
          $error("axi_host: RID %0d, expected %0d", rsp_i.r.id, id);
        end
        if (rsp_i.r.last != (data.size() == beats)) begin
          protocol_errors++;
          $error("axi_host: RLAST %0d on beat %0d of %0d", rsp_i.r.last, data.size(), beats);
        end
        waited = 0;
      end else if (++waited > TimeoutCycles) begin
        protocol_errors++;
        $error("axi_host: read of %h stalled after %0d beats", addr, data.size());
        break;
      end
    end
    req_o.r_ready <= 1'b0;
    read_lock.put();
  endtask

  // Write a byte string as full-width INCR bursts of up to 16 beats
  task automatic write_bytes(input addr_t addr, input byte unsigned bytes[$],
                             output logic [1:0] resp);
    int unsigned pos;
    logic [1:0] burst_resp;
    resp = AxiOkay;
    pos  = 0;
    while (pos < bytes.size()) begin
      data_t data   [$];
      strb_t strb   [$];
      addr_t start;
      addr_t cursor;
      start  = addr + pos;
      cursor = (start / DataBytes) * DataBytes;
      do begin
        data_t beat_data = '0;
        strb_t beat_strb = '0;
        for (int unsigned i = 0; i < DataBytes; i++) begin
          if (pos < bytes.size() && cursor + i == addr + pos) begin
            beat_data[8*i+:8] = bytes[pos];
            beat_strb[i] = 1'b1;
            pos++;
          end
        end
        data.push_back(beat_data);
        strb.push_back(beat_strb);
        cursor += DataBytes;
      end while (pos < bytes.size() && data.size() < 16 && cursor[11:0] != 0);
      write(start, AxiIncr, 3'($clog2(DataBytes)), data, strb, burst_resp);
      if (burst_resp != AxiOkay) resp = burst_resp;
    end
  endtask

  // Read a byte string with full-width INCR bursts of up to 16 beats
  task automatic read_bytes(input addr_t addr, input int unsigned count,
                            output byte unsigned bytes[$], output logic [1:0] resp);
    logic  [1:0] burst_resp;
    addr_t       cursor;
    addr_t       stop;
    bytes.delete();
    resp   = AxiOkay;
    cursor = (addr / DataBytes) * DataBytes;
    stop   = addr + count;
    while (cursor < stop) begin
      data_t       data  [$];
      int unsigned beats;
      beats = 0;
      do begin
        beats++;
      end while (beats < 16 && cursor + beats * DataBytes < stop &&
                 ((cursor + beats * DataBytes) & 12'hfff) != 0);
      read(cursor, AxiIncr, 3'($clog2(DataBytes)), beats, data, burst_resp);
      if (burst_resp != AxiOkay) resp = burst_resp;
      foreach (data[b]) begin
        for (int unsigned i = 0; i < DataBytes; i++) begin
          if (cursor + i >= addr && cursor + i < stop) bytes.push_back(data[b][8*i+:8]);
        end
        cursor += DataBytes;
      end
    end
  endtask

`ifndef SYNTHESIS
  // Subordinate side handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_i.b_valid && !req_o.b_ready |=> rsp_i.b_valid && $stable(
      rsp_i.b
  ))
  else $error("axi_host: B changed before BREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_i.r_valid && !req_o.r_ready |=> rsp_i.r_valid && $stable(
      rsp_i.r
  ))
  else $error("axi_host: R changed before RREADY");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rsp_i.aw_ready, rsp_i.w_ready, rsp_i.ar_ready, rsp_i.b_valid, rsp_i.r_valid}
  ))
  else $error("axi_host: unknown handshake from the subordinate");

  // Manager side handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.aw_valid && !rsp_i.aw_ready |=> req_o.aw_valid && $stable(
      req_o.aw
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.w_valid && !rsp_i.w_ready |=> req_o.w_valid && $stable(
      req_o.w
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_o.ar_valid && !rsp_i.ar_ready |=> req_o.ar_valid && $stable(
      req_o.ar
  ));
`endif

endmodule
