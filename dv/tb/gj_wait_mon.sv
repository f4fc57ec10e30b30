// Replay wait cause monitor

module gj_wait_mon
  import gj_pkg::*;
#(
    parameter int unsigned Threads = 4
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned AllEntries = Threads * MemCredits;
  localparam int unsigned ShortWait = 3;
  localparam int unsigned MidWait = 12;

  typedef enum int unsigned {
    CauseDmaForced,
    CauseHostForced,
    CauseAgent,
    CauseOlder,
    CauseYounger,
    CauseNew,
    CauseLane,
    CauseOrder,
    CauseOther,
    Causes
  } cause_e;

  localparam string CauseNames[Causes] = '{
      "forced DMA grant",
      "forced host grant",
      "unforced DMA or host grant",
      "older replay of the bank",
      "younger replay ahead in the queue",
      "new access",
      "missing lane",
      "order wait",
      "other"
  };

  longint unsigned cycle = 0;

  // Follow each entry from its EX2 to its last grant or lane claim
  bit              tracked   [AllEntries];
  bit              is_store  [AllEntries];
  longint unsigned ex2_cycle [AllEntries];
  longint unsigned age       [AllEntries];
  int unsigned     counts    [AllEntries] [Causes];

  // Sum the waits longer than three cycles, loads and stores apart
  longint unsigned load_cycles  [Causes];
  longint unsigned store_cycles [Causes];
  int unsigned     long_loads;
  int unsigned     long_stores;
  longint unsigned long_load_waits;
  longint unsigned long_store_waits;
  int unsigned     queued_loads;
  int unsigned     queued_stores;
  int unsigned     bin_counts   [3];
  int unsigned     finished;
  int unsigned     wait_longest;
  int unsigned     errors;
  string           first_error;

  function automatic void clear();
    foreach (tracked[e]) begin
      tracked[e] = 1'b0;
      foreach (counts[e][k]) counts[e][k] = 0;
    end
    foreach (load_cycles[k]) begin
      load_cycles[k]  = 0;
      store_cycles[k] = 0;
    end
    foreach (bin_counts[k]) bin_counts[k] = 0;
    queued_loads     = 0;
    queued_stores    = 0;
    long_loads       = 0;
    long_stores      = 0;
    long_load_waits  = 0;
    long_store_waits = 0;
    finished         = 0;
    wait_longest     = 0;
    errors           = 0;
    first_error      = "";
  endfunction

  initial clear();

  // Keep a fault for the report, so that cases which never ask for the table do not stop on it
  function automatic void note(string what);
    if (errors == 0) first_error = what;
    errors++;
  endfunction

  function automatic int unsigned bank_of(logic [LineBits-1:0] line);
    return int'(bank_of_line(line));
  endfunction

  // Name the agent that a forced grant gave bank b
  function automatic cause_e forced_cause(int unsigned b);
    if (u_dut.u_lsu.u_agents.force_wr && int'(u_dut.u_lsu.u_agents.wr_held_bank_q) == b)
      return CauseDmaForced;
    if (u_dut.u_lsu.u_agents.force_rd && int'(u_dut.u_lsu.u_agents.rd_held_bank_q) == b)
      return CauseDmaForced;
    return CauseHostForced;
  endfunction

  // Tell whether a new access used bank b
  function automatic bit new_on(int unsigned b);
    for (int s = 0; s < 2; s++) begin
      if (u_dut.u_lsu.new_use0[s] && bank_of(u_dut.u_lsu.new_span[s].line0) == b) return 1'b1;
      if (u_dut.u_lsu.new_use1[s] && bank_of(u_dut.u_lsu.new_span[s].line1) == b) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Tell whether an agent took bank b without force
  function automatic bit agent_on(int unsigned b);
    return u_dut.u_lsu.u_agents.wr_gnt[b] || u_dut.u_lsu.u_agents.rd_gnt[b] ||
        (u_dut.u_lsu.u_agents.host_gnt && int'(u_dut.u_lsu.u_agents.host_bank) == b);
  endfunction

  // Find why a new access of slot s lost in its EX2
  function automatic cause_e ex2_cause(int unsigned s);
    int unsigned b;
    if (u_dut.u_lsu.behind[s]) return CauseOrder;
    if (u_dut.u_lsu.fwd[s]) return CauseLane;
    if (!u_dut.u_lsu.u_grant.new_gnt0[s]) b = bank_of(u_dut.u_lsu.new_span[s].line0);
    else if (u_dut.u_lsu.new_span[s].two && !u_dut.u_lsu.u_grant.new_gnt1[s])
      b = bank_of(u_dut.u_lsu.new_span[s].line1);
    else return CauseLane;
    if (u_dut.u_lsu.forced_bank[b]) return forced_cause(b);
    if (u_dut.u_lsu.u_grant.replay_bank[b]) return CauseOlder;
    if (s == 1 && u_dut.u_lsu.u_grant.slot0_bank[b]) return CauseNew;
    return CauseOther;
  endfunction

  // Find why entry e went without its last line in a cycle after its EX2
  function automatic cause_e entry_cause(int unsigned e);
    int unsigned b;
    bit          line1;
    int unsigned h;
    if (u_dut.u_lsu.entry[e].lane_wait) return CauseLane;
    if (u_dut.u_lsu.blocked[e]) return CauseOrder;

    // Take the first line still to do that was not granted in this cycle
    if (u_dut.u_lsu.entry[e].pend0 && !u_dut.u_lsu.use0[e]) begin
      b = bank_of(u_dut.u_lsu.entry[e].span.line0);
      line1 = 1'b0;
    end else if (u_dut.u_lsu.entry[e].pend1 && !u_dut.u_lsu.use1[e]) begin
      b = bank_of(u_dut.u_lsu.entry[e].span.line1);
      line1 = 1'b1;
    end else begin
      return CauseOther;
    end

    if (u_dut.u_lsu.forced_bank[b]) return forced_cause(b);
    h = int'(u_dut.u_lsu.head[b].entry);
    if (u_dut.u_lsu.head_valid[b] && h == e && u_dut.u_lsu.head[b].line1 == line1)
      return CauseLane;
    if (u_dut.u_lsu.use_bank[b]) return tracked[h] && age[h] > age[e] ? CauseYounger : CauseOlder;
    if (new_on(b)) return CauseNew;
    if (agent_on(b)) return CauseAgent;
    if (u_dut.u_lsu.head_valid[b] && u_dut.u_lsu.head_blocked[b]) return CauseOrder;
    if (u_dut.u_lsu.head_valid[b]) return CauseLane;
    return CauseOther;
  endfunction

  // Close the wait of entry e, granted or claimed in this cycle
  function automatic void finish(int unsigned e);
    int unsigned waited = int'(cycle - ex2_cycle[e]);
    int unsigned sum = 0;
    foreach (counts[e][k]) sum += counts[e][k];
    if (sum != waited)
      note($sformatf("entry %0d waited %0d cycles, %0d of them have a cause", e, waited, sum));
    if (waited != int'(u_dut.u_lsu.entry[e].waited) + 1)
      note($sformatf("entry %0d waited %0d cycles, its wait count reads %0d", e, waited,
                     u_dut.u_lsu.entry[e].waited + 1));
    finished++;
    if (waited > wait_longest) wait_longest = waited;
    bin_counts[waited <= ShortWait ? 0 : waited <= MidWait ? 1 : 2]++;
    if (waited > ShortWait) begin
      // Count the waits that stay over 3 cycles without their forced grants, because a forced
      // grant on the bank delays every entry of its queue by one cycle
      if (waited - counts[e][CauseDmaForced] - counts[e][CauseHostForced] > ShortWait) begin
        if (is_store[e]) queued_stores++;
        else queued_loads++;
      end
      foreach (counts[e][k]) begin
        if (is_store[e]) store_cycles[k] += counts[e][k];
        else load_cycles[k] += counts[e][k];
      end
      if (is_store[e]) begin
        long_stores++;
        long_store_waits += waited;
      end else begin
        long_loads++;
        long_load_waits += waited;
      end
    end
    tracked[e] = 1'b0;
  endfunction

  // Sample each cycle at its closing edge: finished waits, waiting entries, then new entries
  always @(posedge clk_i) begin
    cycle++;
    if (!rst_ni) begin
      foreach (tracked[e]) tracked[e] = 1'b0;
    end else if (u_dut.u_lsu.perf_clear_i) begin
      clear();
    end else begin
      for (int e = 0; e < AllEntries; e++) begin
        if (!tracked[e]) continue;
        if (u_dut.u_lsu.replay_done[e]) finish(e);
        else counts[e][entry_cause(e)]++;
      end
      for (int s = 0; s < 2; s++) begin
        if (u_dut.u_lsu.alloc[s]) begin
          automatic int unsigned e = int'(u_dut.u_lsu.alloc_entry[s]);
          if (tracked[e]) note($sformatf("entry %0d taken again while its wait is open", e));
          tracked[e]   = 1'b1;
          is_store[e]  = u_dut.u_lsu.mreq_i[s].store;
          ex2_cycle[e] = cycle;
          age[e]       = 2 * cycle + longint'(s == int'(u_dut.u_lsu.young));
          foreach (counts[e][k]) counts[e][k] = 0;
          counts[e][ex2_cause(s)]++;
        end
      end
    end
  end

  // Print the cause table and check it against the waits seen and the replay counters
  function automatic int unsigned report(string what, int unsigned short_count,
                                         int unsigned mid_count, int unsigned long_count);
    longint unsigned load_sum = 0;
    longint unsigned store_sum = 0;
    int unsigned     open = 0;
    foreach (tracked[e]) if (tracked[e]) open++;
    foreach (load_cycles[k]) begin
      load_sum += load_cycles[k];
      store_sum += store_cycles[k];
    end
    $display("waits: %s %0d replays finished, %0d still open, longest %0d", what, finished, open,
             wait_longest);
    $display("waits: %s %0d loads and %0d stores waited over %0d cycles, %0d and %0d cycles in all",
             what, long_loads, long_stores, ShortWait, long_load_waits, long_store_waits);
    $display("waits: %s %0d loads and %0d stores still over %0d cycles without their forced cycles",
             what, queued_loads, queued_stores, ShortWait);
    $display("waits: %s %-36s %10s %10s", what, "cause of a waiting cycle", "loads", "stores");
    for (int k = 0; k < Causes; k++) begin
      $display("waits: %s %-36s %10d %10d", what, CauseNames[k], load_cycles[k], store_cycles[k]);
    end
    $display("waits: %s %-36s %10d %10d", what, "total", load_sum, store_sum);
    if (errors != 0)
      $error("wait monitor: %0d fault(s) while counting, the first: %s", errors, first_error);
    if (load_sum != long_load_waits || store_sum != long_store_waits) begin
      errors++;
      $error("wait monitor: causes add up to %0d and %0d cycles, the waits to %0d and %0d",
             load_sum, store_sum, long_load_waits, long_store_waits);
    end
    if (open != 0) begin
      errors++;
      $error("wait monitor: %0d waits still open at the end", open);
    end
    if (bin_counts[0] != short_count || bin_counts[1] != mid_count || bin_counts[2] != long_count) begin
      errors++;
      $error("wait monitor: waits of 1 to 3, 4 to 12 and over 12 cycles %0d, %0d, %0d, the counters %0d, %0d, %0d",
             bin_counts[0], bin_counts[1], bin_counts[2], short_count, mid_count, long_count);
    end
    if (finished == 0) begin
      errors++;
      $error("wait monitor: no replay finished, so the table is empty");
    end
    return errors;
  endfunction

endmodule
