// Load return, credit, protection and DMA cases

package gj_fwd_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;
  import gj_verif_tests_pkg::gj_dma_job;
  import gj_verif_tests_pkg::dma_job_prepare;
  import gj_verif_tests_pkg::dma_job_start;

  localparam logic [15:0] RegPerfCredit = 16'h04c;
  localparam int unsigned ScratchLine = HotLine + 64;
  localparam int unsigned CounterLine = HotLine + 40;
  localparam int unsigned CrowdLine = HotLine + 86;
  localparam int unsigned DmaAreaLine = 512;
  localparam int unsigned DmaAreaLines = 768;
  localparam int unsigned IrqFirst = 16;
  localparam int unsigned CalibBase = 32'h2000;
  localparam int unsigned VectorOffset = 32'h1000;

  // Lane, loss and bus beat counts from the testbench
  virtual class gj_fwd_probe;
    pure virtual function void lanes_clear();
    pure virtual function int unsigned lane_writes(int unsigned thread, int unsigned lane);
    pure virtual function int unsigned lane_lands(int unsigned thread, int unsigned lane);
    pure virtual function int unsigned losses(int unsigned thread);
    pure virtual function int unsigned full_lane_cycles();
    pure virtual function string lane_histograms();
    pure virtual function longint unsigned bus_beats();
    pure virtual function void mem_errors(bit enable, bit reads, bit writes, logic [1:0] resp,
                                          logic [39:0] lo, logic [39:0] hi);
    pure virtual function int unsigned mem_outstanding(int unsigned id);
  endclass

  // Fixed-seed choices
  class gj_fwd_rand;
    logic [31:0] state;

    function new(int unsigned seed);
      state = 32'h6a09_e667 ^ (seed * 32'h9e37_79b9);
    endfunction

    function int unsigned pick(int unsigned count);
      state = state * 32'd1664525 + 32'd1013904223;
      return (state >> 8) % count;
    endfunction

    function bit chance(int unsigned pct);
      return pick(100) < pct;
    endfunction
  endclass

  // Load use at every distance ---------------------------------------------

  typedef enum int unsigned {
    UseAdd,
    UseAddB,
    UseMul,
    UseCmp,
    UseSplat,
    UseMacs,
    UseAgu,
    UseStw,
    UseWaw,
    UseVadd,
    UsePermute,
    UseVmac,
    UseVmacB,
    UseStv,
    UseVwaw,
    UseVamov
  } gj_use_e;

  localparam int unsigned UseKinds = 16;
  localparam int unsigned FirstVectorUse = UseVadd;

  // One item: an optional blocker on the load's bank, the load, distance fillers, the reader
  class gj_use_gen;
    gj_cfg_t     cfg;
    gj_program   prog;
    gj_fwd_rand  rng;
    int unsigned vb;
    int unsigned item = 0;
    int unsigned scalar_dest = 0;
    int unsigned vector_dest = 0;
    int unsigned acc_next = 0;
    int unsigned pred_next = 0;
    int unsigned blocked = 0;

    function new(gj_cfg_t cfg, gj_program prog, int unsigned seed);
      this.cfg  = cfg;
      this.prog = prog;
      rng       = new(seed);
      vb        = vbytes(cfg);
    endfunction

    function int unsigned next_scalar();
      scalar_dest = (scalar_dest + 1) % 12;
      return 18 + scalar_dest;
    endfunction

    function int unsigned next_vector();
      vector_dest = (vector_dest + 1) % 3;
      return 12 + vector_dest;
    endfunction

    function int unsigned next_acc();
      acc_next = (acc_next + 1) % NumAccs;
      return acc_next;
    endfunction

    function int unsigned next_pred();
      pred_next = pred_next % 7 + 1;
      return pred_next;
    endfunction

    function gj_slot_e twin(gj_slot_e first, gj_slot_e second);
      return rng.chance(50) ? first : second;
    endfunction

    // A scalar load of random size at an aligned offset that stays on loaded lines
    function word_t scalar_load(int unsigned dest, int unsigned areg, gj_slot_e slot);
      gj_memop_e   opcs [5] = '{MemLdw, MemLdh, MemLdhu, MemLdb, MemLdbu};
      int unsigned sizes[5] = '{4, 2, 2, 1, 1};
      int unsigned which = rng.pick(5);
      int unsigned span = 2 * vb > 128 ? 128 : 2 * vb;
      int unsigned offset = rng.pick(span) & ~(sizes[which] - 1);
      return m_mem(opcs[which], dest, areg, int'(offset / sizes[which]), slot);
    endfunction

    function word_t vector_load(int unsigned dest, int unsigned areg, gj_slot_e slot);
      return m_mem(MemLdv, dest, areg, int'(rng.pick(vb)), slot);
    endfunction

    // A load one or two lines below A1 to A5, on banks that no other thread uses
    function word_t quiet_load(bit vector, int unsigned dest, gj_slot_e slot);
      int unsigned areg = 1 + rng.pick(5);
      int unsigned lines = 1 + rng.pick(2);
      if (vector) return m_mem(MemLdv, dest, areg, -int'(lines * vb / 2), slot);
      return m_mem(MemLdw, dest, areg, -int'(lines * vb / 4), slot);
    endfunction

    // Reader of the loaded register, or its writer for the write-after-write kinds
    function void reader(gj_use_e kind, int unsigned loaded, ref word_t ops[$],
                         ref word_t after[$]);
      int unsigned rd = next_scalar();
      int unsigned vd = next_vector();
      int unsigned acc = next_acc();
      int unsigned src = 1 + rng.pick(8);
      int unsigned vsrc = rng.pick(8);
      gj_slot_e    sslot = twin(SlotS0, SlotS1);
      gj_slot_e    vslot = twin(SlotV0, SlotV1);
      gj_slot_e    mslot = twin(SlotM0, SlotM1);
      case (kind)
        UseAdd: begin
          gj_sop_e opcs[4] = '{SopAdd, SopXor, SopMax, SopSub};
          ops.push_back(s_alu(opcs[rng.pick(4)], rd, loaded, src, sslot));
        end
        UseAddB: ops.push_back(s_alu(SopSub, rd, src, loaded, sslot));
        UseMul: ops.push_back(s_alu(rng.chance(50) ? SopMul : SopMulh, rd, loaded, src, sslot));
        UseCmp: begin
          gj_sop_e opcs[3] = '{SopCmplt, SopCmpltu, SopCmpne};
          ops.push_back(s_cmp(opcs[rng.pick(3)], next_pred(), loaded, src, sslot));
        end
        UseSplat: ops.push_back(v_alu(ValSplat, vd, loaded));
        UseMacs: begin
          ops.push_back(v_mac(MacMuls, acc, vsrc, loaded, 0, vslot));
          after.push_back(v_rd(vd, acc, rng.pick(12), vslot));
        end
        UseAgu:
        case (rng.pick(3))
          0: ops.push_back(m_amov(7, loaded, mslot));
          1: ops.push_back(m_aadd(7, rng.pick(6), loaded, mslot));
          default: ops.push_back(m_mmov(7, loaded, mslot));
        endcase
        UseStw: ops.push_back(m_mem(MemStw, loaded, 6, int'(rng.pick(32)), mslot));
        UseWaw: begin
          ops.push_back(s_movi(loaded, int'(rng.pick(4000)) - 2000, sslot));
          after.push_back(s_alu(SopAdd, rd, loaded, src));
        end
        UseVadd: begin
          gj_valop_e opcs[4] = '{ValAdd, ValXor, ValMax, ValSubs};
          if (rng.chance(50)) ops.push_back(v_alu(opcs[rng.pick(4)], vd, loaded, vsrc));
          else ops.push_back(v_alu(opcs[rng.pick(4)], vd, vsrc, loaded));
        end
        UsePermute:
        case (rng.pick(3))
          0: ops.push_back(v_alui(ValRot, vd, loaded, int'(rng.pick(64))));
          1: ops.push_back(v_alu(ValRmax, rd, loaded));
          default: ops.push_back(v_alui(ValExt, rd, loaded, int'(rng.pick(64))));
        endcase
        UseVmac: begin
          if (rng.chance(50)) ops.push_back(v_mac(MacMul, acc, loaded, vsrc, 0, vslot));
          else ops.push_back(v_mac(MacCmul, acc, loaded, vsrc, rng.pick(2), vslot));
          after.push_back(v_rd(vd, acc, rng.pick(16), vslot));
        end
        UseVmacB: begin
          ops.push_back(v_mac(MacMul, acc, vsrc, loaded, 0, vslot));
          after.push_back(v_rd(vd, acc, rng.pick(16), vslot));
        end
        UseStv: ops.push_back(m_mem(MemStv, loaded, 6, int'(rng.pick(4) * vb / 2 + rng.pick(3)),
                                    mslot));
        UseVwaw: begin
          ops.push_back(v_alu(ValSplat, loaded, src));
          after.push_back(v_alu(ValAdd, vd, loaded, vsrc));
        end
        default: begin
          ops.push_back(v_mac(MacMov, acc, loaded, 0, 0, vslot));
          after.push_back(v_rd(vd, acc, rng.pick(8), vslot));
        end
      endcase
    endfunction

    // Stores across lines P and P+1, two to a bundle, each behind the one before because they
    // overlap, then two word loads that each overlap one end of them, then pairs of new loads on
    // two other banks. The word loads wait for the last store, are granted together in the cycle
    // after it, and meet a pair of new loads there, so all four lanes are claimed.
    function void crowd(int unsigned round);
      int unsigned low = 10 + round % 4;
      int unsigned high = 14 + round % 4;
      for (int unsigned b = 0; b < 4; b++)
      void'(prog.bundle(
          '{m_mem(MemStv, (b + round) % 8, 7, int'(vb / 4 + 1), SlotM0), m_mem(
                MemStv, (b + round + 1) % 8, 7, int'(vb / 4 + 1), SlotM1)}
      ));
      void'(prog.bundle(
          '{m_mem(MemLdw, low, 7, int'(vb / 8), SlotM0), m_mem(MemLdw, high, 7, int'(3 * vb / 8),
                                                               SlotM1)}
      ));
      // Each pair is read four bundles later, in the cycle its lanes write when nothing stalls
      for (int unsigned b = 0; b < 14; b++) begin
        word_t ops[$];
        if (b < 10) begin
          ops.push_back(m_mem(MemLdw, 18 + (2 * b + round) % 12, 1 + b % 5, -int'(vb / 4), SlotM0));
          ops.push_back(m_mem(MemLdw, 18 + (2 * b + round + 1) % 12, 1 + (b + 2) % 5,
                              -int'(vb / 2), SlotM1));
        end
        if (b >= 4) begin
          ops.push_back(s_alu(SopAdd, 9, 9, 18 + (2 * (b - 4) + round) % 12, SlotS0));
          ops.push_back(s_alu(SopXor, 31, 31, 18 + (2 * (b - 4) + round + 1) % 12, SlotS1));
        end
        void'(prog.bundle(ops));
      end
      void'(prog.bundle('{s_alu(SopAdd, 9, low, high)}));
    endfunction

    // Emit one item with the reader distance bundles after the load
    function void emit(gj_use_e kind, int unsigned distance);
      bit          vector = kind >= FirstVectorUse;
      int unsigned areg = rng.pick(6);
      int unsigned loaded = vector ? 8 + item % 4 : 10 + item % 8;
      gj_slot_e    load_slot = twin(SlotM0, SlotM1);
      gj_slot_e    other_slot = load_slot == SlotM0 ? SlotM1 : SlotM0;
      word_t       load_ops[$];
      word_t       ops[$];
      word_t       after[$];
      item++;

      // Two stores on the load's bank ahead of it, so that the load replays
      if (rng.chance(45)) begin
        int unsigned first = (areg + 1 + rng.pick(5)) % 6;
        int unsigned second = (first + 1 + rng.pick(4)) % 6;
        if (second == areg) second = (second + 1) % 6;
        void'(prog.bundle(
            '{m_mem(MemStv, rng.pick(8), first, 0, SlotM0),
              m_mem(MemStv, rng.pick(8), second, 0, SlotM1)}
        ));
        blocked++;
      end

      // The load, another access on the other slot, and sometimes a same-bundle read of the old value
      load_ops.push_back(vector ? vector_load(loaded, areg, load_slot) :
                             scalar_load(loaded, areg, load_slot));
      case (rng.pick(10))
        0, 1, 2: begin
          bit quiet_vector = rng.chance(50);
          load_ops.push_back(quiet_load(quiet_vector, quiet_vector ? 15 : 31, other_slot));
        end
        3, 4: begin
          int unsigned second = (areg + 1 + rng.pick(5)) % 6;
          if (rng.chance(50))
            load_ops.push_back(m_mem(MemLdv, 8 + (item + 2) % 4, second, int'(vb / 2),
                                     other_slot));
          else load_ops.push_back(m_mem(MemLdw, 10 + (item + 4) % 8, second, int'(vb / 4),
                                        other_slot));
        end
        5: load_ops.push_back(m_mem(MemStv, rng.pick(8), (areg + 3) % 6, 0, other_slot));
        default: ;
      endcase
      if (rng.chance(30)) begin
        if (vector) load_ops.push_back(v_alu(ValXor, next_vector(), loaded, 1));
        else load_ops.push_back(s_alu(SopAdd, next_scalar(), loaded, 1));
      end
      void'(prog.bundle(load_ops));

      // Fillers that touch none of the item's registers, some with loads on quiet banks that
      // crowd the lanes when the item's load lands late
      for (int unsigned f = 0; f < distance; f++)
      if (rng.chance(40))
        void'(prog.bundle(
            '{quiet_load(1'b1, 15, SlotM0), quiet_load(1'b0, 30 + f % 2, SlotM1),
              s_alui(SopAddi, 9, 9, 1)}
        ));
      else if (f % 2 == 0) void'(prog.bundle('{s_alui(SopAddi, 9, 9, 1)}));
      else void'(prog.bundle('{c_nop()}));

      reader(kind, loaded, ops, after);
      void'(prog.bundle(ops));
      if (after.size() != 0) void'(prog.bundle(after));
    endfunction
  endclass

  // Another thread that loads words from one bank in nearly every slot, each into its own
  // register, so that replayed loads of several banks claim lanes in the same cycle
  function automatic gj_program load_hammer(gj_cfg_t cfg, int unsigned thread, int unsigned bank,
                                            int unsigned rounds, int unsigned mask);
    gj_program   prog = new(code_base(thread));
    int unsigned first = ThreadLines * thread + HotLine + bank;
    int unsigned at;
    for (int unsigned k = 0; k < 4; k++) set_areg(prog, k, line_addr(cfg, first + 8 * k));
    void'(prog.bundle('{s_movi(1, int'(900 + thread))}));
    prog.load_const(2, rounds);
    at = prog.bundle('{c_loop(0, 2, 0)});
    for (int unsigned b = 0; b < 8; b++)
    void'(prog.bundle(
        '{m_mem(MemLdw, 3 + 2 * b, b % 4, int'(b), SlotM0), m_mem(MemLdw, 4 + 2 * b, (b + 1) % 4,
                                                                  int'(b + 8), SlotM1)}
    ));
    void'(prog.bundle('{m_mem(MemStw, 1, 0, 3, SlotM0), s_alui(SopAddi, 1, 1, 1)}));
    close_loop(prog, at, 0, 2);
    void'(prog.bundle('{c_imm(CopBarrier, mask)}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Thread 0 runs every reader kind at distances 0 to the given one, the others hammer its banks
  function automatic gj_lsu_case load_use_case(gj_cfg_t cfg, int unsigned seed, bit dma,
                                               int unsigned max_distance, int unsigned passes,
                                               string name);
    gj_lsu_case  lc = new(name);
    gj_program   prog = new(code_base(0));
    gj_use_gen   gen = new(cfg, prog, seed);

    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    set_areg(prog, 6, line_addr(cfg, ScratchLine));
    for (int unsigned pass = 0; pass < passes; pass++)
      for (int unsigned k = 0; k < UseKinds; k++)
        for (int unsigned d = 0; d <= max_distance; d++) gen.emit(gj_use_e'(k), d);

    // The other threads share the M slots, so the lanes are crowded once they have stopped
    void'(prog.bundle('{c_imm(CopBarrier, (1 << cfg.threads) - 1)}));
    set_areg(prog, 7, line_addr(cfg, CrowdLine));
    for (int unsigned round = 0; round < 16; round++) gen.crowd(round);
    void'(prog.bundle('{c_halt()}));
    $display("fwd: %s: %0d items, %0d behind stores on their bank, %0d words", name, gen.item,
             gen.blocked, prog.words.size());
    if (prog.pc() > code_base(1))
      $error("fwd: %s: thread 0's program ends at %h, inside thread 1's code", name, prog.pc());
    lc.run.add(0, prog);
    hot_image(cfg, lc.run.image, HotBank, seed);
    lc.run.image.add_random(line_addr(cfg, CrowdLine), 6 * vbytes(cfg), seed + 5);
    for (int unsigned t = 1; t < cfg.threads; t++) begin
      lc.run.add(t, load_hammer(cfg, t, HotBank + t - 1, 12 * passes * (max_distance + 1),
                                (1 << cfg.threads) - 1));
      hammer_image(cfg, lc.run.image, t, HotBank + t - 1, 100 * seed + t);
    end
    if (dma) add_dma(cfg, lc, HotBank);
    lc.start_delay = 20 + 3 * (seed % 16);
    lc.max_bundles = 40000;
    return lc;
  endfunction

  // Every lane must carry a load, and thread 0 must have lost loads to the hammers
  task automatic lane_report(gj_sys_env env, gj_fwd_probe probe, string what);
    int unsigned total[ReturnLanes];
    for (int unsigned n = 0; n < ReturnLanes; n++) begin
      total[n] = 0;
      for (int unsigned t = 0; t < env.cfg.threads; t++) total[n] += probe.lane_writes(t, n);
      $display("fwd: %s: lane %0d wrote %0d loads, %0d of thread 0, %0d thread 0 replays landed",
               what, n, total[n], probe.lane_writes(0, n), probe.lane_lands(0, n));
      if (total[n] == 0) env.fail($sformatf("%s: lane %0d carried no load, so the case missed it",
                                            what, n));
    end
    $display("fwd: %s: thread 0 lost %0d loads in EX2, %0d cycles with every lane busy", what,
             probe.losses(0), probe.full_lane_cycles());
    $display("fwd: %s: cycles by count of %s", what, probe.lane_histograms());
    if (probe.full_lane_cycles() == 0)
      env.fail($sformatf("%s: no cycle wrote every lane, so the case missed its crowded lanes",
                         what));
    if (probe.losses(0) < 10)
      env.fail($sformatf("%s: thread 0 lost only %0d loads, so few loads landed late", what,
                         probe.losses(0)));
  endtask

  task automatic load_use(gj_sys_env env, gj_lsu_probe lsu_probe, gj_fwd_probe probe,
                          int unsigned seed, bit dma);
    gj_window_stats stats = new();
    string          name = dma ? "load use beside the DMA" : "load use";
    probe.lanes_clear();
    run_lsu_case(env, lsu_probe, load_use_case(env.cfg, seed, dma, 7, 1, name), stats);
    lane_report(env, probe, name);
  endtask

  // Credits under stalled accesses, kills and interrupts -------------------

  // Bundles of each PC: memory operations that return their credit by a bank write, and loads
  function automatic void bundle_ops(gj_program prog, ref int unsigned stores[int unsigned],
                                     ref int unsigned loads[int unsigned]);
    int unsigned at = prog.base;
    int unsigned store_count = 0;
    int unsigned load_count = 0;
    foreach (prog.words[i]) begin
      gj_insn_t op = gj_insn_t'(prog.words[i]);
      if (op.slot inside {SlotM0, SlotM1}) begin
        if (op.opc inside {MemStv, MemStvp, MemStw, MemSth, MemStb, MemStwp, MemSthp, MemStbp})
          store_count++;
        else if (op.opc inside {MemLdv, MemLdvp, MemLdw, MemLdh, MemLdhu, MemLdb, MemLdbu,
                                MemLdwp, MemLdhp, MemLdhup, MemLdbp, MemLdbup})
          load_count++;
      end
      if (op.stop) begin
        stores[at]  = store_count;
        loads[at]   = load_count;
        at          = prog.base + 4 * (i + 1);
        store_count = 0;
        load_count  = 0;
      end
    end
  endfunction

  // Most credits a thread held after any issue, from its commits and bank writes. A bundle
  // issues three cycles before its commit. A store that completes in EX2 returns its credit in
  // that cycle, the one before its bank write, and a store that took an entry returns it one
  // cycle after the entry is freed, in the cycle of its bank write. A load returns its credit
  // at its commit at the earliest. Without exact, every store is taken to return early, so the
  // figure is a lower bound. With exact, the thread must have stored single lines on one bank,
  // one store to a bundle, so that its bank writes follow its stores in order.
  function automatic int credit_peak(gj_sys_env env, gj_lsu_probe probe, int unsigned thread,
                                     gj_program progs[$], bit exact,
                                     output int unsigned bundles);
    int unsigned            stores       [int unsigned];
    int unsigned            loads        [int unsigned];
    longint unsigned        commit_cycles[$];
    logic            [15:0] pcs          [$];
    longint unsigned        write_cycles [$];
    int unsigned            lines        [$];
    logic            [63:0] masks        [$];
    longint unsigned        store_commits[$];
    longint unsigned        returns      [$];
    int                     held = 0;
    int                     peak = 0;
    int unsigned            next_return = 0;
    foreach (progs[p]) bundle_ops(progs[p], stores, loads);
    probe.commits(thread, commit_cycles, pcs);
    probe.stores(thread, write_cycles, lines, masks);
    bundles = pcs.size();
    foreach (pcs[i]) begin
      if (!stores.exists(pcs[i])) begin
        env.fail($sformatf("thread %0d committed PC %h, which starts no bundle of its program",
                           thread, pcs[i]));
        return -1;
      end
      repeat (loads[pcs[i]]) returns.push_back(commit_cycles[i]);
      repeat (stores[pcs[i]]) store_commits.push_back(commit_cycles[i]);
    end
    if (exact && store_commits.size() != write_cycles.size()) begin
      env.fail($sformatf("thread %0d committed %0d stores and wrote %0d lines", thread,
                         store_commits.size(), write_cycles.size()));
      return -1;
    end
    foreach (write_cycles[k])
      if (exact && write_cycles[k] != store_commits[k] + 1) returns.push_back(write_cycles[k]);
      else returns.push_back(write_cycles[k] - 1);
    returns.sort();
    foreach (pcs[i]) begin
      longint unsigned issue = commit_cycles[i] - 3;
      held += int'(stores[pcs[i]] + loads[pcs[i]]);
      while (next_return < returns.size() && returns[next_return] + 1 <= issue) begin
        next_return++;
        held--;
      end
      if (held > peak) peak = held;
    end
    return peak;
  endfunction

  // Stores and loads on the shared hot bank, semaphore bundles with stores, a sleep on a host
  // semaphore, then a store into the read-only page with younger stores behind it
  function automatic gj_program credit_program(gj_cfg_t cfg, int unsigned thread,
                                               int unsigned rounds, logic [31:0] guard_lo,
                                               output int unsigned sleep_pc,
                                               output int unsigned fault_pc,
                                               output int unsigned vector,
                                               output int unsigned handler_hi);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = vbytes(cfg);
    int unsigned first = ThreadLines * thread + HotLine + HotBank;
    int unsigned pair_sem = 4 + thread / 2;
    int unsigned host_sem = 8 + thread;
    int unsigned at;

    // Leave the handler's registers alone, because their writes are what the entry checks read
    void'(prog.bundle('{s_movi(5, 0), s_movi(6, 0, SlotS1)}));
    handler_setup(prog, line_addr(cfg, ThreadLines * thread + CounterLine));
    for (int unsigned k = 0; k < 4; k++) set_areg(prog, k, line_addr(cfg, first + 8 * k));
    set_areg(prog, 7, guard_lo);
    void'(prog.bundle('{s_movi(1, int'(1000 + thread)), s_movi(4, int'(77 * thread + 5), SlotS1)}));
    void'(prog.bundle('{v_alu(ValSplat, 1, 1)}));
    void'(prog.bundle('{v_alu(ValSplat, 2, 4)}));
    void'(prog.bundle('{v_alu(ValXor, 3, 1, 2)}));
    prog.load_const(2, rounds);
    enable_interrupts(prog);

    // Loop body, every access on the hot bank: stores that fill the buffer, then a semaphore
    // taken with stores in its bundle, and one given while the buffer still holds entries
    at = prog.bundle('{c_loop(0, 2, 0)});
    void'(prog.bundle('{m_mem(MemStv, 1, 0, 0, SlotM0), m_mem(MemStv, 2, 1, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 3, 2, 0, SlotM0), m_mem(MemStv, 1, 3, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStw, 1, 0, 1, SlotM0), m_mem(MemStw, 4, 1, 2, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 2, 0, 0, SlotM0), m_mem(MemStv, 3, 1, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 1, 2, 0, SlotM0), m_mem(MemLdv, 8, 3, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 2, 3, 0, SlotM0), m_mem(MemStw, 5, 2, 3, SlotM1)}));
    for (int unsigned k = 0; k < 10; k++)
    void'(prog.bundle('{m_mem(MemStv, 3 - k % 3, k % 4, 0, SlotM0), m_mem(MemStv, 1 + k % 3,
                                                                          (k + 2) % 4, 0, SlotM1)}));
    void'(prog.bundle(
        '{
            c_imm(CopSemtake, pair_sem),
            m_mem(MemStw, 1, 0, 1, SlotM0),
            m_mem(MemStw, 4, 1, 2, SlotM1)
        }
    ));
    void'(prog.bundle(
        '{m_mem(MemLdw, 10, 0, 1, SlotM0), m_mem(MemStv, 1, 3, 0, SlotM1), s_alui(SopAddi, 5, 5, 1)}
    ));
    void'(prog.bundle('{m_mem(MemStv, 2, 2, int'(vb / 4), SlotM0), m_mem(MemStv, 3, 1, 0, SlotM1)}));
    void'(prog.bundle(
        '{m_mem(MemStw, 10, 1, 3, SlotM0), m_mem(MemStv, 1, 0, 0, SlotM1), v_alu(ValAdd, 1, 1, 8)}
    ));
    void'(prog.bundle('{c_imm(CopSemgive, pair_sem), m_mem(MemStv, 2, 2, 0, SlotM0)}));
    void'(prog.bundle('{m_mem(MemSth, 5, 3, 7, SlotM1)}));
    close_loop(prog, at, 0, 2);

    // Sleep on the host's semaphore with stores in the bundle, then the fault
    sleep_pc = prog.bundle(
        '{c_imm(CopSemtake, host_sem), m_mem(MemStv, 1, 0, 0, SlotM0), m_mem(MemStv, 3, 2, 0,
                                                                              SlotM1)}
    );
    void'(prog.bundle('{c_imm(CopSemgive, host_sem)}));
    for (int unsigned k = 0; k < 8; k++)
    void'(prog.bundle('{m_mem(MemStv, 1 + k % 3, k % 4, 0, SlotM0), m_mem(MemStv, 2, (k + 1) % 4, 0,
                                                                        SlotM1)}));
    fault_pc = prog.bundle(
        '{m_mem(MemStw, 1, 7, 0, SlotM0), m_mem(MemStv, 3, 0, 0, SlotM1), s_alui(SopAddi, 6, 6, 1)}
    );
    for (int unsigned k = 0; k < 3; k++)
    void'(prog.bundle('{m_mem(MemStv, 1, 1, 0, SlotM0), m_mem(MemStv, 2, 2, 0, SlotM1)}));
    void'(prog.bundle('{c_halt()}));

    // Handler of the thread's own line
    vector = code_base(thread) + VectorOffset;
    while (prog.pc() < vector + 32 * (IrqFirst + thread)) void'(prog.bundle('{c_nop()}));
    vector = prog.pc();
    handler(prog);
    handler_hi = prog.pc();
    return prog;
  endfunction

  // Single stores on the hot bank from every thread, so that every buffer fills
  function automatic gj_program calibration_program(gj_cfg_t cfg, int unsigned thread,
                                                    int unsigned rounds);
    gj_program   prog = new(code_base(thread) + CalibBase);
    int unsigned first = ThreadLines * thread + HotLine + HotBank;
    int unsigned at;
    for (int unsigned k = 0; k < 4; k++) set_areg(prog, k, line_addr(cfg, first + 8 * k));
    void'(prog.bundle('{s_movi(1, int'(300 + thread)), s_movi(4, int'(11 * thread + 3), SlotS1)}));
    void'(prog.bundle('{v_alu(ValSplat, 1, 1)}));
    prog.load_const(2, rounds);
    at = prog.bundle('{c_loop(0, 2, 0)});
    void'(prog.bundle('{m_mem(MemStw, 1, 0, 4, SlotM0)}));
    void'(prog.bundle('{m_mem(MemStw, 4, 1, 5, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 1, 2, 0, SlotM0), s_alui(SopAddi, 1, 1, 1)}));
    void'(prog.bundle('{m_mem(MemStv, 1, 3, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemSth, 4, 0, 9, SlotM0), s_alui(SopAddi, 4, 4, 3, SlotS1)}));
    close_loop(prog, at, 0, 2);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  task automatic wait_taken(gj_sys_env env, int unsigned thread, int unsigned line,
                            longint unsigned limit);
    longint unsigned start = env.now();
    logic [31:0]     pending;
    do begin
      env.clocks(8);
      reg_rd(env, treg(thread, RegIrqPending), pending);
    end while (pending[line] && env.now() - start < limit);
    if (pending[line])
      env.fail($sformatf("thread %0d left line %0d pending for %0d cycles", thread, line, limit));
  endtask

  task automatic wait_sleep_at(gj_sys_env env, int unsigned thread, logic [15:0] pc,
                               longint unsigned limit);
    longint unsigned start = env.now();
    int unsigned     state;
    int unsigned     reason;
    int unsigned     cause;
    logic [31:0]     now_pc;
    do begin
      env.clocks(10);
      thread_status(env, thread, state, reason, cause);
      reg_rd(env, treg(thread, RegPc), now_pc);
    end while (!(state == StateSleeping && now_pc[15:0] == pc) && env.now() - start < limit);
    if (!(state == StateSleeping && now_pc[15:0] == pc))
      env.fail($sformatf("thread %0d not asleep at %h within %0d cycles (state %0d, PC %h)",
                         thread, pc, limit, state, now_pc));
  endtask

  task automatic credit_case(gj_sys_env env, gj_lsu_probe probe, int unsigned seed);
    int unsigned     threads = env.cfg.threads;
    int unsigned     vb = vbytes(env.cfg);
    logic     [31:0] guard_lo = 3 * env.cfg.dmem_bytes / 4;
    gj_fwd_rand      rng = new(seed);
    gj_run           run = new();
    gj_region_t      regions[NumRegions];
    gj_region_t      open[NumRegions];
    int unsigned     sleep_pc[MaxThreads];
    int unsigned     fault_pc[MaxThreads];
    int unsigned     vector[MaxThreads];
    int unsigned     handler_hi[MaxThreads];
    int unsigned     entries = 3;
    logic     [31:0] value;
    gj_run           calib = new();

    foreach (regions[r]) begin
      regions[r] = '0;
      open[r] = '0;
    end
    open[0] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1, base: 32'h0,
                limit: 32'hffff_ffff};
    regions[0] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1, base: 32'h0,
                   limit: guard_lo - 1};
    regions[1] = '{enable: 1'b1, read: 1'b1, write: 1'b0, exec: 1'b0, base: guard_lo,
                   limit: guard_lo + 32'hff};
    regions[2] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1, base: guard_lo + 32'h100,
                   limit: 32'hffff_ffff};

    // Programs and the model of every thread alone
    for (int unsigned t = 0; t < threads; t++) begin
      gj_program prog = credit_program(env.cfg, t, 24 + rng.pick(8), guard_lo, sleep_pc[t],
                                       fault_pc[t], vector[t], handler_hi[t]);
      run.add(t, prog);
      hammer_image(env.cfg, run.image, t, HotBank, 100 * seed + t);
      run.image.add_zero(line_addr(env.cfg, ThreadLines * t + CounterLine), 64);
    end
    for (int unsigned t = 0; t < threads; t++) begin
      gj_ref_thread model = new(env.cfg, t);
      foreach (model.regions[r]) model.regions[r] = regions[r];
      foreach (run.image.addr[i]) model.load_data(run.image.addr[i], run.image.bytes[i]);
      model.load_program(run.progs[t].base, run.progs[t].words);
      model.pc = 16'(run.progs[t].base);
      void'(model.run(50000));
      if (model.state != RunFaulted || model.fault != FaultData || model.fault_pc != fault_pc[t])
        env.fail($sformatf("credit program of thread %0d ends in state %0d cause %0d at %h on the model",
                           t, model.state, model.fault, model.fault_pc));
      run.models[t] = model;
    end

    // Regions, interrupts and the host's semaphores, then every thread at once
    load_run(env, run);
    for (int unsigned t = 0; t < threads; t++) begin
      write_regions(env, t, regions);
      reg_wr(env, treg(t, RegIrqEnable), 32'(1) << (IrqFirst + t));
      reg_wr(env, treg(t, RegVectorBase), code_base(t) + VectorOffset);
      reg_wr(env, treg(t, RegSysCause), 32'hffff_ffff);
      reg_rd(env, RegSemBase + 16'(4 * (8 + t)), value);
      if (value[0]) env.fail($sformatf("semaphore %0d was taken before the case", 8 + t));
    end
    reg_expect(env, RegSemFlags, ((32'(1) << threads) - 1) << 8, "SEM_FLAGS held by the host");
    reg_wr(env, RegPerfCtrl, 32'h1);
    probe.clear();
    start_run(env, run);

    // Two interrupts each while the loops run
    for (int unsigned p = 0; p < 2; p++)
      for (int unsigned t = 0; t < threads; t++) begin
        env.clocks(10 + rng.pick(50));
        env.irq_pulse(IrqFirst + t, 2);
        wait_taken(env, t, IrqFirst + t, 20000);
      end

    // Every thread sleeps on its host semaphore, takes one interrupt there and sleeps again
    for (int unsigned t = 0; t < threads; t++) wait_sleep_at(env, t, 16'(sleep_pc[t]), 200000);
    $display("fwd: every thread asleep on its host semaphore");
    for (int unsigned t = 0; t < threads; t++) begin
      env.irq_pulse(IrqFirst + t, 2);
      wait_taken(env, t, IrqFirst + t, 20000);
      wait_sleep_at(env, t, 16'(sleep_pc[t]), 20000);
    end
    for (int unsigned t = 0; t < threads; t++) begin
      env.clocks(rng.pick(40));
      reg_wr(env, RegSemBase + 16'(4 * (8 + t)), 32'h0);
    end
    wait_halted(env, run.mask, 200000);

    // Faults, traces, handler entries and memory against the model
    for (int unsigned t = 0; t < threads; t++) begin
      logic            [15:0] epcs[$];
      logic            [15:0] resumed[$];
      longint unsigned        kills[$];
      int unsigned            bundles;
      int                     peak;
      gj_program              progs[$] = '{run.progs[t]};
      int unsigned            first = ThreadLines * t + HotLine + HotBank;
      expect_halt(env, t, ReasonFault, FaultData, "credit run");
      reg_expect(env, treg(t, RegFaultPc), fault_pc[t], "FAULT_PC after the credit run");
      reg_expect(env, treg(t, RegPc), fault_pc[t], "PC after the credit run");
      reg_expect(env, treg(t, RegSysCause), 32'h1, "SYS_CAUSE after the credit run", 32'h1);
      void'(compare_thread(env, t, run.models[t], HandlerSkipRegs, HandlerSkipAregs, vector[t],
                           handler_hi[t]));
      check_entries(env, t, vector[t], handler_hi[t], IrqFirst + t, entries, 0, epcs, resumed);
      if (epcs.size() == entries && epcs[entries-1] != 16'(sleep_pc[t]))
        env.fail($sformatf("thread %0d took its last interrupt with EPC %h, the sleeping bundle is %h",
                           t, epcs[entries-1], sleep_pc[t]));
      check_counter(env, line_addr(env.cfg, ThreadLines * t + CounterLine), entries,
                    $sformatf("thread %0d", t));
      compare_memory(env, run.models[t], line_addr(env.cfg, first),
                     line_addr(env.cfg, first + 33), run.image);
      probe.kills(t, kills);
      peak = credit_peak(env, probe, t, progs, 1'b0, bundles);
      reg_rd(env, treg(t, RegPerfCredit), value);
      $display("fwd: thread %0d: %0d kills, %0d credit stall cycles, at least %0d credits held",
               t, kills.size(), value, peak);
      if (kills.size() < 2)
        env.fail($sformatf("thread %0d was killed %0d times, so no withdrawn bundle met its credits",
                           t, kills.size()));
      if (value == 0)
        env.fail($sformatf("thread %0d never ran out of credits, so its buffer never filled", t));
      if (peak > int'(MemCredits))
        env.fail($sformatf("thread %0d held at least %0d credits, the specification gives %0d", t,
                           peak, MemCredits));
      reg_wr(env, treg(t, RegSysCause), 32'hffff_ffff);
      reg_wr(env, treg(t, RegIrqEnable), 32'h0);
      write_regions(env, t, open);
    end
    reg_expect(env, RegSemFlags, 0, "SEM_FLAGS after the credit run");

    // Every thread fills its buffer again, and must reach exactly its full credit count
    $display("fwd: calibration run after the kills");
    for (int unsigned t = 0; t < threads; t++) calib.add(t, calibration_program(env.cfg, t, 40));
    calib.model_all(env.cfg);
    load_run(env, calib);
    reg_wr(env, RegPerfCtrl, 32'h1);
    probe.clear();
    start_run(env, calib);
    wait_halted(env, calib.mask, 100000);
    for (int unsigned t = 0; t < threads; t++) begin
      int unsigned bundles;
      int          peak;
      gj_program   progs[$] = '{calib.progs[t]};
      int unsigned first = ThreadLines * t + HotLine + HotBank;
      // The cause field keeps the fault of the first run
      expect_halt(env, t, ReasonHaltOp, FaultData, "calibration run");
      void'(compare_thread(env, t, calib.models[t]));
      compare_memory(env, calib.models[t], line_addr(env.cfg, first),
                     line_addr(env.cfg, first + 33));
      peak = credit_peak(env, probe, t, progs, 1'b1, bundles);
      reg_rd(env, treg(t, RegPerfCredit), value);
      $display("fwd: thread %0d calibration: %0d bundles, %0d credit stall cycles, %0d credits held at most",
               t, bundles, value, peak);
      if (value == 0)
        env.fail($sformatf("thread %0d never ran out of credits, so its buffer never filled", t));
      if (peak != int'(MemCredits))
        env.fail($sformatf("thread %0d held at most %0d credits with a full buffer, the specification gives %0d",
                           t, peak, MemCredits));
    end
  endtask

  // Protection at region edges ----------------------------------------------

  typedef enum int unsigned {
    EdgeAbove,
    EdgeBelow,
    EdgeStraddleTop,
    EdgeStraddleBottom,
    EdgeWrongRight,
    EdgeGuardedOff,
    EdgeSeam
  } gj_edge_e;

  typedef struct {
    int unsigned size;
    bit          store;
    gj_edge_e    place;
  } gj_edge_case_t;

  function automatic void edge_cases(gj_cfg_t cfg, output gj_edge_case_t cases[$]);
    int unsigned sizes[4] = '{1, 2, 4, vbytes(cfg)};
    cases.delete();
    foreach (sizes[s])
      for (int store = 0; store < 2; store++)
        for (int e = EdgeAbove; e <= EdgeStraddleBottom; e++)
          if (sizes[s] > 1 || e < EdgeStraddleTop)
            cases.push_back('{sizes[s], store[0], gj_edge_e'(e)});
    for (int store = 0; store < 2; store++) begin
      cases.push_back('{4, store[0], EdgeWrongRight});
      cases.push_back('{vbytes(cfg), store[0], EdgeWrongRight});
      cases.push_back('{4, store[0], EdgeGuardedOff});
      cases.push_back('{4, store[0], EdgeSeam});
      cases.push_back('{vbytes(cfg), store[0], EdgeSeam});
    end
  endfunction

  function automatic string edge_name(gj_edge_case_t ec);
    string names[7] = '{"first byte above the limit", "last byte below the base",
                        "straddling the limit", "straddling the base",
                        "inside without the right", "outside with a false guard",
                        "across two adjacent regions"};
    return $sformatf("%0d-byte %s %s", ec.size, ec.store ? "store" : "load", names[ec.place]);
  endfunction

  function automatic word_t sized_access(gj_cfg_t cfg, int unsigned size, bit store,
                                         int unsigned reg_num, int unsigned areg, int offset,
                                         gj_slot_e slot);
    gj_memop_e opc;
    int        scale = size == vbytes(cfg) ? 2 : int'(size);
    case (size)
      1: opc = store ? MemStb : MemLdbu;
      2: opc = store ? MemSth : MemLdh;
      4: opc = store ? MemStw : MemLdw;
      default: opc = store ? MemStv : MemLdv;
    endcase
    return m_mem(opc, reg_num, areg, offset / scale, slot);
  endfunction

  // The post-update form of the same access, at the address register's old value
  function automatic word_t post_access(gj_cfg_t cfg, int unsigned size, bit store,
                                        int unsigned reg_num, int unsigned areg, gj_slot_e slot);
    gj_memop_e opc;
    case (size)
      1: opc = store ? MemStbp : MemLdbup;
      2: opc = store ? MemSthp : MemLdhp;
      4: opc = store ? MemStwp : MemLdwp;
      default: opc = store ? MemStvp : MemLdvp;
    endcase
    return m_post(opc, reg_num, areg, AmodLinear, slot);
  endfunction

  function automatic int round_up(int value, int step);
    return value >= 0 ? (value + step - 1) / step * step : -((-value) / step * step);
  endfunction

  function automatic int round_down(int value, int step);
    return value >= 0 ? value / step * step : -((-value + step - 1) / step * step);
  endfunction

  // One thread's program and regions for one edge case
  function automatic void edge_program(gj_cfg_t cfg, gj_lsu_case lc, int unsigned thread,
                                       gj_edge_case_t ec, int unsigned index,
                                       output int unsigned tested_pc);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = vbytes(cfg);
    int unsigned size = ec.size;
    int unsigned align = size == vb ? 2 : size;
    logic [31:0] window = cfg.dmem_bytes / 2 + 32'h1000 * thread;
    logic [31:0] at = window + 32'h400 + (size == vb ? 2 * (index % (vb / 2)) : 0);
    logic [31:0] scratch = line_addr(cfg, HotLine + HotBank + 64 * thread);
    logic [31:0] base;
    logic [31:0] limit;
    logic [31:0] seam_top;
    bit          can_read = 1'b1;
    bit          can_write = 1'b1;
    int          lo;
    int          hi;
    gj_slot_e    slot = index % 2 ? SlotM1 : SlotM0;
    gj_slot_e    other = index % 2 ? SlotM0 : SlotM1;
    bit          post = index % 3 == 0;
    bit          wrapped = index % 5 == 4;
    int          steps = post ? 0 : int'(index % 7) - 3;
    word_t       tested;

    // Region 1 around the access, as the case places its edge
    case (ec.place)
      EdgeAbove, EdgeGuardedOff: begin
        base  = at - 64;
        limit = at - 1;
      end
      EdgeBelow: begin
        base  = at + size;
        limit = at + size + 64;
      end
      EdgeStraddleTop: begin
        base  = at - 64;
        limit = at + size - 2;
      end
      EdgeStraddleBottom: begin
        base  = at + 1;
        limit = at + size + 64;
      end
      EdgeSeam: begin
        base  = at - 64;
        limit = at + size / 2 - 1;
      end
      default: begin
        base  = at - 64;
        limit = at + size + 64;
      end
    endcase
    if (ec.place == EdgeWrongRight) begin
      can_read  = ec.store;
      can_write = !ec.store;
    end

    // Shrink every bound to whole lines, because the region registers keep only line bounds.
    // Shrinking keeps the bytes that lie outside outside, so every faulting edge still faults.
    base  = (base + vb - 1) / vb * vb;
    limit = (limit + 1) / vb * vb - 1;
    seam_top = (at + size + 65) / vb * vb - 1;

    lc.own_regions[thread] = 1'b1;
    foreach (lc.regions[thread][r]) lc.regions[thread][r] = '0;
    lc.regions[thread][0] = '{enable: 1'b1, read: 1'b0, write: 1'b0, exec: 1'b1,
                              base: code_base(thread), limit: code_base(thread) + 32'h3fff};
    lc.regions[thread][1] = '{enable: 1'b1, read: can_read, write: can_write, exec: 1'b0,
                              base: base, limit: limit};
    lc.regions[thread][2] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b0, base: 32'h0,
                              limit: cfg.dmem_bytes / 4 - 1};
    if (ec.place == EdgeSeam)
      lc.regions[thread][3] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b0,
                                base: limit + 1, limit: seam_top};

    // Registers, and P1 false for the guarded case
    zero_scalars(prog);
    set_areg(prog, 0, at);
    set_areg(prog, 1, scratch);
    set_areg(prog, 2, scratch + 8 * vb);

    // The tested access reaches its address from A3 in one of three ways: a base and an offset
    // of -3 to 3 units, the post-update form, or a base above the memory size that wraps
    set_areg(prog, 3, at - 32'(steps * int'(align)) + (wrapped ? cfg.dmem_bytes : 0));
    void'(prog.bundle('{s_movi(5, 8)}));
    void'(prog.bundle('{m_mmov(3, 5)}));
    void'(prog.bundle('{s_movi(1, int'(500 + thread)), s_movi(2, -int'(31 * index + 7), SlotS1)}));
    void'(prog.bundle('{v_alu(ValSplat, 1, 1), s_cmpi(SopCmpeqi, 1, 0, 1)}));
    void'(prog.bundle('{v_alu(ValSplat, 2, 2)}));

    // The first and the last permitted position, each way the region allows
    lo = round_up(int'(base) - int'(at), int'(align));
    hi = round_down(int'(ec.place == EdgeSeam ? seam_top : limit) - int'(at) - int'(size) + 1,
                    int'(align));
    if (lo <= hi) begin
      if (can_read) begin
        void'(prog.bundle('{sized_access(cfg, size, 1'b0, size == vb ? 8 : 10, 0, lo, SlotM0)}));
        void'(prog.bundle('{sized_access(cfg, size, 1'b0, size == vb ? 9 : 11, 0, hi, SlotM1)}));
      end
      if (can_write) begin
        void'(prog.bundle('{sized_access(cfg, size, 1'b1, 1, 0, lo, SlotM1)}));
        void'(prog.bundle('{sized_access(cfg, size, 1'b1, 2, 0, hi, SlotM0)}));
      end
    end

    // Older stores on the shared bank, the tested bundle, then a younger one
    void'(prog.bundle('{m_mem(MemStv, 1, 1, 0, SlotM0), m_mem(MemStv, 2, 2, 0, SlotM1)}));
    if (post) tested = post_access(cfg, size, ec.store, ec.store ? 1 : (size == vb ? 10 : 12), 3,
                                   slot);
    else
      tested = sized_access(cfg, size, ec.store, ec.store ? 1 : (size == vb ? 10 : 12), 3,
                            steps * int'(align), slot);
    if (ec.place == EdgeGuardedOff) tested = guard(tested, 1);
    tested_pc = prog.bundle(
        '{tested, m_mem(MemStw, 2, 1, 5, other), s_movi(21, 5), v_alu(ValAdd, 3, 1, 2)}
    );
    void'(prog.bundle('{s_movi(22, 6), m_mem(MemStw, 1, 1, 6, SlotM0)}));
    nops(prog, 2);
    void'(prog.bundle('{c_halt()}));
    lc.run.add(thread, prog);
    lc.run.image.add_random(window + 32'h300, 32'h300, 1000 * thread + index);
    lc.run.image.add_random(scratch, 16 * vb, 77 * thread + index);
  endfunction

  task automatic protection_edges(gj_sys_env env, gj_lsu_probe probe, int unsigned seed,
                                  bit stores);
    gj_edge_case_t  all[$];
    gj_edge_case_t  cases[$];
    int unsigned    threads = env.cfg.threads;
    int unsigned    faults[MaxThreads];
    int unsigned    allowed = 0;
    gj_window_stats stats = new();
    edge_cases(env.cfg, all);
    foreach (all[i]) if (all[i].store == stores) cases.push_back(all[i]);
    foreach (faults[t]) faults[t] = 0;
    for (int unsigned round = 0; round * threads < cases.size(); round++) begin
      gj_lsu_case  lc = new($sformatf("protection edges round %0d", round));
      int unsigned tested_pc[MaxThreads];
      int          picked[MaxThreads];
      for (int unsigned t = 0; t < threads; t++) begin
        int unsigned index = (round * threads + t + seed) % cases.size();
        picked[t] = -1;
        if (round * threads + t >= cases.size()) continue;
        picked[t] = index;
        $display("fwd: round %0d thread %0d: %s on %s%s%s", round, t, edge_name(cases[index]),
                 index % 2 ? "M1" : "M0", index % 3 == 0 ? ", post-update" : "",
                 index % 5 == 4 ? ", base above the memory size" : "");
        edge_program(env.cfg, lc, t, cases[index], index, tested_pc[t]);
      end

      // Idle threads keep their regions open and run nothing
      lc.expect_replays = 1'b0;
      lc.start_delay = seed % 7;
      if (lc.run.progs[0] == null) begin
        gj_program idle = new(code_base(0));
        void'(idle.bundle('{c_halt()}));
        lc.run.add(0, idle);
      end
      run_lsu_case(env, probe, lc, stats);

      // Each outcome comes from the model, so check that it is the case's own, then the registers
      for (int unsigned t = 0; t < threads; t++) begin
        gj_ref_thread  model = lc.run.models[t];
        gj_edge_case_t ec;
        bit            must_fault;
        if (picked[t] < 0 || model == null) continue;
        ec = cases[picked[t]];
        must_fault = !(ec.place inside {EdgeGuardedOff, EdgeSeam});
        if (must_fault && (model.state != RunFaulted || model.fault_pc != tested_pc[t]))
          env.fail($sformatf("%s does not fault at %h on the model (state %0d, fault %0d at %h)",
                             edge_name(ec), tested_pc[t], model.state, model.fault,
                             model.fault_pc));
        if (!must_fault && model.state != RunHalted)
          env.fail($sformatf("%s stops the model in state %0d", edge_name(ec), model.state));
        if (model.state == RunFaulted) begin
          faults[t]++;
          reg_expect(env, treg(t, RegPc), model.fault_pc, "PC after the fault");
        end else begin
          allowed++;
        end
        reg_expect(env, treg(t, RegSysCause), 32'h1, "SYS_CAUSE after the round", 32'h1);
        reg_wr(env, treg(t, RegSysCause), 32'hffff_ffff);
      end
    end
    for (int unsigned t = 0; t < threads; t++) begin
      $display("fwd: thread %0d took %0d protection faults", t, faults[t]);
      if (faults[t] == 0) env.fail($sformatf("thread %0d took no protection fault", t));
    end
    $display("fwd: %0d cases without a fault", allowed);
  endtask

  // DMA beside the threads ---------------------------------------------------

  // Channel k of four in the free lines between the seeds and thread 1, rows of eight bus words
  function automatic gj_dma_job dma_area_job(gj_cfg_t cfg, int unsigned k, int unsigned channel,
                                             bit outbound, int unsigned seed);
    int unsigned bus = cfg.axi_data_bits / 8;
    int unsigned rows = (DmaAreaLines / 4 - 1) * vbytes(cfg) / (9 * bus);
    gj_dma_job   job = new(cfg, channel, outbound, rows, 1'b1, k % cfg.threads);
    job.row_bytes    = 8 * bus - 4 * (seed % 3);
    job.local_stride = 9 * bus;
    job.local_base   = line_addr(cfg, DmaAreaLine + k * DmaAreaLines / 4) + 4 * ((seed + k) % 4);
    job.sys_base     = 40'h01_0000_0000 + 40'h10_0000 * k + 40'(4 * ((seed + 2 * k) % 8));
    job.ctrl[15:8]   = 8'd15;  // 16-beat bursts
    return job;
  endfunction

  // Moved bytes equal their source, bytes between rows stay. With an error, each byte is either
  // its old or its new value, and the bytes of the error beat stay as they were.
  task automatic dma_check(gj_sys_env env, gj_dma_job job, string what);
    byte unsigned back[$];
    int unsigned  bad = 0;
    env.read_data(job.local_base, job.local_span(), back);
    for (int unsigned r = 0; r < job.rows; r++)
      for (int unsigned k = 0; k < job.local_stride; k++) begin
        int unsigned  index = job.local_stride * r + k;
        bit           in_row = k < job.row_bytes;
        logic [39:0]  at = job.sys_addr(r, k);
        byte unsigned old_value;
        byte unsigned new_value;
        byte unsigned now;
        bit           in_error = job.has_error && in_row &&
            (at & ~40'(job.bus - 1)) == job.error_word;
        if (job.outbound) begin
          if (!in_row) continue;
          old_value = job.sys_before[r*job.row_bytes+k];
          new_value = job.local_before[index];
          now = env.sys_peek(at);
        end else begin
          old_value = job.local_before[index];
          new_value = in_row ? job.sys_before[r*job.row_bytes+k] : old_value;
          now = back[index];
        end
        if (job.has_error && !job.outbound && in_error ? now !== old_value :
            job.has_error ? (now !== old_value && now !== new_value) : now !== new_value) begin
          bad++;
          if (bad <= 6)
            env.fail($sformatf("%s: row %0d byte %0d is %h, old %h, new %h%s", what, r, k, now,
                               old_value, new_value, in_error ? ", in the error beat" : ""));
        end
      end
    $display("fwd: %s, %0d rows checked, %0d bad bytes", what, job.rows, bad);
  endtask

  task automatic dma_wait_idle(gj_sys_env env, gj_dma_job jobs[$], longint unsigned limit);
    longint unsigned start = env.now();
    bit              busy;
    do begin
      env.clocks(20);
      busy = 1'b0;
      foreach (jobs[i]) begin
        logic [31:0] status;
        reg_rd(env, dreg(jobs[i].channel, DmaStatus), status);
        if (status[0]) busy = 1'b1;
      end
    end while (busy && env.now() - start < limit);
    if (busy) env.fail($sformatf("a DMA channel was still busy after %0d cycles", limit));
  endtask

  // Status, bursts left open, data and event of every job
  task automatic dma_outcome(gj_sys_env env, gj_fwd_probe probe, gj_dma_job jobs[$],
                             string what);
    foreach (jobs[i]) begin
      string       name = $sformatf("%s, channel %0d %s%s", what, jobs[i].channel,
                                    jobs[i].outbound ? "outbound" : "inbound",
                                    jobs[i].has_error ? " with the error" : "");
      logic [31:0] bit_of = 32'(1) << (8 + jobs[i].channel);
      reg_expect(env, dreg(jobs[i].channel, DmaStatus), jobs[i].has_error ? 32'h4 : 32'h2,
                 {name, ": STATUS"});
      if (probe.mem_outstanding(jobs[i].channel) != 0)
        env.fail($sformatf("%s: %0d bursts open after BUSY fell", name,
                           probe.mem_outstanding(jobs[i].channel)));
      dma_check(env, jobs[i], name);
      reg_expect(env, treg(jobs[i].evt_thread, RegSysCause), bit_of, {name, ": SYS_CAUSE"},
                 bit_of);
      reg_wr(env, treg(jobs[i].evt_thread, RegSysCause), bit_of);
    end
  endtask

  task automatic beats_match(gj_sys_env env, gj_fwd_probe probe, logic [31:0] counter_before,
                             longint unsigned bus_before, string what);
    logic [31:0]     counter;
    longint unsigned bus = probe.bus_beats();
    reg_rd(env, RegDmaBeats, counter);
    $display("fwd: %s: DMA_BEATS moved by %0d, the bus model counted %0d beats", what,
             counter - counter_before, bus - bus_before);
    if (64'(counter - counter_before) != bus - bus_before)
      env.fail($sformatf("%s: DMA_BEATS moved by %0d, the bus model counted %0d beats", what,
                         counter - counter_before, bus - bus_before));
    if (bus == bus_before) env.fail($sformatf("%s: the DMA moved no beat", what));
  endtask

  // Four channels, one with an error response, while the load-use threads run
  task automatic dma_beside(gj_sys_env env, gj_lsu_probe lsu_probe, gj_fwd_probe probe,
                            int unsigned seed);
    gj_window_stats  stats = new();
    gj_lsu_case      lc = load_use_case(env.cfg, seed, 1'b0, 7, 2,
                                                   "load use beside four channels");
    gj_dma_job   jobs[$];
    gj_dma_job   failing;
    int unsigned     error_k = seed % 4;
    logic     [ 1:0] resp = seed % 2 ? AxiDecErr : AxiSlvErr;
    logic     [31:0] counter_before;
    longint unsigned bus_before;

    // Two inbound and two outbound channels, the failing one by seed
    probe.lanes_clear();
    for (int unsigned k = 0; k < 4; k++) begin
      gj_dma_job job = dma_area_job(env.cfg, k, (seed + 3 * k) % DmaChannels, k % 2, seed);
      dma_job_prepare(env, job, seed + k);
      jobs.push_back(job);
    end
    failing = jobs[error_k];
    failing.has_error  = 1'b1;
    failing.error_word = (failing.sys_addr(1 + seed % 3, 0) & ~40'(failing.bus - 1)) +
        40'(failing.bus * (seed % 8));
    $display("fwd: channel %0d %s gets %s at %h", failing.channel,
             failing.outbound ? "outbound" : "inbound", resp == AxiDecErr ? "DECERR" : "SLVERR",
             failing.error_word);
    probe.mem_errors(1'b1, !failing.outbound, failing.outbound, resp, failing.error_word,
                     failing.error_word + 40'(failing.bus - 1));

    // Threads in one branch, the channels in the other once thread 0 runs
    fork
      run_lsu_case(env, lsu_probe, lc, stats);
      begin
        bit          reached;
        int unsigned state;
        int unsigned reason;
        int unsigned cause;
        wait_state(env, 0, StateRunning, 20000, reached);
        reg_rd(env, RegDmaBeats, counter_before);
        bus_before = probe.bus_beats();
        foreach (jobs[i]) dma_job_start(env, jobs[i]);
        dma_wait_idle(env, jobs, 400000);
        thread_status(env, 0, state, reason, cause);
        $display("fwd: every channel idle, thread 0 in state %0d", state);
        if (state == StateHalted)
          env.fail("thread 0 halted before the channels finished, so they did not run beside it");
      end
    join
    beats_match(env, probe, counter_before, bus_before, "four channels");
    dma_outcome(env, probe, jobs, "beside the threads");

    // The failing channel again without errors
    probe.mem_errors(1'b0, 1'b1, 1'b1, AxiSlvErr, 0, 0);
    reg_rd(env, RegDmaBeats, counter_before);
    bus_before = probe.bus_beats();
    failing.has_error = 1'b0;
    if (failing.outbound)
      foreach (failing.sys_before[i])
        failing.sys_before[i] = env.sys_peek(failing.sys_addr(i / failing.row_bytes,
                                                              i % failing.row_bytes));
    begin
      gj_dma_job again[$] = '{failing};
      if (!failing.outbound) begin
        byte unsigned back[$];
        env.read_data(failing.local_base, failing.local_span(), back);
        failing.local_before = back;
      end
      dma_job_start(env, failing);
      dma_wait_idle(env, again, 200000);
      beats_match(env, probe, counter_before, bus_before, "restart");
      dma_outcome(env, probe, again, "restart");
    end

    // The counter clears while the DMA is idle
    reg_wr(env, RegPerfCtrl, 32'h1);
    reg_expect(env, RegDmaBeats, 0, "DMA_BEATS after the clear");
    lane_report(env, probe, "load use beside four channels");
  endtask

  // Case by name ---------------------------------------------------------------

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_fwd_cases;
    static task credit_case(gj_sys_env env, gj_lsu_probe probe, int unsigned seed);
      gj_fwd_tests_pkg::credit_case(env, probe, seed);
    endtask

    static task dma_beside(gj_sys_env env, gj_lsu_probe lsu_probe, gj_fwd_probe probe,
                           int unsigned seed);
      gj_fwd_tests_pkg::dma_beside(env, lsu_probe, probe, seed);
    endtask

    static task load_use(gj_sys_env env, gj_lsu_probe lsu_probe, gj_fwd_probe probe,
                         int unsigned seed, bit dma);
      gj_fwd_tests_pkg::load_use(env, lsu_probe, probe, seed, dma);
    endtask

    static task protection_edges(gj_sys_env env, gj_lsu_probe probe, int unsigned seed,
                                 bit stores);
      gj_fwd_tests_pkg::protection_edges(env, probe, seed, stores);
    endtask
  endclass

  task automatic run_fwd_case(input string name, input gj_sys_env env,
                              input gj_lsu_probe lsu_probe, input gj_fwd_probe probe,
                              input int unsigned seed, output bit known);
    known = 1'b1;
    case (name)
      "fwd_load_use": gj_fwd_cases::load_use(env, lsu_probe, probe, seed, 1'b0);
      "fwd_load_use_dma": gj_fwd_cases::load_use(env, lsu_probe, probe, seed, 1'b1);
      "fwd_credit": gj_fwd_cases::credit_case(env, lsu_probe, seed);
      "fwd_protection_loads": gj_fwd_cases::protection_edges(env, lsu_probe, seed, 1'b0);
      "fwd_protection_stores": gj_fwd_cases::protection_edges(env, lsu_probe, seed, 1'b1);
      "fwd_dma": gj_fwd_cases::dma_beside(env, lsu_probe, probe, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
