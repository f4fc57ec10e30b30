// Protection and DMA error cases

package gj_prot_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;
  import gj_verif_tests_pkg::*;

  localparam logic [15:0] RegErrBase = 16'h0100;
  localparam int unsigned CauseNone = 0;
  localparam int unsigned CauseReadSlv = 1;
  localparam int unsigned CauseReadDec = 2;
  localparam int unsigned CauseWriteSlv = 3;
  localparam int unsigned CauseWriteDec = 4;
  localparam int unsigned CauseProtRead = 5;
  localparam int unsigned CauseProtWrite = 6;
  localparam int unsigned GuardChannel = 5;
  localparam int unsigned GuardThread = 1;

  // Bus beats of the DMA port and the clear writes, by testbench cycle
  virtual class gj_prot_probe;
    pure virtual function void beats_clear();
    pure virtual function longint unsigned last_clear();
    pure virtual function int unsigned beats_from(longint unsigned first);
    pure virtual function bit beat_at(longint unsigned at);
    pure virtual function int unsigned beat_cycles_from(longint unsigned first);
  endclass

  function automatic logic [15:0] err_reg(int unsigned channel, int unsigned index);
    return RegDmaBase + RegErrBase + 16'(16 * channel + 4 * index);
  endfunction

  function automatic int unsigned line_bytes(gj_cfg_t cfg);
    return cfg.vec_bits / 8;
  endfunction

  function automatic gj_region_t region(logic [31:0] base, logic [31:0] limit, bit read, bit write,
                                        bit exec);
    return '{enable: 1'b1, read: read, write: write, exec: exec, base: base, limit: limit};
  endfunction

  function automatic void open_regions(output gj_region_t regions[NumRegions]);
    foreach (regions[r]) regions[r] = '0;
    regions[0] = region(32'h0, 32'hffff_ffff, 1'b1, 1'b1, 1'b1);
  endfunction

  task automatic check_err(gj_sys_env env, int unsigned channel, int unsigned cause,
                           logic [39:0] addr, string what);
    logic [31:0] seen_cause;
    logic [31:0] seen_lo;
    logic [31:0] seen_hi;
    reg_rd(env, err_reg(channel, 0), seen_cause);
    reg_rd(env, err_reg(channel, 1), seen_lo);
    reg_rd(env, err_reg(channel, 2), seen_hi);
    $display("prot: %s, ERR_CAUSE %0d, ERR_ADDR %h_%h", what, seen_cause, seen_hi[7:0], seen_lo);
    if (seen_cause != cause)
      env.fail($sformatf("%s: ERR_CAUSE %0d, expected %0d", what, seen_cause, cause));
    if ({seen_hi[7:0], seen_lo} !== addr || seen_hi[31:8] != 0)
      env.fail($sformatf("%s: ERR_ADDR %h_%h, expected %h", what, seen_hi, seen_lo, addr));
  endtask

  task automatic dma_wait(input gj_sys_env env, input int unsigned channel,
                          output logic [31:0] status);
    longint unsigned start = env.now();
    do begin
      env.clocks(16);
      reg_rd(env, dreg(channel, DmaStatus), status);
    end while (status[0] && env.now() - start < 200000);
    if (status[0]) env.fail($sformatf("channel %0d still busy after 200000 cycles", channel));
  endtask

  // Line-granular regions --------------------------------------------------

  // A thread that stores inside its regions, then stores across a line it does not own
  function automatic gj_lsu_case hole_case(gj_cfg_t cfg, int unsigned seed);
    gj_lsu_case  lc = new("prot_hole");
    gj_program   prog = new(code_base(0));
    gj_program   other;
    int unsigned line = line_bytes(cfg);
    logic [31:0] hole = 32'h1000;
    int unsigned body;

    lc.own_regions[0] = 1'b1;
    foreach (lc.regions[0][r]) lc.regions[0][r] = '0;
    lc.regions[0][0] = region(32'h0, hole - 1, 1'b1, 1'b1, 1'b1);
    lc.regions[0][1] = region(hole + line, 32'h1fff, 1'b1, 1'b1, 1'b1);

    // Give the hole to thread 1, with its code and its own data
    lc.own_regions[1] = 1'b1;
    foreach (lc.regions[1][r]) lc.regions[1][r] = '0;
    lc.regions[1][0] = region(hole, hole + line - 1, 1'b1, 1'b1, 1'b0);
    lc.regions[1][1] = region(code_base(1), code_base(2) - 1, 1'b0, 1'b0, 1'b1);
    lc.regions[1][2] = region(data_base(1), data_base(1) + 32'hfff, 1'b1, 1'b1, 1'b0);

    zero_scalars(prog);
    void'(prog.bundle('{s_movi(1, 1234), s_movi(2, -77, SlotS1)}));
    void'(prog.bundle('{v_alu(ValSplat, 1, 1)}));
    void'(prog.bundle('{v_alu(ValSplat, 2, 2)}));
    set_areg(prog, 0, hole - 2 * line);
    set_areg(prog, 1, hole + line);
    set_areg(prog, 2, hole - 8);
    void'(prog.bundle('{m_mem(MemStv, 1, 0, 0, SlotM0), m_mem(MemStv, 2, 1, 0, SlotM1)}));
    void'(prog.bundle('{m_mem(MemLdv, 3, 0, 0), s_movi(3, 9)}));
    void'(prog.bundle('{s_movi(4, 10)}));
    void'(prog.bundle('{m_mem(MemStv, 2, 2, 0), s_movi(5, 11)}));
    void'(prog.bundle('{s_movi(6, 12)}));
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);

    other = work_program(1, data_base(1), 120, code_base(1), 1'b0, 0, body);
    lc.run.add(1, other);

    lc.run.image.add_random(hole - 4 * line, 6 * line, seed);
    lc.expect_replays = 1'b0;
    lc.start_delay = 20;
    return lc;
  endfunction

  // Two adjacent regions under one vector access, with aligned or unaligned bounds written
  function automatic gj_lsu_case adjacent_case(gj_cfg_t cfg, int unsigned seed, bit unaligned);
    gj_lsu_case  lc = new(unaligned ? "prot_adjacent, unaligned bounds" : "prot_adjacent");
    gj_program   prog = new(code_base(0));
    int unsigned line = line_bytes(cfg);
    logic [31:0] edge_at = 32'h1000;
    logic [31:0] low_limit = unaligned ? edge_at - line / 2 : edge_at - 1;
    logic [31:0] high_base = unaligned ? edge_at + line / 4 : edge_at;

    lc.own_regions[0] = 1'b1;
    foreach (lc.regions[0][r]) lc.regions[0][r] = '0;
    lc.regions[0][0] = region(32'h0, low_limit, 1'b1, 1'b1, 1'b1);
    lc.regions[0][3] = region(high_base, 32'h1fff, 1'b1, 1'b1, 1'b1);

    zero_scalars(prog);
    void'(prog.bundle('{s_movi(1, 321)}));
    void'(prog.bundle('{v_alu(ValSplat, 1, 1)}));
    set_areg(prog, 0, edge_at - 8);
    set_areg(prog, 1, edge_at - line / 2);
    void'(prog.bundle('{m_mem(MemLdv, 4, 1, 0), s_movi(2, 5)}));
    void'(prog.bundle('{m_mem(MemStv, 1, 0, 0), s_movi(3, 6)}));
    nops(prog, 2);
    void'(prog.bundle('{m_mem(MemLdv, 5, 0, 0), s_movi(4, 7)}));
    nops(prog, 3);
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    lc.run.image.add_random(edge_at - 2 * line, 4 * line, seed);
    lc.expect_replays = 1'b0;
    lc.start_delay = 0;
    return lc;
  endfunction

  // An unaligned load over the top of memory: region 0 as reset left it, regions on the top and
  // the bottom line, and the top line alone
  function automatic gj_lsu_case wrap_case(gj_cfg_t cfg, int unsigned seed, int unsigned round);
    gj_lsu_case  lc = new($sformatf("prot_wrap round %0d", round));
    gj_program   prog = new(code_base(0));
    int unsigned line = line_bytes(cfg);
    logic [31:0] top = cfg.dmem_bytes;

    lc.own_regions[0] = 1'b1;
    foreach (lc.regions[0][r]) lc.regions[0][r] = '0;
    lc.regions[0][0] = region(32'h0, 32'hffff_ffff, 1'b1, 1'b1, 1'b1);
    if (round != 0) begin
      lc.regions[0][0] = region(top - line, top - 1, 1'b1, 1'b0, 1'b0);
      lc.regions[0][1] = region(code_base(0), code_base(1) - 1, 1'b0, 1'b0, 1'b1);
      if (round == 1) lc.regions[0][5] = region(32'h0, line - 1, 1'b1, 1'b0, 1'b0);
    end

    zero_scalars(prog);
    set_areg(prog, 0, top - 6);
    void'(prog.bundle('{s_movi(1, 44)}));
    void'(prog.bundle('{m_mem(MemLdv, 6, 0, 0), s_movi(2, 45)}));
    void'(prog.bundle('{s_movi(3, 46)}));
    nops(prog, 4);
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    lc.run.image.add_random(top - 2 * line, 2 * line, seed);
    lc.run.image.add_random(0, 2 * line, seed + 1);
    lc.expect_replays = 1'b0;
    lc.start_delay = 0;
    return lc;
  endfunction

  // Last commit cycle of a thread in the window monitor
  function automatic longint unsigned last_commit(gj_lsu_probe probe, int unsigned thread);
    longint unsigned cycles[$];
    logic [15:0] pcs[$];
    probe.commits(thread, cycles, pcs);
    return cycles.size() == 0 ? 0 : cycles[$];
  endfunction

  task automatic region_cases(gj_sys_env env, gj_lsu_probe probe, int unsigned seed);
    gj_window_stats stats = new();
    gj_lsu_case     lc;
    longint unsigned fault_at;
    longint unsigned other_at;

    // Store over a hole of one line
    lc = hole_case(env.cfg, seed);
    run_lsu_case(env, probe, lc, stats);
    if (lc.run.models[0].state != RunFaulted || lc.run.models[0].fault != FaultData)
      env.fail("prot_hole: the model did not fault the store over the hole");
    fault_at = last_commit(probe, 0);
    other_at = last_commit(probe, 1);
    $display("prot: thread 0 last committed at %0d, thread 1 at %0d", fault_at, other_at);
    if (fault_at == 0 || other_at <= fault_at + 20)
      env.fail("prot_hole: thread 1 did not run on after thread 0's fault");

    // Adjacent regions
    for (int unsigned k = 0; k < 2; k++) begin
      lc = adjacent_case(env.cfg, seed + k, k[0]);
      run_lsu_case(env, probe, lc, stats);
      if (lc.run.models[0].state != RunHalted)
        env.fail($sformatf("%s: the model faulted an access over two regions", lc.name));
    end

    // Over the top
    for (int unsigned round = 0; round < 3; round++) begin
      lc = wrap_case(env.cfg, seed + round, round);
      run_lsu_case(env, probe, lc, stats);
      if ((lc.run.models[0].state == RunFaulted) != (round == 2))
        env.fail($sformatf("%s: the model's outcome is state %0d", lc.name,
                           lc.run.models[0].state));
    end
  endtask

  // Unaligned bounds read back with the line bits forced
  task automatic region_readback(gj_sys_env env, int unsigned seed);
    logic [31:0] low = 32'(line_bytes(env.cfg) - 1);
    logic [31:0] x = 32'h2545_f491 ^ seed;
    int unsigned checked = 0;
    for (int unsigned t = 0; t < env.cfg.threads; t++)
      for (int unsigned r = 0; r < NumRegions; r++) begin
        logic [31:0] base;
        logic [31:0] limit;
        logic [15:0] at = treg(t, RegRegionBase + 16'(16 * r));
        x = x * 32'd1664525 + 32'd1013904223;
        base = x | 32'h1;
        x = x * 32'd1664525 + 32'd1013904223;
        limit = x & ~32'h1;
        reg_wr(env, at, base);
        reg_wr(env, at + 16'h4, limit);
        reg_wr(env, at + 16'h8, 32'h6);
        reg_expect(env, at, base & ~low, $sformatf("thread %0d REGION%0d_BASE", t, r));
        reg_expect(env, at + 16'h4, limit | low, $sformatf("thread %0d REGION%0d_LIMIT", t, r));
        reg_expect(env, at + 16'h8, 32'h6, $sformatf("thread %0d REGION%0d_CTRL", t, r));
        checked++;
      end

    // Bounds already on a line keep their value
    reg_wr(env, treg(0, RegRegionBase + 16'h10), 32'h0000_2000);
    reg_wr(env, treg(0, RegRegionBase + 16'h14), 32'h0000_2000 + low);
    reg_expect(env, treg(0, RegRegionBase + 16'h10), 32'h0000_2000, "aligned REGION1_BASE");
    reg_expect(env, treg(0, RegRegionBase + 16'h14), 32'h0000_2000 + low, "aligned REGION1_LIMIT");
    $display("prot: %0d regions written with unaligned bounds and read back", checked);

    for (int unsigned t = 0; t < env.cfg.threads; t++) begin
      gj_region_t open[NumRegions];
      open_regions(open);
      write_regions(env, t, open);
    end
  endtask

  // Execute permission over a whole bundle ---------------------------------

  typedef enum int unsigned {
    ExecIntoNone,
    ExecIntoOther,
    ExecTopNone,
    ExecTopOther,
    ExecOffTop
  } exec_round_e;

  // A bundle that starts before a line edge and ends after it. Thread 0 has read and write
  // everywhere, execute on the lines up to the edge and, in the "other" rounds, execute on the
  // line after it from a region of its own. The top rounds put the edge under the top line of
  // program memory, and ExecOffTop lets the last bundle end on the last word.
  function automatic gj_lsu_case exec_case(gj_cfg_t cfg, int unsigned seed, exec_round_e round,
                                           output logic [15:0] straddle_pc,
                                           output logic [15:0] halt_pc);
    gj_lsu_case  lc = new($sformatf("prot_exec %s", round.name()));
    int unsigned line = line_bytes(cfg);
    logic [31:0] top = 32'(PmemWords * 4);
    bit          at_top = round inside {ExecTopNone, ExecTopOther, ExecOffTop};
    logic [31:0] base = at_top ? top - 4 * line : code_base(0);
    logic [31:0] edge_at = base + 3 * line;
    logic [31:0] region_end = edge_at + line - 1;
    int unsigned lead = 1 + (seed + int'(round)) % 7;
    int unsigned size = lead + 1 + (seed / 7 + int'(round)) % (8 - lead);
    gj_program   prog = new(base);
    word_t       pool[8];
    word_t       ops[$];

    lc.own_regions[0] = 1'b1;
    foreach (lc.regions[0][r]) lc.regions[0][r] = '0;
    lc.regions[0][0] = region(32'h0, 32'hffff_ffff, 1'b1, 1'b1, round == ExecOffTop);
    lc.regions[0][1] = region(base, edge_at - 1, 1'b0, 1'b0, 1'b1);
    if (round inside {ExecIntoOther, ExecTopOther})
      lc.regions[0][2] = region(edge_at, region_end, 1'b0, 1'b0, 1'b1);

    // Older bundles with a store
    void'(prog.bundle('{s_movi(1, 1000 + int'(seed % 1000)), s_movi(2, -5, SlotS1)}));
    set_areg(prog, 0, data_base(0));
    void'(prog.bundle('{m_mem(MemStw, 1, 0, 0)}));
    while (prog.pc() < edge_at - 4 * lead) void'(prog.bundle('{c_nop()}));

    // The bundle over the edge, a store first
    pool = '{
        m_mem(MemStw, 2, 0, 1, SlotM0),
        s_movi(10, 300 + int'(round)),
        s_movi(11, 301, SlotS1),
        m_mem(MemStw, 1, 0, 2, SlotM1),
        v_alu(ValSplat, 3, 1),
        op_r(SlotV0, MacNop, 0, 0, 0),
        op_r(SlotV1, MacNop, 0, 0, 0),
        c_nop()
    };
    for (int unsigned k = 0; k < size; k++) ops.push_back(pool[k]);
    straddle_pc = 16'(prog.bundle(ops));

    // Younger bundles up to the last word of the line after the edge
    if (prog.pc() + 12 <= region_end + 1)
      void'(prog.bundle('{s_movi(12, 77), m_mem(MemStw, 2, 0, 3)}));
    while (prog.pc() < region_end + 1 - 4) void'(prog.bundle('{c_nop()}));
    halt_pc = 16'(prog.pc());
    if (round == ExecOffTop) void'(prog.bundle('{s_movi(13, 78)}));
    else void'(prog.bundle('{c_halt()}));
    $display("prot: %s, %0d-word bundle at %h with %0d words before the edge at %h", lc.name,
             size, straddle_pc, lead, edge_at);

    lc.run.add(0, prog);
    lc.run.image.add_random(data_base(0), 64, seed);
    lc.expect_replays = 1'b0;
    lc.start_delay = 0;
    return lc;
  endfunction

  task automatic exec_cases(gj_sys_env env, gj_lsu_probe probe, int unsigned seed);
    gj_window_stats stats = new();
    exec_round_e    round;

    round = round.first();
    do begin
      gj_lsu_case   lc;
      gj_ref_thread model;
      logic [15:0]  straddle_pc;
      logic [15:0]  halt_pc;
      gj_fault_e    fault = FaultNone;
      logic [15:0]  fault_pc = '0;
      logic [31:0]  pc;

      lc = exec_case(env.cfg, seed, round, straddle_pc, halt_pc);
      if (round inside {ExecIntoNone, ExecTopNone}) begin
        fault = FaultExec;
        fault_pc = straddle_pc;
      end else if (round == ExecOffTop) begin
        fault = FaultFetch;
      end
      run_lsu_case(env, probe, lc, stats);

      // The model must agree with the rule before the design is held to it
      model = lc.run.models[0];
      if (fault == FaultNone && (model.state != RunHalted || model.pc_trace[$] != halt_pc))
        env.fail($sformatf("%s: the model ended in state %0d, not at the HALT", lc.name,
                           model.state));
      if (fault != FaultNone && (model.state != RunFaulted || model.fault != fault ||
                                 model.fault_pc != fault_pc))
        env.fail($sformatf("%s: the model ended with cause %0d at %h, expected %0d at %h",
                           lc.name, model.fault, model.fault_pc, fault, fault_pc));

      // The faulting bundle is the next to commit, and the thread reports its own halt
      reg_rd(env, treg(0, RegPc), pc);
      $display("prot: %s, PC %h", lc.name, pc);
      if (fault != FaultNone && pc != 32'(fault_pc))
        env.fail($sformatf("%s: PC %h, expected the faulting bundle's %h", lc.name, pc, fault_pc));
      reg_expect(env, treg(0, RegSysCause), 1, "SYS_CAUSE", 32'h1);
      reg_wr(env, treg(0, RegSysCause), 1);
      round = round.next();
    end while (round != round.first());
  endtask

  // DMA checked against the starting thread's regions --------------------

  function automatic logic [31:0] guard_lo(gj_cfg_t cfg);
    return cfg.dmem_bytes > 32'h2_0000 ? 32'h2_0000 : 32'h1_0000;
  endfunction

  function automatic logic [31:0] guard_hi(gj_cfg_t cfg);
    return guard_lo(cfg) + (cfg.dmem_bytes > 32'h2_0000 ? 32'hffff : 32'h7fff);
  endfunction

  function automatic logic [31:0] guard_ctrl(bit outbound);
    return DmaMaxLen16 | DmaEventEnable | 32'(GuardThread) << 4 | (outbound ? DmaOutbound : 0) |
        DmaStart;
  endfunction

  // Thread 1 programs channel 5 by MTCR and starts it, then halts
  function automatic gj_program guard_program(logic [39:0] sys_addr, logic [31:0] local_addr,
                                              int unsigned row_bytes, int unsigned rows,
                                              bit outbound);
    gj_program prog = new(code_base(GuardThread));
    int unsigned base = CrDmaBase + 8 * GuardChannel;
    mtcr_const(prog, base + DmaSysLo, sys_addr[31:0]);
    mtcr_const(prog, base + DmaSysHi, 32'(sys_addr[39:32]));
    mtcr_const(prog, base + DmaLocal, local_addr);
    mtcr_const(prog, base + DmaSize, {16'(rows), 16'(row_bytes)});
    mtcr_const(prog, base + DmaSysStride, 32'h1000);
    mtcr_const(prog, base + DmaLocalStride, 32'(row_bytes));
    mtcr_const(prog, base + DmaCtrl, guard_ctrl(outbound));
    nops(prog, 2);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  task automatic guard_regions(gj_sys_env env, bit restrict_thread);
    gj_region_t regions[NumRegions];
    if (restrict_thread) begin
      foreach (regions[r]) regions[r] = '0;
      regions[0] = region(guard_lo(env.cfg), guard_hi(env.cfg), 1'b1, 1'b1, 1'b0);
      regions[1] = region(code_base(GuardThread), code_base(GuardThread + 1) - 1, 1'b0, 1'b0,
                          1'b1);
    end else begin
      open_regions(regions);
    end
    write_regions(env, GuardThread, regions);
  endtask

  // Fill both sides: random local bytes, a pattern in system memory
  task automatic guard_fill(gj_sys_env env, logic [39:0] sys_addr, logic [31:0] local_addr,
                            int unsigned bytes, int unsigned seed, output byte unsigned local_before[$],
                            output byte unsigned sys_before[$]);
    gj_image fill = new();
    fill.add_random(local_addr, bytes, seed);
    load_image(env, fill);
    local_before = fill.bytes[0];
    sys_before.delete();
    for (int unsigned k = 0; k < bytes; k++) begin
      logic [39:0] at = sys_addr + 40'(k);
      env.sys_poke(at, 8'(at[7:0] ^ 8'(k >> 8) ^ 8'(seed * 29)));
      sys_before.push_back(env.sys_peek(at));
    end
  endtask

  // One transfer of rows laid end to end on both sides (system rows at a 4 KiB stride)
  // Bytes from stop_at on keep their old value at the far side, and bytes before it move.
  task automatic guard_round(gj_sys_env env, string what, bit by_thread, bit outbound,
                             logic [31:0] local_addr, int unsigned rows, int unsigned cause,
                             int stop_at, int unsigned seed);
    int unsigned  row_bytes = 4 * line_bytes(env.cfg);
    int unsigned  bytes = rows * row_bytes;
    logic [39:0]  sys_addr = 40'h00_0400_0000 + 40'(32'h10_0000 * (seed % 4));
    byte unsigned local_before[$];
    byte unsigned sys_before[$];
    byte unsigned sys_rows[$];
    byte unsigned back[$];
    logic [31:0]  status;
    logic [31:0]  cause_bits;
    int unsigned  moved = 0;
    int unsigned  bad = 0;
    bit           reached;

    $display("prot: %s", what);

    // System rows are 4 KiB apart, so fill each row on its own
    local_before.delete();
    sys_before.delete();
    for (int unsigned r = 0; r < rows; r++) begin
      byte unsigned local_row[$];
      byte unsigned sys_row[$];
      guard_fill(env, sys_addr + 40'(32'h1000 * r), local_addr + row_bytes * r, row_bytes,
                 seed + r, local_row, sys_row);
      foreach (local_row[k]) local_before.push_back(local_row[k]);
      foreach (sys_row[k]) sys_before.push_back(sys_row[k]);
    end
    reg_wr(env, treg(GuardThread, RegSysCause), 32'hffff_ffff);

    if (by_thread) begin
      gj_run run = new();
      run.add(GuardThread, guard_program(sys_addr, local_addr, row_bytes, rows, outbound));
      load_run(env, run);
      start_run(env, run);
      wait_state(env, GuardThread, StateHalted, 5000, reached);
      expect_halt(env, GuardThread, ReasonHaltOp, 0, what);
    end else begin
      int unsigned c = GuardChannel;
      reg_wr(env, dreg(c, DmaSysLo), sys_addr[31:0]);
      reg_wr(env, dreg(c, DmaSysHi), 32'(sys_addr[39:32]));
      reg_wr(env, dreg(c, DmaLocal), local_addr);
      reg_wr(env, dreg(c, DmaSize), {16'(rows), 16'(row_bytes)});
      reg_wr(env, dreg(c, DmaSysStride), 32'h1000);
      reg_wr(env, dreg(c, DmaLocalStride), 32'(row_bytes));
      reg_wr(env, dreg(c, DmaCtrl), guard_ctrl(outbound));
    end
    dma_wait(env, GuardChannel, status);

    // Outcome, cause and event
    if (cause == CauseNone && status[4:1] != 4'b0001)
      env.fail($sformatf("%s: STATUS %h, expected DONE", what, status));
    if (cause != CauseNone && status[4:1] != 4'b0010)
      env.fail($sformatf("%s: STATUS %h, expected ERROR", what, status));
    check_err(env, GuardChannel, cause,
              cause == CauseNone ? 40'h0 : 40'(local_addr + 32'(stop_at)), what);
    reg_rd(env, treg(GuardThread, RegSysCause), cause_bits);
    if (!cause_bits[8+GuardChannel])
      env.fail($sformatf("%s: SYS_CAUSE of thread %0d is %h, no channel event", what, GuardThread,
                         cause_bits));
    reg_wr(env, treg(GuardThread, RegSysCause), 32'hffff_ffff);

    // Far side: moved up to stop_at, untouched from there
    env.read_data(local_addr, bytes, back);
    for (int unsigned k = 0; k < bytes; k++) begin
      int unsigned  r = k / row_bytes;
      logic [39:0]  at = sys_addr + 40'(32'h1000 * r + k % row_bytes);
      bit           move = stop_at < 0 || k < stop_at;
      byte unsigned seen = outbound ? env.sys_peek(at) : back[k];
      byte unsigned expected = outbound ? (move ? local_before[k] : sys_before[k]) :
          (move ? sys_before[k] : local_before[k]);
      if (move) moved++;
      if (seen !== expected) begin
        bad++;
        if (bad <= 6)
          env.fail($sformatf("%s: %s byte %0d is %h, expected %h (%s)", what,
                             outbound ? "system" : "data memory", k, seen, expected,
                             move ? "moved" : "kept"));
      end
      // The near side is never written
      if (outbound && back[k] !== local_before[k]) begin
        bad++;
        if (bad <= 6) env.fail($sformatf("%s: source byte %0d changed", what, k));
      end
    end
    $display("prot: %s, STATUS %h, %0d of %0d bytes to move, %0d bad", what, status, moved,
             bytes, bad);
  endtask

  task automatic guard_cases(gj_sys_env env, int unsigned seed);
    int unsigned line = line_bytes(env.cfg);
    logic [31:0] lo = guard_lo(env.cfg);
    logic [31:0] hi = guard_hi(env.cfg);
    logic [31:0] sys_enable;

    reg_rd(env, treg(GuardThread, RegSysEnable), sys_enable);
    reg_wr(env, treg(GuardThread, RegSysEnable), sys_enable | 32'(1) << (8 + GuardChannel));
    guard_regions(env, 1'b1);

    // Outside the thread's regions from the first line
    guard_round(env, "MTCR inbound to thread 0's data", 1'b1, 1'b0, 32'h0, 2, CauseProtWrite, 0,
                seed);
    guard_round(env, "MTCR outbound of thread 0's data", 1'b1, 1'b1, 32'h0, 2, CauseProtRead, 0,
                seed + 1);

    // Leaving the regions after two lines
    guard_round(env, "MTCR inbound past the region's end", 1'b1, 1'b0, hi + 1 - 2 * line, 1,
                CauseProtWrite, 2 * line, seed + 2);
    guard_round(env, "MTCR outbound past the region's end", 1'b1, 1'b1, hi + 1 - 2 * line, 1,
                CauseProtRead, 2 * line, seed + 3);

    // Wholly inside
    guard_round(env, "MTCR inbound inside the regions", 1'b1, 1'b0, lo, 2, CauseNone, -1,
                seed + 4);
    guard_round(env, "MTCR outbound inside the regions", 1'b1, 1'b1, lo + 32'h1000, 2, CauseNone,
                -1, seed + 5);

    // Started over APB, so not checked
    guard_round(env, "APB inbound to thread 0's data", 1'b0, 1'b0, 32'h0, 2, CauseNone, -1,
                seed + 6);
    guard_round(env, "APB outbound of thread 0's data", 1'b0, 1'b1, 32'h0, 2, CauseNone, -1,
                seed + 7);

    guard_regions(env, 1'b0);
    reg_wr(env, treg(GuardThread, RegSysEnable), sys_enable);
  endtask

  // AXI errors and the cause registers -------------------------------------

  task automatic axi_error_round(gj_sys_env env, gj_verif_probe probe, int unsigned channel,
                                 bit outbound, logic [1:0] resp, bit two_bursts,
                                 int unsigned seed);
    gj_dma_job    job = new(env.cfg, channel, outbound, 2, 1'b1, seed % env.cfg.threads);
    int unsigned  burst = 3;
    int unsigned  cause;
    logic [39:0]  lo;
    logic [39:0]  hi;
    logic [31:0]  status;
    byte unsigned back[$];
    int unsigned  bad = 0;
    string        what;

    cause = outbound ? (resp == AxiSlvErr ? CauseWriteSlv : CauseWriteDec) :
        (resp == AxiSlvErr ? CauseReadSlv : CauseReadDec);
    what = $sformatf("channel %0d %s %s%s", channel, outbound ? "B" : "R",
                     resp == AxiSlvErr ? "SLVERR" : "DECERR",
                     two_bursts ? " on two bursts" : "");
    $display("prot: %s", what);
    dma_job_prepare(env, job, seed);

    // One bus word, or the last word of one burst and the first of the next
    lo = job.burst_addr(burst) + 40'(job.bus);
    hi = lo + 40'(job.bus) - 1;
    if (two_bursts) hi = hi + 40'(job.bus);
    probe.mem_errors(1'b1, !outbound, outbound, resp, lo, hi);
    dma_job_start(env, job);
    dma_job_wait(env, job, status);
    if (status != 32'h4) env.fail($sformatf("%s: STATUS %h, expected ERROR alone", what, status));
    check_err(env, channel, cause, job.burst_addr(burst), what);

    // Bursts before the failing one moved whole
    env.read_data(job.local_base, job.local_span(), back);
    for (int unsigned k = 0; k < burst * BurstBeats * job.bus; k++) begin
      byte unsigned seen = outbound ? env.sys_peek(job.sys_addr(0, k)) : back[k];
      byte unsigned expected = outbound ? job.local_before[k] : job.sys_before[k];
      if (seen !== expected) begin
        bad++;
        if (bad <= 4)
          env.fail($sformatf("%s: byte %0d of an earlier burst is %h, expected %h", what, k, seen,
                             expected));
      end
    end

    // The error beat itself never reaches the data memory
    if (!outbound)
      for (int unsigned k = 0; k < job.bus; k++) begin
        int unsigned offset = int'(lo - job.sys_base) + k;
        if (back[offset] !== job.local_before[offset]) begin
          bad++;
          if (bad <= 4) env.fail($sformatf("%s: the error beat's byte %0d was written", what, k));
        end
      end
    dma_job_event(env, job, what);

    // Refuse writes to the error registers, keep the cause, and clear it by a restart
    for (int unsigned index = 0; index < 3; index++) begin
      logic [31:0] unused;
      logic        error;
      env.apb(err_reg(channel, index), 1'b1, 32'h5a5a_5a5a, 4'hf, unused, error);
      if (!error)
        env.fail($sformatf("%s: a write to error register %0d was not refused", what, index));
    end
    check_err(env, channel, cause, job.burst_addr(burst), {what, ", read again"});
    probe.mem_errors(1'b0, 1'b1, 1'b1, AxiSlvErr, 0, 0);
    if (outbound) begin
      job.sys_before.delete();
      for (int unsigned r = 0; r < job.rows; r++)
        for (int unsigned k = 0; k < job.row_bytes; k++)
          job.sys_before.push_back(env.sys_peek(job.sys_addr(r, k)));
    end
    dma_job_start(env, job, 1'b1);
    dma_job_wait(env, job, status);
    if (status != 32'h2) env.fail($sformatf("%s, restart: STATUS %h", what, status));
    check_err(env, channel, CauseNone, 40'h0, {what, ", restart"});
    dma_job_event(env, job, {what, ", restart"});
    reg_wr(env, treg(job.evt_thread, RegSysEnable), 0);
    $display("prot: %s, %0d bad bytes", what, bad);
  endtask

  // An error on one channel while another runs the other direction to its end
  task automatic error_beside(gj_sys_env env, gj_verif_probe probe, bit outbound,
                              int unsigned seed);
    gj_dma_job   job = new(env.cfg, 2, outbound, 2, 1'b0, 0);
    gj_dma_job   other;
    bit          other_outbound = !outbound;
    logic [39:0] lo;
    logic [31:0] status;
    logic [31:0] other_status;
    string       what = $sformatf("%s error beside a running channel",
                                  outbound ? "outbound" : "inbound");
    int unsigned bad = 0;
    byte unsigned back[$];

    $display("prot: %s", what);
    other = new(env.cfg, 6, other_outbound, 12, 1'b0, 0);
    dma_job_prepare(env, job, seed);
    dma_job_prepare(env, other, seed + 3);
    lo = job.burst_addr(1);
    probe.mem_errors(1'b1, !outbound, outbound, AxiDecErr, lo, lo + 40'(job.bus) - 1);
    dma_job_start(env, other);
    env.clocks(40);
    dma_job_start(env, job);
    dma_job_wait(env, job, status);
    reg_rd(env, dreg(other.channel, DmaStatus), other_status);
    $display("prot: %s, error channel STATUS %h, other channel STATUS %h", what, status,
             other_status);
    if (status != 32'h4) env.fail($sformatf("%s: STATUS %h, expected ERROR", what, status));
    if (!other_status[0])
      env.fail($sformatf("%s: the other channel ended first, so the case missed its overlap",
                         what));
    check_err(env, job.channel, outbound ? CauseWriteDec : CauseReadDec, job.burst_addr(1), what);

    dma_job_wait(env, other, other_status);
    probe.mem_errors(1'b0, 1'b1, 1'b1, AxiSlvErr, 0, 0);
    if (other_status != 32'h2)
      env.fail($sformatf("%s: other channel STATUS %h, expected DONE", what, other_status));
    check_err(env, other.channel, CauseNone, 40'h0, {what, ", other channel"});

    // Every byte of the other channel moved
    env.read_data(other.local_base, other.local_span(), back);
    for (int unsigned r = 0; r < other.rows; r++)
      for (int unsigned k = 0; k < other.row_bytes; k++) begin
        int unsigned  index = other.local_stride * r + k;
        byte unsigned seen = other.outbound ? env.sys_peek(other.sys_addr(r, k)) : back[index];
        byte unsigned expected = other.outbound ? other.local_before[index] :
            other.sys_before[r*other.row_bytes+k];
        if (seen !== expected) begin
          bad++;
          if (bad <= 4)
            env.fail($sformatf("%s: other channel row %0d byte %0d is %h, expected %h", what, r,
                               k, seen, expected));
        end
      end
    $display("prot: %s, other channel moved %0d rows, %0d bad bytes", what, other.rows, bad);
  endtask

  // DMA_BEATS cleared while beats flow
  task automatic beats_clear(gj_sys_env env, gj_verif_probe probe, gj_prot_probe beats,
                             gj_lsu_probe pace, int unsigned seed);
    gj_dma_job       inbound = new(env.cfg, 0, 1'b0, 12, 1'b0, 0);
    gj_dma_job       outbound = new(env.cfg, 2, 1'b1, 12, 1'b0, 0);
    logic [31:0]     status;
    logic [31:0]     counted;
    longint unsigned clear_at;
    int unsigned     expected;

    pace.memory_pace(4, 12);
    dma_job_prepare(env, inbound, seed);
    dma_job_prepare(env, outbound, seed + 1);
    beats.beats_clear();
    dma_job_start(env, inbound);
    dma_job_start(env, outbound);

    // Clear at a time when beats cross in the cycle before and in the cycle of the clear
    for (int unsigned attempt = 0; attempt < 40; attempt++) begin
      env.clocks(30 + (seed + attempt) % 7);
      reg_wr(env, RegPerfCtrl, 32'h1);

      // Read the clear's cycle a clock later, after the monitor has seen the handshake
      env.clocks(1);
      clear_at = beats.last_clear();
      if (clear_at == 0 || env.now() - clear_at > 4) env.fail("the monitor missed the clear");
      if (beats.beat_at(clear_at) && beats.beat_at(clear_at - 1)) break;
    end
    $display("prot: DMA_BEATS cleared in cycle %0d, beats in that cycle %0d and before it %0d",
             clear_at, beats.beat_at(clear_at), beats.beat_at(clear_at - 1));
    if (!beats.beat_at(clear_at) || !beats.beat_at(clear_at - 1))
      env.fail("no clear fell between two beat cycles, so the case missed its condition");
    dma_job_wait(env, inbound, status);
    if (status != 32'h2) env.fail($sformatf("inbound STATUS %h", status));
    dma_job_wait(env, outbound, status);
    if (status != 32'h2) env.fail($sformatf("outbound STATUS %h", status));
    reg_rd(env, RegDmaBeats, counted);
    expected = beats.beats_from(clear_at);
    $display("prot: DMA_BEATS %0d after the clear, beats seen from the clear cycle %0d (%0d from the cycle before, %0d from the cycle after)",
             counted, expected, beats.beats_from(clear_at - 1), beats.beats_from(clear_at + 1));
    $display("prot: %0d cycles with a beat from the clear cycle on", beats.beat_cycles_from(clear_at));
    if (counted != expected)
      env.fail($sformatf("DMA_BEATS %0d, expected %0d beats from the clear's cycle on", counted,
                         expected));
    dma_job_memory(env, inbound, inbound.bursts(), 1'b0, 0, "inbound beside the clear");
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_prot_cases;
    static task region_cases(gj_sys_env env, gj_lsu_probe probe, int unsigned seed);
      gj_prot_tests_pkg::region_cases(env, probe, seed);
    endtask

    static task exec_cases(gj_sys_env env, gj_lsu_probe probe, int unsigned seed);
      gj_prot_tests_pkg::exec_cases(env, probe, seed);
    endtask

    static task region_readback(gj_sys_env env, int unsigned seed);
      gj_prot_tests_pkg::region_readback(env, seed);
    endtask

    static task guard_cases(gj_sys_env env, int unsigned seed);
      gj_prot_tests_pkg::guard_cases(env, seed);
    endtask

    static task axi_error_round(gj_sys_env env, gj_verif_probe probe, int unsigned channel,
                                bit outbound, logic [1:0] resp, bit two_bursts,
                                int unsigned seed);
      gj_prot_tests_pkg::axi_error_round(env, probe, channel, outbound, resp, two_bursts, seed);
    endtask

    static task error_beside(gj_sys_env env, gj_verif_probe probe, bit outbound,
                             int unsigned seed);
      gj_prot_tests_pkg::error_beside(env, probe, outbound, seed);
    endtask

    static task beats_clear(gj_sys_env env, gj_verif_probe probe, gj_prot_probe beats,
                            gj_lsu_probe pace, int unsigned seed);
      gj_prot_tests_pkg::beats_clear(env, probe, beats, pace, seed);
    endtask
  endclass

  task automatic run_prot_case(input string name, input gj_sys_env env,
                               input gj_lsu_probe lsu_probe, input gj_verif_probe probe,
                               input gj_prot_probe beats, input int seed, output bit known);
    known = 1'b1;
    case (name)
      "prot_regions": gj_prot_cases::region_cases(env, lsu_probe, seed);
      "prot_exec_straddle": gj_prot_cases::exec_cases(env, lsu_probe, seed);
      "prot_readback": gj_prot_cases::region_readback(env, seed);
      "prot_dma_guard": gj_prot_cases::guard_cases(env, seed);
      "prot_dma_errors": begin
        gj_prot_cases::axi_error_round(env, probe, 3, 1'b0, AxiSlvErr, 1'b1, seed);
        gj_prot_cases::axi_error_round(env, probe, 4, 1'b0, AxiDecErr, 1'b0, seed + 1);
        gj_prot_cases::axi_error_round(env, probe, 5, 1'b1, AxiSlvErr, 1'b0, seed + 2);
        gj_prot_cases::axi_error_round(env, probe, 6, 1'b1, AxiDecErr, 1'b0, seed + 3);
      end
      "prot_dma_beside": begin
        gj_prot_cases::error_beside(env, probe, 1'b0, seed);
        gj_prot_cases::error_beside(env, probe, 1'b1, seed + 1);
      end
      "prot_dma_beats": gj_prot_cases::beats_clear(env, probe, beats, lsu_probe, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
