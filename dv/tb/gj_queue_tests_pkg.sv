// Replay queue cases

package gj_queue_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;
  import gj_stream_tests_pkg::gj_stream_probe;

  localparam logic [15:0] RegWaitShort = 16'h0028;
  localparam logic [15:0] RegWaitMid = 16'h002c;
  localparam logic [15:0] RegWaitLong = 16'h0030;
  localparam logic [15:0] RegWaitMax = 16'h0034;
  localparam logic [15:0] RegPerfCredit = 16'h04c;
  localparam int unsigned WaitLimit = 12;
  localparam int unsigned NextBank = HotBank + 1;
  localparam int unsigned WalkLines = 16;
  localparam int unsigned FixedLine = 20;
  localparam int unsigned SeedLine = 200;
  localparam int unsigned DrainBundles = 12;
  localparam int unsigned LandMargin = 6;

  // One access of EX2 as the queue monitor saw it. A load's landing cycle is that of its
  // landing report, a store's write cycles those of its bank writes, zero while not seen.
  typedef struct {
    longint unsigned ex2;
    int unsigned     thread;
    int unsigned     pc;
    bit              m1;
    int unsigned     slot;
    bit              store;
    bit              vector;
    int unsigned     bytes;
    logic [31:0]     addr;
    int unsigned     dest;
    bit              killed;
    int unsigned     lines;
    int unsigned     line0;
    int unsigned     line1;
    logic [63:0]     mask0;
    logic [63:0]     mask1;
    bit              lost;
    longint unsigned land;
    longint unsigned written0;
    longint unsigned written1;
  } gj_access_t;

  // Accesses of the queue monitor and the reports that matched none of them
  virtual class gj_queue_probe;
    pure virtual function void clear();
    pure virtual function void accesses(output gj_access_t list[$]);
    pure virtual function int unsigned stray_reports();
    pure virtual function void stalls(input int unsigned thread, output longint unsigned cycles[$]);
  endclass

  // Credit stalls of one thread against its accesses in replay entries
  typedef struct {
    int unsigned     most;
    int unsigned     stalls;
    int unsigned     early;
    longint unsigned first_early;
  } gj_credit_rule_t;

  // Cycle of the grant that completed the access, zero when it completed in EX2, and -1 while
  // it has not completed
  function automatic longint last_grant(gj_access_t a);
    longint unsigned done;
    if (!a.store) return a.lost ? (a.land == 0 ? -1 : longint'(a.land - 1)) : 0;
    if (a.written0 == 0 || (a.lines == 2 && a.written1 == 0)) return -1;
    done = a.written0;
    if (a.lines == 2 && a.written1 > done) done = a.written1;
    return done - 1 == a.ex2 ? 0 : longint'(done - 1);
  endfunction

  // Cycles from EX2 to the grant of the last line, zero for an access done in EX2
  function automatic int access_wait(gj_access_t a);
    longint grant = last_grant(a);
    if (grant <= 0) return int'(grant);
    return int'(grant - longint'(a.ex2));
  endfunction

  function automatic int find_access(gj_access_t list[$], int unsigned thread, int unsigned pc,
                                     bit store);
    foreach (list[i])
      if (list[i].thread == thread && list[i].pc == pc && list[i].store == store && !list[i].killed)
        return i;
    return -1;
  endfunction

  function automatic int unsigned bank_of(int unsigned line);
    return line % NumBanks;
  endfunction

  // Every access done, every report matched, and with bound set every wait within the limit
  function automatic int access_summary(gj_sys_env env, gj_queue_probe probe, gj_access_t list[$],
                                        string what, bit bound);
    int unsigned replays = 0;
    int unsigned over = 0;
    int          longest = 0;
    foreach (list[i]) begin
      int w;
      if (list[i].killed) continue;
      w = access_wait(list[i]);
      if (w < 0) begin
        env.fail($sformatf("%s: thread %0d %s at pc %h from cycle %0d never completed", what,
                           list[i].thread, list[i].store ? "store" : "load", list[i].pc,
                           list[i].ex2));
        continue;
      end
      if (w == 0) continue;
      replays++;
      if (w > longest) longest = w;
      if (w > WaitLimit) over++;
      if (bound && w > WaitLimit) begin
        if (over <= 5)
          env.fail($sformatf(
                   "%s: thread %0d %s at pc %h waited %0d cycles from cycle %0d, the specification allows %0d",
                   what, list[i].thread, list[i].store ? "store" : "load", list[i].pc, w,
                   list[i].ex2, WaitLimit));
      end
    end
    $display("queue: %s, %0d accesses, %0d replayed, longest wait %0d cycles, %0d waits over %0d%s",
             what, list.size(), replays, longest, over, WaitLimit,
             bound ? "" : " (no limit in this case)");
    if (probe.stray_reports() != 0)
      env.fail($sformatf("%s: %0d loss, landing or bank write reports matched no access", what,
                         probe.stray_reports()));
    if (replays == 0) env.fail($sformatf("%s: no access replayed", what));
    return longest;
  endfunction

  // Count a replayed access as waiting from its EX2 to the grant of its last line, and as holding
  // its credit until that credit can reach issue again: two cycles after a store's last grant and
  // three after a load's, because a load entry is freed a cycle after its grant. A stall report
  // comes a cycle after the issue cycle it describes, which these windows take in.
  function automatic gj_credit_rule_t credit_rule(gj_queue_probe probe, gj_access_t list[$],
                                                  int unsigned thread);
    gj_credit_rule_t result = '{0, 0, 0, 0};
    longint unsigned stall_cycles[$];
    longint unsigned last = 0;
    int              waiting[];
    int              held[];
    int              now_waiting = 0;
    int              now_held = 0;
    probe.stalls(thread, stall_cycles);
    foreach (stall_cycles[i]) if (stall_cycles[i] > last) last = stall_cycles[i];
    foreach (list[i])
      if (list[i].thread == thread && !list[i].killed && access_wait(list[i]) > 0 &&
          last_grant(list[i]) + 4 > longint'(last))
        last = last_grant(list[i]) + 4;
    waiting = new[last + 2];
    held = new[last + 2];
    foreach (list[i]) begin
      longint grant;
      if (list[i].thread != thread || list[i].killed || access_wait(list[i]) <= 0) continue;
      grant = last_grant(list[i]);
      waiting[list[i].ex2+1]++;
      waiting[grant+1]--;
      held[list[i].ex2+1]++;
      held[grant+(list[i].store ? 3 : 4)]--;
    end
    for (longint unsigned c = 0; c <= last; c++) begin
      now_waiting += waiting[c];
      now_held += held[c];
      waiting[c] = now_waiting;
      held[c] = now_held;
      if (now_waiting > int'(result.most)) result.most = now_waiting;
    end
    foreach (stall_cycles[i]) begin
      result.stalls++;
      if (held[stall_cycles[i]] < int'(ReplayEntries)) begin
        if (result.early == 0) result.first_early = stall_cycles[i];
        result.early++;
      end
    end
    return result;
  endfunction

  // No credit stall of any thread while fewer than ReplayEntries of its accesses wait
  task automatic check_credit_rule(gj_sys_env env, gj_queue_probe probe, gj_access_t list[$],
                                   string what, output gj_credit_rule_t rules[MaxThreads]);
    for (int unsigned t = 0; t < env.cfg.threads; t++) begin
      logic [31:0] credit;
      rules[t] = credit_rule(probe, list, t);
      reg_rd(env, treg(t, RegPerfCredit), credit);
      $display(
          "queue: %s thread %0d, at most %0d accesses waiting, %0d credit stall cycles (PERF_CREDIT %0d), %0d with fewer than %0d waiting",
          what, t, rules[t].most, rules[t].stalls, credit, rules[t].early, ReplayEntries);
      if (rules[t].early != 0)
        env.fail($sformatf(
                 "%s: thread %0d had %0d credit stall cycles with fewer than %0d accesses waiting, the first in cycle %0d",
                 what, t, rules[t].early, ReplayEntries, rules[t].first_early));
      if (credit != rules[t].stalls)
        env.fail($sformatf("%s: thread %0d PERF_CREDIT %0d, the scheduler reported %0d", what, t,
                           credit, rules[t].stalls));
    end
  endtask

  // Replay counters, and with bound set the specification's limit on every replay
  task automatic replay_counters(gj_sys_env env, string what, bit bound, int longest_seen);
    logic [31:0] replays;
    logic [31:0] wait_short;
    logic [31:0] wait_mid;
    logic [31:0] wait_long;
    logic [31:0] wait_max;
    reg_rd(env, RegReplays, replays);
    reg_rd(env, RegWaitShort, wait_short);
    reg_rd(env, RegWaitMid, wait_mid);
    reg_rd(env, RegWaitLong, wait_long);
    reg_rd(env, RegWaitMax, wait_max);
    $display("queue: %s, REPLAYS %0d, waits short %0d, middle %0d, long %0d, WAIT_MAX %0d",
             what, replays, wait_short, wait_mid, wait_long, wait_max);
    if (wait_short + wait_mid + wait_long != replays)
      env.fail($sformatf("%s: the wait bins add up to %0d, REPLAYS reads %0d", what,
                         wait_short + wait_mid + wait_long, replays));
    if (longest_seen != int'(wait_max))
      env.fail($sformatf("%s: the longest wait seen at the unit's ports is %0d, WAIT_MAX reads %0d",
                         what, longest_seen, wait_max));
    if (bound && (wait_max > WaitLimit || wait_long != 0))
      env.fail($sformatf(
               "%s: WAIT_MAX %0d and WAIT_LONG %0d, the specification allows no replay over %0d cycles",
               what, wait_max, wait_long, WaitLimit));
  endtask

  // Programs ------------------------------------------------------------------

  function automatic int unsigned region_line(int unsigned thread, int unsigned bank,
                                              int unsigned index);
    return ThreadLines * thread + HotLine + bank + NumBanks * index;
  endfunction

  // Aa walks WalkLines lines of one bank from line index first, wrapping
  function automatic void bank_walk(gj_cfg_t cfg, gj_program prog, int unsigned thread,
                                    int unsigned areg, int unsigned bank, int unsigned first);
    int unsigned vb = vbytes(cfg);
    set_areg(prog, areg, line_addr(cfg, region_line(thread, bank, first)));
    prog.load_const(30, {16'(WalkLines * NumBanks * vb / 4), 16'(NumBanks * vb)});
    void'(prog.bundle('{m_mmov(areg, 30)}));
  endfunction

  // Zeroed registers, splat data in V0 to V7 and seed lines in V8 to V10
  function automatic void thread_start(gj_cfg_t cfg, gj_program prog, int unsigned thread);
    int unsigned vb = vbytes(cfg);
    zero_scalars(prog);
    for (int unsigned r = 1; r <= 8; r += 2)
    void'(prog.bundle(
        '{s_movi(r, int'(41 * r + 7 * thread + 3)), s_movi(r + 1, -int'(83 * r + thread), SlotS1)}
    ));
    for (int unsigned v = 0; v < 8; v++) void'(prog.bundle('{v_alu(ValSplat, v, v + 1)}));
    set_areg(prog, 7, line_addr(cfg, ThreadLines * thread + HotLine + SeedLine));
    for (int unsigned v = 8; v < 11; v++)
    void'(prog.bundle('{m_mem(MemLdv, v, 7, int'((v - 8) * vb / 2))}));
  endfunction

  function automatic void thread_image(gj_cfg_t cfg, gj_image image, int unsigned thread,
                                       int unsigned seed);
    int unsigned vb = vbytes(cfg);
    image.add_random(line_addr(cfg, ThreadLines * thread + HotLine + SeedLine), 3 * vb, seed);
    for (int unsigned bank = HotBank; bank <= NextBank; bank++)
      for (int unsigned j = 0; j < WalkLines; j++)
        image.add_random(line_addr(cfg, region_line(thread, bank, j)), vb, seed + 16 * bank + j);
    for (int unsigned j = FixedLine; j < FixedLine + 3; j++)
      image.add_random(line_addr(cfg, region_line(thread, HotBank, j)), 2 * vb, seed + 7 * j);
  endfunction

  // Two loads in every bundle, a vector on the walk of A0 (hot bank) and a word on the walks of
  // A1 (hot bank) and A2 (next bank). The 32 destinations outnumber the credits, so the thread
  // runs out of credits before its destinations block it.
  function automatic gj_program load_pairs(gj_cfg_t cfg, int unsigned thread, int unsigned rounds,
                                           int unsigned spacing);
    gj_program   prog = new(code_base(thread));
    int unsigned at;
    thread_start(cfg, prog, thread);
    bank_walk(cfg, prog, thread, 0, HotBank, 0);
    bank_walk(cfg, prog, thread, 1, HotBank, WalkLines / 2);
    bank_walk(cfg, prog, thread, 2, NextBank, 0);
    prog.load_const(2, rounds);
    nops(prog, 4);
    at = prog.bundle('{c_loop(0, 2, 0)});
    for (int unsigned b = 0; b < 16; b++) begin
      void'(prog.bundle(
          '{
              m_post(MemLdvp, b, 0, AmodCircular, SlotM0),
              m_post(MemLdwp, 3 + b, b % 2 ? 2 : 1, AmodCircular, SlotM1)
          }
      ));
      for (int unsigned s = 0; s < spacing; s++)
      void'(prog.bundle('{s_alui(SopAddi, 31, 31, 1, SlotS1)}));
    end
    close_loop(prog, at, 0, 2);
    nops(prog, 4);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Stores on the hot bank walk of A0 beside loads two lines behind them on the walk of A1,
  // which starts half a line in, so that its vector loads also need the next bank and both kinds
  // of load overlap a recent store of the thread
  function automatic gj_program one_bank_program(gj_cfg_t cfg, int unsigned thread,
                                                 int unsigned rounds);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = vbytes(cfg);
    int unsigned at;
    thread_start(cfg, prog, thread);
    bank_walk(cfg, prog, thread, 0, HotBank, 2);
    bank_walk(cfg, prog, thread, 1, HotBank, 0);
    void'(prog.bundle('{m_aaddi(1, 1, int'(vb / 2))}));
    prog.load_const(2, rounds);
    nops(prog, 4);
    at = prog.bundle('{c_loop(0, 2, 0)});
    for (int unsigned b = 0; b < 16; b++)
    void'(prog.bundle(
        '{
            m_post(MemStvp, b % 8, 0, AmodCircular, SlotM0),
            b % 2 ? m_post(MemLdwp, 3 + b / 2, 1, AmodCircular, SlotM1) :
                    m_post(MemLdvp, 8 + b / 2, 1, AmodCircular, SlotM1),
            v_alu(ValAdd, b % 8, b % 8, (b + 3) % 8)
        }
    ));
    close_loop(prog, at, 0, 2);
    nops(prog, 4);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Another thread's pairs of loads on the next bank: the M1 load loses to the M0 load
  function automatic gj_program next_bank_pairs(gj_cfg_t cfg, int unsigned thread,
                                                int unsigned rounds, int unsigned spacing);
    gj_program   prog = new(code_base(thread));
    int unsigned at;
    thread_start(cfg, prog, thread);
    bank_walk(cfg, prog, thread, 0, NextBank, 0);
    bank_walk(cfg, prog, thread, 1, NextBank, WalkLines / 2);
    prog.load_const(2, rounds);
    at = prog.bundle('{c_loop(0, 2, 0)});
    void'(prog.bundle(
        '{
            m_post(MemLdvp, 11, 0, AmodCircular, SlotM0),
            m_post(MemLdvp, 12, 1, AmodCircular, SlotM1)
        }
    ));
    for (int unsigned s = 0; s < spacing; s++)
    void'(prog.bundle('{s_alui(SopAddi, 20 + thread, 20 + thread, 1, thread % 2 ? SlotS1 : SlotS0)}));
    close_loop(prog, at, 0, 2);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Queue pairs of stores on the hot bank, then a store and a dependent unaligned load over its
  // line and the next bank's line. Returns the PC of the store's bundle.
  function automatic int unsigned dependence(gj_cfg_t cfg, gj_program prog, int unsigned round,
                                             int unsigned pairs);
    int unsigned vb = vbytes(cfg);
    void'(prog.bundle('{v_alu(ValAdd, 8, 8, 9)}));
    nops(prog, DrainBundles - 1);
    for (int unsigned b = 0; b < pairs; b++)
    void'(prog.bundle(
        '{
            m_post(MemStvp, b % 8, 0, AmodCircular, SlotM0),
            m_post(MemStvp, (b + 3) % 8, 1, AmodCircular, SlotM1)
        }
    ));
    return prog.bundle(
        '{m_mem(MemStv, 8, 3, 0, SlotM0), m_mem(MemLdv, 11 + round % 4, 3, int'(vb / 4), SlotM1)}
    );
  endfunction

  // Thread 0 of the dependence cases: walks over the hot bank and the store line
  function automatic void dependence_start(gj_cfg_t cfg, gj_program prog);
    thread_start(cfg, prog, 0);
    bank_walk(cfg, prog, 0, 0, HotBank, 0);
    bank_walk(cfg, prog, 0, 1, HotBank, WalkLines / 2);
    set_areg(prog, 3, line_addr(cfg, region_line(0, HotBank, FixedLine)));
  endfunction

  // Replay buffer fill ---------------------------------------------------------

  // Thread 0 issues two loads in every bundle while the other threads' loads and both DMA
  // streams hold its banks. Loads alone, so that the stream monitor's loss and landing reports
  // count every waiting access and can be compared with this package's count.
  task automatic fill(gj_sys_env env, gj_lsu_probe lsu_probe, gj_stream_probe stream,
                      gj_queue_probe probe, int unsigned seed);
    gj_cfg_t         cfg = env.cfg;
    gj_lsu_case      lc = new("queue_fill");
    gj_window_stats  stats = new();
    gj_access_t      list[$];
    gj_credit_rule_t rules[MaxThreads];
    string           what = "queue_fill";
    int              longest;
    int unsigned     full_stalls;

    for (int unsigned t = 0; t < cfg.threads; t++) begin
      lc.run.add(t, load_pairs(cfg, t, t == 0 ? 10 : 12, t == 0 ? 0 : 1 + (seed + t) % 2));
      thread_image(cfg, lc.run.image, t, 100 * seed + t);
    end
    add_dma(cfg, lc, HotBank, 1);
    lc.start_delay = 20 + 3 * (seed % 8);

    stream.clear();
    probe.clear();
    run_lsu_case(env, lsu_probe, lc, stats);
    probe.accesses(list);
    longest = access_summary(env, probe, list, what, 1'b0);
    replay_counters(env, what, 1'b0, longest);

    // No credit stall with fewer than ReplayEntries loads waiting, on any thread, counted by this
    // package from the queue monitor and by the stream monitor, which must agree
    check_credit_rule(env, probe, list, what, rules);
    for (int unsigned t = 0; t < cfg.threads; t++) begin
      $display("queue: %s thread %0d, stream monitor: %0d losses, %0d landings, most waiting %0d, %0d credit stall cycles, %0d with fewer than %0d waiting",
               what, t, stream.losses(t), stream.lands(t), stream.most_waiting(t),
               stream.stall_cycles(t), stream.early_stalls(t), ReplayEntries);
      if (stream.early_stalls(t) != 0)
        env.fail($sformatf(
                 "%s: thread %0d had %0d credit stall cycles with fewer than %0d loads waiting, the first in cycle %0d",
                 what, t, stream.early_stalls(t), ReplayEntries, stream.first_early(t)));
      if (stream.losses(t) != stream.lands(t))
        env.fail($sformatf("%s: thread %0d, %0d losses against %0d landings", what, t,
                           stream.losses(t), stream.lands(t)));
      if (stream.most_waiting(t) != rules[t].most || stream.stall_cycles(t) != rules[t].stalls ||
          stream.early_stalls(t) != rules[t].early)
        env.fail($sformatf("%s: thread %0d, the stream monitor and the queue monitor disagree",
                           what, t));
    end
    if (stream.unmatched() != 0)
      env.fail($sformatf("%s: %0d landing reports matched no loss", what, stream.unmatched()));

    // Thread 0 must fill its replay entries and then stall
    full_stalls = stream.stall_cycles(0) - stream.early_stalls(0);
    $display("queue: %s thread 0 reached %0d waiting loads and stalled %0d cycles with %0d or more",
             what, stream.most_waiting(0), full_stalls, ReplayEntries);
    if (stream.most_waiting(0) < ReplayEntries)
      env.fail($sformatf("%s: thread 0 reached %0d waiting loads, so its %0d replay entries never filled",
                         what, stream.most_waiting(0), ReplayEntries));
    if (full_stalls == 0)
      env.fail($sformatf("%s: thread 0 never stalled for credits with its replay entries full",
                         what));
  endtask

  // Dependence at the head of a bank's queue ------------------------------------

  // Thread 0 queues store pairs on the hot bank, then a store and a dependent unaligned load
  // whose second line is on the next bank. Other threads' loads lose on that bank right behind
  // it. Every replay must finish within the limit, and a replay of another thread must not wait
  // for the dependent load.
  task automatic head_wait(gj_sys_env env, gj_lsu_probe lsu_probe, gj_queue_probe probe,
                           int unsigned seed);
    gj_cfg_t        cfg = env.cfg;
    gj_lsu_case     lc = new("queue_head_wait");
    gj_window_stats stats = new();
    gj_program      prog = new(code_base(0));
    gj_access_t     list[$];
    int unsigned    store_pcs[$];
    int unsigned    pairs[$];
    int unsigned    rounds = 24;
    int unsigned    others = cfg.threads > 2 ? 2 : 1;
    int unsigned    behind = 0;
    int unsigned    checked = 0;
    int unsigned    reached = 0;
    string          what = "queue_head_wait";
    int             longest;

    dependence_start(cfg, prog);
    for (int unsigned r = 0; r < rounds; r++) begin
      pairs.push_back(4 + (r + seed) % 5);
      store_pcs.push_back(dependence(cfg, prog, r, pairs[r]));
    end
    nops(prog, DrainBundles);
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    thread_image(cfg, lc.run.image, 0, 100 * seed);
    for (int unsigned t = 1; t <= others; t++) begin
      lc.run.add(t, next_bank_pairs(cfg, t, 90, 7));
      thread_image(cfg, lc.run.image, t, 100 * seed + t);
    end
    lc.issue_share[0] = 255;
    lc.start_delay = 20 + 3 * (seed % 8);

    probe.clear();
    run_lsu_case(env, lsu_probe, lc, stats);
    probe.accesses(list);

    foreach (store_pcs[r]) begin
      int              s = find_access(list, 0, store_pcs[r], 1'b1);
      int              l = find_access(list, 0, store_pcs[r], 1'b0);
      longint          store_grant;
      int unsigned     round_behind = 0;
      if (s < 0 || l < 0) begin
        env.fail($sformatf("%s round %0d: the store or the dependent load was not seen", what, r));
        continue;
      end
      store_grant = last_grant(list[s]);
      if (store_grant <= 0) begin
        $display("queue: %s round %0d, the store was not replayed", what, r);
        continue;
      end
      if (!list[l].lost || list[l].land <= store_grant + 1) begin
        env.fail($sformatf("%s round %0d: the dependent load landed in cycle %0d, before the store's write in cycle %0d",
                           what, r, list[l].land, store_grant + 1));
        continue;
      end

      // Other threads' loads that lost on the next bank while the load waited
      foreach (list[i]) begin
        if (list[i].thread == 0 || list[i].store || !list[i].lost) continue;
        if (list[i].ex2 <= list[l].ex2 || longint'(list[i].ex2) >= store_grant) continue;
        if (bank_of(list[i].line0) != NextBank) continue;
        round_behind++;
        if (longint'(list[i].ex2) + LandMargin > store_grant) continue;
        checked++;
        if (list[i].land == 0 || list[i].land > list[l].land)
          env.fail($sformatf(
                   "%s round %0d: thread %0d's load from cycle %0d landed in cycle %0d, behind the dependent load of thread 0 (cycle %0d)",
                   what, r, list[i].thread, list[i].ex2, list[i].land, list[l].land));
      end
      $display("queue: %s round %0d, %0d store pairs, store waited %0d, load %0d, %0d other replays behind it",
               what, r, pairs[r], access_wait(list[s]), access_wait(list[l]), round_behind);
      behind += round_behind;
      if (round_behind != 0) reached++;
    end
    $display("queue: %s, %0d of %0d rounds with another thread's replay behind the dependent load, %0d such replays, %0d checked for order",
             what, reached, rounds, behind, checked);
    if (checked == 0)
      env.fail($sformatf("%s: no other thread's replay arrived behind the dependent load early enough to be checked",
                         what));
    longest = access_summary(env, probe, list, what, 1'b1);
    replay_counters(env, what, 1'b1, longest);
  endtask

  // Every thread on one bank ----------------------------------------------------

  // Every thread hammers the hot bank with stores and loads, aligned and unaligned, beside both
  // DMA streams. The buffers must all fill and every thread must finish as its model does.
  task automatic one_bank(gj_sys_env env, gj_lsu_probe lsu_probe, gj_queue_probe probe,
                          int unsigned seed);
    gj_cfg_t         cfg = env.cfg;
    gj_lsu_case      lc = new("queue_one_bank");
    gj_window_stats  stats = new();
    gj_access_t      list[$];
    string           what = "queue_one_bank";
    int              longest;
    longint unsigned first = 0;
    longint unsigned last = 0;
    int              delta[MaxThreads][];
    int unsigned     waiting[MaxThreads];
    int unsigned     all_full = 0;
    int unsigned     most_total = 0;
    gj_credit_rule_t rules[MaxThreads];

    for (int unsigned t = 0; t < cfg.threads; t++) begin
      lc.run.add(t, one_bank_program(cfg, t, 8));
      thread_image(cfg, lc.run.image, t, 100 * seed + t);
    end
    add_dma(cfg, lc, HotBank, 1);
    lc.start_delay = 3 * (seed % 8);

    probe.clear();
    run_lsu_case(env, lsu_probe, lc, stats);
    probe.accesses(list);
    longest = access_summary(env, probe, list, what, 1'b0);
    replay_counters(env, what, 1'b0, longest);

    // Every thread's buffer full, each on its own and all at once
    check_credit_rule(env, probe, list, what, rules);
    foreach (list[i]) begin
      if (list[i].killed || access_wait(list[i]) <= 0) continue;
      if (first == 0 || list[i].ex2 < first) first = list[i].ex2;
      if (last_grant(list[i]) > longint'(last)) last = last_grant(list[i]);
    end
    for (int unsigned t = 0; t < cfg.threads; t++) begin
      delta[t] = new[last - first + 2];
      waiting[t] = 0;
    end
    foreach (list[i]) begin
      if (list[i].killed || access_wait(list[i]) <= 0) continue;
      delta[list[i].thread][list[i].ex2+1-first]++;
      delta[list[i].thread][last_grant(list[i])+1-first]--;
    end
    for (longint unsigned c = 0; c <= last - first; c++) begin
      int unsigned fewest = '1;
      int unsigned total = 0;
      for (int unsigned t = 0; t < cfg.threads; t++) begin
        waiting[t] = int'(waiting[t]) + delta[t][c];
        if (waiting[t] < fewest) fewest = waiting[t];
        total += waiting[t];
      end
      if (fewest >= ReplayEntries) all_full++;
      if (total > most_total) most_total = total;
    end
    for (int unsigned t = 0; t < cfg.threads; t++)
      if (rules[t].most < ReplayEntries)
        env.fail($sformatf("%s: thread %0d had at most %0d accesses waiting, its replay entries never filled",
                           what, t, rules[t].most));
    $display("queue: %s, %0d cycles with every thread holding %0d or more waiting accesses, at most %0d waiting in all",
             what, all_full, ReplayEntries, most_total);
    if (all_full == 0)
      env.fail($sformatf("%s: the threads never held %0d waiting accesses each at the same time",
                         what, ReplayEntries));
  endtask

  // Appends in one cycle, a split access losing both lines, a load behind a store -----

  // Each round of thread 0 queues four store pairs on the hot bank, then a store and a dependent
  // unaligned load (second line on the next bank), three load pairs on the next bank that lose
  // there while the dependent load waits, an unaligned store over both banks while both are
  // busy, and a store then a load of the same line while the store waits.
  task automatic appends(gj_sys_env env, gj_lsu_probe lsu_probe, gj_queue_probe probe,
                         int unsigned seed);
    gj_cfg_t        cfg = env.cfg;
    gj_lsu_case     lc = new("queue_appends");
    gj_window_stats stats = new();
    gj_program      prog = new(code_base(0));
    gj_access_t     list[$];
    int unsigned    vb = vbytes(cfg);
    int unsigned    rounds = 12;
    int unsigned    store_pcs[$];
    int unsigned    pair_pcs[$][$];
    int unsigned    split_pcs[$];
    int unsigned    word_pcs[$];
    int unsigned    after_pcs[$];
    int unsigned    doubles = 0;
    int unsigned    splits = 0;
    int unsigned    ordered = 0;
    string          what = "queue_appends";
    int             longest;

    dependence_start(cfg, prog);
    bank_walk(cfg, prog, 0, 4, NextBank, 0);
    bank_walk(cfg, prog, 0, 5, NextBank, WalkLines / 2);
    set_areg(prog, 6, line_addr(cfg, region_line(0, HotBank, FixedLine + 1)));
    set_areg(prog, 2, line_addr(cfg, region_line(0, HotBank, FixedLine + 2)));
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned loads[$];
      int unsigned word = r % 4;
      store_pcs.push_back(dependence(cfg, prog, r, 4));
      for (int unsigned b = 0; b < 3; b++)
      loads.push_back(prog.bundle(
          '{
              m_post(MemLdwp, 24 + 2 * b, 4, AmodCircular, SlotM0),
              m_post(MemLdwp, 25 + 2 * b, 5, AmodCircular, SlotM1)
          }
      ));
      pair_pcs.push_back(loads);
      split_pcs.push_back(prog.bundle('{m_mem(MemStv, r % 8, 6, int'(vb / 4), SlotM0)}));
      word_pcs.push_back(prog.bundle('{m_mem(MemStw, 1 + r % 8, 2, int'(word), SlotM0)}));
      case (r % 3)
        0: after_pcs.push_back(prog.bundle('{m_mem(MemLdv, 15, 2, 0, SlotM0)}));
        1: after_pcs.push_back(prog.bundle('{m_mem(MemLdw, 10 + r % 8, 2, int'(word + 4))}));
        default: after_pcs.push_back(prog.bundle('{m_mem(MemLdw, 18 + r % 6, 2, int'(word))}));
      endcase
    end
    nops(prog, DrainBundles);
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    thread_image(cfg, lc.run.image, 0, 100 * seed);
    for (int unsigned t = 1; t < cfg.threads; t++) begin
      lc.run.add(t, next_bank_pairs(cfg, t, 40, 9 + 4 * t));
      thread_image(cfg, lc.run.image, t, 100 * seed + t);
    end
    lc.dma_traffic(1'b1, line_addr(cfg, DmaLine + NextBank), vb, 1'b0, 0, 0);
    lc.latency_min = 2;
    lc.latency_max = 6;
    lc.issue_share[0] = 255;
    lc.start_delay = 20 + 3 * (seed % 8);

    probe.clear();
    run_lsu_case(env, lsu_probe, lc, stats);
    probe.accesses(list);

    for (int unsigned r = 0; r < rounds; r++) begin
      int     s = find_access(list, 0, store_pcs[r], 1'b1);
      int     l = find_access(list, 0, store_pcs[r], 1'b0);
      int     u = find_access(list, 0, split_pcs[r], 1'b1);
      int     w = find_access(list, 0, word_pcs[r], 1'b1);
      int     a = find_access(list, 0, after_pcs[r], 1'b0);
      int unsigned loads[$] = pair_pcs[r];
      longint store_grant;
      int unsigned round_doubles = 0;
      bit     split_both = 1'b0;
      bit     waited = 1'b0;
      if (s < 0 || l < 0 || u < 0 || w < 0 || a < 0) begin
        env.fail($sformatf("%s round %0d: an access of the round was not seen", what, r));
        continue;
      end

      // The dependent load lands after the store's write
      store_grant = last_grant(list[s]);
      if (store_grant > 0 && (!list[l].lost || list[l].land <= store_grant + 1))
        env.fail($sformatf("%s round %0d: the dependent load landed in cycle %0d, before the store's write in cycle %0d",
                           what, r, list[l].land, store_grant + 1));

      // Both loads of a bundle lost on the next bank while the dependent load waited there
      foreach (loads[b]) begin
        int first = find_access(list, 0, loads[b], 1'b0);
        if (first < 0 || first + 1 >= list.size()) continue;
        if (list[first+1].thread != 0 || list[first+1].ex2 != list[first].ex2) continue;
        if (list[first].lost && list[first+1].lost && list[l].lost &&
            list[first].ex2 > list[l].ex2 && list[first].ex2 < list[l].land - 1 &&
            bank_of(list[first].line0) == NextBank && bank_of(list[first+1].line0) == NextBank)
          round_doubles++;
      end

      // The unaligned store was granted neither line in its EX2
      if (list[u].lines == 2 && list[u].written0 > list[u].ex2 + 1 &&
          list[u].written1 > list[u].ex2 + 1)
        split_both = 1'b1;

      // A load over the waiting word store lands after its write
      if (last_grant(list[w]) > longint'(list[a].ex2) && r % 3 == 0) begin
        waited = 1'b1;
        if (!list[a].lost || list[a].land <= last_grant(list[w]) + 1)
          env.fail($sformatf("%s round %0d: the load over the waiting store landed in cycle %0d, the store wrote in cycle %0d",
                             what, r, list[a].land, last_grant(list[w]) + 1));
      end
      $display("queue: %s round %0d, store waited %0d, dependent load %0d, %0d bundles with both loads lost behind it, split store %s, word store %0d, load after it %0d",
               what, r, access_wait(list[s]), access_wait(list[l]), round_doubles,
               split_both ? "lost both lines" : "did not lose both lines", access_wait(list[w]),
               access_wait(list[a]));
      doubles += round_doubles;
      if (split_both) splits++;
      if (waited) ordered++;
    end
    $display("queue: %s, %0d bundles lost both loads behind a waiting dependence, %0d split stores lost both lines, %0d loads waited for their store",
             what, doubles, splits, ordered);
    if (doubles == 0)
      env.fail($sformatf("%s: no bundle lost both loads on the bank while the dependent load waited",
                         what));
    if (splits == 0)
      env.fail($sformatf("%s: no unaligned store lost both of its lines", what));
    if (ordered == 0)
      env.fail($sformatf("%s: no load arrived while the store of its line waited", what));
    longest = access_summary(env, probe, list, what, 1'b0);
    replay_counters(env, what, 1'b0, longest);
  endtask

  // Case by name -------------------------------------------------------------------

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_queue_cases;
    static task fill(gj_sys_env env, gj_lsu_probe lsu_probe, gj_stream_probe stream,
                     gj_queue_probe probe, int unsigned seed);
      gj_queue_tests_pkg::fill(env, lsu_probe, stream, probe, seed);
    endtask

    static task head_wait(gj_sys_env env, gj_lsu_probe lsu_probe, gj_queue_probe probe,
                          int unsigned seed);
      gj_queue_tests_pkg::head_wait(env, lsu_probe, probe, seed);
    endtask

    static task one_bank(gj_sys_env env, gj_lsu_probe lsu_probe, gj_queue_probe probe,
                         int unsigned seed);
      gj_queue_tests_pkg::one_bank(env, lsu_probe, probe, seed);
    endtask

    static task appends(gj_sys_env env, gj_lsu_probe lsu_probe, gj_queue_probe probe,
                        int unsigned seed);
      gj_queue_tests_pkg::appends(env, lsu_probe, probe, seed);
    endtask
  endclass

  task automatic run_queue_case(input string name, input gj_sys_env env,
                                input gj_lsu_probe lsu_probe, input gj_stream_probe stream,
                                input gj_queue_probe probe, input int seed, output bit known);
    known = 1'b1;
    case (name)
      "queue_fill": gj_queue_cases::fill(env, lsu_probe, stream, probe, seed);
      "queue_head_wait": gj_queue_cases::head_wait(env, lsu_probe, probe, seed);
      "queue_one_bank": gj_queue_cases::one_bank(env, lsu_probe, probe, seed);
      "queue_appends": gj_queue_cases::appends(env, lsu_probe, probe, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
