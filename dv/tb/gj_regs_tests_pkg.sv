// Halted-thread register access cases

package gj_regs_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;

  // Debug registers of a thread block
  localparam logic [15:0] RegDbgAddr = 16'h060;
  localparam logic [15:0] RegDbgData = 16'h064;
  localparam logic [15:0] RegDbgCtrl = 16'h068;
  localparam logic [31:0] DbgRead = 32'h1;
  localparam logic [31:0] DbgWrite = 32'h2;

  typedef enum int unsigned {
    ClassScalar = 0,
    ClassPred   = 1,
    ClassAddr   = 2,
    ClassMod    = 3,
    ClassVector = 4,
    ClassAcc    = 5,
    ClassCtrl   = 6
  } gj_dbg_class_e;

  // Control registers the control class reaches, in order
  localparam int unsigned CtrlNumbers[17] = '{
      'h00, 'h01, 'h02, 'h03, 'h04, 'h05, 'h08, 'h09, 'h0a, 'h0b, 'h0c, 'h0d, 'h0e, 'h0f, 'h10,
      'h14, 'h15
  };

  function automatic logic [31:0] dbg_addr(gj_dbg_class_e class_id, int unsigned index,
                                           int unsigned word = 0);
    return (32'(word) << 16) | (32'(class_id) << 8) | 32'(index);
  endfunction

  // Start an access and poll for done, with PSLVERR returned instead of failing
  task automatic dbg_start(input gj_sys_env env, input int unsigned thread,
                           input logic [31:0] command, output logic error);
    logic [31:0] unused;
    env.apb(treg(thread, RegDbgCtrl), 1'b1, command, 4'hf, unused, error);
  endtask

  task automatic dbg_read(input gj_sys_env env, input int unsigned thread,
                          input gj_dbg_class_e class_id, input int unsigned index,
                          input int unsigned word, output logic [31:0] value);
    logic error;
    reg_wr(env, treg(thread, RegDbgAddr), dbg_addr(class_id, index, word));
    dbg_start(env, thread, DbgRead, error);
    if (error) env.fail($sformatf("thread %0d debug read of class %0d index %0d answered PSLVERR",
                                  thread, class_id, index));
    gj_debug_tests_pkg::debug_wait(env, thread);
    reg_rd(env, treg(thread, RegDbgData), value);
  endtask

  task automatic dbg_write(gj_sys_env env, int unsigned thread, gj_dbg_class_e class_id,
                           int unsigned index, int unsigned word, logic [31:0] value);
    logic error;
    reg_wr(env, treg(thread, RegDbgAddr), dbg_addr(class_id, index, word));
    reg_wr(env, treg(thread, RegDbgData), value);
    dbg_start(env, thread, DbgWrite, error);
    if (error) env.fail($sformatf("thread %0d debug write of class %0d index %0d answered PSLVERR",
                                  thread, class_id, index));
    gj_debug_tests_pkg::debug_wait(env, thread);
  endtask

  // Expected value of one register word from the model
  function automatic logic [31:0] model_word(gj_ref_thread model, gj_dbg_class_e class_id,
                                             int unsigned index, int unsigned word);
    case (class_id)
      ClassScalar: return model.r[index];
      ClassPred: return 32'(index == 0 ? 1'b1 : model.p[index]);
      ClassAddr: return model.a[index];
      ClassMod: return model.m[index];
      ClassVector: return model.v[index][32*word+:32];
      ClassAcc:
      return word % 2 ? 32'(model.acc[index][word/2][39:32]) : model.acc[index][word/2][31:0];
      default: return model.read_cr(index);
    endcase
  endfunction

  // Apply a debug write to the model, through the trace for the classes the trace sees
  function automatic void model_write(gj_ref_thread model, gj_dbg_class_e class_id,
                                      int unsigned index, int unsigned word, logic [31:0] value);
    gj_write_t wr;
    wr = '{kind: KindScalar, idx: index, value: vec_t'(value), row: '{default: '0}};
    case (class_id)
      ClassScalar: model.apply(wr);
      ClassPred: begin
        wr.kind  = KindPred;
        wr.value = vec_t'(value[0]);
        model.apply(wr);
      end
      ClassAddr: begin
        wr.kind = KindAddr;
        model.apply(wr);
      end
      ClassMod: begin
        wr.kind = KindMod;
        model.apply(wr);
      end
      ClassVector: model.v[index][32*word+:32] = value;
      ClassAcc:
      if (word % 2) model.acc[index][word/2][39:32] = value[7:0];
      else model.acc[index][word/2][31:0] = value;
      default: if (!(index inside {CrThreadId, CrCycle})) model.write_cr(index, value);
    endcase
  endfunction

  // Registers written in a round, read back afterwards
  typedef struct {
    gj_dbg_class_e class_id;
    int unsigned   index;
    int unsigned   word;
  } gj_dbg_reg_t;

  task automatic dbg_write_both(gj_sys_env env, int unsigned thread, gj_ref_thread model,
                                gj_dbg_class_e class_id, int unsigned index, int unsigned word,
                                logic [31:0] value, ref gj_dbg_reg_t done[$]);
    dbg_write(env, thread, class_id, index, word, value);
    model_write(model, class_id, index, word, value);
    done.push_back('{class_id, index, word});
  endtask

  task automatic compare_written(gj_sys_env env, int unsigned thread, gj_ref_thread model,
                                 gj_dbg_reg_t regs[$]);
    int unsigned bad = 0;
    foreach (regs[i]) begin
      logic [31:0] seen;
      logic [31:0] expected = model_word(model, regs[i].class_id, regs[i].index, regs[i].word);
      dbg_read(env, thread, regs[i].class_id, regs[i].index, regs[i].word, seen);
      if (regs[i].class_id == ClassCtrl && regs[i].index == CrCycle) continue;
      if (seen !== expected) begin
        bad++;
        env.fail($sformatf("thread %0d class %0d index %0d word %0d: %h after the write, model %h",
                           thread, regs[i].class_id, regs[i].index, regs[i].word, seen, expected));
      end
    end
    $display("regs: %0d written registers read back, %0d wrong", regs.size(), bad);
  endtask

  // Read every register of every class and compare with the model
  task automatic compare_all(gj_sys_env env, int unsigned thread, gj_ref_thread model,
                             string when);
    int unsigned   words = env.cfg.vec_bits / 32;
    int unsigned   lanes = env.cfg.vec_bits / 16;
    int unsigned   compared = 0;
    int unsigned   bad = 0;
    string         names[7] = '{"R", "P", "A", "M", "V", "ACC", "CR"};
    gj_dbg_class_e classes[7] = '{
        ClassScalar, ClassPred, ClassAddr, ClassMod, ClassVector, ClassAcc, ClassCtrl
    };
    foreach (classes[c]) begin
      int unsigned count;
      int unsigned per;
      case (classes[c])
        ClassScalar: count = NumSregs;
        ClassPred, ClassAddr, ClassMod, ClassAcc: count = 8;
        ClassVector: count = NumVregs;
        default: count = $size(CtrlNumbers);
      endcase
      per = classes[c] == ClassVector ? words : classes[c] == ClassAcc ? 2 * lanes : 1;
      for (int unsigned i = 0; i < count; i++)
      for (int unsigned w = 0; w < per; w++) begin
        int unsigned index = classes[c] == ClassCtrl ? CtrlNumbers[i] : i;
        logic [31:0] seen;
        logic [31:0] expected;
        dbg_read(env, thread, classes[c], index, w, seen);
        if (classes[c] == ClassCtrl && index == CrCycle) continue;
        expected = model_word(model, classes[c], index, w);
        compared++;
        if (seen !== expected) begin
          bad++;
          if (bad <= 12)
            env.fail($sformatf("%s: thread %0d %s%0d word %0d reads %h, model %h", when, thread,
                               names[c], index, w, seen, expected));
        end
      end
    end
    $display("regs: %s, thread %0d, %0d register words compared, %0d wrong", when, thread,
             compared, bad);
  endtask

  // The thread under test: every class filled, then a buffered loop with MACs, Gold and stores
  function automatic gj_program subject_program(gj_cfg_t cfg, int unsigned thread,
                                                logic [31:0] data, output int unsigned body_pc,
                                                output int unsigned stop_pc,
                                                output int unsigned after_pc);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = cfg.vec_bits / 8;
    int unsigned at;
    zero_scalars(prog);

    // Address and modifier registers
    set_areg(prog, 0, data + 32 * vb);
    set_areg(prog, 1, data);
    set_areg(prog, 2, data + 24 * vb);
    set_areg(prog, 3, data + 160 * vb);
    for (int unsigned k = 4; k < 8; k++) set_areg(prog, k, data + 20 * vb + 4 * k);
    prog.load_const(30, vb);
    void'(prog.bundle('{m_mmov(0, 30), m_mmov(1, 30, SlotM1)}));
    void'(prog.bundle('{s_movi(29, 4)}));
    void'(prog.bundle('{m_mmov(2, 29), m_mmov(3, 30, SlotM1)}));
    for (int unsigned k = 4; k < 8; k++) begin
      prog.load_const(28, 32'h0101_0003 * k + 32'(thread));
      void'(prog.bundle('{m_mmov(k, 28)}));
    end

    // Vectors, then accumulators from them, with negative lanes reaching the top bits
    for (int unsigned v = 0; v < NumVregs; v++)
    void'(prog.bundle('{m_post(MemLdvp, v, 1, AmodLinear)}));
    nops(prog, 3);
    for (int unsigned a = 0; a < NumAccs; a += 2)
    void'(prog.bundle(
        '{v_mac(MacMul, a, a, a + 8, 0, SlotV0), v_mac(MacMul, a + 1, a + 1, a + 9, 0, SlotV1)}
    ));
    for (int unsigned a = 0; a < NumAccs; a += 2)
    void'(prog.bundle(
        '{v_mac(MacMac, a, a + 4, 15 - a, 0, SlotV0), v_mac(MacMac, a + 1, a + 5, 8, 0, SlotV1)}
    ));

    // Scalars, predicates, control registers and the Gold state
    for (int unsigned r = 1; r < 28; r += 2)
    void'(prog.bundle(
        '{
            s_movi(r, int'(131 * r + 17 * thread) - 2000),
            s_movi(r + 1, int'(59 * r + thread), SlotS1)
        }
    ));
    for (int unsigned p = 1; p < NumPregs; p++)
    void'(prog.bundle('{s_cmpi(SopCmplti, p, p * 3, int'(40 * p) - 150)}));
    prog.load_const(28, 32'h1234_5678 + 32'(thread));
    void'(prog.bundle('{c_mtcr(28, CrEpc)}));
    prog.load_const(28, 32'h0000_00f3);
    void'(prog.bundle('{c_mtcr(28, CrCause)}));
    prog.load_const(28, 32'h00f0_0f0f);
    void'(prog.bundle('{c_mtcr(28, CrImask)}));
    void'(prog.bundle('{s_movi(28, 1)}));
    void'(prog.bundle('{c_mtcr(28, CrStatus)}));
    prog.load_const(28, 32'h0badc0de ^ 32'(thread));
    void'(prog.bundle('{v_alu(ValGinit, 0, 28)}));
    nops(prog, 3);
    void'(prog.bundle('{s_movi(3, 40), s_movi(10, 0, SlotS1)}));

    // Loop of eight bundles, short enough for the loop buffer
    at = prog.bundle('{c_loop(0, 3, 0)});
    body_pc = prog.bundle(
        '{v_mac(MacMac, 0, 1, 2), v_alu(ValGgen, 5, 0), s_alui(SopAddi, 10, 10, 3)}
    );
    void'(prog.bundle('{m_post(MemStvp, 5, 0, AmodLinear), s_alu(SopAdd, 11, 11, 10)}));
    stop_pc = prog.bundle(
        '{v_alu(ValAdd, 7, 7, 5), s_cmpi(SopCmpgti, 4, 10, 60), s_alui(SopAddi, 13, 13, 1, SlotS1)}
    );
    after_pc = prog.bundle(
        '{guard(s_alui(SopAddi, 12, 12, 1), 4), m_post(MemStwp, 11, 2, AmodLinear)}
    );
    void'(prog.bundle('{v_rd(6, 0, 4), s_alu(SopXor, 14, 14, 11)}));
    nops(prog, 2);
    void'(prog.bundle(
        '{m_post(MemStvp, 6, 0, AmodLinear), m_post(MemStvp, 7, 3, AmodLinear, SlotM1)}
    ));
    close_loop(prog, at, 0, 3);

    // Control registers, accumulators and every register to memory
    nops(prog, 3);
    void'(prog.bundle('{c_mfcr(15, CrStatus)}));
    void'(prog.bundle('{c_mfcr(16, CrEpc)}));
    void'(prog.bundle('{c_mfcr(17, CrCause)}));
    void'(prog.bundle('{c_mfcr(18, CrImask)}));
    void'(prog.bundle('{c_mfcr(19, CrLoopBase + 2)}));
    void'(prog.bundle('{c_mfcr(20, CrGoldX1)}));
    void'(prog.bundle('{c_mfcr(21, CrGoldX2)}));
    for (int unsigned a = 0; a < NumAccs; a += 2)
    void'(prog.bundle('{v_rd(8 + a, a, 2, SlotV0), v_rd(9 + a, a + 1, 9, SlotV1)}));
    nops(prog, 3);
    for (int unsigned v = 0; v < NumVregs; v++)
    void'(prog.bundle('{m_post(MemStvp, v, 0, AmodLinear)}));
    for (int unsigned r = 0; r < NumSregs; r += 2)
    void'(prog.bundle(
        '{m_post(MemStwp, r, 2, AmodLinear, SlotM0), m_mem(MemStw, r + 1, 3, int'(r), SlotM1)}
    ));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // A thread that keeps running meanwhile
  function automatic gj_program background_program(gj_cfg_t cfg, int unsigned thread,
                                                   logic [31:0] data, int unsigned rounds);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = cfg.vec_bits / 8;
    int unsigned at;
    zero_scalars(prog);
    set_areg(prog, 0, data);
    set_areg(prog, 1, data + 4 * vb);
    void'(prog.bundle('{m_mem(MemLdv, 1, 0, 0), m_mem(MemLdv, 2, 0, int'(vb / 2), SlotM1)}));
    prog.load_const(3, rounds);
    at = prog.bundle('{c_loop(0, 3, 0)});
    void'(prog.bundle('{v_alu(ValAdd, 3, 3, 1), s_alui(SopAddi, 5, 5, 7)}));
    void'(prog.bundle('{v_alu(ValXor, 1, 1, 2), m_mem(MemStv, 3, 1, 0)}));
    void'(prog.bundle('{m_mem(MemStw, 5, 1, int'(vb / 4)), s_alu(SopAdd, 6, 6, 5)}));
    close_loop(prog, at, 0, 3);
    void'(prog.bundle(
        '{m_mem(MemStv, 1, 1, int'(vb)), m_mem(MemStw, 6, 1, int'(vb / 2) + 1, SlotM1)}
    ));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  function automatic logic [31:0] data_of(gj_cfg_t cfg, int unsigned thread);
    return line_addr(cfg, ThreadLines * thread + 512);
  endfunction

  // Model of one thread from its start, stopped after a number of bundles when given
  function automatic gj_ref_thread new_model(gj_cfg_t cfg, int unsigned thread, gj_program prog,
                                             byte unsigned image[], bit loaded[]);
    gj_ref_thread model = new(cfg, thread);
    model.mem = image;
    model.mem_known = loaded;
    model.load_program(prog.base, prog.words);
    model.pc = 16'(prog.base);
    return model;
  endfunction

  // One round: thread subject stops at a breakpoint in its loop while the others run
  task automatic regs_round(gj_sys_env env, int unsigned subject, int unsigned round, int seed);
    gj_cfg_t         cfg = env.cfg;
    int unsigned     vb = cfg.vec_bits / 8;
    int unsigned     threads = cfg.threads;
    int unsigned     other = (subject + 1) % threads;
    gj_program       progs    [MaxThreads];
    gj_ref_thread    models   [MaxThreads];
    gj_image         data = new();
    byte unsigned    image    [];
    byte unsigned    expected [];
    bit              loaded   [];
    bit              written  [];
    logic [15:0]     seen_pcs [$];
    logic [31:0]     value;
    logic [31:0]     status;
    logic [31:0]     remaining;
    logic            error;
    int unsigned     body_pc;
    int unsigned     stop_pc;
    int unsigned     after_pc;
    int unsigned     state;
    int unsigned     reason;
    int unsigned     cause;
    bit              seen;
    logic [MaxThreads-1:0] mask = '0;
    gj_dbg_reg_t     written_regs[$];
    gj_ref_thread    model;

    $display("regs: round %0d, thread %0d stops at a breakpoint", round, subject);
    for (int unsigned t = 0; t < threads; t++) begin
      if (t == subject) progs[t] = subject_program(cfg, t, data_of(cfg, t), body_pc, stop_pc,
                                                   after_pc);
      else progs[t] = background_program(cfg, t, data_of(cfg, t), 500 + 100 * t);
      data.add_random(data_of(cfg, t), 16 * vb, 1000 * seed + 10 * round + t);
      mask[t] = 1'b1;
    end
    image = new[cfg.dmem_bytes];
    loaded = new[cfg.dmem_bytes];
    foreach (data.addr[i])
      foreach (data.bytes[i][k]) begin
        image[data.addr[i]+k]  = data.bytes[i][k];
        loaded[data.addr[i]+k] = 1'b1;
      end
    for (int unsigned t = 0; t < threads; t++)
      models[t] = new_model(cfg, t, progs[t], image, loaded);
    model = models[subject];

    // Load and start, the others first
    for (int unsigned t = 0; t < threads; t++) env.load_program(progs[t]);
    load_image(env, data);
    reg_wr(env, treg(subject, RegBreakBase + 4), 32'h0);
    env.trace_clear();
    for (int unsigned t = 0; t < threads; t++)
      if (t != subject) start_thread(env, t, 16'(progs[t].base));
    start_thread(env, subject, 16'(progs[subject].base));

    // Arm the breakpoint once the loop runs from the buffer
    for (int unsigned k = 0; k < 5 + round; k++) begin
      env.wait_commit(subject, 16'(body_pc), 20000, seen);
      if (!seen) env.fail($sformatf("thread %0d never reached its loop body", subject));
    end
    reg_wr(env, treg(subject, RegBreakBase), stop_pc);
    reg_wr(env, treg(subject, RegBreakBase + 4), 32'h1);
    wait_state(env, subject, StateHalted, 20000, seen);
    thread_status(env, subject, state, reason, cause);
    if (reason != ReasonBreak)
      env.fail($sformatf("thread %0d halted with reason %0d", subject, reason));
    reg_expect(env, treg(subject, RegFaultPc), stop_pc, "FAULT_PC at the breakpoint");
    reg_expect(env, treg(subject, RegPc), stop_pc, "PC at the breakpoint");

    // Access to a running thread is refused and changes nothing
    reg_rd(env, treg(other, RegStatus), status);
    if (status[1:0] != StateRunning)
      env.fail($sformatf("thread %0d had stopped before the running-thread access", other));
    reg_wr(env, treg(other, RegDbgAddr), dbg_addr(ClassScalar, 5));
    reg_wr(env, treg(other, RegDbgData), 32'h5555_aaaa);
    dbg_start(env, other, DbgWrite, error);
    if (!error)
      env.fail($sformatf("debug write to running thread %0d answered without PSLVERR", other));
    reg_wr(env, treg(other, RegDbgAddr), dbg_addr(ClassVector, 3, 1));
    dbg_start(env, other, DbgRead, error);
    if (!error)
      env.fail($sformatf("debug read of running thread %0d answered without PSLVERR", other));
    env.apb(treg(other, RegPc), 1'b1, 32'h40, 4'hf, value, error);
    if (!error)
      env.fail($sformatf("PC write to running thread %0d answered without PSLVERR", other));

    // Step the model as far as the design committed
    env.trace_pcs(subject, seen_pcs);
    void'(models[subject].run(seen_pcs.size()));
    if (models[subject].state == RunLimit) models[subject].state = RunActive;
    if (models[subject].pc != stop_pc)
      env.fail($sformatf("model of thread %0d is at %h after %0d bundles, design at %h", subject,
                         models[subject].pc, seen_pcs.size(), stop_pc));
    remaining = models[subject].read_cr(CrLoopBase + 2);
    $display("regs: thread %0d stopped after %0d bundles, loop count %0d", subject,
             seen_pcs.size(), remaining);
    if (remaining < 2 || remaining >= 40)
      env.fail("the breakpoint did not stop the thread inside its loop");
    compare_all(env, subject, models[subject], "at the breakpoint");

    // New values for every class, the loop count and the Gold state among them
    dbg_write_both(env, subject, model, ClassScalar, 10, 0, 32'h0000_0100 + round, written_regs);
    dbg_write_both(env, subject, model, ClassScalar, 11, 0, 32'hfedc_ba98, written_regs);
    dbg_write_both(env, subject, model, ClassPred, 4, 0, 32'h1, written_regs);
    dbg_write_both(env, subject, model, ClassPred, 6, 0, 32'h0, written_regs);
    dbg_write_both(env, subject, model, ClassPred, 0, 0, 32'h0, written_regs);
    dbg_write_both(env, subject, model, ClassAddr, 0, 0, model.a[0] + 8 * vb, written_regs);
    dbg_write_both(env, subject, model, ClassMod, 2, 0, 32'h8, written_regs);
    dbg_write_both(env, subject, model, ClassVector, 7, 3, 32'hdead_beef, written_regs);
    dbg_write_both(env, subject, model, ClassVector, 1, cfg.vec_bits / 32 - 1,
                   32'h7fff_8001, written_regs);
    dbg_write_both(env, subject, model, ClassAcc, 0, 4, 32'h0123_4567, written_regs);
    dbg_write_both(env, subject, model, ClassAcc, 0, 5, 32'hffff_ff5a, written_regs);
    dbg_write_both(env, subject, model, ClassAcc, 3, cfg.vec_bits / 8 - 1, 32'h80, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrStatus, 0, 32'h0, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrEpc, 0, 32'h0001_4321, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrCause, 0, 32'h27, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrImask, 0, 32'h8000_ffff, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrThreadId, 0, 32'h3, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrCycle, 0, 32'h0, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrLoopBase + 2, 0,
                   round % 2 ? 32'h1_0003 : remaining + 4, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrGoldX1, 0, 32'h5a5a_1234, written_regs);
    dbg_write_both(env, subject, model, ClassCtrl, CrGoldX2, 0, 32'h8765_4321, written_regs);
    if (round % 2) begin
      reg_wr(env, treg(subject, RegPc), after_pc);
      models[subject].pc = 16'(after_pc);
    end
    compare_written(env, subject, models[subject], written_regs);
    reg_expect(env, treg(subject, RegPc), round % 2 ? after_pc : stop_pc, "PC after the writes");

    // Resume past the disarmed breakpoint and run everything to the end
    reg_wr(env, treg(subject, RegBreakBase + 4), 32'h0);
    run_cmd(env, subject, RunResume);
    wait_halted(env, mask, 400000);
    for (int unsigned t = 0; t < threads; t++) begin
      if (models[t].state == RunActive) void'(models[t].run(50000));
      $display("regs: model thread %0d ran %0d bundles, state %0d", t, models[t].bundles,
               models[t].state);
      if (models[t].state != RunHalted)
        env.fail($sformatf("model thread %0d did not halt, fault %0d at %h (%h)", t,
                           models[t].fault, models[t].fault_pc,
                           models[t].pmem[models[t].fault_pc/4]));
      if (models[t].unknown_reads != 0)
        env.fail($sformatf("model thread %0d loads bytes the case never wrote", t));
      thread_status(env, t, state, reason, cause);
      if (state != StateHalted || reason != ReasonHaltOp)
        env.fail($sformatf("thread %0d ended in state %0d, reason %0d", t, state, reason));
      void'(compare_thread(env, t, models[t]));
    end

    // Data memory, with each thread's stores
    expected = image;
    written = new[cfg.dmem_bytes];
    for (int unsigned t = 0; t < threads; t++)
      for (int unsigned a = 0; a < cfg.dmem_bytes; a++)
        if (models[t].mem_written[a]) begin
          written[a]  = 1'b1;
          expected[a] = models[t].mem[a];
        end
    compare_data(env, expected, loaded, written);
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_regs_cases;
    static task regs_round(gj_sys_env env, int unsigned subject, int unsigned round, int seed);
      gj_regs_tests_pkg::regs_round(env, subject, round, seed);
    endtask
  endclass

  task automatic run_regs_test(input string name, input gj_sys_env env, input int seed,
                               output bit known);
    known = 1'b1;
    case (name)
      "regs_all_classes": begin
        int unsigned subject;
        if (!$value$plusargs("subject=%d", subject)) subject = 0;
        if (subject >= env.cfg.threads) env.fail($sformatf("no thread %0d in this build", subject));
        else gj_regs_cases::regs_round(env, subject, subject, seed);
      end
      default: known = 1'b0;
    endcase
  endtask

endpackage
