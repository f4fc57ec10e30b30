// Credit cases around commit kills

package gj_credit_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;

  localparam logic [15:0] RegPerfCredit = 16'h04c;
  localparam int unsigned QuietLine = HotLine + 64;
  localparam int unsigned HostLine = 3840;
  localparam int unsigned HostSem = 8;
  localparam int unsigned StretchBody = 4;
  localparam int unsigned DebugLimit = 400000;

  // Kill and credit stall record of the testbench
  virtual class gj_credit_probe;
    pure virtual function void clear(int unsigned bank);
    pure virtual function int unsigned kills(int unsigned thread);
    pure virtual function int unsigned paired(int unsigned thread);
    pure virtual function int unsigned contended(int unsigned thread);
    pure virtual function longint unsigned first_contended(int unsigned thread);
    // 0 no kill, 1 a kill, 2 with both slots, 3 with both on the watched bank and entries held
    pure virtual function int unsigned last_kill(int unsigned thread);
    pure virtual function int unsigned stalls_within(int unsigned thread, longint unsigned lo,
                                                     longint unsigned hi);
  endclass

  // How thread 0's last bundle ends a round
  typedef enum int unsigned {
    EndHalt,
    EndDataFault,
    EndIllegal,
    EndMisalign
  } gj_end_e;

  typedef enum int unsigned {
    KillWithdraw,
    KillDebug,
    KillSoftReset,
    KillNone
  } gj_kill_kind_e;

  // Thread 0's program and the PCs that the host and the checks aim at
  class gj_victim;
    gj_program   prog;
    int unsigned kill_pc = 0;
    int unsigned sem_pc = 0;
    int unsigned stretch_lo = 0;
    int unsigned stretch_hi = 0;
    int unsigned stretch_bundles = 0;
  endclass

  class gj_credit_round extends gj_lsu_case;
    gj_kill_kind_e kind = KillWithdraw;
    gj_victim      victim;
    bit            host_traffic = 1'b0;
    int unsigned   breaks = 0;
    int unsigned   sleep_halts = 0;
    int unsigned   reset_after = 0;  // commits of the kill bundle before the soft reset
    int unsigned   reset_delay = 0;
    bit            calibrate = 1'b0;

    function new(string name);
      super.new(name);
    endfunction
  endclass

  class gj_stop;
    bit done = 1'b0;
  endclass

  // Totals over the rounds of one test
  class gj_credit_stats;
    int unsigned kills = 0;
    int unsigned paired = 0;
    int unsigned contended = 0;
    int unsigned breaks = 0;
    int unsigned halts = 0;
    int unsigned releases = 0;
    int unsigned host_bursts = 0;
    int unsigned stretches = 0;
    int unsigned fault_kills[4] = '{0, 0, 0, 0};
    int unsigned late_resets = 0;
  endclass

  // Programs ------------------------------------------------------------------

  // Two accesses of thread 0 on the hot bank, loads and stores mixed by the round
  function automatic void hot_pair(int unsigned mix, int unsigned k, output word_t m0,
                                   output word_t m1);
    case (mix % 3)
      0: begin
        m0 = m_mem(MemLdv, 8, 4, 0, SlotM0);
        m1 = m_mem(MemStv, 1 + k % 7, 5, 0, SlotM1);
      end
      1: begin
        m0 = m_mem(MemStv, 2 + k % 6, 4, 0, SlotM0);
        m1 = m_mem(MemStv, 3, 5, 0, SlotM1);
      end
      default: begin
        m0 = m_mem(MemLdv, 8, 4, 0, SlotM0);
        m1 = m_mem(MemLdv, 9, 5, 0, SlotM1);
      end
    endcase
  endfunction

  // Stores on the hot bank that leave entries behind, the last one over A4
  function automatic void hot_fill(gj_program prog, int unsigned count, int unsigned salt);
    for (int unsigned f = 0; f < count; f++) begin
      int unsigned upper = f == count - 1 ? 4 : (f + salt + 1) % 4;
      void'(prog.bundle(
          '{m_mem(MemStv, (f + salt) % 8, (f + salt) % 4, 0, SlotM0),
            m_mem(MemStv, (f + salt + 5) % 8, upper, 0, SlotM1)}
      ));
    end
  endfunction

  // Kill loop on the hot bank, a drain, a stretch of two stores a bundle on the quiet banks,
  // then a fault on the hot bank or HALT. A0 to A5 point at the hot bank, A6 and A7 at banks
  // 6 and 7, which no other requester uses.
  function automatic gj_victim victim_program(gj_cfg_t cfg, gj_kill_kind_e kind,
                                              int unsigned seed, int unsigned round,
                                              int unsigned iterations,
                                              int unsigned stretch_rounds, gj_end_e ending,
                                              logic [31:0] guard_lo);
    gj_victim    victim = new();
    gj_program   prog = new(code_base(0));
    int unsigned fill = 2 + (seed + round) % 4;
    int unsigned mix = seed + round;
    int unsigned vb = vbytes(cfg);
    int unsigned at;
    word_t       m0;
    word_t       m1;

    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    set_areg(prog, 6, line_addr(cfg, QuietLine + QuietBank - 1));
    set_areg(prog, 7, line_addr(cfg, QuietLine + QuietBank));
    prog.load_const(2, iterations);
    void'(prog.bundle('{s_movi(20, 0), s_movi(21, 0, SlotS1)}));

    // Kill loop
    at = prog.bundle('{c_loop(0, 2, 0)});
    hot_fill(prog, fill, mix);
    hot_pair(mix, 0, m0, m1);
    case (kind)
      KillDebug: begin
        victim.kill_pc = prog.bundle('{m0, m1, s_alui(SopAddi, 20, 20, 1)});
        hot_fill(prog, 2, mix + 1);
        hot_pair(mix + 1, 1, m0, m1);
        victim.sem_pc = prog.bundle('{c_imm(CopSemtake, HostSem), m0, m1});
        hot_fill(prog, 1, mix + 2);
        hot_pair(mix + 2, 2, m0, m1);
        void'(prog.bundle('{c_imm(CopSemgive, HostSem), m0, m1}));
      end
      default: begin
        victim.kill_pc = prog.bundle('{c_imm(CopBarrier, 0), m0, m1});
        hot_fill(prog, 1 + mix % 2, mix + 1);
        hot_pair(mix + 1, 1, m0, m1);
        void'(prog.bundle('{c_imm(CopBarrier, 0), m0, m1, s_alui(SopAddi, 21, 21, 3, SlotS1)}));
      end
    endcase
    void'(prog.bundle('{s_alui(SopAddi, 20, 20, 2)}));
    close_loop(prog, at, 0, 2);

    // Wait for an empty replay buffer, so that the stretch starts with every credit free
    void'(prog.bundle('{c_imm(CopBarrier, 0)}));

    // Stretch on banks 6 and 7, each operand written three bundles or more before its use
    prog.load_const(3, stretch_rounds);
    at = prog.bundle('{c_loop(0, 3, 0)});
    victim.stretch_lo = prog.pc();
    void'(prog.bundle(
        '{m_mem(MemStv, 1, 6, 0, SlotM0), m_mem(MemStv, 2, 7, 0, SlotM1), v_alu(ValAdd, 4, 4, 3)}
    ));
    void'(prog.bundle('{m_mem(MemStv, 2, 6, 0, SlotM0), m_mem(MemStv, 3, 7, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 3, 6, 0, SlotM0), m_mem(MemStv, 5, 7, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 4, 6, 0, SlotM0), m_mem(MemStv, 1, 7, 0, SlotM1)}));
    close_loop(prog, at, 0, 3);
    victim.stretch_hi = prog.pc();
    victim.stretch_bundles = StretchBody * stretch_rounds;
    nops(prog, 4);
    void'(prog.bundle('{m_mem(MemStv, 4, 6, 0, SlotM0), m_mem(MemStv, 8, 7, 0, SlotM1)}));

    // Fault with both memory slots on the hot bank and entries still held: a store into the
    // read-only page, two loads into one register, or a vector store at an odd address
    if (ending != EndHalt) begin
      set_areg(prog, 6, ending == EndDataFault ? guard_lo + 3 * vb :
                        line_addr(cfg, HotLine + HotBank + 48) + 1);
      hot_fill(prog, 2, mix + 3);
      case (ending)
        EndIllegal:
        void'(prog.bundle('{m_mem(MemLdv, 9, 4, 0, SlotM0), m_mem(MemLdv, 9, 5, 0, SlotM1)}));
        EndMisalign:
        void'(prog.bundle('{m_mem(MemStv, 2, 6, 0, SlotM0), m_mem(MemStv, 3, 0, 0, SlotM1)}));
        default:
        void'(prog.bundle(
            '{m_mem(MemStw, 1, 6, 0, SlotM0), m_mem(MemStv, 3, 0, 0, SlotM1), s_alui(SopAddi, 22,
                                                                                       22, 1)}
        ));
      endcase
      hot_fill(prog, 2, mix + 4);
    end
    void'(prog.bundle('{c_halt()}));
    victim.prog = prog;
    return victim;
  endfunction

  // One round: thread 0's program and regions, hammers, and the DMA and host traffic
  function automatic gj_credit_round kill_round(gj_cfg_t cfg, gj_kill_kind_e kind,
                                                int unsigned seed, int unsigned round,
                                                gj_end_e ending, bit dma, bit host, bit light);
    gj_credit_round rc = new($sformatf("%s round %0d, %s%s%s%s", kind.name(), round, ending.name(),
                                       dma ? ", DMA" : "", host ? ", host" : "",
                                       light ? ", light hammers" : ""));
    logic [31:0] guard_lo = 3 * cfg.dmem_bytes / 4;
    int unsigned banks[$] = '{HotBank};
    int unsigned iterations = kind == KillDebug ? 10 + seed % 5 : 14 + (seed + round) % 8;

    rc.kind = kind;
    rc.victim = victim_program(cfg, kind, seed, round, iterations, 120 + 16 * ((seed + round) % 4),
                               ending, guard_lo);
    rc.run.add(0, rc.victim.prog);
    hot_image(cfg, rc.run.image, HotBank, seed + round);
    rc.run.image.add_random(line_addr(cfg, QuietLine), 8 * vbytes(cfg), seed + round);

    // Read-only page at guard_lo, the rest open
    rc.own_regions[0] = 1'b1;
    foreach (rc.regions[0][r]) rc.regions[0][r] = '0;
    rc.regions[0][0] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1, base: 32'h0,
                         limit: guard_lo - 1};
    rc.regions[0][1] = '{enable: 1'b1, read: 1'b1, write: 1'b0, exec: 1'b0, base: guard_lo,
                         limit: guard_lo + 32'hff};
    rc.regions[0][2] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1,
                         base: guard_lo + 32'h100, limit: 32'hffff_ffff};

    // Hammers for the whole kill loop, the debug loop being paced by the host and the soft
    // reset cutting it short
    add_hammers(cfg, rc, banks, kind == KillDebug ? 900 : kind == KillSoftReset ? 80 : 260,
                seed + round, light ? 1 : 0);
    if (dma) add_dma(cfg, rc, HotBank, 1);
    rc.host_traffic = host;
    rc.max_bundles = 40000;
    rc.start_delay = 20 + 7 * ((seed + round) % 8);
    return rc;
  endfunction

  // Every thread fills its buffer with single stores on its own hot bank lines
  function automatic gj_credit_round calibration_round(gj_cfg_t cfg);
    gj_credit_round rc = new("calibration");
    for (int unsigned t = 0; t < cfg.threads; t++)
      rc.run.add(t, gj_fwd_tests_pkg::calibration_program(cfg, t, 40));
    rc.kind = KillNone;
    rc.calibrate = 1'b1;
    return rc;
  endfunction

  // Host and thread drivers ----------------------------------------------------

  // Line writes and read-backs on the hot bank until told to stop
  task automatic host_traffic(gj_sys_env env, gj_stop stop, output int unsigned bursts);
    gj_shadow    shadow = new();
    int unsigned beats = vbytes(env.cfg) / 8;
    bursts = 0;
    while (!stop.done) begin
      logic [31:0] at = DmemWindow + line_addr(env.cfg, HostLine + HotBank + 8 * (bursts % 8));
      do_write_burst(env, shadow, at, AxiIncr, 3, beats, 1'b1, "host line write");
      check_read_burst(env, shadow, at, AxiIncr, 3, beats, "host line read");
      bursts++;
    end
  endtask

  // Resume thread 0 at every breakpoint and host halt, halt it while it sleeps on the host's
  // semaphore or on a withdrawn SEMGIVE, and free the semaphore every other sleep
  task automatic drive_debug(gj_sys_env env, gj_credit_round rc, gj_credit_stats stats);
    longint unsigned start = env.now();
    int unsigned     state;
    int unsigned     reason;
    int unsigned     cause;
    int unsigned     hits = 0;
    int unsigned     halts = 0;
    int unsigned     sleeps = 0;
    bit              retake = 1'b0;
    logic     [31:0] pc;
    logic     [31:0] value;
    forever begin
      if (env.now() - start > DebugLimit) begin
        env.fail($sformatf("%s: thread 0 still runs after %0d cycles of host control", rc.name,
                           DebugLimit));
        return;
      end
      thread_status(env, 0, state, reason, cause);
      if (state == StateHalted) begin
        if (reason == ReasonBreak) begin
          hits++;
          if (hits >= rc.breaks) reg_wr(env, treg(0, RegBreakBase + 16'h4), 0);
          run_cmd(env, 0, RunResume);
        end else if (reason == ReasonHost) begin
          run_cmd(env, 0, RunResume);
        end else begin
          break;
        end
      end else if (state == StateSleeping) begin
        reg_rd(env, treg(0, RegPc), pc);
        if (pc == rc.victim.sem_pc) begin
          sleeps++;
          if (sleeps % 2 == 1 && halts < rc.sleep_halts) begin
            run_cmd(env, 0, RunHalt);
            halts++;
          end else if (!retake) begin
            reg_wr(env, RegSemBase + 16'(4 * HostSem), 32'h0);
            stats.releases++;
            retake = 1'b1;
          end
        end else if ($urandom_range(3) == 0 && halts < 2 * rc.sleep_halts) begin
          run_cmd(env, 0, RunHalt);
          halts++;
        end
      end else if (retake) begin
        // Take the semaphore back once thread 0 has given it
        reg_rd(env, RegSemBase + 16'(4 * HostSem), value);
        if (!value[0]) retake = 1'b0;
      end
      env.clocks($urandom_range(6));
    end
    $display("credit: %s, %0d breakpoint hits, %0d host halts, semaphore freed %0d times",
             rc.name, hits, halts, stats.releases);
    stats.breaks += hits;
    stats.halts += halts;
    if (hits < rc.breaks)
      env.fail($sformatf("%s: %0d breakpoint hits, %0d planned", rc.name, hits, rc.breaks));
    if (retake) begin
      reg_rd(env, RegSemBase + 16'(4 * HostSem), value);
      if (value[0]) env.fail($sformatf("%s: semaphore %0d still taken at the end", rc.name, HostSem));
    end
  endtask

  task automatic drive_victim(gj_sys_env env, gj_credit_round rc, gj_credit_stats stats);
    bit              reached;
    int unsigned     state;
    int unsigned     reason;
    int unsigned     cause;
    logic     [31:0] pc;
    longint unsigned at;
    case (rc.kind)
      KillDebug: drive_debug(env, rc, stats);
      KillSoftReset: begin
        bit seen;
        // Count commits of the kill bundle, so that the reset lands inside the kill loop
        for (int unsigned k = 0; k < rc.reset_after; k++) begin
          env.wait_commit(0, 16'(rc.victim.kill_pc), 20000, seen);
          if (!seen) env.fail($sformatf("%s: thread 0 did not reach its kill bundle", rc.name));
        end
        env.clocks(rc.reset_delay);
        run_cmd(env, 0, RunSoftReset);
        at = env.now();
        thread_status(env, 0, state, reason, cause);
        reg_rd(env, treg(0, RegPc), pc);
        $display("credit: %s, soft reset written by cycle %0d, thread 0 then in state %0d, reason %0d, PC %h",
                 rc.name, at, state, reason, pc);
        if (state != StateHalted) stats.late_resets++;
        wait_state(env, 0, StateHalted, 20000, reached);
      end
      default: wait_state(env, 0, StateHalted, 400000, reached);
    endcase
  endtask

  // Round runner ---------------------------------------------------------------

  task automatic run_round(gj_sys_env env, gj_lsu_probe lsu_probe, gj_credit_probe probe,
                           gj_credit_round rc, gj_credit_stats stats);
    gj_cfg_t         cfg = env.cfg;
    bit              loaded  [];
    bit              written [];
    byte unsigned    expected[];
    logic     [31:0] value;
    bit              dma_on = rc.dma_in || rc.dma_out;
    bit              reset_round = rc.kind == KillSoftReset;
    gj_stop          stop = new();
    int unsigned     bursts = 0;
    longint unsigned started;

    $display("credit: round %s, %0d threads", rc.name, $countones(rc.run.mask));
    model_case(env, rc, "credit", "round", loaded, written, expected);

    // Thread 0 stops at an unknown point of a soft reset round, so its lines are not compared
    if (reset_round)
      for (int unsigned a = 0; a < line_addr(cfg, ThreadLines); a++) begin
        loaded[a]  = 1'b0;
        written[a] = 1'b0;
      end

    // Load, regions, counters, DMA
    load_run(env, rc.run);
    foreach (rc.own_regions[t])
      if (rc.own_regions[t] && t < cfg.threads) write_regions(env, t, rc.regions[t]);
    reg_wr(env, RegPerfCtrl, 32'h1);
    if (dma_on) lsu_probe.memory_pace(rc.latency_min, rc.latency_max);
    if (rc.dma_in) dma_go(env, 0, 1'b0, rc.dma_in_local, rc.dma_in_row);
    if (rc.dma_out) dma_go(env, 1, 1'b1, rc.dma_out_local, rc.dma_out_row);

    // Breakpoint on the kill bundle and the host's hold of the semaphore
    if (rc.kind == KillDebug) begin
      reg_wr(env, treg(0, RegBreakBase), rc.victim.kill_pc);
      reg_wr(env, treg(0, RegBreakBase + 16'h4), 1);
      reg_rd(env, RegSemBase + 16'(4 * HostSem), value);
      if (value[0]) env.fail($sformatf("semaphore %0d was taken before the round", HostSem));
    end
    env.trace_clear();
    lsu_probe.clear();
    probe.clear(HotBank);

    // Other threads first, then thread 0 beside the host traffic
    for (int unsigned t = 1; t < cfg.threads; t++)
      if (rc.run.progs[t] != null) start_thread(env, t, 16'(rc.run.progs[t].base));
    env.clocks(rc.start_delay);
    start_thread(env, 0, 16'(rc.run.progs[0].base));
    started = env.now();
    fork
      begin
        drive_victim(env, rc, stats);
        stop.done = 1'b1;
      end
      if (rc.host_traffic) host_traffic(env, stop, bursts);
    join
    wait_halted(env, rc.run.mask, 400000);
    $display("credit: threads halted after %0d cycles, %0d host line bursts", env.now() - started,
             bursts);
    stats.host_bursts += bursts;
    if (rc.host_traffic && bursts == 0) env.fail($sformatf("%s: no host burst ran", rc.name));

    // Stop the DMA and say whether it ran throughout
    stop_dma(env, rc);

    // Halt reasons and commit traces
    foreach (rc.run.models[t]) begin
      gj_ref_thread model = rc.run.models[t];
      int unsigned  state;
      int unsigned  reason;
      int unsigned  cause;
      if (model == null) continue;
      thread_status(env, t, state, reason, cause);
      if (t == 0 && reset_round) begin
        if (state != StateHalted || reason != ReasonSoftReset)
          env.fail($sformatf("%s: thread 0 in state %0d, reason %0d after the soft reset", rc.name,
                             state, reason));
        continue;
      end
      if (model.state == RunFaulted) begin
        expect_halt(env, t, ReasonFault, model.fault, $sformatf("%s fault", rc.name));
        reg_expect(env, treg(t, RegFaultPc), 32'(model.fault_pc), "FAULT_PC");
      end else if (state != StateHalted || reason != ReasonHaltOp) begin
        // The cause field keeps the fault of an earlier round
        env.fail($sformatf("%s: thread %0d ended in state %0d, reason %0d, not halted by HALT",
                           rc.name, t, state, reason));
      end
      void'(compare_thread(env, t, model));
    end
    compare_data(env, expected, loaded, written);

    // Kills of thread 0 and the stretch after them
    if (rc.victim != null) begin
      int unsigned     count = 0;
      longint unsigned first = 0;
      longint unsigned last = 0;
      longint unsigned cycles[$];
      logic     [15:0] pcs   [$];
      int unsigned     stalls;
      $display("credit: %s, thread 0 killed %0d times, %0d with both memory slots, %0d of them both on the hot bank with entries held (first in cycle %0d)",
               rc.name, probe.kills(0), probe.paired(0), probe.contended(0),
               probe.first_contended(0));
      if (rc.run.models[0] != null && rc.run.models[0].state == RunFaulted) begin
        string classes[4] = '{"no kill", "a kill without both slots", "a kill with both slots",
                              "a kill with both slots on the hot bank and entries held"};
        $display("credit: %s, the fault at %h was %s", rc.name, rc.run.models[0].fault_pc,
                 classes[probe.last_kill(0)]);
        stats.fault_kills[probe.last_kill(0)]++;
      end
      stats.kills += probe.kills(0);
      stats.paired += probe.paired(0);
      stats.contended += probe.contended(0);
      lsu_probe.commits(0, cycles, pcs);
      foreach (pcs[i])
        if (pcs[i] >= rc.victim.stretch_lo && pcs[i] < rc.victim.stretch_hi) begin
          if (count == 0) first = cycles[i];
          last = cycles[i];
          count++;
        end
      if (!reset_round) begin
        // A bundle issues three cycles before its commit
        stalls = count == 0 ? 0 : probe.stalls_within(0, first - 3, last);
        $display("credit: %s, stretch of %0d bundles committed over %0d cycles, %0d credit stall cycles",
                 rc.name, count, count == 0 ? 0 : last - first + 1, stalls);
        if (count != rc.victim.stretch_bundles)
          env.fail($sformatf("%s: thread 0 committed %0d stretch bundles, %0d expected", rc.name,
                             count, rc.victim.stretch_bundles));
        if (stalls != 0)
          env.fail($sformatf(
                   "%s: thread 0 stalled %0d cycles for credits in its stretch on the quiet banks, from cycle %0d on",
                   rc.name, stalls, first - 3));
        stats.stretches++;
      end
    end

    // Every thread must reach exactly its full credit count
    if (rc.calibrate)
      for (int unsigned t = 0; t < cfg.threads; t++) begin
        gj_program   progs[$] = '{rc.run.progs[t]};
        int unsigned bundles;
        int          peak;
        peak = gj_fwd_tests_pkg::credit_peak(env, lsu_probe, t, progs, 1'b1, bundles);
        reg_rd(env, treg(t, RegPerfCredit), value);
        $display("credit: thread %0d calibration, %0d bundles, %0d credit stall cycles, %0d credits held at most",
                 t, bundles, value, peak);
        if (value == 0)
          env.fail($sformatf("thread %0d never ran out of credits, so its buffer never filled", t));
        if (peak != int'(MemCredits))
          env.fail($sformatf("thread %0d held at most %0d credits with a full buffer, the specification gives %0d",
                             t, peak, MemCredits));
      end

    // Leave the regions and semaphores as reset left them
    open_regions(env, rc);
    if (rc.kind == KillDebug) reg_wr(env, RegSemBase + 16'(4 * HostSem), 32'h0);
    $display("credit: round %s done, %0d errors so far", rc.name, env.errors);
  endtask

  // Cases ----------------------------------------------------------------------

  task automatic report(gj_sys_env env, gj_credit_stats stats, string what, int unsigned needed);
    $display("credit: %s, thread 0 killed %0d times, %0d with both slots, %0d with both on the contended bank, %0d stretches without a credit stall",
             what, stats.kills, stats.paired, stats.contended, stats.stretches);
    $display("credit: %s, fault kills by class (none, alone, both slots, both losing) %p", what,
             stats.fault_kills);
    if (stats.contended < needed)
      env.fail($sformatf("%s: %0d kills met both slots losing on the hot bank, at least %0d needed",
                         what, stats.contended, needed));
  endtask

  // Withdrawn BARRIER bundles, and data, illegal-bundle and misalignment faults, every round
  // beside the hammers, with the DMA and the host added in turn
  task automatic kill_storm(gj_sys_env env, gj_lsu_probe lsu_probe, gj_credit_probe probe,
                            int unsigned seed);
    gj_credit_stats stats = new();
    int unsigned    rounds = 5;
    gj_end_e        endings[5] = '{EndDataFault, EndIllegal, EndMisalign, EndDataFault, EndHalt};
    void'($urandom(seed));
    for (int unsigned r = 0; r < rounds; r++)
      run_round(env, lsu_probe, probe,
                kill_round(env.cfg, KillWithdraw, seed, r, endings[r], r % 2 == 1, r >= 2,
                           r == rounds - 1), stats);
    run_round(env, lsu_probe, probe, calibration_round(env.cfg), stats);
    report(env, stats, "kill storm", 8 * rounds);
  endtask

  // Breakpoints, host halts of a sleeping thread and withdrawn SEMTAKE and SEMGIVE bundles
  task automatic kill_debug(gj_sys_env env, gj_lsu_probe lsu_probe, gj_credit_probe probe,
                            int unsigned seed);
    gj_credit_stats stats = new();
    gj_credit_round rc;
    int unsigned    rounds = 3;
    void'($urandom(seed));
    for (int unsigned r = 0; r < rounds; r++) begin
      rc = kill_round(env.cfg, KillDebug, seed, r, r == 1 ? EndDataFault : EndHalt, r >= 1, r != 1,
                      1'b0);
      rc.breaks = 6 + (seed + r) % 5;
      rc.sleep_halts = 3;
      run_round(env, lsu_probe, probe, rc, stats);
    end
    run_round(env, lsu_probe, probe, calibration_round(env.cfg), stats);
    report(env, stats, "kill debug", 4 * rounds);
    if (stats.breaks == 0 || stats.halts == 0 || stats.releases == 0)
      env.fail($sformatf("kill debug: %0d breakpoint hits, %0d host halts, %0d semaphore releases",
                         stats.breaks, stats.halts, stats.releases));
  endtask

  // Soft resets in the middle of kill loops, the write swept over the cycles after a commit of
  // the first BARRIER bundle, then a compared round and the full credit count
  task automatic kill_reset(gj_sys_env env, gj_lsu_probe lsu_probe, gj_credit_probe probe,
                            int unsigned seed);
    gj_credit_stats stats = new();
    gj_credit_round rc;
    int unsigned    rounds = 13;
    void'($urandom(seed));
    for (int unsigned r = 0; r < rounds; r++) begin
      rc = kill_round(env.cfg, KillSoftReset, seed, r, EndHalt, r % 3 != 0, r % 3 != 1, 1'b0);
      rc.reset_after = 2 + (seed + r) % 6;
      rc.reset_delay = r;
      run_round(env, lsu_probe, probe, rc, stats);
    end
    run_round(env, lsu_probe, probe,
              kill_round(env.cfg, KillWithdraw, seed, rounds, EndDataFault, 1'b1, 1'b1, 1'b0),
              stats);
    run_round(env, lsu_probe, probe, calibration_round(env.cfg), stats);
    report(env, stats, "kill reset", 4 * (rounds + 1));
    $display("credit: kill reset, thread 0 not yet halted just after %0d of %0d soft resets",
             stats.late_resets, rounds);
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  class gj_credit_cases;
    static task kill_storm(gj_sys_env env, gj_lsu_probe lsu_probe, gj_credit_probe probe,
                           int unsigned seed);
      gj_credit_tests_pkg::kill_storm(env, lsu_probe, probe, seed);
    endtask

    static task kill_debug(gj_sys_env env, gj_lsu_probe lsu_probe, gj_credit_probe probe,
                           int unsigned seed);
      gj_credit_tests_pkg::kill_debug(env, lsu_probe, probe, seed);
    endtask

    static task kill_reset(gj_sys_env env, gj_lsu_probe lsu_probe, gj_credit_probe probe,
                           int unsigned seed);
      gj_credit_tests_pkg::kill_reset(env, lsu_probe, probe, seed);
    endtask
  endclass

  // Case by name
  task automatic run_credit_case(input string name, input gj_sys_env env,
                                 input gj_lsu_probe lsu_probe, input gj_credit_probe probe,
                                 input int unsigned seed, output bit known);
    known = 1'b1;
    case (name)
      "credit_kill_storm": gj_credit_cases::kill_storm(env, lsu_probe, probe, seed);
      "credit_kill_debug": gj_credit_cases::kill_debug(env, lsu_probe, probe, seed);
      "credit_kill_reset": gj_credit_cases::kill_reset(env, lsu_probe, probe, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
