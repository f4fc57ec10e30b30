// Kill and credit stall monitor

module gj_credit_mon
  import gj_pkg::*;
#(
    parameter int unsigned Threads   = 4,
    parameter int unsigned VecBytes  = 64,
    parameter int unsigned DmemBytes = 262144
) (
    input logic clk_i,
    input logic rst_ni
);

  longint unsigned cycle = 0;
  int unsigned     watch_bank = 0;
  int unsigned     kills           [MaxThreads];
  int unsigned     paired          [MaxThreads];
  int unsigned     contended       [MaxThreads];
  longint unsigned first_contended [MaxThreads];
  int unsigned     last_class      [MaxThreads];
  longint unsigned stall_cycles    [MaxThreads] [$];

  function automatic void clear(int unsigned bank);
    watch_bank = bank;
    foreach (kills[t]) begin
      kills[t] = 0;
      paired[t] = 0;
      contended[t] = 0;
      first_contended[t] = 0;
      last_class[t] = 0;
      stall_cycles[t].delete();
    end
  endfunction

  initial clear(0);

  function automatic int unsigned bank_of(logic [31:0] addr);
    return ((addr % DmemBytes) / VecBytes) % NumBanks;
  endfunction

  // Count kills, those that meet both memory slots of the thread, and those whose two accesses
  // both sit on the watched bank while the thread holds replay entries. Its own older entries
  // then take the bank first, so neither access can be granted.
  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni) begin
      for (int t = 0; t < Threads; t++) begin
        if (u_dut.u_lsu.kill_i[t]) begin
          automatic bit both = 1'b1;
          automatic bit on_bank = 1'b1;
          kills[t]++;
          for (int s = 0; s < 2; s++) begin
            if (!(u_dut.u_lsu.mreq_i[s].valid && u_dut.u_lsu.mreq_i[s].exec &&
                  int'(u_dut.u_lsu.mreq_i[s].thread) == t))
              both = 1'b0;
            else if (bank_of(u_dut.u_lsu.mreq_i[s].addr) != watch_bank) on_bank = 1'b0;
          end
          last_class[t] = 1;
          if (both) begin
            paired[t]++;
            last_class[t] = 2;
          end
          if (both && on_bank && !u_dut.u_lsu.replay_empty_o[t]) begin
            if (contended[t] == 0) first_contended[t] = cycle;
            contended[t]++;
            last_class[t] = 3;
          end
        end
        if (u_dut.u_sched.perf_o.credit_stall[t]) stall_cycles[t].push_back(cycle);
      end
    end
  end

  // Check every thread's credits in every cycle
  // The scheduler's count, the thread's memory operations in RD, EX1 and EX2, its valid replay
  // entries and the credits on their way back add up to the thread's credit count.
  // Start checking at the first reset, because the registers hold no count before it
  bit reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
    if (rst_ni && reset_seen) begin
      for (int t = 0; t < Threads; t++) begin
        automatic int unsigned sched = u_dut.u_sched.credits_q[t];
        automatic int unsigned flight = u_dut.u_sched.rd_mem_q[t] + u_dut.u_sched.ex1_mem_q[t];
        automatic int unsigned held = $countones(
            u_dut.u_lsu.u_entries.valid_q[t*MemCredits+:MemCredits]);
        automatic int unsigned back = u_dut.u_lsu.credit_ret_o[t];
        for (int s = 0; s < 2; s++) begin
          if (u_dut.u_lsu.mreq_i[s].valid && int'(u_dut.u_lsu.mreq_i[s].thread) == t) flight++;
        end
        assert (sched + flight + held + back == MemCredits)
        else $error("cycle %0d thread %0d: %0d credits, %0d in flight, %0d entries, %0d returning, not %0d",
                    cycle, t, sched, flight, held, back, MemCredits);
      end
    end
  end

endmodule
