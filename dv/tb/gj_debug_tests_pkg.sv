// Debug register access cases

package gj_debug_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;

  localparam logic [15:0] RegDbgAddr = 16'h060;
  localparam logic [15:0] RegDbgData = 16'h064;
  localparam logic [15:0] RegDbgCtrl = 16'h068;

  localparam logic [31:0] DbgRead = 32'h1;
  localparam logic [31:0] DbgWrite = 32'h2;
  localparam logic [31:0] DbgDone = 32'h4;
  localparam int unsigned DbgClassShift = 8;
  localparam int unsigned DbgPollLimit = 50;

  typedef enum int unsigned {
    ClassScalar = 0,
    ClassPred   = 1,
    ClassAddr   = 2,
    ClassMod    = 3
  } debug_class_e;

  // Access one register of a halted thread
  task automatic debug_wait(gj_sys_env env, int unsigned thread);
    logic [31:0] value;
    for (int unsigned poll = 0; poll < DbgPollLimit; poll++) begin
      reg_rd(env, treg(thread, RegDbgCtrl), value);
      if (value & DbgDone) return;
    end
    env.fail($sformatf("thread %0d debug access not done after %0d polls", thread, DbgPollLimit));
  endtask

  task automatic debug_read(input gj_sys_env env, input int unsigned thread,
                            input debug_class_e class_id, input int unsigned index,
                            output logic [31:0] value);
    reg_wr(env, treg(thread, RegDbgAddr), (32'(class_id) << DbgClassShift) | 32'(index));
    reg_wr(env, treg(thread, RegDbgCtrl), DbgRead);
    debug_wait(env, thread);
    reg_rd(env, treg(thread, RegDbgData), value);
  endtask

  task automatic debug_write(gj_sys_env env, int unsigned thread, debug_class_e class_id,
                             int unsigned index, logic [31:0] value);
    reg_wr(env, treg(thread, RegDbgAddr), (32'(class_id) << DbgClassShift) | 32'(index));
    reg_wr(env, treg(thread, RegDbgData), value);
    reg_wr(env, treg(thread, RegDbgCtrl), DbgWrite);
    debug_wait(env, thread);
  endtask

  // Write through the port and give the model the same write
  task automatic debug_write_both(gj_sys_env env, int unsigned thread, gj_ref_thread model,
                                  debug_class_e class_id, int unsigned index, logic [31:0] value);
    gj_write_t write;
    debug_write(env, thread, class_id, index, value);
    write = '{kind: KindScalar, idx: index, value: vec_t'(value), row: '{default: '0}};
    case (class_id)
      ClassPred: write.kind = KindPred;
      ClassAddr: write.kind = KindAddr;
      ClassMod:  write.kind = KindMod;
      default:   write.kind = KindScalar;
    endcase
    model.apply(write);
  endtask

  // Registers keep no reset value, so a register that neither the program nor the host wrote
  // is left out of the comparison.
  function automatic bit written(gj_ref_thread model, gj_kind_e kind, int unsigned index);
    if (kind == KindPred && index == 0) return 1'b1;
    return model.trace[kind][index].size() != 0;
  endfunction

  task automatic compare_one(
      input gj_sys_env env, input int unsigned thread, input gj_ref_thread model,
      input debug_class_e class_id, input int unsigned index, input logic [31:0] expected,
      input string what, inout int unsigned compared, inout int unsigned mismatches);
    string           names [4] = '{"R", "P", "A", "M"};
    gj_kind_e        kinds [4] = '{KindScalar, KindPred, KindAddr, KindMod};
    logic     [31:0] value;
    if (!written(model, kinds[class_id], index)) return;
    debug_read(env, thread, class_id, index, value);
    compared++;
    if (value !== expected) begin
      mismatches++;
      env.fail($sformatf(
               "%s: thread %0d %s%0d reads %h, model %h",
               what,
               thread,
               names[class_id],
               index,
               value,
               expected
               ));
    end
  endtask

  // Read every written scalar, predicate, address and modifier register and compare
  task automatic compare_registers(gj_sys_env env, int unsigned thread, gj_ref_thread model,
                                   string what, int unsigned minimum = 1);
    int unsigned compared = 0;
    int unsigned mismatches = 0;
    for (int unsigned r = 0; r < NumSregs; r++)
      compare_one(env, thread, model, ClassScalar, r, model.r[r], what, compared, mismatches);
    for (int unsigned r = 0; r < NumPregs; r++)
      compare_one(env, thread, model, ClassPred, r, 32'(model.p[r]), what, compared, mismatches);
    for (int unsigned r = 0; r < NumAregs; r++) begin
      compare_one(env, thread, model, ClassAddr, r, model.a[r], what, compared, mismatches);
      compare_one(env, thread, model, ClassMod, r, model.m[r], what, compared, mismatches);
    end
    if (compared < minimum)
      env.fail($sformatf(
               "%s: only %0d registers of thread %0d compared, expected %0d or more",
               what,
               compared,
               thread,
               minimum
               ));
    $display("dbg: %s, thread %0d, %0d registers read, %0d mismatches", what, thread, compared,
             mismatches);
  endtask

  // Model of a thread after its first count bundles
  function automatic gj_ref_thread model_prefix(gj_cfg_t cfg, int unsigned thread, gj_program prog,
                                                int unsigned count);
    gj_ref_thread model = new(cfg, thread);
    model.load_program(prog.base, prog.words);
    model.pc = 16'(prog.base);
    while (model.state == RunActive && model.bundles < count) model.step();
    return model;
  endfunction

  // Every register gets a value of its own, then HALT
  function automatic gj_program fill_program(int unsigned thread);
    gj_program prog = new(code_base(thread));
    for (int unsigned r = 0; r < NumAregs; r++) begin
      set_areg(prog, r, 32'h0001_0000 * (thread + 1) + 32'h40 * r);
      prog.load_const(30, 32'hffff_0000 + 32'(4 * r + thread));
      void'(prog.bundle('{m_mmov(r, 30)}));
    end
    for (int unsigned r = 0; r < NumSregs; r++) begin
      prog.load_const(r, 32'h1357_0000 ^ (32'h0101_0101 * r) ^ 32'(thread << 12));
    end
    for (int unsigned r = 1; r < NumPregs; r++) begin
      void'(prog.bundle('{s_cmp(r[0] ? SopCmpeq : SopCmpne, r, 0, 0)}));
    end
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Halt, read, write and resume --------------------------------------------

  task automatic case_regs(gj_sys_env env);
    gj_run               run = new();
    int unsigned         threads = env.cfg.threads;
    int unsigned         busy = threads - 1;
    int unsigned         body;
    int unsigned         unused_body;
    gj_ref_thread        halted_model;
    gj_ref_thread        fill_model;
    logic         [15:0] pcs                       [$];
    logic         [31:0] value;
    logic         [31:0] error_data;
    logic                error;
    bit                  seen;
    bit                  reached;

    if (threads < 3) begin
      env.fail($sformatf("dbg_regs needs three threads, the build has %0d", threads));
      return;
    end

    // Thread 0 loops and stores, thread 1 fills its registers and halts, the last thread runs long
    run.add(0, work_program(0, data_base(0), 300, code_base(0), 1'b0, 0, body));
    run.add(1, fill_program(1));
    run.add(busy, work_program(busy, data_base(busy), 3000, code_base(busy), 1'b0, 0, unused_body));
    run.model_all(env.cfg);
    load_run(env, run);
    start_run(env, run);

    // Host halt inside the loop
    $display("dbg: halt thread 0 in its loop");
    env.wait_commit(0, 16'(body), 20000, seen);
    if (!seen) env.fail("thread 0 never reached its loop body");
    env.clocks(7);
    run_cmd(env, 0, RunHalt);
    wait_state(env, 0, StateHalted, 2000, reached);
    expect_halt(env, 0, ReasonHost, 0, "host halt");
    check_pc_at(env, 0, run.models[0], "host halt");
    env.trace_pcs(0, pcs);
    halted_model = model_prefix(env.cfg, 0, run.progs[0], pcs.size());
    $display("dbg: thread 0 halted after %0d bundles at PC %h", pcs.size(), halted_model.pc);
    compare_registers(env, 0, halted_model, "host halt", 8);

    // Registers set before HALT
    $display("dbg: thread 1 registers after HALT");
    wait_state(env, 1, StateHalted, 20000, reached);
    expect_halt(env, 1, ReasonHaltOp, 0, "fill program");
    compare_registers(env, 1, run.models[1], "after HALT", NumSregs + NumPregs + 2 * NumAregs);

    // A running thread refuses both starts
    $display("dbg: PSLVERR from running thread %0d", busy);
    reg_wr(env, treg(busy, RegDbgAddr), 32'd1);
    reg_wr(env, treg(busy, RegDbgData), 32'h0bad_0bad);
    env.apb(treg(busy, RegDbgCtrl), 1'b1, DbgWrite, 4'hf, error_data, error);
    if (!error) env.fail("debug write start on a running thread gave no PSLVERR");
    env.apb(treg(busy, RegDbgCtrl), 1'b1, DbgRead, 4'hf, error_data, error);
    if (!error) env.fail("debug read start on a running thread gave no PSLVERR");
    reg_expect(env, treg(busy, RegDbgCtrl), 0, "DBG_CTRL after refused starts", DbgDone);

    // Registers written while halted, then used by the rest of the loop
    $display("dbg: write thread 0 registers and resume");
    debug_write_both(env, 0, halted_model, ClassScalar, 1, 32'h0000_0100);
    debug_write_both(env, 0, halted_model, ClassScalar, 2, 32'h0007_0000);
    debug_write_both(env, 0, halted_model, ClassAddr, 0, data_base(0) + 32'h800);
    debug_write_both(env, 0, halted_model, ClassMod, 0, 32'd8);
    debug_write_both(env, 0, halted_model, ClassPred, 5, 32'd1);
    debug_write_both(env, 0, halted_model, ClassScalar, 17, 32'hcafe_f00d);
    debug_read(env, 0, ClassScalar, 1, value);
    if (value !== 32'h100) env.fail($sformatf("R1 reads %h after a debug write of 100", value));
    debug_read(env, 0, ClassMod, 0, value);
    if (value !== 32'd8) env.fail($sformatf("M0 reads %h after a debug write of 8", value));
    void'(halted_model.run(50000));
    $display("dbg: model of thread 0 ends after %0d bundles, state %0d", halted_model.bundles,
             halted_model.state);
    run_cmd(env, 0, RunResume);

    wait_halted(env, run.mask, 400000);
    expect_halt(env, 0, ReasonHaltOp, 0, "thread 0 end");
    expect_halt(env, busy, ReasonHaltOp, 0, "busy thread end");
    void'(compare_thread(env, 0, halted_model));
    compare_memory(env, halted_model, data_base(0), data_base(0) + 32'h2000);
    compare_registers(env, 0, halted_model, "end of resumed run", 10);
    void'(compare_thread(env, busy, run.models[busy]));
    compare_memory(env, run.models[busy], data_base(busy), data_base(busy) + 32'h1000);
    compare_registers(env, busy, run.models[busy], "busy thread end", 8);
  endtask

  // Breakpoint, write and single steps ---------------------------------------

  task automatic case_step(gj_sys_env env);
    gj_run               run = new();
    int unsigned         body;
    logic         [15:0] bp;
    logic         [15:0] pcs         [$];
    gj_ref_thread        model;
    bit                  reached;

    run.add(0, work_program(0, data_base(0), 40, code_base(0), 1'b0, 0, body));
    run.model_all(env.cfg);
    load_run(env, run);
    bp = 16'(body + 4);
    reg_wr(env, treg(0, RegBreakBase + 16'h8), 32'(bp));
    reg_wr(env, treg(0, RegBreakBase + 16'hc), 1);
    start_run(env, run);

    // Stop at the breakpoint and read the state there
    $display("dbg: thread 0 at its breakpoint");
    wait_state(env, 0, StateHalted, 20000, reached);
    expect_halt(env, 0, ReasonBreak, 0, "breakpoint");
    reg_expect(env, treg(0, RegPc), 32'(bp), "PC at breakpoint");
    env.trace_pcs(0, pcs);
    model = model_prefix(env.cfg, 0, run.progs[0], pcs.size());
    compare_registers(env, 0, model, "breakpoint", 8);

    // Change the running sum, then step and read after every bundle
    debug_write_both(env, 0, model, ClassScalar, 2, 32'h0040_0000);
    debug_write_both(env, 0, model, ClassScalar, 1, 32'h0000_1000);
    reg_wr(env, treg(0, RegBreakBase + 16'hc), 0);
    for (int unsigned step = 0; step < 5; step++) begin
      run_cmd(env, 0, RunStep);
      wait_state(env, 0, StateHalted, 2000, reached);
      env.clocks(4);
      expect_halt(env, 0, ReasonStep, 0, "step");
      model.step();
      reg_expect(env, treg(0, RegPc), 32'(model.pc), $sformatf("PC after step %0d", step));
      compare_registers(env, 0, model, $sformatf("step %0d", step), 8);
    end

    // Run to the end with the written values
    void'(model.run(50000));
    run_cmd(env, 0, RunResume);
    wait_halted(env, run.mask, 100000);
    expect_halt(env, 0, ReasonHaltOp, 0, "end of run");
    void'(compare_thread(env, 0, model));
    compare_memory(env, model, data_base(0), data_base(0) + 32'h1000);
    compare_registers(env, 0, model, "end of run", 10);
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_debug_cases;
    static task case_regs(gj_sys_env env);
      gj_debug_tests_pkg::case_regs(env);
    endtask

    static task case_step(gj_sys_env env);
      gj_debug_tests_pkg::case_step(env);
    endtask
  endclass

  // Case by name
  task automatic run_debug_case(input string name, input gj_sys_env env, input int unsigned seed,
                                output bit known);
    known = 1'b1;
    case (name)
      "dbg_regs": gj_debug_cases::case_regs(env);
      "dbg_step": gj_debug_cases::case_step(env);
      default: known = 1'b0;
    endcase
  endtask

endpackage
