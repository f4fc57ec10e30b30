// Cases for cover points that other cases leave unhit

package gj_cover_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;

  // Testbench services beyond the system environment
  virtual class gj_cover_hooks;
    pure virtual function void error_response(logic [1:0] resp);
  endclass

  // Every breakpoint of one thread
  task automatic case_breakpoints(gj_sys_env env);
    gj_run              run = new();
    gj_program          prog = new(code_base(0));
    logic        [15:0] stops     [$];
    logic        [15:0] bp_pc     [NumBreakpoints];
    logic        [15:0] pcs       [$];
    int unsigned        at;
    bit                 reached;

    set_areg(prog, 0, data_base(0));
    prog.load_const(10, 32'd4);
    void'(prog.bundle('{m_mmov(0, 10), s_movi(1, 1), s_movi(2, 0, SlotS1)}));
    prog.load_const(3, 2);
    at = prog.bundle('{c_loop(0, 3, 0)});
    bp_pc[0] = 16'(prog.bundle('{s_alui(SopAddi, 1, 1, 3)}));
    bp_pc[1] = 16'(prog.bundle('{s_alu(SopAdd, 2, 2, 1), s_alui(SopShli, 4, 1, 1, SlotS1)}));
    bp_pc[2] = 16'(prog.bundle('{m_post(MemStwp, 2, 0, AmodLinear), s_alu(SopSub, 5, 4, 2)}));
    close_loop(prog, at, 0, 3);
    bp_pc[3] = 16'(prog.bundle('{c_halt()}));
    run.add(0, prog);
    run.model_all(env.cfg);
    load_run(env, run);

    // Arm all four, each on its own bundle
    for (int unsigned b = 0; b < NumBreakpoints; b++) begin
      reg_wr(env, treg(0, RegBreakBase + 16'(8 * b)), 32'(bp_pc[b]));
      reg_wr(env, treg(0, RegBreakBase + 16'(8 * b + 4)), 1);
    end
    for (int unsigned pass = 0; pass < 2; pass++)
      for (int unsigned b = 0; b < 3; b++) stops.push_back(bp_pc[b]);
    stops.push_back(bp_pc[3]);
    start_run(env, run);

    // Stop at each in program order and resume past it
    foreach (stops[i]) begin
      $display("cover: breakpoint stop %0d at %h", i, stops[i]);
      wait_state(env, 0, StateHalted, 20000, reached);
      expect_halt(env, 0, ReasonBreak, 0, "breakpoint");
      reg_expect(env, treg(0, RegFaultPc), 32'(stops[i]), "FAULT_PC at breakpoint");
      reg_expect(env, treg(0, RegPc), 32'(stops[i]), "PC at breakpoint");
      check_pc_at(env, 0, run.models[0], "breakpoint");
      run_cmd(env, 0, RunResume);
    end
    wait_state(env, 0, StateHalted, 20000, reached);
    expect_halt(env, 0, ReasonHaltOp, 0, "end of run");
    env.trace_pcs(0, pcs);
    void'(compare_thread(env, 0, run.models[0]));
    compare_memory(env, run.models[0], data_base(0), data_base(0) + 32'h100);
  endtask

  // A thread asleep on SEMTAKE, soft reset, halted, interrupted, then woken
  task automatic case_sem_sleep(gj_sys_env env);
    int unsigned        line = 9;
    int unsigned        sem = 5;
    logic        [31:0] vector_base = 32'h0400;
    logic        [31:0] counter = data_base(0) + 32'h800;
    gj_run              run = new();
    gj_program          prog = new(code_base(0));
    int unsigned        take_pc;
    logic        [15:0] epcs                   [$];
    logic        [15:0] resumed                [$];
    logic        [31:0] value;
    bit                 reached;

    handler_setup(prog, counter);
    enable_interrupts(prog);
    set_areg(prog, 0, data_base(0));
    void'(prog.bundle('{s_movi(1, 77)}));
    take_pc = prog.bundle('{c_imm(CopSemtake, sem)});
    void'(prog.bundle('{s_alui(SopAddi, 2, 1, 5)}));
    void'(prog.bundle('{m_mem(MemStw, 2, 0, 0)}));
    void'(prog.bundle('{c_imm(CopSemgive, sem)}));
    void'(prog.bundle('{c_halt()}));
    while (prog.pc() < vector_base + 32 * line) void'(prog.bundle('{c_nop()}));
    handler(prog);
    run.add(0, prog);
    run.model_all(env.cfg);
    load_run(env, run);
    reg_wr(env, treg(0, RegIrqEnable), 32'(1) << line);
    reg_wr(env, treg(0, RegVectorBase), vector_base);

    // Hold the semaphore from the host
    reg_rd(env, RegSemBase + 16'(4 * sem), value);
    if (value[0] !== 1'b0) env.fail("semaphore taken before the case");

    $display("cover: soft reset asleep on SEMTAKE");
    start_thread(env, 0, 16'(code_base(0)));
    wait_state(env, 0, StateSleeping, 5000, reached);
    run_cmd(env, 0, RunSoftReset);
    wait_state(env, 0, StateHalted, 2000, reached);
    expect_halt(env, 0, ReasonSoftReset, 0, "soft reset on SEMTAKE");

    $display("cover: halt asleep on SEMTAKE, then resume");
    env.trace_clear();
    start_thread(env, 0, 16'(code_base(0)));
    wait_state(env, 0, StateSleeping, 5000, reached);
    run_cmd(env, 0, RunHalt);
    wait_state(env, 0, StateHalted, 2000, reached);
    expect_halt(env, 0, ReasonHost, 0, "halt on SEMTAKE");
    reg_expect(env, treg(0, RegPc), 32'(take_pc), "PC of a thread halted on SEMTAKE");
    run_cmd(env, 0, RunResume);
    wait_state(env, 0, StateSleeping, 5000, reached);

    $display("cover: interrupt asleep on SEMTAKE");
    env.irq_pulse(line, 1);
    env.clocks(200);
    wait_state(env, 0, StateSleeping, 20, reached);

    $display("cover: host frees the semaphore");
    reg_wr(env, RegSemBase + 16'(4 * sem), 0);
    wait_state(env, 0, StateHalted, 5000, reached);
    expect_halt(env, 0, ReasonHaltOp, 0, "semaphore run");
    check_entries(env, 0, vector_base + 32 * line, prog.pc(), line, 1, 0, epcs, resumed);
    if (epcs.size() != 1 || epcs[0] != 16'(take_pc))
      env.fail("EPC of a thread asleep on SEMTAKE is not its SEMTAKE");
    void'(compare_thread(
        env, 0, run.models[0], HandlerSkipRegs, HandlerSkipAregs, vector_base + 32 * line, prog.pc()
    ));
    compare_memory(env, run.models[0], data_base(0), data_base(0) + 16);
    check_counter(env, counter, 1, "SEMTAKE interrupt");
    reg_expect(env, RegSemFlags, 0, "SEM_FLAGS after the run", 32'(1) << sem);
  endtask

  // Loops nested one to three deep, with bodies that fit the loop buffer and bodies that do not
  function automatic void loop_nest(gj_program prog, int unsigned depth, int unsigned body,
                                    int unsigned count, int unsigned first_reg);
    int unsigned at[3];
    for (int unsigned level = 0; level < depth; level++) begin
      prog.load_const(20 + level, count);
      at[level] = prog.bundle('{c_loop(level, 20 + level, 0)});
      void'(prog.bundle('{s_alui(SopAddi, first_reg + level, first_reg + level, 1)}));
    end
    for (int unsigned k = 0; k < body; k++)
      void'(prog.bundle('{s_alui(SopAddi, first_reg + 3, first_reg + 3, int'(k % 7) + 1)}));
    for (int level = int'(depth) - 1; level >= 0; level--) begin
      close_loop(prog, at[level], level, 20 + level);
      void'(prog.bundle('{s_alui(SopXori, first_reg + 4, first_reg + 3, level + 1)}));
    end
  endfunction

  task automatic case_loop_nest(gj_sys_env env);
    gj_run     run = new();
    gj_program prog = new(code_base(0));
    bit        reached;

    for (int unsigned r = 1; r < 16; r++) void'(prog.bundle('{s_movi(r, 0)}));
    for (int unsigned depth = 1; depth <= LoopLevels; depth++) begin
      loop_nest(prog, depth, 3, 3, 1);
      loop_nest(prog, depth, 40, 2, 6);
    end
    loop_nest(prog, 1, LoopBufBundles, 3, 11);
    set_areg(prog, 0, data_base(0));
    for (int unsigned r = 1; r < 16; r++) void'(prog.bundle('{m_mem(MemStw, r, 0, r - 1)}));
    void'(prog.bundle('{c_halt()}));
    run.add(0, prog);
    run.model_all(env.cfg);
    load_run(env, run);
    $display("cover: loop nests of depth 1 to 3, %0d bundles", run.models[0].bundles);
    start_run(env, run);
    wait_state(env, 0, StateHalted, 50000, reached);
    expect_halt(env, 0, ReasonHaltOp, 0, "loop nests");
    void'(compare_thread(env, 0, run.models[0]));
    compare_memory(env, run.models[0], data_base(0), data_base(0) + 64);
  endtask

  // Loops set up by MTCR of LSl, LEl and LCl, as a handler restores them, then read back
  task automatic case_loop_regs(gj_sys_env env);
    gj_run     run = new();
    gj_program prog = new(code_base(0));
    bit        reached;

    for (int unsigned r = 1; r < 19; r++) void'(prog.bundle('{s_movi(r, 0)}));
    for (int unsigned level = 0; level < LoopLevels; level++) begin
      int unsigned setup = prog.pc();
      int unsigned body_start = setup + 4 * 12;
      int unsigned body_end = body_start + 4 * 2;

      // Write start and end first, because writing a count above zero starts the level
      prog.load_const(20, body_start);
      prog.load_const(21, body_end);
      prog.load_const(22, 3 + level);
      void'(prog.bundle('{c_mtcr(20, CrLoopBase + 3 * level)}));
      void'(prog.bundle('{c_mtcr(21, CrLoopBase + 3 * level + 1)}));
      void'(prog.bundle('{c_mtcr(22, CrLoopBase + 3 * level + 2)}));
      if (prog.pc() != body_start) env.fail("loop register case: body placed at the wrong PC");

      // Count in two bundles of the body
      void'(prog.bundle('{s_alui(SopAddi, 1 + level, 1 + level, 1)}));
      void'(prog.bundle('{s_alui(SopAddi, 4 + level, 4 + level, 2)}));
    end

    // Read every loop register back and store it
    for (int unsigned level = 0; level < LoopLevels; level++)
      for (int unsigned field = 0; field < 3; field++)
        void'(prog.bundle('{c_mfcr(10 + 3 * level + field, CrLoopBase + 3 * level + field)}));
    set_areg(prog, 0, data_base(0));
    for (int unsigned r = 1; r < 19; r++) void'(prog.bundle('{m_mem(MemStw, r, 0, r - 1)}));
    void'(prog.bundle('{c_halt()}));
    run.add(0, prog);
    run.model_all(env.cfg);
    load_run(env, run);
    $display("cover: loops started by MTCR on %0d levels, %0d bundles", LoopLevels,
             run.models[0].bundles);
    start_run(env, run);
    wait_state(env, 0, StateHalted, 20000, reached);
    expect_halt(env, 0, ReasonHaltOp, 0, "loop register run");
    void'(compare_thread(env, 0, run.models[0]));
    compare_memory(env, run.models[0], data_base(0), data_base(0) + 4 * 18);
  endtask

  // Channel ends: poll BUSY low and compare STATUS
  task automatic dma_wait_status(gj_sys_env env, int unsigned channel, logic [4:0] expected,
                                 string what);
    logic [31:0] status;
    longint unsigned start = env.now();
    do begin
      env.clocks(20);
      reg_rd(env, dreg(channel, DmaStatus), status);
    end while (status[0] && env.now() - start < 100000);
    if (status[4:0] != expected)
      env.fail($sformatf("%s: channel %0d STATUS %b, expected %b", what, channel, status[4:0],
                         expected));
  endtask

  task automatic dma_program(gj_sys_env env, int unsigned channel, bit outbound,
                             logic [39:0] sys_addr, logic [31:0] local_addr, int unsigned length,
                             int unsigned rows, logic [31:0] extra = 0);
    reg_wr(env, dreg(channel, DmaSysLo), sys_addr[31:0]);
    reg_wr(env, dreg(channel, DmaSysHi), 32'(sys_addr[39:32]));
    reg_wr(env, dreg(channel, DmaLocal), local_addr);
    reg_wr(env, dreg(channel, DmaSize), {16'(rows), 16'(length)});
    reg_wr(env, dreg(channel, DmaSysStride), length);
    reg_wr(env, dreg(channel, DmaLocalStride), length);
    reg_wr(env, dreg(channel, DmaCtrl),
           DmaMaxLen16 | (outbound ? DmaOutbound : 32'h0) | extra | DmaStart);
  endtask

  // Decode and slave errors in both directions, aborts by APB and MTCR, and a refused descriptor
  task automatic case_dma_ends(gj_sys_env env, gj_cover_hooks hooks);
    int unsigned          bus = env.cfg.axi_data_bits / 8;
    int unsigned          channel = 4;
    int unsigned          length = 8 * bus;
    logic          [39:0] sys_base = 40'h00_0004_0000;
    logic          [31:0] local_base = 32'hc000;
    logic          [39:0] error_lo = sys_base + 2 * bus;
    logic          [39:0] error_hi = sys_base + 3 * bus - 1;
    gj_image              fill = new();
    byte unsigned         held   [$];
    byte unsigned         back   [$];
    logic          [31:0] status;
    gj_run                run = new();
    gj_program            prog = new(code_base(0));
    bit                   reached;

    fill.add_random(local_base, length, 61);
    load_image(env, fill);
    held = fill.bytes[0];
    for (int unsigned k = 0; k < length; k++) env.sys_poke(sys_base + k, 8'(k * 5 + 1));

    $display("cover: DMA inbound burst with a decode error");
    hooks.error_response(AxiDecErr);
    env.sys_errors(1'b1, error_lo, error_hi);
    dma_program(env, channel, 1'b0, sys_base, local_base, length, 1);
    dma_wait_status(env, channel, 5'b00100, "inbound decode error");
    env.read_data(local_base, length, back);
    for (int unsigned k = 0; k < length; k++) begin
      logic [39:0] sys_addr = sys_base + k;
      byte unsigned expected = (sys_addr >= error_lo && sys_addr <= error_hi) ? held[k] :
          8'(k * 5 + 1);
      if (back[k] !== expected) begin
        env.fail($sformatf("data %h after the decode error: %h, expected %h", local_base + k,
                           back[k], expected));
        break;
      end
    end

    $display("cover: DMA outbound bursts with a decode and a slave error");
    dma_program(env, channel, 1'b1, sys_base, local_base, length, 1);
    dma_wait_status(env, channel, 5'b00100, "outbound decode error");
    hooks.error_response(AxiSlvErr);
    dma_program(env, channel, 1'b1, sys_base, local_base, length, 1);
    dma_wait_status(env, channel, 5'b00100, "outbound slave error");
    env.sys_errors(1'b0, 0, 0);

    $display("cover: DMA refused descriptor");
    dma_program(env, channel, 1'b0, sys_base, local_base, 6, 1);
    dma_wait_status(env, channel, 5'b01000, "row length not a multiple of 4");

    $display("cover: DMA aborts through APB");
    for (int unsigned outbound = 0; outbound < 2; outbound++) begin
      dma_program(env, channel, outbound[0], sys_base, 32'h1_0000, 1024, 32);
      env.clocks(100);
      reg_rd(env, dreg(channel, DmaStatus), status);
      if (!status[0]) env.fail("channel not busy 100 cycles into a 32 KiB transfer");
      reg_wr(env, dreg(channel, DmaCtrl), 32'h2);
      dma_wait_status(env, channel, 5'b10000, outbound ? "outbound abort" : "inbound abort");
    end

    $display("cover: DMA abort by MTCR");
    mtcr_const(prog, CrDmaBase + 8 * channel, 32'h2);
    void'(prog.bundle('{c_halt()}));
    run.add(0, prog);
    run.model_all(env.cfg);
    load_run(env, run);
    dma_program(env, channel, 1'b0, sys_base, 32'h1_0000, 1024, 32);
    env.clocks(100);
    start_run(env, run);
    wait_state(env, 0, StateHalted, 5000, reached);
    expect_halt(env, 0, ReasonHaltOp, 0, "MTCR abort program");
    dma_wait_status(env, channel, 5'b10000, "abort by MTCR");
    void'(compare_thread(env, 0, run.models[0]));
  endtask

  // Host halt and soft reset of a thread whose loads are replaying
  task automatic case_stop_replays(gj_sys_env env);
    int unsigned        vb = env.cfg.vec_bits / 8;
    logic        [31:0] lines = 32'h2_0000;
    gj_run              run = new();
    bit                 reached;

    for (int unsigned t = 0; t < 2; t++)
      run.add(t, replay_program(env.cfg, t, lines + 32'(t * 16 * vb), data_base(t), 150, 4, 15));
    run.image.add_random(lines, 40 * vb, 71);
    run.model_all(env.cfg);
    load_run(env, run);

    for (int unsigned round = 0; round < 3; round++) begin
      $display("cover: host halt in replay traffic, round %0d", round);
      start_run(env, run);
      env.clocks(200 + 37 * round);
      run_cmd(env, 0, RunHalt);
      wait_state(env, 0, StateHalted, 2000, reached);
      expect_halt(env, 0, ReasonHost, 0, "halt in replay traffic");
      check_pc_at(env, 0, run.models[0], "halt in replay traffic");
      run_cmd(env, 0, RunResume);
      wait_halted(env, run.mask, 100000);
      for (int unsigned t = 0; t < 2; t++) begin
        expect_halt(env, t, ReasonHaltOp, 0, "run with a host halt");
        void'(compare_thread(env, t, run.models[t]));
        compare_memory(env, run.models[t], data_base(t), data_base(t) + vb);
      end

      $display("cover: soft reset in replay traffic, round %0d", round);
      start_run(env, run);
      env.clocks(200 + 37 * round);
      run_cmd(env, 0, RunSoftReset);
      wait_state(env, 0, StateHalted, 2000, reached);
      expect_halt(env, 0, ReasonSoftReset, 0, "soft reset in replay traffic");
      reg_expect(env, treg(0, RegPc), code_base(0), "PC after soft reset");
      wait_halted(env, 2'b10, 100000);
      env.trace_clear();
      start_thread(env, 0, 16'(code_base(0)));
      wait_halted(env, 2'b01, 100000);
      expect_halt(env, 0, ReasonHaltOp, 0, "run after a soft reset");
      void'(compare_thread(env, 0, run.models[0]));
      compare_memory(env, run.models[0], data_base(0), data_base(0) + vb);
    end
  endtask

  // Two loads to one register in consecutive bundles while another thread holds their bank
  task automatic case_load_pair(gj_sys_env env);
    int unsigned        vb = env.cfg.vec_bits / 8;
    logic        [31:0] lines = 32'h2_0000;
    gj_run              run = new();
    gj_program          prog = new(code_base(0));
    int unsigned        at;

    set_areg(prog, 0, lines + 32'(16 * vb) + 8);
    set_areg(prog, 1, lines + 32'(24 * vb) + 12);
    set_areg(prog, 2, data_base(0));
    void'(prog.bundle('{s_movi(6, 0), s_movi(7, 0, SlotS1)}));
    prog.load_const(3, 200);
    at = prog.bundle('{c_loop(0, 3, 0)});
    void'(prog.bundle('{m_mem(MemLdw, 5, 0, 0)}));
    void'(prog.bundle('{m_mem(MemLdw, 5, 1, 0)}));
    void'(prog.bundle('{s_alu(SopAdd, 6, 6, 5)}));
    void'(prog.bundle('{m_mem(MemLdv, 2, 0, 0), m_mem(MemLdv, 4, 1, 0, SlotM1)}));
    void'(prog.bundle('{s_alu(SopXor, 7, 7, 6)}));
    close_loop(prog, at, 0, 3);
    void'(prog.bundle('{v_alu(ValAdd, 3, 2, 4)}));
    void'(prog.bundle('{m_mem(MemStw, 6, 2, 0), m_mem(MemStw, 7, 2, 1, SlotM1)}));
    void'(prog.bundle('{m_mem(MemStv, 3, 2, 2)}));
    void'(prog.bundle('{c_halt()}));
    run.add(0, prog);
    run.add(1, replay_program(env.cfg, 1, lines, data_base(1), 150, 4, 15));
    run.image.add_random(lines, 40 * vb, 73);
    run.model_all(env.cfg);
    load_run(env, run);
    $display("cover: load pairs to one register against a bank hammer");
    start_run(env, run);
    wait_halted(env, run.mask, 100000);
    for (int unsigned t = 0; t < 2; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "load pair run");
      void'(compare_thread(env, t, run.models[t]));
      compare_memory(env, run.models[t], data_base(t), data_base(t) + 2 * vb);
    end
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_cover_cases;
    static task case_breakpoints(gj_sys_env env);
      gj_cover_tests_pkg::case_breakpoints(env);
    endtask

    static task case_dma_ends(gj_sys_env env, gj_cover_hooks hooks);
      gj_cover_tests_pkg::case_dma_ends(env, hooks);
    endtask

    static task case_load_pair(gj_sys_env env);
      gj_cover_tests_pkg::case_load_pair(env);
    endtask

    static task case_loop_nest(gj_sys_env env);
      gj_cover_tests_pkg::case_loop_nest(env);
    endtask

    static task case_loop_regs(gj_sys_env env);
      gj_cover_tests_pkg::case_loop_regs(env);
    endtask

    static task case_sem_sleep(gj_sys_env env);
      gj_cover_tests_pkg::case_sem_sleep(env);
    endtask

    static task case_stop_replays(gj_sys_env env);
      gj_cover_tests_pkg::case_stop_replays(env);
    endtask
  endclass

  task automatic run_cover_case(input string name, input gj_sys_env env,
                                input gj_cover_hooks hooks, input int seed, output bit known);
    known = 1'b1;
    $display("cover: case %s, seed %0d", name, seed);
    case (name)
      "cov_breakpoints": gj_cover_cases::case_breakpoints(env);
      "cov_sem_sleep":   gj_cover_cases::case_sem_sleep(env);
      "cov_loop_nest":   gj_cover_cases::case_loop_nest(env);
      "cov_loop_regs":   gj_cover_cases::case_loop_regs(env);
      "cov_dma_ends":    gj_cover_cases::case_dma_ends(env, hooks);
      "cov_stop_replays": gj_cover_cases::case_stop_replays(env);
      "cov_load_pair":   gj_cover_cases::case_load_pair(env);
      default:           known = 1'b0;
    endcase
  endtask

endpackage
