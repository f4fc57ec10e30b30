// Run-control cases

package gj_runctl_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;

  localparam int unsigned StateStopping = 2;

  typedef byte unsigned bytes_t[$];
  localparam logic [15:0] RegBreakCtrl = 16'h104;

  // Bounds of the control chapter, in cycles after the write's PREADY cycle W
  localparam int unsigned HaltBound = 5;
  localparam int unsigned ResetBound = 6;
  localparam int unsigned ReplayBound = 2;
  localparam int unsigned ReplayFrom = 4;

  localparam int unsigned SettleLimit = 3000;
  localparam int unsigned SemLine = 3;
  localparam int unsigned IrqLine = 5;
  localparam logic [31:0] VectorBase = 32'h0800;

  // Views of the control unit
  virtual class gj_runctl_probe;
    pure virtual function logic [1:0] state(int unsigned thread);
    pure virtual function bit command(int unsigned thread);
    pure virtual function bit withdraw(int unsigned thread);
    pure virtual function bit halt_event(int unsigned thread);
    pure virtual function bit replay_empty(int unsigned thread);
  endclass

  // One thread's state, command strobe, withdraws, halt events and replay state, cycle by cycle
  class gj_runctl_log;
    logic [1:0] states   [$];
    bit         commands [$];
    bit         withdraws[$];
    bit         events   [$];
    bit         empties  [$];
    bit         stop = 1'b0;

    // Index of the last command strobe, or -1
    function int last_command();
      for (int i = commands.size() - 1; i >= 0; i--) if (commands[i]) return i;
      return -1;
    endfunction

    function int first_after(int from, bit flags[$]);
      for (int i = (from < 0) ? 0 : from; i < flags.size(); i++) if (flags[i]) return i;
      return -1;
    endfunction

    // Start of the run of Stopping cycles that holds cycle at, or -1
    function int stop_start(int at);
      int i = at;
      if (at < 0 || at >= states.size() || states[at] != 2'(StateStopping)) return -1;
      while (i > 0 && states[i-1] == 2'(StateStopping)) i--;
      return i;
    endfunction
  endclass

  task automatic record(gj_sys_env env, gj_runctl_probe probe, int unsigned thread,
                        gj_runctl_log log);
    while (!log.stop) begin
      env.clocks(1);
      log.states.push_back(probe.state(thread));
      log.commands.push_back(probe.command(thread));
      log.withdraws.push_back(probe.withdraw(thread));
      log.events.push_back(probe.halt_event(thread));
      log.empties.push_back(probe.replay_empty(thread));
    end
  endtask

  // Wait, cycle by cycle, until the thread has read Halted for a while
  task automatic settle(gj_sys_env env, gj_runctl_probe probe, int unsigned thread, string what);
    int unsigned halted = 0;
    for (int unsigned c = 0; c < SettleLimit; c++) begin
      env.clocks(1);
      halted = (probe.state(thread) == 2'(StateHalted)) ? halted + 1 : 0;
      if (halted == 8) return;
    end
    env.fail($sformatf("%s: thread %0d not halted after %0d cycles", what, thread, SettleLimit));
  endtask

  // Write a command while recording, then wait for the halt
  task automatic command_logged(gj_sys_env env, gj_runctl_probe probe, int unsigned thread,
                                logic [31:0] command, gj_runctl_log log, string what);
    fork
      record(env, probe, thread, log);
      begin
        run_cmd(env, thread, command);
        settle(env, probe, thread, what);
        log.stop = 1'b1;
      end
    join
  endtask

  // Check the chapter's bound: Halted from W + bound, or from E + 2 for a soft reset
  function automatic void check_bound(gj_sys_env env, gj_runctl_log log, int w, bit reset,
                                      string what);
    int limit = w + (reset ? ResetBound : HaltBound);
    if (w < 0) begin
      env.fail($sformatf("%s: no RUN_CTRL write seen", what));
      return;
    end
    if (reset) begin
      int empty = -1;
      for (int i = w + ReplayFrom; i < log.empties.size(); i++) begin
        if (log.empties[i]) begin
          empty = i;
          break;
        end
      end
      if (empty >= 0 && empty + ReplayBound > limit) limit = empty + ReplayBound;
    end
    if (limit >= log.states.size()) begin
      env.fail($sformatf("%s: record ends at %0d before the bound %0d", what, log.states.size(),
                         limit));
      return;
    end
    for (int i = limit; i < log.states.size(); i++) begin
      if (log.states[i] != 2'(StateHalted)) begin
        env.fail($sformatf("%s: state %0d at W + %0d, past the bound W + %0d", what,
                           log.states[i], i - w, limit - w));
        return;
      end
    end
  endfunction

  task automatic expect_reg(gj_sys_env env, int unsigned thread, logic [15:0] offset,
                            logic [31:0] expected, string what, logic [31:0] mask = '1);
    reg_expect(env, treg(thread, offset), expected, what, mask);
  endtask

  // Status after a soft reset: PC at START_PC, interrupts off, nothing pending, no fault cause
  task automatic expect_reset_state(gj_sys_env env, int unsigned thread, logic [31:0] start_pc,
                                    string what);
    expect_halt(env, thread, ReasonSoftReset, 0, what);
    expect_reg(env, thread, RegPc, start_pc, {what, ": PC"});
    expect_reg(env, thread, RegStatus, 0, {what, ": interrupt enable"}, 32'h8);
    expect_reg(env, thread, RegIrqPending, 0, {what, ": IRQ_PENDING"});
  endtask

  function automatic string bits_text(bit hit[], int unsigned count);
    string text = "";
    for (int unsigned i = 0; i < count; i++) text = {text, hit[i] ? "1" : "0"};
    return text;
  endfunction

  // Require every drain position from first to count - 1 to have been hit
  function automatic void check_positions(gj_sys_env env, bit hit[], int unsigned count,
                                          string what, int unsigned first = 0);
    for (int unsigned i = first; i < count; i++)
      if (!hit[i])
        env.fail($sformatf("%s: no write landed at drain position %0d (hit %s)", what, i,
                           bits_text(hit, count)));
    $display("runctl: %s: drain positions hit %s", what, bits_text(hit, count));
  endfunction

  typedef enum int unsigned {
    OpSemTake,
    OpSemGive,
    OpBarrier,
    OpWait
  } sync_op_e;

  // Straight run into one control operation that is withdrawn, then a marker store and HALT
  function automatic gj_program sync_program(gj_cfg_t cfg, sync_op_e op, output int unsigned op_pc);
    gj_program   prog = new(code_base(0));
    int unsigned vb = cfg.vec_bits / 8;
    set_areg(prog, 0, data_base(0));
    set_areg(prog, 1, data_base(0) + 32'h100);
    set_areg(prog, 2, data_base(0) + 32'h100 + 8 * vb);
    void'(prog.bundle('{s_movi(1, 5)}));
    for (int unsigned i = 0; i < 8; i++) void'(prog.bundle('{s_alui(SopAddi, 1, 1, 1)}));
    unique case (op)
      OpSemTake: op_pc = prog.bundle('{c_imm(CopSemtake, SemLine)});
      OpBarrier: op_pc = prog.bundle('{c_imm(CopBarrier, 2)});
      OpWait:    op_pc = prog.bundle('{c_imm(CopWait, 0)});
      default: begin
        // Two loads on one bank, so that one waits in the replay buffer at the SEMGIVE
        void'(prog.bundle('{m_mem(MemLdv, 0, 1, 0, SlotM0), m_mem(MemLdv, 1, 2, 0, SlotM1)}));
        op_pc = prog.bundle('{c_imm(CopSemgive, SemLine)});
      end
    endcase
    void'(prog.bundle('{s_movi(2, 7)}));
    void'(prog.bundle('{m_mem(MemStw, 2, 0, 0), m_mem(MemStw, 1, 0, 4, SlotM1)}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  function automatic bytes_t zero_bytes(int unsigned count);
    bytes_t bytes;
    repeat (count) bytes.push_back(8'h00);
    return bytes;
  endfunction

  // Data of the loads in front of a SEMGIVE
  function automatic gj_image zero_image(gj_cfg_t cfg);
    gj_image      image = new();
    byte unsigned bytes[$];
    for (int unsigned i = 0; i < 9 * cfg.vec_bits / 8; i++) bytes.push_back(8'(i));
    image.add(data_base(0) + 32'h100, bytes);
    return image;
  endfunction

  // The partner of the barrier: arrive with thread 0, then halt
  function automatic gj_program partner_program();
    gj_program prog = new(code_base(1));
    void'(prog.bundle('{c_imm(CopBarrier, 1)}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Hold the thread's operation back, or let it through
  task automatic block(gj_sys_env env, sync_op_e op);
    if (op == OpSemTake) reg_wr(env, RegSemBase + 16'(4 * SemLine), 1);
    if (op == OpWait) reg_wr(env, treg(0, RegIrqPending), 32'hffff_ffff);
  endtask

  task automatic unblock(gj_sys_env env, sync_op_e op);
    if (op == OpSemTake) reg_wr(env, RegSemBase + 16'(4 * SemLine), 0);
    if (op == OpBarrier) start_thread(env, 1, 16'(code_base(1)));
    if (op == OpWait) env.irq_pulse(IrqLine, 1);
  endtask

  // Halt and soft reset landing in every cycle around a withdrawn control operation
  task automatic case_withdraw(gj_sys_env env, gj_runctl_probe probe);
    string names[4] = '{"SEMTAKE", "SEMGIVE", "BARRIER", "WAIT"};
    for (int unsigned o = 0; o < 4; o++) begin
      sync_op_e op = sync_op_e'(o);
      for (int unsigned r = 0; r < 2; r++) begin
        bit          reset = r == 1;
        string       what = $sformatf("%s %s", reset ? "soft reset" : "halt", names[o]);
        bit          hit[] = new[4];
        int unsigned asleep = 0;
        int unsigned to_withdraw = 0;
        int unsigned first_delay;
        int unsigned op_pc;
        gj_program   prog = sync_program(env.cfg, op, op_pc);
        gj_image     image = zero_image(env.cfg);
        gj_ref_thread model = model_alone(env.cfg, 0, prog, image);
        model_continue(model);
        env.load_program(prog);
        load_image(env, image);
        if (op == OpBarrier) env.load_program(partner_program());
        reg_wr(env, treg(0, RegIrqEnable), 32'(1) << IrqLine);

        // Time the run from the start write to the withdraw, then sweep the write around it
        block(env, op);
        start_thread(env, 0, 16'(code_base(0)));
        for (int unsigned c = 0; c < SettleLimit && !probe.withdraw(0); c++) begin
          env.clocks(1);
          to_withdraw = c;
        end
        run_cmd(env, 0, RunSoftReset);
        settle(env, probe, 0, what);
        $display("runctl: %s: withdraw %0d cycles after the start", what, to_withdraw);
        first_delay = (to_withdraw > 10) ? to_withdraw - 10 : 0;
        for (int unsigned d = first_delay; d < to_withdraw + 6; d++) begin
          gj_runctl_log log = new();
          int           w;
          int           j;
          block(env, op);
          env.trace_clear();
          start_thread(env, 0, 16'(code_base(0)));
          env.clocks(d);
          command_logged(env, probe, 0, reset ? RunSoftReset : RunHalt, log, what);
          w = log.last_command();
          $display("runctl: %s, delay %0d: write in state %0d", what, d,
                   (w >= 0) ? log.states[w] : 2'(0));
          check_bound(env, log, w, reset, what);
          if (w >= 0 && log.states[w] == 2'(StateSleeping)) asleep++;
          j = log.first_after(w, log.withdraws);
          if (w >= 0 && j >= w && j - w < 4) hit[j-w] = 1'b1;

          // Finish the run and compare it with the model. A thread that ended by itself before a
          // halt ignores the halt.
          if (!reset && w >= 0 && log.states[w] == 2'(StateHalted)) begin
            expect_halt(env, 0, ReasonHaltOp, 0, what);
            void'(compare_thread(env, 0, model));
            continue;
          end
          if (reset) begin
            expect_reset_state(env, 0, code_base(0), what);
            env.trace_clear();
            start_thread(env, 0, 16'(code_base(0)));
          end else begin
            expect_halt(env, 0, ReasonHost, 0, what);
            check_pc_at(env, 0, model, what);
            run_cmd(env, 0, RunResume);
          end
          env.clocks(30);
          unblock(env, op);
          settle(env, probe, 0, what);
          if (op == OpBarrier) settle(env, probe, 1, what);
          expect_halt(env, 0, ReasonHaltOp, 0, what);
          void'(compare_thread(env, 0, model));
        end
        if (asleep == 0) env.fail($sformatf("%s: no write found the thread asleep", what));
        check_positions(env, hit, 4, {what, ", withdraw after the write"});
      end
    end
  endtask

  // Soft reset landing in every cycle of an interrupt drain, a step and a host halt
  task automatic case_stop_reset(gj_sys_env env, gj_runctl_probe probe);
    int unsigned  body;
    logic [31:0]  counter = data_base(0) + 32'h800;
    gj_program    prog = work_program(0, data_base(0), 400, code_base(0), 1'b1, counter, body);
    gj_ref_thread model;
    while (prog.pc() < VectorBase + 32 * IrqLine) void'(prog.bundle('{c_nop()}));
    handler(prog);
    model = model_alone(env.cfg, 0, prog, null);
    env.load_program(prog);
    reg_wr(env, treg(0, RegVectorBase), VectorBase);
    reg_wr(env, treg(0, RegIrqEnable), 32'(1) << IrqLine);
    for (int unsigned kind = 0; kind < 3; kind++) begin
      string what = (kind == 0) ? "soft reset in an interrupt drain" :
                    (kind == 1) ? "soft reset in a step" : "soft reset in a host halt";
      bit hit[] = new[4];
      for (int unsigned d = 0; d < 20; d++) begin
        gj_runctl_log log = new();
        int           w;
        int           s;
        bit           seen;
        logic [15:0]  old_pcs[$];
        logic [15:0]  new_pcs[$];
        logic [31:0]  sys_cause;
        env.trace_clear();
        start_thread(env, 0, 16'(code_base(0)));
        env.wait_commit(0, 16'(body), 5000, seen);
        if (!seen) env.fail({what, ": the loop was never reached"});
        env.clocks(20);
        if (kind == 1) begin
          run_cmd(env, 0, RunHalt);
          settle(env, probe, 0, what);
          reg_wr(env, treg(0, RegSysCause), 32'h1);
        end
        env.trace_pcs(0, old_pcs);
        fork
          record(env, probe, 0, log);
          begin
            unique case (kind)
              0: fork
                  env.irq_pulse(IrqLine, 1);
                  begin
                    env.clocks(d);
                    run_cmd(env, 0, RunSoftReset);
                  end
                join
              1: begin
                run_cmd(env, 0, RunStep);
                env.clocks(d);
                run_cmd(env, 0, RunSoftReset);
              end
              default: begin
                run_cmd(env, 0, RunHalt);
                env.clocks(d);
                run_cmd(env, 0, RunSoftReset);
              end
            endcase
            settle(env, probe, 0, what);
            log.stop = 1'b1;
          end
        join
        w = log.last_command();
        s = log.stop_start(w);
        $display("runctl: %s, delay %0d: write in state %0d, drain cycle %0d", what, d,
                 (w >= 0) ? log.states[w] : 2'(0), (s >= 0) ? w - s : -1);
        check_bound(env, log, w, 1'b1, what);
        expect_reset_state(env, 0, code_base(0), what);
        if (s >= 0 && w - s < 4) hit[w-s] = 1'b1;

        // A step whose bundle committed ended its drain, so its halt event stands
        if (kind == 1) begin
          env.trace_pcs(0, new_pcs);
          reg_rd(env, treg(0, RegSysCause), sys_cause);
          if (sys_cause[0] != (new_pcs.size() > old_pcs.size()))
            env.fail($sformatf("%s: SYS_CAUSE bit 0 is %0d after %0d stepped bundles", what,
                               sys_cause[0], new_pcs.size() - old_pcs.size()));
          if (new_pcs.size() > old_pcs.size() + 1)
            env.fail($sformatf("%s: %0d bundles committed in one step", what,
                               new_pcs.size() - old_pcs.size()));
        end
      end
      // Two writes in a row are at least three cycles apart, so the reset meets the drain of a
      // host halt from its third cycle on
      check_positions(env, hit, kind == 2 ? 4 : 3, what, kind == 2 ? 2 : 0);
    end

    // A fresh start after the last reset runs the whole program
    env.trace_clear();
    reg_wr(env, treg(0, RegIrqEnable), 0);
    start_thread(env, 0, 16'(code_base(0)));
    settle(env, probe, 0, "run after soft reset");
    expect_halt(env, 0, ReasonHaltOp, 0, "run after soft reset");
    void'(compare_thread(env, 0, model));
  endtask

  // Soft reset of a thread halted for each reason
  task automatic case_reset_halted(gj_sys_env env, gj_runctl_probe probe);
    string names[5] = '{"HALT", "host halt", "fault", "breakpoint", "step"};
    for (int unsigned how = 0; how < 5; how++) begin
      string        what = {"soft reset after ", names[how]};
      logic [31:0]  start_pc = code_base(0) + 32'h40;
      gj_program    prog = new(start_pc);
      gj_ref_thread model;
      gj_image      image = new();
      gj_runctl_log log = new();
      int unsigned  mark;
      logic [31:0]  fault_pc;
      int           w;
      bit           seen;

      // Interrupts on, then a loop, then an optional misaligned load, then HALT
      $display("runctl: %s", what);
      set_areg(prog, 0, data_base(0) + (how == 2 ? 2 : 0));
      enable_interrupts(prog);
      void'(prog.bundle('{s_movi(1, 0)}));
      for (int unsigned i = 0; i < 40; i++) void'(prog.bundle('{s_alui(SopAddi, 1, 1, 1)}));
      mark = prog.bundle('{m_mem(MemLdw, 2, 0, 0), s_movi(3, 3, SlotS1)});
      void'(prog.bundle('{m_mem(MemStw, 1, 0, 8)}));
      void'(prog.bundle('{c_halt()}));
      image.add(data_base(0), zero_bytes(16));
      model = model_alone(env.cfg, 0, prog, image);
      env.load_program(prog);
      load_image(env, image);
      reg_wr(env, treg(0, RegIrqEnable), 32'(1) << IrqLine);
      reg_wr(env, treg(0, RegBreakBase), how == 3 ? mark : 0);
      reg_wr(env, treg(0, RegBreakCtrl), how == 3 ? 1 : 0);
      reg_wr(env, treg(0, RegStartPc), start_pc);
      env.trace_clear();
      run_cmd(env, 0, RunStart);
      if (how == 1 || how == 4) begin
        env.wait_commit(0, 16'(start_pc + 32'h40), 2000, seen);
        run_cmd(env, 0, RunHalt);
        settle(env, probe, 0, what);
        if (how == 4) begin
          run_cmd(env, 0, RunStep);
          settle(env, probe, 0, what);
          expect_halt(env, 0, ReasonStep, 0, what);
        end
      end
      settle(env, probe, 0, what);

      // Leave an interrupt pending while halted
      env.irq_pulse(IrqLine, 1);
      env.clocks(4);
      expect_reg(env, 0, RegIrqPending, 32'(1) << IrqLine, {what, ": IRQ_PENDING before"});
      expect_reg(env, 0, RegStatus, 32'h8, {what, ": interrupts enabled before"}, 32'h8);
      reg_rd(env, treg(0, RegFaultPc), fault_pc);
      command_logged(env, probe, 0, RunSoftReset, log, what);
      w = log.last_command();
      check_bound(env, log, w, 1'b1, what);
      if (w < 0 || w + 1 >= log.states.size() || log.states[w+1] != 2'(StateStopping))
        env.fail({what, ": STATUS did not read Stopping after the write"});
      expect_reset_state(env, 0, start_pc, what);
      expect_reg(env, 0, RegFaultPc, fault_pc, {what, ": FAULT_PC kept"});
      expect_reg(env, 0, RegIrqEnable, 32'(1) << IrqLine, {what, ": IRQ_ENABLE kept"});

      // Start again and run to the end
      reg_wr(env, treg(0, RegBreakCtrl), 0);
      env.trace_clear();
      run_cmd(env, 0, RunStart);
      settle(env, probe, 0, what);
      if (how == 2) expect_halt(env, 0, ReasonFault, FaultMisalign, what);
      else expect_halt(env, 0, ReasonHaltOp, 0, what);
      void'(compare_thread(env, 0, model));
    end
  endtask

  typedef enum int unsigned {
    EventFault,
    EventHalt,
    EventBreak
  } event_e;

  // A fault, a HALT or a breakpoint of the thread meeting a halt or soft reset in one drain
  task automatic case_drain_events(gj_sys_env env, gj_runctl_probe probe);
    string names[3] = '{"fault", "HALT", "breakpoint"};
    for (int unsigned e = 0; e < 3; e++) begin
      for (int unsigned r = 0; r < 2; r++) begin
        event_e       ev = event_e'(e);
        bit           reset = r == 1;
        string        what = $sformatf("%s meets %s", names[e], reset ? "soft reset" : "halt");
        gj_program    prog = new(code_base(0));
        gj_ref_thread model;
        int unsigned  at;
        int unsigned  before_event;
        bit           hit[] = new[4];
        int unsigned  missed = 0;

        set_areg(prog, 0, data_base(0) + (ev == EventFault ? 2 : 0));
        void'(prog.bundle('{s_movi(1, 0)}));
        for (int unsigned i = 0; i < 12; i++) void'(prog.bundle('{s_alui(SopAddi, 1, 1, 1)}));
        if (ev == EventHalt) at = prog.bundle('{c_halt()});
        else at = prog.bundle('{m_mem(MemLdw, 2, 0, 0), s_movi(3, 3, SlotS1)});
        void'(prog.bundle('{s_movi(4, 4)}));
        void'(prog.bundle('{c_halt()}));
        model = model_alone(env.cfg, 0, prog, null);
        before_event = 0;
        while (before_event < model.pc_trace.size() && model.pc_trace[before_event] != at)
          before_event++;
        env.load_program(prog);
        reg_wr(env, treg(0, RegBreakBase), at);
        reg_wr(env, treg(0, RegBreakCtrl), ev == EventBreak ? 1 : 0);

        for (int unsigned d = 0; d < 24; d++) begin
          gj_runctl_log log = new();
          logic [15:0]  pcs[$];
          logic [31:0]  fault_pc;
          logic [31:0]  sys_cause;
          logic [31:0]  pc;
          bit           reached;
          int           w;
          int           v;
          int unsigned  state;
          int unsigned  reason;
          int unsigned  cause;
          reg_rd(env, treg(0, RegFaultPc), fault_pc);
          reg_wr(env, treg(0, RegSysCause), 32'h1);
          env.trace_clear();
          start_thread(env, 0, 16'(code_base(0)));
          env.clocks(d);
          command_logged(env, probe, 0, reset ? RunSoftReset : RunHalt, log, what);
          w = log.last_command();
          env.trace_pcs(0, pcs);

          // The event acted when its bundle was issued before the drain ended, which SYS_CAUSE
          // bit 0 tells. It then decides over the halt, and exactly the bundles before it
          // committed.
          reg_rd(env, treg(0, RegSysCause), sys_cause);
          reached = sys_cause[0];
          if (reached && pcs.size() != before_event + ((ev == EventHalt) ? 1 : 0))
            env.fail($sformatf("%s, d %0d: %0d bundles committed with the event", what, d,
                               pcs.size()));
          if (!reached && pcs.size() > before_event)
            env.fail($sformatf("%s, d %0d: %0d bundles committed without the event", what, d,
                               pcs.size()));
          v = log.first_after(w, log.events);
          $display("runctl: %s, delay %0d: %0d bundles, event %0s, halt event at W + %0d", what, d,
                   pcs.size(), reached ? "reached" : "not reached", (v >= w) ? v - w : -1);
          if (reached && v >= w && v - w >= 1 && v - w <= 4) hit[v-w-1] = 1'b1;
          if (!reached) missed++;

          thread_status(env, 0, state, reason, cause);
          reg_rd(env, treg(0, RegPc), pc);
          if (reached && w >= 0 && log.states[w] != 2'(StateHalted) && (v < 0 || v - w > 4))
            env.fail($sformatf("%s, d %0d: SYS_CAUSE bit 0 without a halt event in the record",
                               what, d));
          if (reset) begin
            check_bound(env, log, w, 1'b1, what);
            expect_reset_state(env, 0, code_base(0), what);
            expect_reg(env, 0, RegFaultPc, (reached && ev != EventHalt) ? at : fault_pc,
                       {what, ": FAULT_PC"});
          end else begin
            int unsigned want = ReasonHost;
            if (reached)
              want = (ev == EventFault) ? ReasonFault :
                     (ev == EventHalt) ? ReasonHaltOp : ReasonBreak;
            check_bound(env, log, w, 1'b0, what);
            expect_halt(env, 0, want, (reached && ev == EventFault) ? FaultMisalign : 0, what);
            // The model's trace ends before a faulting bundle, whose PC is then the next one
            if (!reached) begin
              logic [15:0] next_pc;
              next_pc = (pcs.size() < model.pc_trace.size()) ? model.pc_trace[pcs.size()] : 16'(at);
              if (pc[15:0] != next_pc)
                env.fail($sformatf("%s: PC %h after the host halt, expected %h", what, pc,
                                   next_pc));
            end
            if (reached && ev != EventHalt && pc != at)
              env.fail($sformatf("%s: PC %h at the event, expected %h", what, pc, at));
            expect_reg(env, 0, RegFaultPc, (reached && ev != EventHalt) ? at : fault_pc,
                       {what, ": FAULT_PC"});
          end
        end
        if (missed == 0) env.fail({what, ": no write ended the drain before the event"});
        check_positions(env, hit, 4, {what, ", event after the write"});
      end
    end
    reg_wr(env, treg(0, RegBreakCtrl), 0);
  endtask

  // A host halt against an interrupt drain: the halt wins and the line stays pending
  task automatic case_halt_irq(gj_sys_env env, gj_runctl_probe probe);
    int unsigned body;
    logic [31:0] counter = data_base(0) + 32'h800;
    gj_program   prog = work_program(0, data_base(0), 400, code_base(0), 1'b1, counter, body);
    bit          hit[] = new[4];
    while (prog.pc() < VectorBase + 32 * IrqLine) void'(prog.bundle('{c_nop()}));
    handler(prog);
    env.load_program(prog);
    reg_wr(env, treg(0, RegVectorBase), VectorBase);
    reg_wr(env, treg(0, RegIrqEnable), 32'(1) << IrqLine);
    for (int unsigned d = 0; d < 10; d++) begin
      gj_runctl_log log = new();
      logic [15:0]  pcs[$];
      logic [31:0]  pending;
      logic [31:0]  pc;
      bit           entered = 1'b0;
      bit           seen;
      int           w;
      int           s;
      env.trace_clear();
      start_thread(env, 0, 16'(code_base(0)));
      env.wait_commit(0, 16'(body), 5000, seen);
      env.clocks(20);
      env.trace_clear();
      fork
        record(env, probe, 0, log);
        begin
          fork
            env.irq_pulse(IrqLine, 1);
            begin
              env.clocks(d);
              run_cmd(env, 0, RunHalt);
            end
          join
          settle(env, probe, 0, "halt in an interrupt drain");
          log.stop = 1'b1;
        end
      join
      w = log.last_command();
      check_bound(env, log, w, 1'b0, "halt in an interrupt drain");
      expect_halt(env, 0, ReasonHost, 0, "halt in an interrupt drain");
      env.trace_pcs(0, pcs);
      // Entered when the handler committed or the thread halted at its first bundles
      reg_rd(env, treg(0, RegPc), pc);
      foreach (pcs[i]) if (pcs[i] >= 16'(VectorBase)) entered = 1'b1;
      if (pc >= VectorBase) entered = 1'b1;
      reg_rd(env, treg(0, RegIrqPending), pending);
      if (pending[IrqLine] == entered)
        env.fail($sformatf("halt in an interrupt drain, d %0d: pending %0d, entered %0d", d,
                           pending[IrqLine], entered));
      s = log.stop_start(w);
      $display("runctl: halt in an interrupt drain, delay %0d: drain cycle %0d, entered %0d", d,
               (s >= 0) ? w - s : -1, entered);
      if (s >= 0 && w - s < 4) begin
        hit[w-s] = 1'b1;
        if (entered) env.fail("halt written in an interrupt drain let the interrupt in");
      end
      reg_wr(env, treg(0, RegIrqPending), 32'hffff_ffff);
      run_cmd(env, 0, RunSoftReset);
      settle(env, probe, 0, "halt in an interrupt drain");
    end
    check_positions(env, hit, 3, "halt in an interrupt drain");
    reg_wr(env, treg(0, RegIrqEnable), 0);
  endtask

  // Every combination of RUN_CTRL bits in a halted, a running and a sleeping thread
  task automatic case_command_bits(gj_sys_env env, gj_runctl_probe probe);
    int unsigned  op_pc;
    gj_program    prog = sync_program(env.cfg, OpSemTake, op_pc);
    gj_ref_thread model = model_alone(env.cfg, 0, prog, null);
    int unsigned  loop_pc;
    gj_program    spin = new(code_base(0) + 32'h400);
    loop_pc = spin.bundle('{s_alui(SopAddi, 1, 1, 1)});
    void'(spin.bundle('{c_br(-1)}));
    env.load_program(prog);
    env.load_program(spin);
    for (int unsigned from = 0; from < 3; from++) begin
      for (int unsigned bits = 0; bits < 32; bits++) begin
        string        what = $sformatf("RUN_CTRL %b from %s", 5'(bits),
                                       (from == 0) ? "Halted" :
                                       (from == 1) ? "Running" : "Sleeping");
        int unsigned  state;
        int unsigned  reason;
        int unsigned  cause;
        int unsigned  before_state;
        int unsigned  before_reason;
        logic [15:0]  old_pcs[$];
        logic [15:0]  new_pcs[$];
        logic [31:0]  pc;
        logic [31:0]  before_pc;
        logic [31:0]  error_data;
        logic         error;
        logic [31:0]  start_pc = (from == 1) ? code_base(0) + 32'h400 : code_base(0);
        bit           reached;

        // Bring the thread to the state
        if (bits == 0) $display("runctl: RUN_CTRL combinations from state %0d", from);
        run_cmd(env, 0, RunSoftReset);
        settle(env, probe, 0, what);
        reg_wr(env, RegSemBase + 16'(4 * SemLine), from == 2 ? 1 : 0);
        reg_wr(env, treg(0, RegStartPc), start_pc);
        env.trace_clear();
        if (from == 0) begin
          // Halted at a step inside the program
          run_cmd(env, 0, RunStart);
          env.clocks(4);
          run_cmd(env, 0, RunHalt);
          settle(env, probe, 0, what);
        end else begin
          run_cmd(env, 0, RunStart);
          if (from == 2) wait_state(env, 0, StateSleeping, 500, reached);
          else env.clocks(30);
        end
        thread_status(env, 0, before_state, before_reason, cause);
        reg_rd(env, treg(0, RegPc), before_pc);
        env.trace_pcs(0, old_pcs);

        // The write itself never answers PSLVERR
        env.apb(treg(0, RegRunCtrl), 1'b1, 32'(bits), 4'hf, error_data, error);
        if (error) env.fail({what, ": PSLVERR"});
        env.clocks(30);
        thread_status(env, 0, state, reason, cause);
        reg_rd(env, treg(0, RegPc), pc);
        env.trace_pcs(0, new_pcs);

        if (bits[4]) begin
          if (state != StateHalted || reason != ReasonSoftReset || pc != start_pc)
            env.fail($sformatf("%s: state %0d reason %0d PC %h, expected a soft reset", what,
                               state, reason, pc));
        end else if (bits[1]) begin
          if (from == 0) begin
            if (state != before_state || reason != before_reason || pc != before_pc)
              env.fail($sformatf("%s: a halted thread changed to state %0d reason %0d", what,
                                 state, reason));
          end else if (state != StateHalted || reason != ReasonHost) begin
            env.fail($sformatf("%s: state %0d reason %0d, expected a host halt", what, state,
                               reason));
          end
        end else if (from != 0) begin
          // Start, resume and step are ignored outside Halted
          if (state != before_state)
            env.fail($sformatf("%s: state %0d, was %0d", what, state, before_state));
        end else if (bits[3]) begin
          if (state != StateHalted || reason != ReasonStep || new_pcs.size() != old_pcs.size() + 1)
            env.fail($sformatf("%s: state %0d reason %0d after %0d bundles, expected one step",
                               what, state, reason, new_pcs.size() - old_pcs.size()));
        end else if (bits[2]) begin
          if (new_pcs.size() <= old_pcs.size() || new_pcs[old_pcs.size()] != before_pc[15:0])
            env.fail($sformatf("%s: did not resume at %h", what, before_pc));
        end else if (bits[0]) begin
          if (new_pcs.size() <= old_pcs.size() || new_pcs[old_pcs.size()] != start_pc[15:0])
            env.fail($sformatf("%s: did not start at %h", what, start_pc));
        end else if (state != before_state || pc != before_pc ||
                     new_pcs.size() != old_pcs.size()) begin
          env.fail($sformatf("%s: a write of zero changed the thread", what));
        end

        // A command that was ignored is not kept
        if (from != 0 && !bits[4] && !bits[1]) begin
          run_cmd(env, 0, RunHalt);
          settle(env, probe, 0, what);
          env.clocks(20);
          thread_status(env, 0, state, reason, cause);
          if (state != StateHalted || reason != ReasonHost)
            env.fail($sformatf("%s: an ignored command acted later (state %0d reason %0d)", what,
                               state, reason));
        end
      end
    end
    reg_wr(env, RegSemBase + 16'(4 * SemLine), 0);
    run_cmd(env, 0, RunSoftReset);
    settle(env, probe, 0, "command bits");
    if (model.pc_trace.size() == 0) env.fail("command bits: empty model");
  endtask

  typedef enum int unsigned {
    StepIllegal,
    StepLoadData,
    StepStoreData,
    StepMisalign,
    StepExec,
    StepHalt
  } step_target_e;

  localparam int unsigned StepTargets = 6;
  localparam int unsigned StepDelays = 5;
  localparam logic [31:0] GuardBase = 32'h0000_a000;
  localparam logic [31:0] ContendedLine = 32'h0000_4000;
  localparam logic [15:0] RegDbgAddr = 16'h060;
  localparam logic [15:0] RegDbgData = 16'h064;
  localparam logic [15:0] RegDbgCtrl = 16'h068;
  localparam int unsigned ClassAcc = 5;

  // Step once and return as soon as STATUS reads Halted again, with older loads still in flight
  task automatic step_quick(gj_sys_env env, gj_runctl_probe probe, string what);
    run_cmd(env, 0, RunStep);
    for (int unsigned c = 0; c < SettleLimit; c++) begin
      env.clocks(1);
      if (probe.state(0) == 2'(StateHalted)) return;
    end
    env.fail($sformatf("%s: the step did not end within %0d cycles", what, SettleLimit));
  endtask

  // Wait until the thread's replay buffer has stayed empty for a while, so that the loads of a
  // halted thread have written back before its trace is compared
  task automatic wait_loads(gj_sys_env env, gj_runctl_probe probe, int unsigned thread,
                            string what);
    int unsigned empty = 0;
    for (int unsigned c = 0; c < SettleLimit; c++) begin
      env.clocks(1);
      empty = probe.replay_empty(thread) ? empty + 1 : 0;
      if (empty == 8) return;
    end
    env.fail($sformatf("%s: thread %0d loads still waiting after %0d cycles", what, thread,
                       SettleLimit));
  endtask

  // Read the low word of one accumulator lane through the debug registers
  task automatic acc_read(input gj_sys_env env, input int unsigned index, input int unsigned lane,
                          output logic [31:0] value);
    logic [31:0] ctrl;
    reg_wr(env, treg(0, RegDbgAddr), (32'(ClassAcc) << 8) | 32'(index) | (32'(2 * lane) << 16));
    reg_wr(env, treg(0, RegDbgCtrl), 32'h1);
    for (int unsigned poll = 0; poll < 50; poll++) begin
      reg_rd(env, treg(0, RegDbgCtrl), ctrl);
      if (ctrl[2]) break;
    end
    if (!ctrl[2]) env.fail("accumulator read never done");
    reg_rd(env, treg(0, RegDbgData), value);
  endtask

  // Bundles A and B carry MACs and vector loads on a bank that the other threads keep busy, and
  // the target T holds a MAC beside its fault or HALT
  function automatic gj_program step_program(gj_cfg_t cfg, step_target_e target,
                                             output int unsigned a_pc, output int unsigned t_pc);
    gj_program   prog = new(code_base(0));
    int unsigned vb = cfg.vec_bits / 8;
    logic [31:0] fault_addr = data_base(0) + 32'h40;
    if (target == StepLoadData) fault_addr = GuardBase + 32'h200;
    if (target == StepStoreData) fault_addr = GuardBase + 32'h10;
    set_areg(prog, 0, ContendedLine);
    set_areg(prog, 1, ContendedLine + 8 * vb);
    set_areg(prog, 2, fault_addr);
    set_areg(prog, 3, data_base(0) + 2);
    set_areg(prog, 4, data_base(0));
    prog.load_const(1, 32'h0003_0007);
    prog.load_const(2, 32'hfff9_0005);
    void'(prog.bundle('{v_alu(ValSplat, 1, 1), s_movi(6, 66)}));
    void'(prog.bundle('{v_alu(ValSplat, 2, 2)}));

    // Place T on a line boundary, so that an execute region can end just before it
    while ((prog.pc() + 24) % 64 != 0) void'(prog.bundle('{c_nop()}));
    a_pc = prog.bundle('{v_mac(MacMul, 0, 1, 2), m_mem(MemLdv, 4, 0, 0, SlotM0),
                         m_mem(MemStv, 1, 4, 0, SlotM1)});
    void'(prog.bundle('{v_mac(MacMul, 1, 2, 2), m_mem(MemLdv, 5, 0, 0, SlotM0),
                        m_mem(MemLdv, 6, 1, 0, SlotM1)}));
    unique case (target)
      StepIllegal:   t_pc = prog.bundle('{v_mac(MacMul, 0, 2, 2), s_alui(SopAddi, 7, 6, 1),
                                          s_alui(SopAddi, 8, 6, 2)});
      StepLoadData:  t_pc = prog.bundle('{v_mac(MacMul, 0, 2, 2), m_mem(MemLdw, 7, 2, 0)});
      StepStoreData: t_pc = prog.bundle('{v_mac(MacMul, 0, 2, 2), m_mem(MemStw, 6, 2, 0)});
      StepMisalign:  t_pc = prog.bundle('{v_mac(MacMul, 0, 2, 2), m_mem(MemLdw, 7, 3, 0)});
      StepExec:      t_pc = prog.bundle('{v_mac(MacMul, 0, 2, 2), s_movi(7, 5)});
      default:       t_pc = prog.bundle('{v_mac(MacMul, 0, 2, 2), m_mem(MemLdv, 7, 1, 0),
                                          c_halt()});
    endcase
    void'(prog.bundle('{s_movi(9, 9)}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Two vector loads on one bank in every bundle of a loop, into registers that nothing reads
  function automatic gj_program hammer_program(gj_cfg_t cfg, int unsigned thread,
                                               logic [31:0] line_addr, int unsigned rounds);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = cfg.vec_bits / 8;
    int unsigned at;
    set_areg(prog, 0, line_addr);
    set_areg(prog, 1, line_addr + 8 * vb);
    prog.load_const(2, rounds);
    at = prog.bundle('{c_loop(0, 2, 0)});
    for (int unsigned k = 0; k < 14; k += 2)
      void'(prog.bundle('{m_mem(MemLdv, k, 0, 0, SlotM0), m_mem(MemLdv, k + 1, 1, 0, SlotM1)}));
    close_loop(prog, at, 0, 2);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Thread 0's regions: data without execute below the guard, code that can run up to a limit,
  // and a read-only guard region
  function automatic void step_regions(gj_ref_thread model, logic [31:0] exec_limit);
    model.regions[0] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b0, base: 32'h0,
                         limit: GuardBase - 1};
    model.regions[1] = '{enable: 1'b1, read: 1'b0, write: 1'b0, exec: 1'b1, base: code_base(0),
                         limit: exec_limit};
    model.regions[2] = '{enable: 1'b1, read: 1'b1, write: 1'b0, exec: 1'b0, base: GuardBase,
                         limit: GuardBase + 32'hff};
  endfunction

  task automatic write_regions(gj_sys_env env, gj_ref_thread model);
    for (int unsigned r = 0; r < 3; r++) begin
      reg_wr(env, treg(0, RegRegionBase + 16'(16 * r)), model.regions[r].base);
      reg_wr(env, treg(0, RegRegionBase + 16'(16 * r + 4)), model.regions[r].limit);
      reg_wr(env, treg(0, RegRegionBase + 16'(16 * r + 8)),
             {28'h0, model.regions[r].exec, model.regions[r].write, model.regions[r].read,
              model.regions[r].enable});
    end
  endtask

  task automatic open_regions(gj_sys_env env);
    reg_wr(env, treg(0, RegRegionBase + 16'h4), 32'hffff_ffff);
    reg_wr(env, treg(0, RegRegionBase + 16'h8), 32'hf);
    reg_wr(env, treg(0, RegRegionBase + 16'h18), 32'h0);
    reg_wr(env, treg(0, RegRegionBase + 16'h28), 32'h0);
  endtask

  // Single steps onto a bundle that faults or holds HALT, with the older steps' loads still
  // waiting on a busy bank when the last step is written
  task automatic case_step_events(gj_sys_env env, gj_runctl_probe probe);
    string       names[StepTargets] = '{"illegal operation", "load data permission",
                                        "store data permission", "misaligned load",
                                        "execute permission", "HALT"};
    gj_fault_e   causes[StepTargets] = '{FaultIllegal, FaultData, FaultData, FaultMisalign,
                                         FaultExec, FaultNone};
    int unsigned threads = env.cfg.threads;
    int unsigned vb = env.cfg.vec_bits / 8;
    for (int unsigned k = 0; k < StepTargets; k++) begin
      step_target_e target = step_target_e'(k);
      int unsigned  in_flight = 0;
      int unsigned  in_flight_event = 0;
      for (int unsigned d = 0; d < StepDelays; d++) begin
        string        what = $sformatf("step onto %s, delay %0d", names[k], d);
        gj_run        run = new();
        gj_runctl_log log = new();
        int unsigned  a_pc;
        int unsigned  t_pc;
        gj_program    prog = step_program(env.cfg, target, a_pc, t_pc);
        logic [31:0]  exec_limit = (target == StepExec) ? t_pc - 1 : code_base(0) + 32'h3fff;
        logic [31:0]  pc;
        logic [31:0]  value;
        int           w;
        int           v;
        int unsigned  state;
        int unsigned  reason;
        int unsigned  cause;

        // Thread 0 runs to a breakpoint at A while the others load from the same bank
        run.add(0, prog);
        for (int unsigned t = 1; t < threads; t++)
          run.add(t, hammer_program(env.cfg, t, ContendedLine + 16 * vb * (t % 2), 40));
        run.image.add_random(ContendedLine, 32 * vb, 17 + k);
        run.image.add_random(data_base(0), 256, 23 + k);
        run.models[0] = new(env.cfg, 0);
        step_regions(run.models[0], exec_limit);
        foreach (run.image.addr[i]) run.models[0].load_data(run.image.addr[i], run.image.bytes[i]);
        run.models[0].load_program(prog.base, prog.words);
        run.models[0].pc = 16'(prog.base);
        void'(run.models[0].run(1000));
        if (run.models[0].state != ((target == StepHalt) ? RunHalted : RunFaulted) ||
            run.models[0].fault != causes[k] ||
            (target != StepHalt && run.models[0].fault_pc != 16'(t_pc)))
          env.fail($sformatf("%s: the model ends in state %0d, cause %0d at %h", what,
                             run.models[0].state, run.models[0].fault, run.models[0].fault_pc));
        for (int unsigned t = 1; t < threads; t++)
          run.models[t] = model_alone(env.cfg, t, run.progs[t], run.image);
        load_run(env, run);
        write_regions(env, run.models[0]);
        reg_wr(env, treg(0, RegBreakBase), a_pc);
        reg_wr(env, treg(0, RegBreakCtrl), 1);
        start_run(env, run);
        for (int unsigned c = 0; c < SettleLimit && probe.state(0) != 2'(StateHalted); c++)
          env.clocks(1);
        expect_halt(env, 0, ReasonBreak, 0, {what, ": at A"});
        reg_wr(env, treg(0, RegSysCause), 32'h1);

        // Step A and B back to back, then T after d more cycles
        step_quick(env, probe, what);
        step_quick(env, probe, what);
        env.clocks(d);
        command_logged(env, probe, 0, RunStep, log, what);
        w = log.last_command();
        v = log.first_after(w, log.events);
        if (w >= 0 && !log.empties[w]) in_flight++;
        if (v >= 0 && !log.empties[v]) in_flight_event++;
        $display("runctl: %s: replay buffer %0s at the write, %0s at the halt event (W + %0d)",
                 what, (w >= 0 && log.empties[w]) ? "empty" : "busy",
                 (v >= 0 && log.empties[v]) ? "empty" : "busy", v - w);
        if (w < 0 || w + 1 >= log.states.size() || log.states[w+1] != 2'(StateRunning))
          env.fail({what, ": STATUS did not read Running after the step's write"});

        // A fault decides over the step, and so does a HALT that commits
        thread_status(env, 0, state, reason, cause);
        reg_rd(env, treg(0, RegPc), pc);
        if (target == StepHalt) begin
          expect_halt(env, 0, ReasonHaltOp, 0, what);
          expect_reg(env, 0, RegFaultPc, a_pc, {what, ": FAULT_PC"});
          if (pc[15:0] != run.models[0].pc)
            env.fail($sformatf("%s: PC %h, model %h", what, pc, run.models[0].pc));
        end else begin
          expect_halt(env, 0, ReasonFault, causes[k], what);
          expect_reg(env, 0, RegFaultPc, t_pc, {what, ": FAULT_PC"});
          if (pc != t_pc) env.fail($sformatf("%s: PC %h, expected %h", what, pc, t_pc));
        end
        expect_reg(env, 0, RegSysCause, 32'h1, {what, ": SYS_CAUSE"}, 32'h1);

        // The older bundles completed, and T wrote nothing unless it committed
        wait_loads(env, probe, 0, what);
        void'(compare_thread(env, 0, run.models[0]));
        compare_memory(env, run.models[0], data_base(0), data_base(0) + 32'h100, run.image);
        for (int unsigned acc = 0; acc < 2; acc++) begin
          for (int unsigned lane = 0; lane < 2; lane++) begin
            acc_read(env, acc, lane, value);
            if (value != run.models[0].acc[acc][lane][31:0])
              env.fail($sformatf("%s: ACC%0d lane %0d reads %h, model %h", what, acc, lane, value,
                                 run.models[0].acc[acc][lane][31:0]));
          end
        end

        // The other threads finish untouched
        for (int unsigned t = 1; t < threads; t++) begin
          bit reached;
          wait_state(env, t, StateHalted, 20000, reached);
          expect_halt(env, t, ReasonHaltOp, 0, $sformatf("%s: thread %0d", what, t));
          wait_loads(env, probe, t, what);
          void'(compare_thread(env, t, run.models[t]));
        end
        reg_wr(env, treg(0, RegBreakCtrl), 0);
        reg_wr(env, treg(0, RegSysCause), 32'h1);
        open_regions(env);
        run_cmd(env, 0, RunSoftReset);
        settle(env, probe, 0, what);
      end
      $display("runctl: step onto %s: loads in flight at %0d of %0d writes and %0d halt events",
               names[k], in_flight, StepDelays, in_flight_event);
      // With one other thread the small build's loads have landed by the time T reaches EX2
      if (in_flight == 0 || (threads > 2 && in_flight_event == 0))
        env.fail($sformatf("step onto %s: no step met older loads in flight", names[k]));
    end
  endtask

  // Keep every case in a task of its own
  class gj_runctl_cases;
    static task withdraw(gj_sys_env env, gj_runctl_probe probe);
      case_withdraw(env, probe);
    endtask

    static task stop_reset(gj_sys_env env, gj_runctl_probe probe);
      case_stop_reset(env, probe);
    endtask

    static task reset_halted(gj_sys_env env, gj_runctl_probe probe);
      case_reset_halted(env, probe);
    endtask

    static task drain_events(gj_sys_env env, gj_runctl_probe probe);
      case_drain_events(env, probe);
    endtask

    static task halt_irq(gj_sys_env env, gj_runctl_probe probe);
      case_halt_irq(env, probe);
    endtask

    static task command_bits(gj_sys_env env, gj_runctl_probe probe);
      case_command_bits(env, probe);
    endtask

    static task step_events(gj_sys_env env, gj_runctl_probe probe);
      case_step_events(env, probe);
    endtask
  endclass

  // Case by name
  task automatic run_runctl_case(input string name, input gj_sys_env env,
                                 input gj_runctl_probe probe, input int unsigned seed,
                                 output bit known);
    known = 1'b1;
    $display("runctl: case %s, seed %0d", name, seed);
    case (name)
      "runctl_withdraw": gj_runctl_cases::withdraw(env, probe);
      "runctl_stop_reset": gj_runctl_cases::stop_reset(env, probe);
      "runctl_reset_halted": gj_runctl_cases::reset_halted(env, probe);
      "runctl_drain_events": gj_runctl_cases::drain_events(env, probe);
      "runctl_halt_irq": gj_runctl_cases::halt_irq(env, probe);
      "runctl_command_bits": gj_runctl_cases::command_bits(env, probe);
      "runctl_step_events": gj_runctl_cases::step_events(env, probe);
      default: known = 1'b0;
    endcase
    $display("runctl: case %s done, %0d errors", name, env.errors);
  endtask

endpackage
