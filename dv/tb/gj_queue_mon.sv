// Replay queue access monitor

module gj_queue_mon
  import gj_pkg::*;
  import gj_queue_tests_pkg::gj_access_t;
#(
    parameter int unsigned Threads   = 4,
    parameter int unsigned VecBytes  = 64,
    parameter int unsigned DmemBytes = 262144
) (
    input logic clk_i,
    input logic rst_ni
);

  longint unsigned cycle = 0;
  gj_access_t      accesses        [$];
  int              slot_access     [2];
  int              pending_loads   [MaxThreads*64] [$];
  int              pending_stores  [MaxThreads] [$];
  int unsigned     loss_mismatches = 0;
  int unsigned     unmatched_lands = 0;
  int unsigned     unmatched_writes = 0;
  longint unsigned stalls          [MaxThreads] [$];

  function automatic void clear();
    accesses.delete();
    foreach (pending_loads[k]) pending_loads[k].delete();
    foreach (pending_stores[t]) pending_stores[t].delete();
    foreach (stalls[t]) stalls[t].delete();
    slot_access[0]   = -1;
    slot_access[1]   = -1;
    loss_mismatches  = 0;
    unmatched_lands  = 0;
    unmatched_writes = 0;
  endfunction

  initial clear();

  function automatic int unsigned access_bytes(gj_mreq_t req);
    if (req.vector) return VecBytes;
    return req.size == 2'd0 ? 1 : req.size == 2'd1 ? 2 : 4;
  endfunction

  // Byte mask of the access inside one line, wrapping at the top of memory
  function automatic logic [63:0] mask_in(logic [31:0] addr, int unsigned bytes, int unsigned line);
    logic [63:0] mask = '0;
    for (int unsigned k = 0; k < bytes; k++) begin
      int unsigned at = (addr + k) % DmemBytes;
      if (at / VecBytes == line) mask[at%VecBytes] = 1'b1;
    end
    return mask;
  endfunction

  // Record a new access of EX2
  function automatic int record(gj_mreq_t req, int unsigned slot, bit killed);
    gj_access_t  a;
    int unsigned bytes = access_bytes(req);
    int unsigned last;
    a.ex2      = cycle;
    a.thread   = req.thread;
    a.pc       = req.pc;
    a.m1       = req.enc_m1;
    a.slot     = slot;
    a.store    = req.store;
    a.vector   = req.vector;
    a.bytes    = bytes;
    a.addr     = req.addr;
    a.dest     = req.dest;
    a.killed   = killed;
    a.line0    = (req.addr % DmemBytes) / VecBytes;
    last       = ((req.addr + bytes - 1) % DmemBytes) / VecBytes;
    a.lines    = last == a.line0 ? 1 : 2;
    a.line1    = last;
    a.mask0    = mask_in(req.addr, bytes, a.line0);
    a.mask1    = a.lines == 2 ? mask_in(req.addr, bytes, last) : '0;
    a.lost     = 1'b0;
    a.land     = 0;
    a.written0 = 0;
    a.written1 = 0;
    accesses.push_back(a);
    return accesses.size() - 1;
  endfunction

  // Mark the oldest pending store line of the thread that this bank write carries
  function automatic void store_written(int unsigned thread, int unsigned line, logic [63:0] mask);
    foreach (pending_stores[thread][i]) begin
      int id = pending_stores[thread][i];
      if (accesses[id].written0 == 0 && accesses[id].line0 == line && accesses[id].mask0 == mask)
      begin
        accesses[id].written0 = cycle;
        if (accesses[id].lines == 1 || accesses[id].written1 != 0) pending_stores[thread].delete(i);
        return;
      end
      if (accesses[id].lines == 2 && accesses[id].written1 == 0 && accesses[id].line1 == line &&
          accesses[id].mask1 == mask)
      begin
        accesses[id].written1 = cycle;
        if (accesses[id].written0 != 0) pending_stores[thread].delete(i);
        return;
      end
    end
    unmatched_writes++;
  endfunction

  // Losses and landings first, because they describe earlier cycles, then bank writes and credit
  // stalls (a cycle late, as the scheduler reports them), then the new accesses of this cycle's EX2
  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      for (int s = 0; s < 2; s++)
      if (u_dut.u_lsu.mloss_o[s].valid) begin
        automatic int id = slot_access[s];
        if (id < 0 || accesses[id].store || accesses[id].thread != u_dut.u_lsu.mloss_o[s].thread ||
            accesses[id].vector != u_dut.u_lsu.mloss_o[s].vector ||
            accesses[id].dest != u_dut.u_lsu.mloss_o[s].dest) begin
          loss_mismatches++;
        end else begin
          accesses[id].lost = 1'b1;
          pending_loads[64*accesses[id].thread+32*accesses[id].vector+accesses[id].dest].push_back(
              id);
        end
      end
      for (int n = 0; n < ReturnLanes; n++)
      if (u_dut.u_lsu.mland_o[n].valid) begin
        automatic int unsigned key = 64 * u_dut.u_lsu.mland_o[n].thread +
            32 * u_dut.u_lsu.mland_o[n].vector + u_dut.u_lsu.mland_o[n].dest;
        if (pending_loads[key].size() == 0) unmatched_lands++;
        else accesses[pending_loads[key].pop_front()].land = cycle;
      end
      for (int b = 0; b < NumBanks; b++)
      if (u_dut.u_lsu.trace_memw[b].valid && u_dut.u_lsu.trace_memw[b].source == SrcThread)
        store_written(u_dut.u_lsu.trace_memw[b].thread, u_dut.u_lsu.trace_memw[b].line,
                      64'(u_dut.u_lsu.trace_mask[b]));
      for (int t = 0; t < Threads; t++)
      if (u_dut.u_sched.perf_o.credit_stall[t]) stalls[t].push_back(cycle);
      for (int s = 0; s < 2; s++) begin
        slot_access[s] = -1;
        if (u_dut.u_lsu.mreq_i[s].valid && u_dut.u_lsu.mreq_i[s].exec) begin
          automatic bit killed = u_dut.u_lsu.kill_i[u_dut.u_lsu.mreq_i[s].thread];
          automatic int id = record(u_dut.u_lsu.mreq_i[s], s, killed);
          slot_access[s] = id;
          if (accesses[id].store && !killed)
            pending_stores[accesses[id].thread].push_back(id);
        end
      end
    end
  end

endmodule
