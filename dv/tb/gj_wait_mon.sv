// Replay wait cause monitor

module gj_wait_mon
  import gj_pkg::*;
#(
    parameter int unsigned Entries   = 72,
    parameter int unsigned ShortWait = 3
) (
    input logic clk_i,
    input logic rst_ni
);

  typedef enum int unsigned {
    CauseDmaWrite,
    CauseDmaRead,
    CauseHost,
    CauseOlder,
    CauseOwnThread,
    CauseNew,
    CauseLane,
    CauseOther,
    CauseCount
  } cause_e;

  localparam string Names[CauseCount] = '{
      "forced DMA inbound grant",
      "forced DMA outbound grant",
      "forced host grant",
      "older replay at the head",
      "older entry of its thread",
      "new access",
      "no return lane",
      "other (queue turnover, second line)"
  };

  int unsigned     lost_q                 [Entries] [CauseCount];
  longint unsigned total_cycles           [      2] [CauseCount];
  longint unsigned total_waits            [      2] [CauseCount];
  longint unsigned long_waits             [      2];
  longint unsigned touched                [      2];
  bit              forced_q               [Entries];
  longint unsigned all_waits              [      2];
  bit              enabled = 1'b1;
  longint unsigned forced_grants = 0;
  longint unsigned forced_over_replay = 0;
  longint unsigned cycles = 0;
  longint unsigned force_kind             [      4];

  function automatic void clear();
    for (int e = 0; e < Entries; e++) begin
      for (int c = 0; c < CauseCount; c++) lost_q[e][c] = 0;
      forced_q[e] = 1'b0;
    end
    for (int k = 0; k < 2; k++) begin
      long_waits[k] = 0;
      touched[k] = 0;
      all_waits[k] = 0;
      for (int c = 0; c < CauseCount; c++) begin
        total_cycles[k][c] = 0;
        total_waits[k][c]  = 0;
      end
    end
  endfunction

  // Name the cause of one lost line of entry e in bank b
  function automatic cause_e bank_cause(int unsigned e, int unsigned b);
    if (u_dut.u_lsu.head_valid[b] && u_dut.u_lsu.head[b].entry == e) begin
      if (u_dut.u_lsu.head_blocked[b]) return CauseOwnThread;
      if (u_dut.u_lsu.forced_bank[b]) return forced_cause(b);
      return CauseLane;
    end
    if (u_dut.u_lsu.forced_bank[b]) return forced_cause(b);
    if (u_dut.u_lsu.use_bank[b]) return CauseOlder;
    if (u_dut.u_lsu.head_valid[b] && u_dut.u_lsu.head_blocked[b]) return CauseOwnThread;
    if (u_dut.u_lsu.thread_bank[b]) return CauseNew;
    return CauseOther;
  endfunction

  function automatic cause_e forced_cause(int unsigned b);
    if (u_dut.u_lsu.u_agents.force_wr && u_dut.u_lsu.u_agents.wr_held_bank_q == b)
      return CauseDmaWrite;
    if (u_dut.u_lsu.u_agents.force_rd && u_dut.u_lsu.u_agents.rd_held_bank_q == b)
      return CauseDmaRead;
    return CauseHost;
  endfunction

  // Pick the cause of a lost cycle, forced grants first
  function automatic cause_e cycle_cause(int unsigned e);
    cause_e best;
    cause_e now;
    best = CauseOther;
    if (u_dut.u_lsu.entry[e].lane_wait) return CauseLane;
    for (int l = 0; l < 2; l++) begin
      logic pend;
      logic used;
      int unsigned b;
      pend = l == 0 ? u_dut.u_lsu.entry[e].pend0 : u_dut.u_lsu.entry[e].pend1;
      used = l == 0 ? u_dut.u_lsu.use0[e] : u_dut.u_lsu.use1[e];
      b = l == 0 ? bank_of_line(u_dut.u_lsu.entry[e].span.line0) :
          bank_of_line(u_dut.u_lsu.entry[e].span.line1);
      if (pend && !used) begin
        now = bank_cause(e, b);
        if (now < best) best = now;
      end
    end
    return best;
  endfunction

  // Note a forced grant on any bank that the entry still needs, at the head or behind it
  function automatic bit bank_forced(int unsigned e);
    bit hit;
    hit = 1'b0;
    if (u_dut.u_lsu.entry[e].pend0 && u_dut.u_lsu.forced_bank[bank_of_line(
            u_dut.u_lsu.entry[e].span.line0
        )])
      hit = 1'b1;
    if (u_dut.u_lsu.entry[e].pend1 && u_dut.u_lsu.forced_bank[bank_of_line(
            u_dut.u_lsu.entry[e].span.line1
        )])
      hit = 1'b1;
    return hit;
  endfunction

  // Count each lost cycle, then file the wait when the entry finishes
  always @(posedge clk_i) begin
    if (rst_ni && enabled) begin
      cycles++;
      if (u_dut.u_lsu.u_agents.force_wr && u_dut.u_lsu.u_agents.wr_lost_q >= 3) force_kind[0]++;
      else if (u_dut.u_lsu.u_agents.force_wr) force_kind[1]++;
      if (u_dut.u_lsu.u_agents.force_rd && u_dut.u_lsu.u_agents.rd_lost_q >= 3) force_kind[2]++;
      else if (u_dut.u_lsu.u_agents.force_rd) force_kind[3]++;
      for (int b = 0; b < NumBanks; b++) begin
        if (u_dut.u_lsu.forced_bank[b]) begin
          forced_grants++;
          if (u_dut.u_lsu.head_valid[b] && !u_dut.u_lsu.head_blocked[b]) forced_over_replay++;
        end
      end
      for (int e = 0; e < Entries; e++) begin
        if (u_dut.u_lsu.entry[e].valid && !u_dut.u_lsu.entry[e].drain) begin
          if (u_dut.u_lsu.replay_done[e]) begin
            automatic int unsigned kind = u_dut.u_lsu.entry[e].store ? 1 : 0;
            automatic int unsigned top = 0;
            all_waits[kind]++;
            if (u_dut.u_lsu.entry[e].waited >= ShortWait) begin
              long_waits[kind]++;
              if (forced_q[e] || bank_forced(e)) touched[kind]++;
              for (int c = 0; c < CauseCount; c++) begin
                total_cycles[kind][c] += lost_q[e][c];
                if (lost_q[e][c] > lost_q[e][top]) top = c;
              end
              total_waits[kind][top]++;
            end
            for (int c = 0; c < CauseCount; c++) lost_q[e][c] = 0;
            forced_q[e] = 1'b0;
          end else begin
            lost_q[e][cycle_cause(e)]++;
            if (bank_forced(e)) forced_q[e] = 1'b1;
          end
        end else begin
          for (int c = 0; c < CauseCount; c++) lost_q[e][c] = 0;
          forced_q[e] = 1'b0;
        end
      end
    end
  end

  // Print the table at the end of the run
  final begin
    $display("wait_mon: %0d forced agent grants in %0d cycles, %0d of them over a waiting replay",
             forced_grants, cycles, forced_over_replay);
    $display(
        "wait_mon: forced by the stream bound %0d in, %0d out; by the oldest line bound %0d in, %0d out",
        force_kind[0], force_kind[2], force_kind[1], force_kind[3]);
    for (int k = 0; k < 2; k++) begin
      $display("wait_mon: %s: %0d replays, %0d waited more than %0d cycles",
               k == 0 ? "loads" : "stores", all_waits[k], long_waits[k], ShortWait);
      $display("wait_mon: %s: %0d of these saw a forced grant on a bank they needed",
               k == 0 ? "loads" : "stores", touched[k]);
      for (int c = 0; c < CauseCount; c++) begin
        $display("wait_mon: %s: %s: lost cycles %0d, main cause of %0d waits",
                 k == 0 ? "loads" : "stores", Names[c], total_cycles[k][c], total_waits[k][c]);
      end
    end
  end

endmodule
