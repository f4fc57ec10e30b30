// Random run control

package gj_runctl_random_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;
  import gj_regs_tests_pkg::*;

  // Bounds of the testbench, in cycles
  localparam int unsigned DrainBound = 400;
  localparam int unsigned SettleCycles = 40;
  localparam int unsigned LandCycles = 100;
  localparam int unsigned FinishBound = 100_000;
  localparam int unsigned HangCycles = 20_000;

  // Bounds of the control chapter after W, the PREADY cycle of the write, and E, the first
  // cycle from W + 4 with the replay buffer empty
  localparam int unsigned HaltBound = 5;
  localparam int unsigned ResetBound = 6;
  localparam int unsigned ResetAfterEmpty = 2;
  localparam int unsigned EmptyFrom = 4;
  // A read samples STATUS in the cycle before the one that ends it, and the counter and the
  // port model meet at the same clock edge, so allow one cycle either way
  localparam int unsigned SampleSlack = 2;

  // Layout inside a thread's code and data areas
  localparam int unsigned VectorOffset = 32'h800;
  localparam int unsigned OutLine = 0;
  localparam int unsigned InLine = 8;
  localparam int unsigned MixLine = 16;
  localparam int unsigned LogLine = 24;
  localparam int unsigned BadLine = 44;
  localparam int unsigned ImageLines = 48;
  localparam int unsigned CounterLine = 56;
  localparam int unsigned Rounds = 4;
  localparam int unsigned TracedKinds = 5;

  // Command words
  localparam logic [31:0] CmdStart = 32'h01;
  localparam logic [31:0] CmdHalt = 32'h02;
  localparam logic [31:0] CmdResume = 32'h04;
  localparam logic [31:0] CmdStep = 32'h08;
  localparam logic [31:0] CmdReset = 32'h10;

  typedef enum int unsigned {
    ExpReset,
    ExpHalt,
    ExpStep,
    ExpSame,
    ExpRun,
    ExpIgnored
  } gj_expect_e;

  typedef int unsigned write_counts_t[TracedKinds][32];

  // Replay buffer state from the load-store unit's port
  virtual class gj_runctl_probe;
    pure virtual function bit replay_empty(int unsigned thread);
  endclass

  // Generator of the case's own, apart from the simulator's random streams
  class gj_runctl_rng;
    logic [31:0] x;

    function new(int unsigned seed);
      x = 32'h2545_f491 ^ (32'(seed) * 32'h9e37_79b9);
      if (x == 0) x = 32'h1;
    endfunction

    function int unsigned below(int unsigned n);
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      return n == 0 ? 0 : x % n;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // One thread's program, model and the driver's view of it
  class gj_runctl_thread;
    int unsigned         id;
    bit                  subject;
    bit                  with_ie;
    bit                  ends_in_fault;
    int unsigned         line;
    int unsigned         counts      [Rounds];
    logic         [31:0] vector_base;
    logic         [31:0] area;
    gj_program           prog;
    gj_ref_thread        model;
    logic         [15:0] final_pc;
    logic         [15:0] halt_pcs    [$];
    logic         [15:0] control_pcs [$];
    logic         [15:0] semtake_pcs [$];
    logic         [15:0] body_pcs    [$];

    // Driver state
    bit                  host_holds = 1'b0;
    bit                  break_on = 1'b0;
    logic         [15:0] break_pc = '0;
    logic         [15:0] break_pcs   [$];
    bit                  snap_valid = 1'b0;
    logic         [31:0] snap_bundles;
    int unsigned         snap_commits;
    longint unsigned     last_pulse = 0;
    longint unsigned     halted_at = 0;
    int unsigned         commands = 0;
    int unsigned         resets = 0;
    int unsigned         restarts = 0;
    int unsigned         outcomes    [6] = '{default: 0};

    // Model writes of each register after each traced bundle
    write_counts_t       model_writes[$];

    function new(int unsigned id);
      this.id = id;
    endfunction

    function bit is_control(logic [15:0] pc);
      foreach (control_pcs[i]) if (control_pcs[i] == pc) return 1'b1;
      return 1'b0;
    endfunction

    function bit is_semtake(logic [15:0] pc);
      foreach (semtake_pcs[i]) if (semtake_pcs[i] == pc) return 1'b1;
      return 1'b0;
    endfunction

    function bit was_break(logic [15:0] pc);
      foreach (break_pcs[i]) if (break_pcs[i] == pc) return 1'b1;
      return 1'b0;
    endfunction

    function bit is_halt(logic [15:0] pc);
      foreach (halt_pcs[i]) if (halt_pcs[i] == pc) return 1'b1;
      return 1'b0;
    endfunction

    // Handler PCs and handler registers stay out of every comparison
    function bit traced_pc(logic [15:0] pc);
      return !with_ie || pc < vector_base;
    endfunction

    function bit traced_reg(int kind, int unsigned idx);
      if (!with_ie) return 1'b1;
      if (kind == KindScalar && HandlerSkipRegs[idx]) return 1'b0;
      if (kind == KindAddr && idx < 8 && HandlerSkipAregs[idx]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Programs ---------------------------------------------------------------

  // Rounds of a counted loop with vector loads and stores on the shared hot bank, a
  // semaphore of the thread's own around a word log, and a barrier of the thread alone, so
  // that SEMGIVE and BARRIER are withdrawn while loads replay. Threads without interrupt
  // entry sleep on WAIT before each round, subjects meet a HALT halfway, and the run ends
  // with HALT or a misaligned load.
  function automatic void build_program(gj_cfg_t cfg, gj_runctl_thread th);
    gj_program   prog = new(code_base(th.id));
    int unsigned first = ThreadLines * th.id + HotLine + HotBank;
    int unsigned at;
    th.area = line_addr(cfg, first);
    th.vector_base = code_base(th.id) + VectorOffset;

    zero_scalars(prog);
    if (th.with_ie) begin
      handler_setup(prog, line_addr(cfg, first + CounterLine));
      enable_interrupts(prog);
    end
    set_areg(prog, 0, line_addr(cfg, first + OutLine));
    set_areg(prog, 1, line_addr(cfg, first + InLine));
    set_areg(prog, 2, line_addr(cfg, first + LogLine));
    set_areg(prog, 3, line_addr(cfg, first + MixLine));
    set_areg(prog, 4, line_addr(cfg, first + BadLine) + 2);
    prog.load_const(10, 32'd4);
    void'(prog.bundle('{m_mmov(2, 10), s_movi(1, int'(th.id + 1)), s_movi(2, 0, SlotS1)}));

    for (int unsigned r = 0; r < Rounds; r++) begin
      if (!th.with_ie) th.control_pcs.push_back(16'(prog.bundle('{c_imm(CopWait, 0)})));
      if (th.subject && r == Rounds / 2) th.halt_pcs.push_back(16'(prog.bundle('{c_halt()})));
      prog.load_const(3, th.counts[r]);
      at = prog.bundle('{c_loop(0, 3, 0)});
      th.body_pcs.push_back(16'(prog.bundle('{
          m_mem(MemLdv, 8, 1, 0, SlotM0), m_mem(MemStv, 9, 0, 0, SlotM1), s_alui(SopAddi, 1, 1, 3)
      })));
      th.semtake_pcs.push_back(16'(prog.bundle('{c_imm(CopSemtake, th.id)})));
      th.control_pcs.push_back(th.semtake_pcs[th.semtake_pcs.size()-1]);
      th.body_pcs.push_back(16'(prog.bundle('{s_alu(SopAdd, 2, 2, 1)})));
      th.body_pcs.push_back(16'(prog.bundle('{
          m_post(MemStwp, 2, 2, AmodLinear), m_mem(MemLdv, 10, 3, 0, SlotM1)
      })));
      th.control_pcs.push_back(16'(prog.bundle('{c_imm(CopSemgive, th.id)})));
      th.body_pcs.push_back(16'(prog.bundle('{v_alu(ValAdd, 9, 9, 8)})));
      th.body_pcs.push_back(16'(prog.bundle('{v_alu(ValXor, 9, 9, 10), s_alui(SopXori, 4, 2, 5)})));
      th.control_pcs.push_back(16'(prog.bundle('{c_imm(CopBarrier, 1 << th.id)})));
      close_loop(prog, at, 0, 3);
    end
    void'(prog.bundle('{m_mem(MemStv, 9, 0, 0), s_alu(SopAdd, 5, 4, 1)}));
    if (th.ends_in_fault) begin
      th.final_pc = 16'(prog.bundle('{m_mem(MemLdw, 20, 4, 0)}));
    end else begin
      th.final_pc = 16'(prog.bundle('{c_halt()}));
      th.halt_pcs.push_back(th.final_pc);
    end
    if (prog.pc() > th.vector_base) $fatal(1, "run-control program overruns its vectors");
    if (th.with_ie) begin
      while (prog.pc() < th.vector_base + 32 * th.line) void'(prog.bundle('{c_nop()}));
      handler(prog);
    end
    th.prog = prog;
  endfunction

  function automatic void thread_image(gj_cfg_t cfg, gj_runctl_thread th, gj_image image,
                                       int unsigned seed);
    image.add_random(th.area, ImageLines * vbytes(cfg), 977 * seed + th.id);
  endfunction

  // Run the model alone, through every WAIT and the HALT halfway
  function automatic void model_thread(gj_cfg_t cfg, gj_runctl_thread th, gj_image image);
    gj_ref_thread model = new(cfg, th.id);
    foreach (image.addr[i]) model.load_data(image.addr[i], image.bytes[i]);
    model.load_program(th.prog.base, th.prog.words);
    model.pc = 16'(th.prog.base);
    forever begin
      void'(model.run(200000));
      if (model.state == RunWaiting ||
          (model.state == RunHalted && model.pc_trace[model.pc_trace.size()-1] != th.final_pc))
        model.state = RunActive;
      else break;
    end
    $display("runctl: model thread %0d ran %0d bundles, state %0d, fault %0d at %h", th.id,
             model.bundles, model.state, model.fault, model.fault_pc);
    th.model = model;

    // Step a second copy to count the writes after every traced bundle
    model = new(cfg, th.id);
    foreach (image.addr[i]) model.load_data(image.addr[i], image.bytes[i]);
    model.load_program(th.prog.base, th.prog.words);
    model.pc = 16'(th.prog.base);
    th.model_writes.delete();
    while (model.bundles < th.model.bundles) begin
      write_counts_t counts;
      logic [15:0] here = model.pc;
      int unsigned traced = model.pc_trace.size();
      if (model.state != RunActive) model.state = RunActive;
      model.step();
      if (!th.traced_pc(here) || model.pc_trace.size() == traced) continue;
      for (int k = 0; k < TracedKinds; k++)
        for (int unsigned i = 0; i < 32; i++) counts[k][i] = model.trace[k][i].size();
      th.model_writes.push_back(counts);
    end
  endfunction

  // Driver services ----------------------------------------------------------

  task automatic status_of(input gj_sys_env env, input int unsigned thread,
                           output int unsigned state, output int unsigned reason,
                           output int unsigned cause, output logic [31:0] value);
    reg_rd(env, treg(thread, RegStatus), value);
    state  = value[1:0];
    cause  = value[6:4];
    reason = value[10:8];
  endtask

  function automatic int unsigned commits(gj_sys_env env, int unsigned thread);
    logic [15:0] pcs[$];
    env.trace_pcs(thread, pcs);
    return pcs.size();
  endfunction

  function automatic logic [15:0] last_commit(gj_sys_env env, int unsigned thread);
    logic [15:0] pcs[$];
    env.trace_pcs(thread, pcs);
    return pcs.size() == 0 ? 16'hffff : pcs[pcs.size()-1];
  endfunction

  function automatic string reason_name(int unsigned reason);
    case (reason)
      ReasonReset: return "reset";
      ReasonHost: return "host";
      ReasonFault: return "fault";
      ReasonBreak: return "breakpoint";
      ReasonStep: return "step";
      ReasonHaltOp: return "halt operation";
      ReasonSoftReset: return "soft reset";
      default: return $sformatf("reason %0d", reason);
    endcase
  endfunction

  function automatic string state_name(int unsigned state, int unsigned reason);
    case (state)
      StateHalted: return {"halted (", reason_name(reason), ")"};
      StateRunning: return "running";
      StateSleeping: return "sleeping";
      default: return "stopping";
    endcase
  endfunction

  function automatic string command_name(logic [31:0] command);
    string text = "";
    string names[5] = '{"start", "halt", "resume", "step", "soft reset"};
    for (int b = 4; b >= 0; b--) if (command[b]) text = {text, text == "" ? "" : "+", names[b]};
    return text == "" ? "zero" : text;
  endfunction

  // Remember the issue count of a thread seen halted
  task automatic take_snapshot(gj_sys_env env, gj_runctl_thread th);
    reg_rd(env, treg(th.id, RegPerfBundles), th.snap_bundles);
    th.snap_commits = commits(env, th.id);
    th.snap_valid   = 1'b1;
    th.halted_at    = env.now();
  endtask

  // A halted thread issues and commits nothing until the next command
  task automatic check_snapshot(gj_sys_env env, gj_runctl_thread th, string what);
    logic [31:0] bundles;
    if (!th.snap_valid) return;
    reg_rd(env, treg(th.id, RegPerfBundles), bundles);
    if (bundles != th.snap_bundles || commits(env, th.id) != th.snap_commits)
      env.fail($sformatf(
               "%s: thread %0d issued %0d and committed %0d bundles while halted",
               what,
               th.id,
               bundles - th.snap_bundles,
               commits(env, th.id) - th.snap_commits
               ));
  endtask

  // Checks of each command ----------------------------------------------------

  class gj_expectation;
    gj_expect_e  kind;
    int unsigned writes = 0;
    longint unsigned halt_at = 0;
    longint unsigned reset_at = 0;
    bit          acted = 1'b0;
    logic  [7:0] reasons = '0;
    int unsigned same_reason;
    int unsigned commits_at;
    logic [15:0] step_pc;
    longint unsigned written_at;
    string       what;
  endclass

  // Wait for the state that the rules give and check it, reporting the last status seen
  task automatic check_outcome(gj_sys_env env, gj_runctl_probe probe, gj_runctl_thread th,
                               gj_expectation exp, int unsigned seed);
    int unsigned     state;
    int unsigned     reason;
    int unsigned     cause;
    logic     [31:0] value;
    logic     [31:0] pc;
    bit              done = 1'b0;
    bit              late = 1'b0;
    bit              first = 1'b1;
    longint unsigned empty_at = 0;
    longint unsigned start = env.now();
    th.outcomes[int'(exp.kind)]++;

    case (exp.kind)
      ExpReset, ExpHalt, ExpStep: begin
        while (!done && env.now() - exp.written_at < DrainBound) begin
          longint unsigned bound;
          status_of(env, th.id, state, reason, cause, value);
          done = state == StateHalted && exp.reasons[reason];

          // A step that acts reads Running at once
          if (first && exp.writes == 1 && exp.kind == ExpStep && exp.acted &&
              state == StateHalted && !done)
            env.fail($sformatf("%s: thread %0d still halted (%s) at the first read after the step",
                               exp.what, th.id, reason_name(reason)));
          first = 1'b0;

          // Bounds of the chapter, once per command
          if (exp.kind == ExpReset && empty_at == 0 && env.now() >= exp.reset_at + EmptyFrom &&
              probe.replay_empty(th.id))
            empty_at = env.now();
          if (exp.kind == ExpReset)
            bound = empty_at == 0 ? 0 : (exp.reset_at + ResetBound > empty_at + ResetAfterEmpty ?
                                         exp.reset_at + ResetBound : empty_at + ResetAfterEmpty);
          else bound = exp.halt_at == 0 ? 0 : exp.halt_at + HaltBound;
          if (!done && !late && bound != 0 && env.now() > bound + 1 + SampleSlack &&
              (exp.kind == ExpReset || state != StateHalted)) begin
            late = 1'b1;
            env.fail($sformatf(
                     "%s: thread %0d STATUS %h (%s) in cycle %0d, past the bound of cycle %0d",
                     exp.what,
                     th.id,
                     value,
                     state_name(state, reason),
                     env.now() - 1,
                     bound
                     ));
          end
        end
        if (!done) begin
          env.fail($sformatf(
                   {"%s: thread %0d STATUS %h (state %0d, %s) %0d cycles after the write, ",
                    "expected halted with reasons %b"},
                   exp.what,
                   th.id,
                   value,
                   state,
                   reason_name(reason),
                   env.now() - exp.written_at,
                   exp.reasons
                   ));
          return;
        end
        take_snapshot(env, th);
      end
      ExpSame: begin
        env.clocks(SettleCycles);
        status_of(env, th.id, state, reason, cause, value);
        if (state != StateHalted || reason != exp.same_reason ||
            commits(env, th.id) != exp.commits_at)
          env.fail($sformatf(
                   {"%s: thread %0d STATUS %h (state %0d, %s) and %0d new bundles, ",
                    "expected to stay halted with reason %s"},
                   exp.what,
                   th.id,
                   value,
                   state,
                   reason_name(reason),
                   commits(env, th.id) - exp.commits_at,
                   reason_name(exp.same_reason)
                   ));
        else take_snapshot(env, th);
        return;
      end
      ExpRun: begin
        while (!done && env.now() - exp.written_at < DrainBound) begin
          status_of(env, th.id, state, reason, cause, value);
          done = state != StateHalted || commits(env, th.id) > exp.commits_at;
          if (first && exp.writes == 1 && !done)
            env.fail($sformatf("%s: thread %0d still halted (%s) at the first read after the write",
                               exp.what, th.id, reason_name(reason)));
          first = 1'b0;
        end
        if (!done) begin
          env.fail($sformatf(
                   "%s: thread %0d still halted (%s) with no new bundle %0d cycles after the write",
                   exp.what,
                   th.id,
                   reason_name(reason),
                   env.now() - exp.written_at
                   ));
          return;
        end

        // A halt written to a halted thread is not kept for the next run
        env.clocks(SettleCycles);
        status_of(env, th.id, state, reason, cause, value);
        if (state == StateHalted && reason == ReasonHost)
          env.fail($sformatf("%s: thread %0d halted by the host with no halt written since it ran",
                             exp.what, th.id));
        return;
      end
      default: begin
        env.clocks(SettleCycles);
        status_of(env, th.id, state, reason, cause, value);
        if (state == StateHalted && !(reason inside {ReasonFault, ReasonHaltOp, ReasonBreak}))
          env.fail($sformatf(
                   "%s: thread %0d halted (%s) after a command that must be ignored",
                   exp.what,
                   th.id,
                   reason_name(reason)
                   ));
        return;
      end
    endcase

    // Details of the halt reason
    reg_rd(env, treg(th.id, RegPc), pc);
    if (reason inside {ReasonFault, ReasonBreak, ReasonStep, ReasonHaltOp})
      reg_expect(env, treg(th.id, RegSysCause), 32'h1,
                 $sformatf("%s: thread %0d SYS_CAUSE bit 0 after a halt with reason %s", exp.what,
                           th.id, reason_name(reason)), 32'h1);
    case (reason)
      ReasonSoftReset: begin
        th.resets++;
        if (value[3]) env.fail($sformatf("%s: thread %0d IE still set after soft reset", exp.what,
                                         th.id));
        if (cause != 0)
          env.fail($sformatf("%s: thread %0d fault cause %0d after soft reset", exp.what, th.id,
                             cause));
        if (pc[15:0] != code_base(th.id))
          env.fail($sformatf("%s: thread %0d PC %h after soft reset, START_PC %h", exp.what,
                             th.id, pc, code_base(th.id)));
        if (th.last_pulse < exp.written_at)
          reg_expect(env, treg(th.id, RegIrqPending), 0,
                     $sformatf("%s: thread %0d IRQ_PENDING after soft reset", exp.what, th.id));
        reg_expect(env, treg(th.id, RegIrqEnable), 32'(1) << th.line,
                   $sformatf("%s: thread %0d IRQ_ENABLE after soft reset", exp.what, th.id));
        if (seed % 2 == 0 || th.resets % 3 == 0)
          for (int unsigned level = 0; level < LoopLevels; level++) begin
            dbg_read(env, th.id, ClassCtrl, 'h0a + 3 * level, 0, value);
            if (value != 0)
              env.fail($sformatf("%s: thread %0d LC%0d is %h after soft reset", exp.what, th.id,
                                 level, value));
          end
      end
      ReasonHaltOp: begin
        if (!th.is_halt(last_commit(env, th.id)))
          env.fail($sformatf("%s: thread %0d halted by HALT but its last bundle is at %h",
                             exp.what, th.id, last_commit(env, th.id)));
      end
      ReasonFault: begin
        if (cause != th.model.fault)
          env.fail($sformatf("%s: thread %0d fault cause %0d, model %0d", exp.what, th.id, cause,
                             th.model.fault));
        reg_expect(env, treg(th.id, RegFaultPc), 32'(th.model.fault_pc),
                   $sformatf("%s: thread %0d FAULT_PC", exp.what, th.id));
      end
      ReasonBreak: begin
        if (!th.was_break(pc[15:0]))
          env.fail($sformatf("%s: thread %0d breakpoint halt at PC %h, never a breakpoint",
                             exp.what, th.id, pc));
      end
      ReasonStep: begin
        if (exp.kind == ExpStep) begin
          logic [15:0] pcs[$];
          env.trace_pcs(th.id, pcs);
          if (pcs.size() != exp.commits_at + 1 || pcs[pcs.size()-1] != exp.step_pc)
            env.fail($sformatf(
                     "%s: thread %0d committed %0d bundles in a step from %h, the last at %h",
                     exp.what,
                     th.id,
                     pcs.size() - exp.commits_at,
                     exp.step_pc,
                     pcs.size() == 0 ? 16'hffff : pcs[pcs.size()-1]
                     ));
        end
      end
      default: ;
    endcase
    if (exp.kind == ExpStep && reason == ReasonHost && commits(env, th.id) != exp.commits_at)
      env.fail($sformatf("%s: thread %0d committed %0d bundles in a step, then halted for the host",
                         exp.what, th.id, commits(env, th.id) - exp.commits_at));
    if (exp.kind == ExpStep && reason == ReasonHaltOp && commits(env, th.id) != exp.commits_at + 1)
      env.fail($sformatf("%s: thread %0d stepped onto HALT and committed %0d bundles", exp.what,
                         th.id, commits(env, th.id) - exp.commits_at));
  endtask

  // Expected outcome after one more write, given the outcome so far
  function automatic void follow(gj_expectation exp, logic [31:0] command, longint unsigned at);
    if (command[4]) begin
      if (exp.kind != ExpReset) exp.reset_at = at;
      exp.kind    = ExpReset;
      exp.reasons = 8'(1) << ReasonSoftReset;
    end else if (command[1]) begin
      if (exp.kind inside {ExpRun, ExpIgnored}) begin
        exp.kind    = ExpHalt;
        exp.reasons = (8'(1) << ReasonHost) | (8'(1) << ReasonFault) | (8'(1) << ReasonHaltOp) |
            (8'(1) << ReasonBreak);
      end
      if (exp.kind inside {ExpHalt, ExpStep} && exp.halt_at == 0) exp.halt_at = at;

      // A halt that meets the step before its bundle issues, or asleep on its control
      // operation, stops it with reason host and no commit
      if (exp.kind == ExpStep) exp.reasons |= 8'(1) << ReasonHost;
    end
  endfunction

  // The driver ------------------------------------------------------------------

  class gj_runctl_driver;
    gj_sys_env       env;
    gj_runctl_probe  probe;
    gj_cfg_t         cfg;
    int unsigned     seed;
    gj_runctl_rng    rng;
    gj_runctl_thread threads[$];
    gj_runctl_thread subjects[$];
    gj_image         image;
    int unsigned     bursts = 0;
    int unsigned     writes = 0;
    int unsigned     pulses = 0;
    int unsigned     holds = 0;
    int unsigned     recoveries = 0;

    function new(gj_sys_env env, gj_runctl_probe probe, int unsigned seed);
      this.env  = env;
      this.probe = probe;
      this.cfg  = env.cfg;
      this.seed = seed;
      rng       = new(seed);
      image     = new();
    endfunction

    // One interrupt edge on a thread's line, in the background
    task pulse(gj_runctl_thread th, int unsigned delay);
      int unsigned width = 1 + rng.below(3);
      th.last_pulse = env.now() + delay + width + 4;
      pulses++;
      fork
        begin
          automatic gj_runctl_thread target = th;
          automatic int unsigned wait_cycles = delay;
          automatic int unsigned high = width;
          env.clocks(wait_cycles);
          env.irq_pulse(target.line, high);
        end
      join_none
    endtask

    // Give back a semaphore that the host holds, in the background
    task release_later(gj_runctl_thread th, int unsigned delay);
      th.host_holds = 1'b0;
      fork
        begin
          automatic gj_runctl_thread target = th;
          automatic int unsigned wait_cycles = delay;
          env.clocks(wait_cycles);
          reg_wr(env, RegSemBase + 16'(4 * target.id), 32'h0);
        end
      join_none
    endtask

    task write(gj_runctl_thread th, logic [31:0] command, gj_expectation exp);
      $display("runctl: cycle %0d thread %0d %s", env.now(), th.id, command_name(command));
      run_cmd(env, th.id, command);
      th.commands++;
      th.snap_valid = 1'b0;
      writes++;
      exp.what = {exp.what, exp.writes == 0 ? ": " : ", then ", command_name(command)};
      exp.writes++;
    endtask

    // Start from START_PC with the thread's data, semaphore and interrupt set-up as loaded
    task restart(gj_runctl_thread th, gj_expectation exp);
      gj_image fresh = new();
      while (env.now() - th.halted_at < LandCycles) env.clocks(10);
      check_snapshot(env, th, "before a restart");
      thread_image(cfg, th, fresh, seed);
      load_image(env, fresh);
      reg_wr(env, RegSemBase + 16'(4 * th.id), 32'h0);
      th.host_holds = 1'b0;
      reg_wr(env, treg(th.id, RegIrqEnable), 32'(1) << th.line);
      reg_wr(env, treg(th.id, RegVectorBase), th.vector_base);
      th.restarts++;
      exp.commits_at = commits(env, th.id);
      exp.written_at = env.now();
      write(th, CmdStart, exp);
    endtask

    // Pick a command for a thread in its present state and check its effect
    task burst();
      gj_runctl_thread th = subjects[rng.below(subjects.size())];
      gj_expectation   exp = new();
      int unsigned     state;
      int unsigned     reason;
      int unsigned     cause;
      logic     [31:0] value;
      logic     [31:0] pc;
      logic     [31:0] command;
      int unsigned     pick;
      bit              finished;
      bit              mark = 1'b0;
      int unsigned     errors_before = env.errors;

      bursts++;

      // Prefer a thread that runs, because commands meet drains and sleeps only there
      status_of(env, th.id, state, reason, cause, value);
      if (state == StateHalted && rng.chance(60)) th = subjects[rng.below(subjects.size())];

      // Clear the thread's halt event first, so that every halt of its own after the status
      // read raises it again
      reg_wr(env, treg(th.id, RegSysCause), 32'h1);
      status_of(env, th.id, state, reason, cause, value);
      $display("runctl: cycle %0d burst %0d, thread %0d %s", env.now(), bursts, th.id,
               state_name(state, reason));
      exp.commits_at = commits(env, th.id);
      exp.what = $sformatf("burst %0d", bursts);
      if (rng.chance(30)) pulse(th, rng.below(12));

      if (state == StateHalted) begin
        if (!th.snap_valid) take_snapshot(env, th);
        check_snapshot(env, th, exp.what);
        reg_rd(env, treg(th.id, RegPc), pc);
        finished = reason inside {ReasonSoftReset, ReasonReset, ReasonFault} ||
            (reason == ReasonHaltOp && last_commit(env, th.id) == th.final_pc);
        pick = rng.below(10);
        exp.same_reason = reason;
        if (finished) begin
          // Restart, reset again, or commands that change nothing
          case (pick)
            0, 1, 2, 3, 4, 5: begin
              command  = CmdStart;
              exp.kind = ExpRun;
              mark     = 1'b1;
            end
            6, 7: begin
              command     = rng.chance(70) ? CmdReset : CmdReset | CmdStart | CmdResume;
              exp.kind    = ExpReset;
              exp.reasons = 8'(1) << ReasonSoftReset;
            end
            8: begin
              command  = rng.chance(50) ? CmdHalt : CmdHalt | CmdStart;
              exp.kind = ExpSame;
            end
            default: begin
              command  = 32'h0;
              exp.kind = ExpSame;
            end
          endcase
        end else begin
          case (pick)
            0, 1, 2: begin
              command  = rng.chance(60) ? CmdResume : CmdResume | CmdStart;
              exp.kind = ExpRun;
            end
            3, 4, 5: begin
              command = rng.chance(60) ? CmdStep : CmdStep | CmdResume | CmdStart;
              exp.kind = ExpStep;
              exp.step_pc = pc[15:0];
              exp.reasons = (8'(1) << ReasonStep) | (8'(1) << ReasonFault) |
                  (8'(1) << ReasonHaltOp);

              // A step onto a control operation sleeps until the operation can complete, so
              // free its semaphore or raise its line a little later
              if (th.is_control(pc[15:0])) begin
                if (th.is_semtake(pc[15:0]) && th.host_holds) release_later(th, rng.below(40));
                if (!th.with_ie) pulse(th, rng.below(40));
              end
            end
            6, 7: begin
              command     = rng.chance(60) ? CmdReset : CmdReset | CmdHalt | CmdStep;
              exp.kind    = ExpReset;
              exp.reasons = 8'(1) << ReasonSoftReset;
            end
            8: begin
              command  = rng.chance(50) ? CmdHalt : CmdHalt | CmdResume | CmdStep;
              exp.kind = ExpSame;
            end
            default: begin
              command  = 32'h0;
              exp.kind = ExpSame;
            end
          endcase
        end
      end else begin
        pick = rng.below(10);
        case (pick)
          0, 1, 2, 3: begin
            command     = rng.chance(60) ? CmdHalt : CmdHalt | CmdResume | CmdStep | CmdStart;
            exp.kind    = ExpHalt;
            exp.reasons = (8'(1) << ReasonHost) | (8'(1) << ReasonFault) |
                (8'(1) << ReasonHaltOp) | (8'(1) << ReasonBreak);
          end
          4, 5, 6: begin
            command     = rng.chance(60) ? CmdReset : CmdReset | CmdHalt | CmdStart;
            exp.kind    = ExpReset;
            exp.reasons = 8'(1) << ReasonSoftReset;
          end
          7: begin
            command  = 32'h0;
            exp.kind = ExpIgnored;
          end
          default: begin
            // Start, resume and step reach a running thread only while it sleeps on a
            // semaphore that the host holds, because a thread that halts itself just before
            // the write would take them
            reg_rd(env, treg(th.id, RegPc), pc);
            if (state == StateSleeping && th.host_holds && th.is_semtake(pc[15:0])) begin
              case (rng.below(3))
                0: command = CmdStart;
                1: command = CmdResume;
                default: command = CmdStep;
              endcase
              exp.kind = ExpIgnored;
            end else begin
              command     = CmdHalt;
              exp.kind    = ExpHalt;
              exp.reasons = (8'(1) << ReasonHost) | (8'(1) << ReasonFault) |
                  (8'(1) << ReasonHaltOp) | (8'(1) << ReasonBreak);
            end
          end
        endcase
      end

      exp.written_at = env.now();
      if (mark) restart(th, exp);
      else write(th, command, exp);
      case (exp.kind)
        ExpReset: exp.reset_at = env.now();
        ExpHalt: exp.halt_at = env.now();
        ExpStep, ExpRun: exp.acted = 1'b1;
        default: ;
      endcase

      // Follow with halts and soft resets inside the drain
      for (int unsigned k = 0; k < 2 && rng.chance(35); k++) begin
        logic [31:0] next;
        env.clocks(rng.below(9));
        case (rng.below(5))
          0, 1: next = CmdHalt;
          2: next = CmdReset;
          3: next = CmdHalt | CmdResume;
          default: next = CmdReset | CmdStart;
        endcase
        if (exp.kind == ExpStep && next[1] && !next[4]) next = CmdHalt;
        write(th, next, exp);
        follow(exp, next, env.now());
      end
      check_outcome(env, probe, th, exp, seed);
      if (env.errors != errors_before) recover(th);
    endtask

    // Bring a thread that missed its expected state back to Halted, so that the next bursts
    // start from a known state
    task recover(gj_runctl_thread th);
      int unsigned state;
      int unsigned reason;
      int unsigned cause;
      logic [31:0] value;
      for (int unsigned attempt = 0; attempt < 4; attempt++) begin
        longint unsigned start = env.now();
        logic [31:0] command = attempt % 2 == 0 ? CmdReset : CmdHalt;
        status_of(env, th.id, state, reason, cause, value);
        if (state == StateHalted) break;
        $display("runctl: cycle %0d thread %0d %s, recover by %s", env.now(), th.id,
                 state_name(state, reason), command_name(command));
        run_cmd(env, th.id, command);
        th.commands++;
        writes++;
        recoveries++;
        do status_of(env, th.id, state, reason, cause, value);
        while (state != StateHalted && env.now() - start < DrainBound);
      end
      if (state == StateHalted) take_snapshot(env, th);
      else $display("runctl: thread %0d could not be brought to a halt", th.id);
    endtask

    // Host actions between bursts
    task host_actions();
      gj_runctl_thread th = threads[rng.below(threads.size())];
      logic [31:0] value;
      case (rng.below(8))
        0, 1: begin
          if (!th.host_holds) begin
            reg_rd(env, RegSemBase + 16'(4 * th.id), value);
            // A taken flag belongs to the thread, which gives it back itself
            if (value[0] == 1'b0) begin
              th.host_holds = 1'b1;
              holds++;
            end
          end else begin
            reg_wr(env, RegSemBase + 16'(4 * th.id), 32'h0);
            th.host_holds = 1'b0;
          end
        end
        2: if (!th.with_ie) reg_wr(env, treg(th.id, RegIrqPending), 32'(1) << th.line);
        3, 4: pulse(th, rng.below(20));
        5: if (th.subject) begin
          th.break_on = !th.break_on;
          th.break_pc = rng.chance(20) ? th.halt_pcs[rng.below(th.halt_pcs.size())] :
              th.body_pcs[rng.below(th.body_pcs.size())];
          if (th.break_on) th.break_pcs.push_back(th.break_pc);
          reg_wr(env, treg(th.id, RegBreakBase), 32'(th.break_pc));
          reg_wr(env, treg(th.id, RegBreakBase + 16'h4), 32'(th.break_on));
        end
        default: ;
      endcase
    endtask

    // Leave every thread free to run to its end, then wait for it
    task finish();
      longint unsigned start = env.now();
      longint unsigned progress_at[MaxThreads];
      int unsigned     progress[MaxThreads];
      bit              given_up[MaxThreads];
      bit all_done = 1'b0;
      foreach (threads[i]) begin
        progress_at[i] = start;
        progress[i]    = commits(env, threads[i].id);
        given_up[i]    = 1'b0;
      end
      foreach (threads[i]) begin
        gj_runctl_thread th = threads[i];
        if (th.host_holds) reg_wr(env, RegSemBase + 16'(4 * th.id), 32'h0);
        th.host_holds = 1'b0;
        if (th.break_on) reg_wr(env, treg(th.id, RegBreakBase + 16'h4), 0);
        th.break_on = 1'b0;
      end
      while (!all_done) begin
        all_done = 1'b1;
        foreach (threads[i]) begin
          gj_runctl_thread th = threads[i];
          int unsigned state;
          int unsigned reason;
          int unsigned cause;
          logic [31:0] value;
          if (given_up[i]) continue;
          status_of(env, th.id, state, reason, cause, value);
          if (state == StateHalted && (reason == ReasonFault ||
                                       (reason == ReasonHaltOp &&
                                        last_commit(env, th.id) == th.final_pc)))
            continue;
          all_done = 1'b0;
          if (commits(env, th.id) != progress[i]) begin
            progress[i]    = commits(env, th.id);
            progress_at[i] = env.now();
          end else if (env.now() - progress_at[i] > HangCycles) begin
            logic [31:0] pc;
            reg_rd(env, treg(th.id, RegPc), pc);
            env.fail($sformatf("thread %0d hangs: %s at PC %h with no commit for %0d cycles",
                               th.id, state_name(state, reason), pc, HangCycles));
            if (th.subject && state != StateHalted) begin
              recover(th);
              progress_at[i] = env.now();
            end else begin
              given_up[i] = 1'b1;
            end
            continue;
          end
          if (state != StateHalted) begin
            if (!th.with_ie && state == StateSleeping) pulse(th, 0);
            continue;
          end
          if (!th.subject) begin
            env.fail($sformatf("thread %0d received no command but halted with %s", th.id,
                               reason_name(reason)));
            given_up[i] = 1'b1;
            continue;
          end
          if (reason inside {ReasonSoftReset, ReasonReset}) begin
            gj_expectation exp = new();
            $display("runctl: cycle %0d thread %0d start after soft reset", env.now(), th.id);
            if (!th.snap_valid) take_snapshot(env, th);
            exp.what = "final start";
            restart(th, exp);
          end else begin
            $display("runctl: cycle %0d thread %0d resume (%s)", env.now(), th.id,
                     reason_name(reason));
            if (!th.snap_valid) take_snapshot(env, th);
            check_snapshot(env, th, "before the final resume");
            run_cmd(env, th.id, CmdResume);
            th.snap_valid = 1'b0;
          end
        end
        if (env.now() - start > FinishBound) begin
          env.fail($sformatf("threads did not finish within %0d cycles of the last command",
                             FinishBound));
          return;
        end
        env.clocks(60);
      end
      $display("runctl: every thread finished %0d cycles after the last command",
               env.now() - start);
    endtask
  endclass

  // Comparison with the model ------------------------------------------------

  // Split a thread's commits into runs at each commit of START_PC. Every run cut off by a
  // restart is a prefix of the model's run, the last run is all of it, and each run wrote
  // exactly what the model writes in that prefix.
  task automatic compare_runs(gj_sys_env env, gj_runctl_thread th);
    logic        [15:0] pcs_all [$];
    logic        [15:0] expected[$];
    int unsigned        lengths [$];
    int unsigned        mismatches = 0;
    string              names   [TracedKinds] = '{"R", "P", "A", "M", "V"};
    logic        [15:0] start_pc = 16'(code_base(th.id));

    env.trace_pcs(th.id, pcs_all);
    foreach (th.model.pc_trace[i])
      if (th.traced_pc(th.model.pc_trace[i])) expected.push_back(th.model.pc_trace[i]);

    // Commit order, run by run
    foreach (pcs_all[i]) begin
      if (!th.traced_pc(pcs_all[i])) continue;
      if (pcs_all[i] == start_pc || lengths.size() == 0) lengths.push_back(0);
      if (lengths[lengths.size()-1] < expected.size() &&
          pcs_all[i] !== expected[lengths[lengths.size()-1]]) begin
        mismatches++;
        if (mismatches <= 4)
          env.fail($sformatf("thread %0d run %0d bundle %0d at PC %h, model %h", th.id,
                             lengths.size(), lengths[lengths.size()-1], pcs_all[i],
                             expected[lengths[lengths.size()-1]]));
      end
      lengths[lengths.size()-1]++;
    end
    foreach (lengths[s])
      if (lengths[s] > expected.size() ||
          (s == lengths.size() - 1 && lengths[s] != expected.size())) begin
        mismatches++;
        env.fail($sformatf("thread %0d run %0d of %0d committed %0d bundles, model %0d", th.id,
                           s + 1, lengths.size(), lengths[s], expected.size()));
      end
    if (mismatches != 0) begin
      $display("runctl: thread %0d runs %p, register writes not compared", th.id, lengths);
      return;
    end

    // Register writes, per register in program order, run by run
    for (int k = 0; k < TracedKinds; k++)
      for (int unsigned i = 0; i < 32; i++) begin
        vec_t        values[$];
        int unsigned used = 0;
        if (!th.traced_reg(k, i)) continue;
        env.trace_writes(th.id, gj_kind_e'(k), i, values);
        foreach (lengths[s]) begin
          int unsigned n = lengths[s] == 0 ? 0 : th.model_writes[lengths[s]-1][k][i];
          if (used + n > values.size()) begin
            mismatches++;
            env.fail($sformatf("thread %0d run %0d wrote %s%0d %0d times, model %0d", th.id,
                               s + 1, names[k], i, values.size() - used, n));
            break;
          end
          for (int unsigned w = 0; w < n; w++)
            if (values[used+w] !== th.model.trace[k][i][w]) begin
              mismatches++;
              env.fail($sformatf("thread %0d run %0d %s%0d write %0d: %h, model %h", th.id, s + 1,
                                 names[k], i, w, values[used+w], th.model.trace[k][i][w]));
              break;
            end
          used += n;
        end
        if (used < values.size()) begin
          mismatches++;
          env.fail($sformatf("thread %0d wrote %s%0d %0d times, the model's runs %0d", th.id,
                             names[k], i, values.size(), used));
        end
      end
    $display("runctl: thread %0d compared, runs of %p bundles, %0d mismatches", th.id, lengths,
             mismatches);
  endtask

  // The case ------------------------------------------------------------------

  task automatic case_random(gj_sys_env env, gj_runctl_probe probe, int unsigned seed);
    gj_runctl_driver driver = new(env, probe, seed);
    int unsigned     threads = env.cfg.threads;
    int unsigned     bystander;
    int unsigned     count;
    gj_run           run = new();

    if (!$value$plusargs("runctl_bursts=%d", count)) count = 60;
    bystander = driver.rng.below(threads);

    // Programs, images and models
    for (int unsigned t = 0; t < threads; t++) begin
      gj_runctl_thread th = new(t);
      th.subject       = t != bystander;
      th.with_ie       = driver.rng.chance(50);
      th.ends_in_fault = driver.rng.chance(35);
      th.line          = 2 + 3 * t + driver.rng.below(3);
      foreach (th.counts[r]) th.counts[r] = 6 + driver.rng.below(30);
      build_program(env.cfg, th);
      thread_image(env.cfg, th, driver.image, seed);
      driver.threads.push_back(th);
      if (th.subject) driver.subjects.push_back(th);
      run.add(t, th.prog);
      $display("runctl: thread %0d %s, %s, line %0d, ends in %s, counts %p", t,
               th.subject ? "takes commands" : "takes no command",
               th.with_ie ? "interrupts entered" : "WAIT woken by its line", th.line,
               th.ends_in_fault ? "a fault" : "HALT", th.counts);
    end
    foreach (driver.threads[i]) model_thread(env.cfg, driver.threads[i], driver.image);
    foreach (driver.threads[i]) begin
      gj_runctl_thread th = driver.threads[i];
      if (th.model.state != (th.ends_in_fault ? RunFaulted : RunHalted))
        env.fail($sformatf("model thread %0d ends in state %0d", th.id, th.model.state));
    end

    // Load and start everything
    load_run(env, run);
    load_image(env, driver.image);
    foreach (driver.threads[i]) begin
      gj_runctl_thread th = driver.threads[i];
      reg_wr(env, treg(th.id, RegIrqEnable), 32'(1) << th.line);
      reg_wr(env, treg(th.id, RegVectorBase), th.vector_base);
    end
    start_run(env, run);

    // Random bursts with host actions between them
    for (int unsigned b = 0; b < count; b++) begin
      env.clocks(driver.rng.below(100));
      repeat (driver.rng.below(3)) driver.host_actions();
      driver.burst();
      if (env.errors > 30) break;
    end
    $display("runctl: %0d bursts, %0d RUN_CTRL writes, %0d interrupt pulses, %0d semaphore holds",
             driver.bursts, driver.writes, driver.pulses, driver.holds);
    $display("runctl: %0d recoveries after a missed state", driver.recoveries);
    driver.finish();
    env.clocks(LandCycles);

    // Final state and results
    foreach (driver.threads[i]) begin
      gj_runctl_thread th = driver.threads[i];
      string counts = "";
      foreach (th.outcomes[k]) begin
        gj_expect_e kind = gj_expect_e'(k);
        counts = {counts, $sformatf(" %s %0d", kind.name(), th.outcomes[k])};
      end
      $display("runctl: thread %0d took %0d commands, %0d soft resets, %0d restarts;%s", th.id,
               th.commands, th.resets, th.restarts, counts);
      if (th.ends_in_fault) begin
        expect_halt(env, th.id, ReasonFault, th.model.fault, "end of run");
        reg_expect(env, treg(th.id, RegFaultPc), 32'(th.model.fault_pc), "FAULT_PC at the end");
      end else begin
        expect_halt(env, th.id, ReasonHaltOp, 0, "end of run");
      end
      if (!th.subject && th.commands != 0)
        env.fail($sformatf("thread %0d took commands but was meant to take none", th.id));
      compare_runs(env, th);
      compare_memory(env, th.model, th.area, th.area + ImageLines * vbytes(env.cfg),
                     driver.image);
    end
    for (int unsigned t = 0; t < threads; t++) begin
      reg_wr(env, treg(t, RegIrqEnable), 0);
      reg_wr(env, treg(t, RegBreakBase + 16'h4), 0);
    end
  endtask

  class gj_runctl_cases;
    static task case_random(gj_sys_env env, gj_runctl_probe probe, int unsigned seed);
      gj_runctl_random_pkg::case_random(env, probe, seed);
    endtask
  endclass

  // Case by name
  task automatic run_runctl_case(input string name, input gj_sys_env env,
                                 input gj_runctl_probe probe, input int unsigned seed,
                                 output bit known);
    known = 1'b1;
    case (name)
      "randctl_commands": gj_runctl_cases::case_random(env, probe, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
