// System cases at the block ports

package gj_sys_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;

  // Global registers
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegSemFlags = 16'h0004;
  localparam logic [15:0] RegPerfCtrl = 16'h0010;
  localparam logic [15:0] RegCycleLo = 16'h0014;
  localparam logic [15:0] RegCycleHi = 16'h0018;
  localparam logic [15:0] RegDmaBeats = 16'h001c;
  localparam logic [15:0] RegIssueStall = 16'h0020;
  localparam logic [15:0] RegReplays = 16'h0024;
  localparam logic [15:0] RegBankConflicts = 16'h0038;
  localparam logic [15:0] RegSemBase = 16'h0100;
  localparam logic [15:0] RegDmaBase = 16'h8000;

  // Thread block
  localparam logic [15:0] RegThreadBase = 16'h1000;
  localparam logic [15:0] RegThreadStride = 16'h0400;
  localparam logic [15:0] RegStartPc = 16'h000;
  localparam logic [15:0] RegRunCtrl = 16'h004;
  localparam logic [15:0] RegStatus = 16'h008;
  localparam logic [15:0] RegFaultPc = 16'h00c;
  localparam logic [15:0] RegPc = 16'h010;
  localparam logic [15:0] RegIrqEnable = 16'h014;
  localparam logic [15:0] RegIrqPending = 16'h018;
  localparam logic [15:0] RegVectorBase = 16'h01c;
  localparam logic [15:0] RegEventCause = 16'h020;
  localparam logic [15:0] RegEventEnable = 16'h024;
  localparam logic [15:0] RegSysCause = 16'h028;
  localparam logic [15:0] RegSysEnable = 16'h02c;
  localparam logic [15:0] RegIssueShare = 16'h030;
  localparam logic [15:0] RegWaitBound = 16'h034;
  localparam logic [15:0] RegPerfBundles = 16'h040;
  localparam logic [15:0] RegRegionBase = 16'h080;
  localparam logic [15:0] RegBreakBase = 16'h100;

  localparam logic [31:0] RunStart = 32'h01;
  localparam logic [31:0] RunHalt = 32'h02;
  localparam logic [31:0] RunResume = 32'h04;
  localparam logic [31:0] RunStep = 32'h08;
  localparam logic [31:0] RunSoftReset = 32'h10;

  localparam int unsigned StateHalted = 0;
  localparam int unsigned StateRunning = 1;
  localparam int unsigned StateSleeping = 3;

  localparam int unsigned ReasonReset = 0;
  localparam int unsigned ReasonHost = 1;
  localparam int unsigned ReasonFault = 2;
  localparam int unsigned ReasonBreak = 3;
  localparam int unsigned ReasonStep = 4;
  localparam int unsigned ReasonHaltOp = 5;
  localparam int unsigned ReasonSoftReset = 6;

  // DMA channel registers
  localparam int unsigned DmaCtrl = 0;
  localparam int unsigned DmaStatus = 1;
  localparam int unsigned DmaSysLo = 2;
  localparam int unsigned DmaSysHi = 3;
  localparam int unsigned DmaLocal = 4;
  localparam int unsigned DmaSize = 5;
  localparam int unsigned DmaSysStride = 6;
  localparam int unsigned DmaLocalStride = 7;
  localparam logic [31:0] DmaStart = 32'h1;
  localparam logic [31:0] DmaOutbound = 32'h4;
  localparam logic [31:0] DmaEventEnable = 32'h8;
  localparam logic [31:0] DmaMaxLen16 = 32'h0f00;

  // Host windows
  localparam logic [31:0] PmemWindow = 32'h0000_0000;
  localparam logic [31:0] DmemWindow = 32'h0010_0000;

  // Registers that interrupt handlers own
  localparam int unsigned HandlerCause = 27;
  localparam int unsigned HandlerEpc = 28;
  localparam int unsigned HandlerCount = 29;
  localparam int unsigned HandlerNext = 24;
  localparam int unsigned HandlerLog = 5;
  localparam int unsigned HandlerCounter = 6;
  localparam logic [31:0] HandlerSkipRegs = 32'h3900_0000;
  localparam logic [7:0] HandlerSkipAregs = 8'h20;

  typedef logic [63:0] beat_t;

  // Port handshake bits seen by the reset case
  typedef enum int {
    FlagHostAwReady,
    FlagHostWReady,
    FlagHostArReady,
    FlagHostBValid,
    FlagHostRValid,
    FlagDmaAwValid,
    FlagDmaWValid,
    FlagDmaArValid,
    FlagDmaRReady,
    FlagDmaBReady,
    FlagApbReady
  } gj_port_flag_e;

  // Testbench services behind the block ports
  virtual class gj_sys_env;
    gj_cfg_t     cfg;
    int unsigned errors = 0;

    function new(gj_cfg_t cfg);
      this.cfg = cfg;
    endfunction

    function void fail(string what);
      errors++;
      $error("%s", what);
    endfunction

    pure virtual task apb(input logic [15:0] addr, input bit write, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    pure virtual task host_write(input logic [31:0] addr, input logic [1:0] burst,
                                 input logic [2:0] size, input beat_t data[$],
                                 input logic [7:0] strb[$], output logic [1:0] resp);
    pure virtual task host_read(input logic [31:0] addr, input logic [1:0] burst,
                                input logic [2:0] size, input int unsigned beats,
                                output beat_t data[$], output logic [1:0] resp);
    pure virtual task load_program(gj_program prog);
    pure virtual task load_data(logic [31:0] addr, byte unsigned bytes[$]);
    pure virtual task read_data(input logic [31:0] addr, input int unsigned count,
                                output byte unsigned bytes[$]);
    pure virtual task clocks(int unsigned count);
    pure virtual task irq_pulse(int unsigned line, int unsigned cycles);
    pure virtual task wait_commit(input int unsigned thread, input logic [15:0] pc,
                                  input int unsigned limit, output bit seen);
    pure virtual task set_reset(bit active);
    pure virtual task reset_in_pm_write(int unsigned nth, int unsigned later,
                                        int unsigned offset_ps);
    pure virtual function int unsigned pm_write_count();
    pure virtual function void abandon();
    pure virtual function void host_pace(int unsigned valid_gap_pct, int unsigned ready_pct);
    pure virtual function longint unsigned now();
    pure virtual function void trace_clear();
    pure virtual function void trace_pcs(input int unsigned thread, output logic [15:0] pcs[$]);
    pure virtual function void trace_writes(input int unsigned thread, input gj_kind_e kind,
                                            input int unsigned idx, output vec_t values[$]);
    pure virtual function logic [MaxThreads-1:0] events();
    pure virtual function logic [15:0] port_flags();
    pure virtual function void sys_poke(logic [39:0] addr, byte unsigned value);
    pure virtual function byte unsigned sys_peek(logic [39:0] addr);
    pure virtual function void sys_errors(bit enable, logic [39:0] lo, logic [39:0] hi);
  endclass

  // Register access
  function automatic logic [15:0] treg(int unsigned thread, logic [15:0] offset);
    return RegThreadBase + RegThreadStride * 16'(thread) + offset;
  endfunction

  function automatic logic [15:0] dreg(int unsigned channel, int unsigned index);
    return RegDmaBase + 16'(32 * channel + 4 * index);
  endfunction

  task automatic reg_wr(gj_sys_env env, logic [15:0] addr, logic [31:0] value);
    logic [31:0] unused;
    logic        error;
    env.apb(addr, 1'b1, value, 4'hf, unused, error);
    if (error) env.fail($sformatf("APB write %h answered PSLVERR", addr));
  endtask

  task automatic reg_rd(input gj_sys_env env, input logic [15:0] addr, output logic [31:0] value);
    logic error;
    env.apb(addr, 1'b0, 32'h0, 4'h0, value, error);
    if (error) env.fail($sformatf("APB read %h answered PSLVERR", addr));
  endtask

  task automatic reg_expect(gj_sys_env env, logic [15:0] addr, logic [31:0] expected, string what,
                            logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] value;
    reg_rd(env, addr, value);
    if ((value & mask) !== (expected & mask))
      env.fail($sformatf("%s at %h reads %h, expected %h", what, addr, value, expected));
  endtask

  task automatic run_cmd(gj_sys_env env, int unsigned thread, logic [31:0] command);
    reg_wr(env, treg(thread, RegRunCtrl), command);
  endtask

  task automatic start_thread(gj_sys_env env, int unsigned thread, logic [15:0] pc);
    reg_wr(env, treg(thread, RegStartPc), 32'(pc));
    run_cmd(env, thread, RunStart);
  endtask

  task automatic thread_status(input gj_sys_env env, input int unsigned thread,
                               output int unsigned state, output int unsigned reason,
                               output int unsigned cause);
    logic [31:0] value;
    reg_rd(env, treg(thread, RegStatus), value);
    state  = value[1:0];
    cause  = value[6:4];
    reason = value[10:8];
  endtask

  // Poll STATUS until the thread reaches a state
  task automatic wait_state(input gj_sys_env env, input int unsigned thread,
                            input int unsigned state, input longint unsigned limit,
                            output bit reached);
    longint unsigned start = env.now();
    int unsigned now_state;
    int unsigned reason;
    int unsigned cause;
    reached = 1'b0;
    while (env.now() - start < limit) begin
      thread_status(env, thread, now_state, reason, cause);
      if (now_state == state) begin
        reached = 1'b1;
        return;
      end
      env.clocks(10);
    end
    env.fail($sformatf(
             "thread %0d did not reach state %0d within %0d cycles (state %0d)",
             thread,
             state,
             limit,
             now_state
             ));
  endtask

  task automatic wait_halted(gj_sys_env env, logic [MaxThreads-1:0] mask, longint unsigned limit);
    bit reached;
    for (int unsigned t = 0; t < env.cfg.threads; t++)
      if (mask[t]) wait_state(env, t, StateHalted, limit, reached);
  endtask

  task automatic expect_halt(gj_sys_env env, int unsigned thread, int unsigned reason,
                             int unsigned cause, string what);
    int unsigned state;
    int unsigned seen_reason;
    int unsigned seen_cause;
    thread_status(env, thread, state, seen_reason, seen_cause);
    if (state != StateHalted || seen_reason != reason || seen_cause != cause)
      env.fail($sformatf(
               "%s: thread %0d state %0d reason %0d cause %0d, expected halted, reason %0d cause %0d",
               what,
               thread,
               state,
               seen_reason,
               seen_cause,
               reason,
               cause
               ));
  endtask

  // Data image loaded before a run
  class gj_image;
    logic         [31:0] addr [$];
    byte unsigned        bytes[$] [$];

    function void add(logic [31:0] at, byte unsigned data[$]);
      addr.push_back(at);
      bytes.push_back(data);
    endfunction

    function void add_random(logic [31:0] at, int unsigned count, int unsigned seed);
      byte unsigned data[$];
      logic [31:0] x = 32'h9e37_79b9 ^ seed;
      for (int unsigned k = 0; k < count; k++) begin
        x = x * 32'd1664525 + 32'd1013904223;
        data.push_back(x[31:24]);
      end
      add(at, data);
    endfunction

    function void add_zero(logic [31:0] at, int unsigned count);
      byte unsigned data[$];
      repeat (count) data.push_back(8'h00);
      add(at, data);
    endfunction
  endclass

  task automatic load_image(gj_sys_env env, gj_image image);
    foreach (image.addr[i]) env.load_data(image.addr[i], image.bytes[i]);
  endtask

  // Reference run of one thread alone
  function automatic gj_ref_thread model_alone(gj_cfg_t cfg, int unsigned thread, gj_program prog,
                                               gj_image image, int unsigned max_bundles = 50000);
    gj_ref_thread model = new(cfg, thread);
    if (image != null) foreach (image.addr[i]) model.load_data(image.addr[i], image.bytes[i]);
    model.load_program(prog.base, prog.words);
    model.pc = 16'(prog.base);
    void'(model.run(max_bundles));
    $display("sys: model thread %0d ran %0d bundles, state %0d, fault %0d at %h", thread,
             model.bundles, model.state, model.fault, model.fault_pc);
    return model;
  endfunction

  // Continue a model that stopped on WAIT
  function automatic void model_continue(gj_ref_thread model, int unsigned max_bundles = 50000);
    if (model.state == RunWaiting) model.state = RunActive;
    void'(model.run(max_bundles));
  endfunction

  // Compare a thread's commit trace with its model. Handler bundles (PCs in
  // [handler_lo, handler_hi)) and handler registers are left out, omit_pc drops
  // one PC from the model's list, and suffix accepts a cut-off earlier run.
  function automatic int unsigned compare_thread(
      gj_sys_env env, int unsigned thread, gj_ref_thread model, logic [31:0] skip_regs = '0,
      logic [7:0] skip_aregs = '0, int unsigned handler_lo = 0, int unsigned handler_hi = 0,
      bit suffix = 1'b0, int omit_pc = -1);
    logic        [15:0] seen_all       [       $];
    logic        [15:0] seen           [       $];
    logic        [15:0] expected       [       $];
    int unsigned        mismatches = 0;
    int unsigned        offset;
    string              names          [NumKinds] = '{"R", "P", "A", "M", "V", "ACC", "GOLD"};

    env.trace_pcs(thread, seen_all);
    foreach (seen_all[i])
    if (!(seen_all[i] >= handler_lo && seen_all[i] < handler_hi)) seen.push_back(seen_all[i]);
    foreach (model.pc_trace[i])
    if (int'(model.pc_trace[i]) != omit_pc) expected.push_back(model.pc_trace[i]);

    // Commit order
    offset = 0;
    if (suffix && seen.size() > expected.size()) offset = seen.size() - expected.size();
    if (seen.size() - offset != expected.size()) begin
      mismatches++;
      env.fail($sformatf(
               "thread %0d committed %0d bundles, model %0d",
               thread,
               seen.size() - offset,
               expected.size()
               ));
    end
    for (int unsigned i = 0; i < expected.size() && i + offset < seen.size(); i++) begin
      if (seen[i+offset] !== expected[i]) begin
        mismatches++;
        env.fail($sformatf(
                 "thread %0d bundle %0d at PC %h, model %h", thread, i, seen[i+offset], expected[i]
                 ));
        break;
      end
    end
    if (suffix)
      for (int unsigned i = 0; i < offset; i++)
      if (seen[i] !== expected[i]) begin
        mismatches++;
        env.fail(
            $sformatf(
            "thread %0d first run bundle %0d at PC %h, model %h", thread, i, seen[i], expected[i]));
        break;
      end

    // Register writes, per register in program order
    for (int k = 0; k < NumKinds; k++) begin
      if (k inside {KindAcc, KindGold}) continue;
      for (int unsigned i = 0; i < 32; i++) begin
        vec_t values[$];
        int unsigned skip;
        if (k == KindScalar && skip_regs[i]) continue;
        if (k == KindAddr && i < 8 && skip_aregs[i]) continue;
        env.trace_writes(thread, gj_kind_e'(k), i, values);
        skip = 0;
        if (suffix && values.size() > model.trace[k][i].size())
          skip = values.size() - model.trace[k][i].size();
        if (values.size() - skip != model.trace[k][i].size()) begin
          mismatches++;
          env.fail($sformatf(
                   "thread %0d %s%0d written %0d times, model %0d",
                   thread,
                   names[k],
                   i,
                   values.size() - skip,
                   model.trace[k][i].size()
                   ));
          continue;
        end
        foreach (model.trace[k][i][w])
        if (values[w+skip] !== model.trace[k][i][w]) begin
          mismatches++;
          env.fail($sformatf(
                   "thread %0d %s%0d write %0d: %h, model %h",
                   thread,
                   names[k],
                   i,
                   w,
                   values[w+skip],
                   model.trace[k][i][w]
                   ));
          break;
        end
      end
    end
    $display("sys: thread %0d compared, %0d bundles, %0d mismatches", thread, seen.size(),
             mismatches);
    return mismatches;
  endfunction

  // Compare data memory bytes in [lo, hi) with what the model wrote or was loaded with
  task automatic compare_memory(gj_sys_env env, gj_ref_thread model, logic [31:0] lo,
                                logic [31:0] hi, gj_image image = null);
    byte unsigned back    [ $];
    bit           known   [];
    int unsigned  bad = 0;
    known = new[hi - lo];
    if (image != null)
      foreach (image.addr[i])
        foreach (image.bytes[i][k])
          if (image.addr[i] + k >= lo && image.addr[i] + k < hi) known[image.addr[i]+k-lo] = 1'b1;
    for (int unsigned a = lo; a < hi; a++) if (model.mem_written[a]) known[a-lo] = 1'b1;
    env.read_data(lo, hi - lo, back);
    for (int unsigned a = lo; a < hi; a++) begin
      if (known[a-lo] && back[a-lo] !== model.mem[a]) begin
        bad++;
        if (bad <= 8)
          env.fail($sformatf(
                   "thread %0d data %h: %h, model %h", model.thread_id, a, back[a-lo], model.mem[a]
                   ));
      end
    end
    $display("sys: data %h to %h compared for thread %0d, %0d bad bytes", lo, hi, model.thread_id,
             bad);
  endtask

  task automatic read_word(input gj_sys_env env, input logic [31:0] addr,
                           output logic [31:0] value);
    byte unsigned back[$];
    env.read_data(addr, 4, back);
    value = {back[3], back[2], back[1], back[0]};
  endtask

  // Program pieces
  function automatic int unsigned code_base(int unsigned thread);
    return thread * 32'h4000;
  endfunction

  function automatic logic [31:0] data_base(int unsigned thread);
    return 32'h8000 + thread * 32'h1000;
  endfunction

  // Close a loop set-up whose body ends at the current PC
  function automatic void close_loop(gj_program prog, int unsigned at, int unsigned level,
                                     int unsigned count_reg);
    prog.patch(at, c_loop(level, count_reg, (prog.pc() - at) / 4) | 32'h8000_0000);
  endfunction

  function automatic void close_loopi(gj_program prog, int unsigned at, int unsigned level,
                                      int unsigned count);
    prog.patch(at, c_loopi(level, count, (prog.pc() - at) / 4) | 32'h8000_0000);
  endfunction

  // Set A5, M5 and A6 for a handler and clear its counter
  function automatic void handler_setup(gj_program prog, logic [31:0] counter_addr);
    set_areg(prog, HandlerCounter, counter_addr);
    set_areg(prog, HandlerLog, counter_addr + 4);
    void'(prog.bundle('{s_movi(26, 4), s_movi(25, 0, SlotS1)}));
    void'(prog.bundle('{m_mmov(HandlerLog, 26), m_mem(MemStw, 25, HandlerCounter, 0, SlotM1)}));
  endfunction

  function automatic void enable_interrupts(gj_program prog);
    void'(prog.bundle('{s_movi(26, 2)}));
    void'(prog.bundle('{c_mtcr(26, CrStatus)}));
  endfunction

  // Handler that counts its entries, logs EPC and CAUSE, and optionally skips
  // the interrupted bundle by moving EPC on by skip_words.
  function automatic void handler(gj_program prog, int unsigned skip_words = 0);
    void'(prog.bundle('{c_mfcr(HandlerEpc, CrEpc)}));
    void'(prog.bundle(
        '{m_mem(MemLdw, HandlerCount, HandlerCounter, 0), c_mfcr(HandlerCause, CrCause)}
    ));
    void'(prog.bundle('{m_post(MemStwp, HandlerEpc, HandlerLog, AmodLinear)}));
    if (skip_words != 0) begin
      void'(prog.bundle('{s_alui(SopAddi, HandlerNext, HandlerEpc, 4 * skip_words)}));
      void'(prog.bundle('{c_mtcr(HandlerNext, CrEpc)}));
    end else begin
      nops(prog, 2);
    end
    void'(prog.bundle('{s_alui(SopAddi, HandlerCount, HandlerCount, 1)}));
    void'(prog.bundle('{m_mem(MemStw, HandlerCount, HandlerCounter, 0)}));
    void'(prog.bundle('{c_imm(CopRti, 0)}));
  endfunction

  // Counting loop that stores a running sum per iteration, then halts.
  // The body PCs are returned so that a case can aim at them.
  function automatic gj_program work_program(
      int unsigned thread, logic [31:0] out_addr, int unsigned count, int unsigned base,
      bit with_handler = 1'b0, logic [31:0] counter_addr = 0, output int unsigned body_pc);
    gj_program   prog = new(base);
    int unsigned at;
    if (with_handler) begin
      handler_setup(prog, counter_addr);
      enable_interrupts(prog);
    end
    set_areg(prog, 0, out_addr);
    prog.load_const(10, 32'd4);
    void'(prog.bundle('{m_mmov(0, 10), s_movi(1, thread + 1), s_movi(2, 0, SlotS1)}));
    prog.load_const(3, count);
    at = prog.bundle('{c_loop(0, 3, 0)});
    body_pc = prog.bundle('{s_alui(SopAddi, 1, 1, 3)});
    void'(prog.bundle('{s_alu(SopAdd, 2, 2, 1), s_alui(SopShli, 4, 1, 1, SlotS1)}));
    void'(prog.bundle('{m_post(MemStwp, 2, 0, AmodLinear), s_alu(SopSub, 5, 4, 2)}));
    close_loop(prog, at, 0, 3);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Loads on both M slots that keep one bank busy, summed and stored at the end
  function automatic gj_program replay_program(gj_cfg_t cfg, int unsigned thread,
                                               logic [31:0] line_addr, logic [31:0] out_addr,
                                               int unsigned rounds, int unsigned pairs = 1,
                                               int unsigned sum = 7);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = cfg.vec_bits / 8;
    int unsigned at;
    set_areg(prog, 0, line_addr);
    set_areg(prog, 1, line_addr + 8 * vb);
    set_areg(prog, 3, out_addr);
    void'(prog.bundle('{s_movi(1, 0)}));
    void'(prog.bundle('{v_alu(ValSplat, sum, 1)}));
    prog.load_const(2, rounds);
    at = prog.bundle('{c_loop(0, 2, 0)});
    for (int unsigned k = 0; k < 2 * pairs; k += 2)
      void'(prog.bundle('{m_mem(MemLdv, k, 0, 0, SlotM0), m_mem(MemLdv, k + 1, 1, 0, SlotM1)}));
    nops(prog, 3);
    for (int unsigned k = 0; k < 2 * pairs; k += 2) begin
      void'(prog.bundle('{v_alu(ValAdd, sum, sum, k)}));
      void'(prog.bundle('{v_alu(ValXor, sum, sum, k + 1)}));
    end
    close_loop(prog, at, 0, 2);
    void'(prog.bundle('{m_mem(MemStv, sum, 3, 0)}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Expected view of each thread during a case
  class gj_run;
    gj_program                     progs [MaxThreads];
    gj_ref_thread                  models[MaxThreads];
    gj_image                       image;
    logic         [MaxThreads-1:0] mask                = '0;

    function new();
      image = new();
    endfunction

    function void add(int unsigned thread, gj_program prog);
      progs[thread] = prog;
      mask[thread]  = 1'b1;
    endfunction

    function void model_all(gj_cfg_t cfg);
      foreach (progs[t]) if (progs[t] != null) models[t] = model_alone(cfg, t, progs[t], image);
    endfunction
  endclass

  task automatic load_run(gj_sys_env env, gj_run run);
    foreach (run.progs[t]) if (run.progs[t] != null) env.load_program(run.progs[t]);
    load_image(env, run.image);
  endtask

  task automatic start_run(gj_sys_env env, gj_run run);
    env.trace_clear();
    foreach (run.progs[t])
      if (run.progs[t] != null && t < env.cfg.threads) start_thread(env, t, 16'(run.progs[t].base));
  endtask

  // Host port bursts -----------------------------------------------------

  // Byte lanes of beat n, from the AXI4 rules
  function automatic void beat_lanes(logic [31:0] start, logic [1:0] burst, int unsigned size,
                                     int unsigned len, int unsigned n, output logic [31:0] addr,
                                     output int unsigned lo, output int unsigned hi);
    int unsigned bytes = 1 << size;
    logic [31:0] aligned = (start >> size) << size;
    logic [31:0] wrap_bytes = bytes * len;
    logic [31:0] wrap_base = (start / wrap_bytes) * wrap_bytes;
    case (burst)
      AxiFixed: addr = start;
      AxiWrap:  addr = wrap_base + (start - wrap_base + n * bytes) % wrap_bytes;
      default:  addr = (n == 0) ? start : aligned + n * bytes;
    endcase
    if (burst == AxiWrap || (n != 0 && burst == AxiIncr)) begin
      lo = addr % 8;
      hi = lo + bytes - 1;
    end else begin
      lo = addr % 8;
      hi = ((addr >> size) << size) % 8 + bytes - 1;
    end
  endfunction

  class gj_shadow;
    byte unsigned mem[logic [31:0]];

    function void write_burst(logic [31:0] start, logic [1:0] burst, int unsigned size,
                              beat_t data[$], logic [7:0] strb[$]);
      foreach (data[n]) begin
        logic [31:0] addr;
        int unsigned lo;
        int unsigned hi;
        beat_lanes(start, burst, size, data.size(), n, addr, lo, hi);
        for (int unsigned i = lo; i <= hi; i++)
        if (strb[n][i]) mem[(addr&~32'h7)+i] = data[n][8*i+:8];
      end
    endfunction
  endclass

  task automatic check_read_burst(gj_sys_env env, gj_shadow shadow, logic [31:0] start,
                                  logic [1:0] burst, int unsigned size, int unsigned len,
                                  string what);
    beat_t             data    [$];
    logic        [1:0] resp;
    int unsigned       bad = 0;
    env.host_read(start, burst, 3'(size), len, data, resp);
    if (resp != AxiOkay) env.fail($sformatf("%s: read at %h answered %0d", what, start, resp));
    foreach (data[n]) begin
      logic [31:0] addr;
      int unsigned lo;
      int unsigned hi;
      beat_lanes(start, burst, size, len, n, addr, lo, hi);
      for (int unsigned i = 0; i < 8; i++) begin
        logic [31:0] at = (addr & ~32'h7) + i;
        if (shadow.mem.exists(at) && data[n][8*i+:8] !== shadow.mem[at]) begin
          bad++;
          if (bad <= 4)
            env.fail($sformatf(
                     "%s: beat %0d byte %h reads %h, expected %h",
                     what,
                     n,
                     at,
                     data[n][8*i+:8],
                     shadow.mem[at]
                     ));
        end
      end
    end
  endtask

  task automatic do_write_burst(gj_sys_env env, gj_shadow shadow, logic [31:0] start,
                                logic [1:0] burst, int unsigned size, int unsigned len,
                                bit full_strobes, string what);
    beat_t       data [$];
    logic  [7:0] strb [$];
    logic  [1:0] resp;
    for (int unsigned n = 0; n < len; n++) begin
      data.push_back({$urandom, $urandom});
      strb.push_back(full_strobes ? 8'hff : 8'($urandom));
    end
    env.host_write(start, burst, 3'(size), data, strb, resp);
    if (resp != AxiOkay) env.fail($sformatf("%s: write at %h answered %0d", what, start, resp));
    shadow.write_burst(start, burst, size, data, strb);
  endtask

  // Random legal burst inside [lo, lo + span)
  task automatic random_burst(input logic [31:0] lo, input int unsigned span,
                              output logic [31:0] start, output logic [1:0] burst,
                              output int unsigned size, output int unsigned len);
    int unsigned kind = $urandom_range(3);
    size = $urandom_range(3);
    case (kind)
      0: begin
        burst = AxiWrap;
        len   = 2 << $urandom_range(3);
        start = lo + (($urandom_range(span - 1)) & ~((1 << size) - 1));
        if (start + len * (1 << size) > lo + span) start = lo;
      end
      1: begin
        burst = AxiFixed;
        len   = 1 + $urandom_range(15);
        start = lo + $urandom_range(span - 8);
      end
      default: begin
        burst = AxiIncr;
        len   = 1 + $urandom_range(16);
        start = lo + $urandom_range(span - len * (1 << size) - 8);
      end
    endcase
  endtask

  task automatic case_host_bursts(gj_sys_env env, int unsigned seed);
    gj_shadow        shadow = new();
    logic     [31:0] areas          [3];
    beat_t           data           [$];
    logic     [ 1:0] resp;
    logic     [31:0] bad_addr       [4];
    areas[0] = PmemWindow + 32'h8000;
    areas[1] = DmemWindow + 32'h9000;
    areas[2] = DmemWindow + env.cfg.dmem_bytes - 32'h400;
    void'($urandom(seed));

    // Fill every area with full-width INCR bursts
    $display("sys: host fill");
    foreach (areas[a])
      for (int unsigned k = 0; k < 8; k++)
        do_write_burst(env, shadow, areas[a] + 128 * k, AxiIncr, 3, 16, 1'b1, "fill");

    // Directed bursts of each type
    $display("sys: host directed bursts");
    foreach (areas[a]) begin
      do_write_burst(env, shadow, areas[a] + 32'h10, AxiWrap, 3, 4, 1'b1, "wrap 4x8");
      do_write_burst(env, shadow, areas[a] + 32'h46, AxiWrap, 1, 8, 1'b0, "wrap 8x2");
      do_write_burst(env, shadow, areas[a] + 32'h84, AxiFixed, 2, 4, 1'b0, "fixed 4x4");
      do_write_burst(env, shadow, areas[a] + 32'h93, AxiIncr, 0, 9, 1'b1, "incr 9x1");
      do_write_burst(env, shadow, areas[a] + 32'ha1, AxiIncr, 2, 5, 1'b1, "incr unaligned 5x4");
      do_write_burst(env, shadow, areas[a] + 32'hc0, AxiIncr, 3, 6, 1'b0, "incr strobes 6x8");
      check_read_burst(env, shadow, areas[a], AxiIncr, 3, 64, "incr read");
      check_read_burst(env, shadow, areas[a] + 32'h18, AxiWrap, 3, 16, "wrap 16 read");
      check_read_burst(env, shadow, areas[a] + 32'h42, AxiWrap, 1, 8, "wrap 8x2 read");
      check_read_burst(env, shadow, areas[a] + 32'h88, AxiFixed, 2, 4, "fixed read");
      check_read_burst(env, shadow, areas[a] + 32'h91, AxiIncr, 0, 12, "narrow read");
    end

    // Two writes in a row into one program memory packet
    do_write_burst(env, shadow, areas[0] + 32'h104, AxiIncr, 2, 1, 1'b1, "packet merge 1");
    do_write_burst(env, shadow, areas[0] + 32'h10a, AxiIncr, 1, 1, 1'b1, "packet merge 2");
    check_read_burst(env, shadow, areas[0] + 32'h100, AxiIncr, 3, 4, "packet merge read");

    // Random bursts
    $display("sys: host random bursts");
    for (int unsigned i = 0; i < 120; i++) begin
      logic [31:0] start;
      logic [1:0] burst;
      int unsigned size;
      int unsigned len;
      int unsigned a = $urandom_range(2);
      random_burst(areas[a], 1024, start, burst, size, len);
      if ($urandom_range(1))
        do_write_burst(env, shadow, start, burst, size, len, $urandom_range(1), "random write");
      else check_read_burst(env, shadow, start, burst, size, len, "random read");
    end
    foreach (areas[a]) check_read_burst(env, shadow, areas[a], AxiIncr, 3, 128, "final read");

    // Unmapped addresses answer DECERR with zero data
    $display("sys: host DECERR");
    bad_addr = '{32'h0001_0000, 32'h000f_fff8, DmemWindow + env.cfg.dmem_bytes, 32'h8000_0000};
    foreach (bad_addr[i]) begin
      beat_t       wdata[$];
      logic  [7:0] wstrb[$];
      env.host_read(bad_addr[i], AxiIncr, 3, 2, data, resp);
      if (resp != AxiDecErr)
        env.fail($sformatf("read of unmapped %h answered %0d, expected DECERR", bad_addr[i], resp));
      foreach (data[n])
      if (data[n] !== '0)
        env.fail($sformatf("read of unmapped %h returned %h", bad_addr[i], data[n]));
      wdata = '{64'h1111_2222_3333_4444, 64'h5555_6666_7777_8888};
      wstrb = '{8'hff, 8'hff};
      env.host_write(bad_addr[i], AxiIncr, 3, wdata, wstrb, resp);
      if (resp != AxiDecErr)
        env.fail($sformatf("write to unmapped %h answered %0d, expected DECERR", bad_addr[i], resp
                 ));
    end
    foreach (areas[a]) check_read_burst(env, shadow, areas[a], AxiIncr, 3, 128, "after DECERR");
  endtask

  // APB register map -----------------------------------------------------

  task automatic expect_slverr(gj_sys_env env, logic [15:0] addr, bit write, logic [3:0] strb,
                               string what);
    logic [31:0] value;
    logic        error;
    env.apb(addr, write, 32'h5a5a_a5a5, strb, value, error);
    if (!error) env.fail($sformatf("%s %h answered without PSLVERR", what, addr));
  endtask

  task automatic write_readback(gj_sys_env env, logic [15:0] addr, logic [31:0] value,
                                logic [31:0] expected, string what);
    reg_wr(env, addr, value);
    reg_expect(env, addr, expected, what);
  endtask

  task automatic case_apb_regs(gj_sys_env env);
    logic [31:0] value;
    logic [31:0] first;
    int unsigned threads = env.cfg.threads;

    // Reset values of the global registers
    $display("sys: APB global reset values");
    reg_expect(env, RegId, {16'h474a, 8'(env.cfg.vec_bits / 64), 8'(threads)}, "ID");
    reg_expect(env, RegSemFlags, 32'h0, "SEM_FLAGS");
    reg_expect(env, RegCycleHi, 32'h0, "CYCLE_HI");
    for (logic [15:0] a = RegDmaBeats; a <= 16'h0038; a += 4) reg_expect(env, a, 32'h0, "counter");
    reg_rd(env, RegCycleLo, first);
    env.clocks(20);
    reg_rd(env, RegCycleLo, value);
    if (value - first < 20) env.fail($sformatf("CYCLE_LO moved %0d in 20 cycles", value - first));

    // Semaphores: a read takes the flag, a write sets it
    for (int unsigned n = 0; n < NumSems; n++) begin
      reg_expect(env, RegSemBase + 16'(4 * n), 32'h0, "SEMn first read");
      reg_expect(env, RegSemBase + 16'(4 * n), 32'h1, "SEMn second read");
    end
    reg_expect(env, RegSemFlags, 32'hffff, "SEM_FLAGS all taken");
    for (int unsigned n = 0; n < NumSems; n++) reg_wr(env, RegSemBase + 16'(4 * n), 32'h0);
    reg_expect(env, RegSemFlags, 32'h0, "SEM_FLAGS all free");

    // Thread blocks
    for (int unsigned t = 0; t < threads; t++) begin
      $display("sys: APB thread %0d block", t);
      reg_expect(env, treg(t, RegStartPc), 0, "START_PC");
      reg_expect(env, treg(t, RegStatus), 0, "STATUS");
      reg_expect(env, treg(t, RegFaultPc), 0, "FAULT_PC");
      reg_expect(env, treg(t, RegPc), 0, "PC");
      for (logic [15:0] o = RegIrqEnable; o <= RegIssueShare; o += 4)
      reg_expect(env, treg(t, o), 0, "thread register");
      reg_expect(env, treg(t, RegWaitBound), 16, "WAIT_BOUND");
      for (logic [15:0] o = RegPerfBundles; o <= 16'h04c; o += 4)
      reg_expect(env, treg(t, o), 0, "performance counter");
      for (int unsigned r = 0; r < NumRegions; r++) begin
        reg_expect(env, treg(t, RegRegionBase + 16'(16 * r)), 0, "REGION_BASE");
        reg_expect(env, treg(t, RegRegionBase + 16'(16 * r + 4)),
                   r == 0 ? 32'hffff_ffff : 32'(env.cfg.vec_bits / 8 - 1), "REGION_LIMIT");
        reg_expect(env, treg(t, RegRegionBase + 16'(16 * r + 8)), r == 0 ? 32'hf : 0,
                   "REGION_CTRL");
      end
      for (int unsigned b = 0; b < NumBreakpoints; b++) begin
        reg_expect(env, treg(t, RegBreakBase + 16'(8 * b)), 0, "BREAK_PC");
        reg_expect(env, treg(t, RegBreakBase + 16'(8 * b + 4)), 0, "BREAK_CTRL");
      end

      // Writable fields
      write_readback(env, treg(t, RegStartPc), 32'h0000_abcc, 32'h0000_abcc, "START_PC");
      write_readback(env, treg(t, RegIrqEnable), 32'hffff_ffff, 32'hffff_ffff, "IRQ_ENABLE");
      write_readback(env, treg(t, RegIrqEnable), 32'h0000_0000, 32'h0000_0000, "IRQ_ENABLE");
      write_readback(env, treg(t, RegVectorBase), 32'h0000_3a40, 32'h0000_3a40, "VECTOR_BASE");
      write_readback(env, treg(t, RegEventEnable), 32'hffff_ffff, 32'hffff_ffff, "EVENT_ENABLE");
      write_readback(env, treg(t, RegEventEnable), 32'h0, 32'h0, "EVENT_ENABLE");
      write_readback(env, treg(t, RegSysEnable), 32'h0000_ff01, 32'h0000_ff01, "SYS_ENABLE");
      write_readback(env, treg(t, RegSysEnable), 32'h0, 32'h0, "SYS_ENABLE");
      write_readback(env, treg(t, RegIssueShare), 32'h0000_0080, 32'h0000_0080, "ISSUE_SHARE");
      write_readback(env, treg(t, RegIssueShare), 32'h0, 32'h0, "ISSUE_SHARE");
      write_readback(env, treg(t, RegWaitBound), 32'h0000_0025, 32'h0000_0025, "WAIT_BOUND");
      write_readback(env, treg(t, RegWaitBound), 32'd16, 32'd16, "WAIT_BOUND");
      for (int unsigned r = 0; r < NumRegions; r++) begin
        logic [15:0] at = treg(t, RegRegionBase + 16'(16 * r));
        logic [31:0] line_low = 32'(env.cfg.vec_bits / 8 - 1);
        write_readback(env, at, 32'h1234_5670 + r, (32'h1234_5670 + r) & ~line_low, "REGION_BASE");
        write_readback(env, at + 4, 32'h89ab_cdef - r, (32'h89ab_cdef - r) | line_low,
                       "REGION_LIMIT");
        write_readback(env, at + 8, 32'h0000_000f, 32'h0000_000f, "REGION_CTRL");
        write_readback(env, at + 8, 32'h0000_0005, 32'h0000_0005, "REGION_CTRL");
        reg_wr(env, at, 0);
        reg_wr(env, at + 4, r == 0 ? 32'hffff_ffff : 0);
        reg_wr(env, at + 8, r == 0 ? 32'hf : 0);
      end
      for (int unsigned b = 0; b < NumBreakpoints; b++) begin
        logic [15:0] at = treg(t, RegBreakBase + 16'(8 * b));
        write_readback(env, at, 32'h0000_1234 + 4 * b, 32'h0000_1234 + 4 * b, "BREAK_PC");
        write_readback(env, at + 4, 32'h1, 32'h1, "BREAK_CTRL");
        write_readback(env, at + 4, 32'h0, 32'h0, "BREAK_CTRL");
      end
      reg_wr(env, treg(t, RegStartPc), 0);

      // Read-only and write-one-to-clear registers ignore other writes
      reg_wr(env, treg(t, RegStatus), 32'hffff_ffff);
      reg_expect(env, treg(t, RegStatus), 0, "STATUS after write");
      // Write the PC of the halted thread, whose bits 31:16 are ignored
      reg_wr(env, treg(t, RegPc), 32'h0001_0100);
      reg_expect(env, treg(t, RegPc), 32'h0000_0100, "PC after write");
      reg_wr(env, treg(t, RegPc), 0);
      reg_expect(env, treg(t, RegPc), 0, "PC after second write");
      reg_wr(env, treg(t, RegIrqPending), 32'hffff_ffff);
      reg_expect(env, treg(t, RegIrqPending), 0, "IRQ_PENDING after W1C");
      reg_wr(env, treg(t, RegEventCause), 32'hffff_ffff);
      reg_expect(env, treg(t, RegEventCause), 0, "EVENT_CAUSE after W1C");
      reg_wr(env, treg(t, RegSysCause), 32'hffff_ffff);
      reg_expect(env, treg(t, RegSysCause), 0, "SYS_CAUSE after W1C");
    end

    // DMA window
    $display("sys: APB DMA window");
    for (int unsigned c = 0; c < DmaChannels; c++) begin
      reg_expect(env, dreg(c, DmaCtrl), 32'h0000_0f00, "DMA CTRL");
      for (int unsigned i = 1; i < 8; i++) reg_expect(env, dreg(c, i), 0, "DMA register");
      write_readback(env, dreg(c, DmaCtrl), 32'hffff_ab3c, 32'h0000_ab3c, "DMA CTRL fields");
      write_readback(env, dreg(c, DmaCtrl), 32'h0000_0f00, 32'h0000_0f00, "DMA CTRL");
      write_readback(env, dreg(c, DmaSysLo), 32'hfedc_ba98, 32'hfedc_ba98, "SYS_ADDR_LO");
      write_readback(env, dreg(c, DmaSysHi), 32'hffff_ffff, 32'h0000_00ff, "SYS_ADDR_HI");
      write_readback(env, dreg(c, DmaLocal), 32'hffff_ffff, 32'h000f_ffff, "LOCAL_ADDR");
      write_readback(env, dreg(c, DmaSize), 32'h1234_5678, 32'h1234_5678, "SIZE");
      write_readback(env, dreg(c, DmaSysStride), 32'h0bad_f00c, 32'h0bad_f00c, "SYS_STRIDE");
      write_readback(env, dreg(c, DmaLocalStride), 32'hffff_ffff, 32'h000f_ffff, "LOCAL_STRIDE");
      for (int unsigned i = 2; i < 8; i++) reg_wr(env, dreg(c, i), 0);
      expect_slverr(env, dreg(c, DmaStatus), 1'b1, 4'hf, "write to DMA STATUS");
      reg_expect(env, dreg(c, DmaStatus), 0, "DMA STATUS after write");
    end

    // Undefined addresses, partial strobes and missing thread blocks
    $display("sys: APB PSLVERR");
    begin
      logic [15:0] undefined[] = '{
          16'h0008,
          16'h000c,
          16'h003c,
          16'h0080,
          16'h0140,
          16'h0ffc,
          treg(0, 16'h038),
          treg(0, 16'h050),
          treg(0, 16'h07c),
          treg(0, 16'h08c),
          treg(0, 16'h120),
          treg(0, 16'h3fc),
          16'h7ffc,
          16'h810c,
          16'h8180,
          16'h8ffc,
          16'h9000,
          16'hfffc
      };
      foreach (undefined[i]) begin
        expect_slverr(env, undefined[i], 1'b0, 4'h0, "read of undefined");
        expect_slverr(env, undefined[i], 1'b1, 4'hf, "write to undefined");
      end
      for (int unsigned t = threads; t < MaxThreads; t++) begin
        expect_slverr(env, treg(t, RegStartPc), 1'b0, 4'h0, "read of missing thread");
        expect_slverr(env, treg(t, RegStartPc), 1'b1, 4'hf, "write to missing thread");
      end
    end
    expect_slverr(env, treg(0, RegVectorBase), 1'b1, 4'h3, "partial strobe write");
    reg_expect(env, treg(0, RegVectorBase), 32'h0000_3a40, "VECTOR_BASE after partial write");
    expect_slverr(env, dreg(1, DmaSysLo), 1'b1, 4'he, "partial strobe DMA write");
    reg_expect(env, dreg(1, DmaSysLo), 0, "SYS_ADDR_LO after partial write");
  endtask

  // Run control -----------------------------------------------------------

  task automatic check_pc_at(gj_sys_env env, int unsigned thread, gj_ref_thread model, string what);
    logic [15:0] pcs[$];
    logic [31:0] value;
    env.trace_pcs(thread, pcs);
    reg_rd(env, treg(thread, RegPc), value);
    if (pcs.size() >= model.pc_trace.size())
      env.fail($sformatf(
               "%s: thread %0d committed %0d bundles, model has %0d",
               what,
               thread,
               pcs.size(),
               model.pc_trace.size()
               ));
    else if (value[15:0] !== model.pc_trace[pcs.size()])
      env.fail($sformatf(
               "%s: thread %0d PC %h after %0d bundles, model next %h",
               what,
               thread,
               value,
               pcs.size(),
               model.pc_trace[pcs.size()]
               ));
  endtask

  task automatic case_run_control(gj_sys_env env);
    gj_run              run = new();
    int unsigned        body                      [MaxThreads];
    int unsigned        threads = env.cfg.threads;
    int unsigned        victim = threads - 1;
    logic        [15:0] pcs                       [         $];
    int unsigned        held;
    int unsigned        prefix;
    bit                 seen;
    bit                 reached;
    logic        [31:0] value;

    for (int unsigned t = 0; t < threads; t++)
      run.add(t, work_program(t, data_base(t), 400, code_base(t), 1'b0, 0, body[t]));
    run.model_all(env.cfg);
    load_run(env, run);
    start_run(env, run);

    // Halt thread 0 in its loop and check the PC
    $display("sys: halt thread 0");
    env.wait_commit(0, 16'(body[0]), 20000, seen);
    if (!seen) env.fail("thread 0 never reached its loop body");
    run_cmd(env, 0, RunHalt);
    wait_state(env, 0, StateHalted, 2000, reached);
    expect_halt(env, 0, ReasonHost, 0, "host halt");
    check_pc_at(env, 0, run.models[0], "host halt");
    env.trace_pcs(0, pcs);
    held = pcs.size();
    env.clocks(100);
    env.trace_pcs(0, pcs);
    if (pcs.size() != held)
      env.fail($sformatf("halted thread 0 committed %0d bundles", pcs.size() - held));

    // Single steps, one bundle each
    $display("sys: single-step thread 0");
    for (int unsigned s = 0; s < 6; s++) begin
      env.trace_pcs(0, pcs);
      $display("sys: step %0d from PC %h", s, run.models[0].pc_trace[pcs.size()]);
      run_cmd(env, 0, RunStep);
      wait_state(env, 0, StateHalted, 2000, reached);
      env.clocks(4);
      expect_halt(env, 0, ReasonStep, 0, "step");
      env.trace_pcs(0, pcs);
      if (pcs.size() != held + s + 1)
        env.fail($sformatf("step %0d committed %0d bundles", s, pcs.size() - held - s));
      check_pc_at(env, 0, run.models[0], "step");
    end
    run_cmd(env, 0, RunResume);

    // Soft reset of the last thread in mid-run, then a new start
    $display("sys: soft reset thread %0d", victim);
    env.wait_commit(victim, 16'(body[victim]), 20000, seen);
    env.clocks(37);
    run_cmd(env, victim, RunSoftReset);
    wait_state(env, victim, StateHalted, 2000, reached);
    expect_halt(env, victim, ReasonSoftReset, 0, "soft reset");
    reg_expect(env, treg(victim, RegPc), code_base(victim), "PC after soft reset");
    env.trace_pcs(victim, pcs);
    prefix = pcs.size();
    if (prefix == 0 || prefix >= run.models[victim].pc_trace.size())
      env.fail($sformatf("soft reset after %0d bundles is not in mid-run", prefix));
    env.clocks(50);
    run_cmd(env, victim, RunStart);

    wait_halted(env, run.mask, 200000);
    for (int unsigned t = 0; t < threads; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "end of run");
      void'(compare_thread(env, t, run.models[t], '0, '0, 0, 0, t == victim));
      compare_memory(env, run.models[t], data_base(t), data_base(t) + 32'h1000);
    end
    reg_rd(env, treg(victim, RegPerfBundles), value);
    $display("sys: thread %0d issued %0d bundles", victim, value);
  endtask

  // Breakpoints -----------------------------------------------------------

  task automatic case_breakpoint(gj_sys_env env);
    gj_run              run = new();
    int unsigned        body                      [MaxThreads];
    int unsigned        threads = env.cfg.threads;
    logic        [15:0] bp;
    logic        [15:0] pcs                       [         $];
    bit                 reached;

    for (int unsigned t = 0; t < threads; t++)
      run.add(t, work_program(t, data_base(t), t == 0 ? 12 : 200, code_base(t), 1'b0, 0, body[t]));
    run.model_all(env.cfg);
    load_run(env, run);
    bp = 16'(body[0] + 4);
    reg_wr(env, treg(0, RegBreakBase + 16'h8), 32'(bp));
    reg_wr(env, treg(0, RegBreakBase + 16'hc), 1);
    reg_wr(env, treg(0, RegSysEnable), 1);
    start_run(env, run);

    for (int unsigned hit = 0; hit < 3; hit++) begin
      int unsigned count = 0;
      $display("sys: breakpoint hit %0d", hit);
      wait_state(env, 0, StateHalted, 20000, reached);
      expect_halt(env, 0, ReasonBreak, 0, "breakpoint");
      reg_expect(env, treg(0, RegFaultPc), 32'(bp), "FAULT_PC at breakpoint");
      reg_expect(env, treg(0, RegPc), 32'(bp), "PC at breakpoint");
      env.trace_pcs(0, pcs);
      foreach (pcs[i]) if (pcs[i] == bp) count++;
      if (count != hit)
        env.fail($sformatf("breakpoint hit %0d: bundle at %h committed %0d times", hit, bp, count));
      check_pc_at(env, 0, run.models[0], "breakpoint");
      reg_expect(env, treg(0, RegSysCause), 1, "SYS_CAUSE after breakpoint", 32'h1);
      if (!env.events() [0]) env.fail("event_o[0] low after a breakpoint with SYS_ENABLE bit 0");
      reg_wr(env, treg(0, RegSysCause), 1);
      env.clocks(2);
      if (env.events() [0]) env.fail("event_o[0] still high after SYS_CAUSE was cleared");
      run_cmd(env, 0, RunResume);
    end
    wait_state(env, 0, StateHalted, 20000, reached);
    expect_halt(env, 0, ReasonBreak, 0, "fourth breakpoint");
    reg_wr(env, treg(0, RegBreakBase + 16'hc), 0);
    run_cmd(env, 0, RunResume);

    wait_halted(env, run.mask, 200000);
    for (int unsigned t = 0; t < threads; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "end of run");
      void'(compare_thread(env, t, run.models[t]));
      compare_memory(env, run.models[t], data_base(t), data_base(t) + 32'h1000);
    end
  endtask

  // Interrupts ------------------------------------------------------------

  // Check handler entries against the main trace: each entry starts at the
  // vector, CAUSE is the line, and the first main bundle after RTI is EPC.
  function automatic void check_entries(gj_sys_env env, int unsigned thread, int unsigned vector,
                                        int unsigned handler_hi, int unsigned line,
                                        int unsigned expected_entries, int unsigned skip_words,
                                        ref logic [15:0] epcs[$], ref logic [15:0] resumed[$]);
    logic        [15:0] pcs               [$];
    vec_t               epc_w             [$];
    vec_t               cause_w           [$];
    int unsigned        entries = 0;
    bit                 was_inside = 1'b0;
    env.trace_pcs(thread, pcs);
    env.trace_writes(thread, KindScalar, HandlerEpc, epc_w);
    env.trace_writes(thread, KindScalar, HandlerCause, cause_w);
    epcs.delete();
    resumed.delete();
    foreach (pcs[i]) begin
      bit in_handler = pcs[i] >= vector && pcs[i] < handler_hi;
      if (in_handler && !was_inside) begin
        if (pcs[i] != vector)
          env.fail($sformatf(
                   "thread %0d entered its handler at %h, vector %h", thread, pcs[i], vector));
        entries++;
      end
      if (!in_handler && was_inside) resumed.push_back(pcs[i]);
      was_inside = in_handler;
    end
    foreach (epc_w[i]) epcs.push_back(epc_w[i][15:0]);
    if (entries != expected_entries)
      env.fail($sformatf(
               "thread %0d took %0d interrupts, expected %0d", thread, entries, expected_entries));
    foreach (cause_w[i])
    if (cause_w[i][31:0] != line)
      env.fail($sformatf("thread %0d CAUSE %0d, expected %0d", thread, cause_w[i][31:0], line));
    foreach (resumed[i])
    if (i < epcs.size() && resumed[i] != epcs[i] + 16'(4 * skip_words))
      env.fail($sformatf("thread %0d resumed at %h after RTI, EPC %h", thread, resumed[i], epcs[i]
               ));
  endfunction

  task automatic check_counter(gj_sys_env env, logic [31:0] addr, int unsigned expected,
                               string what);
    logic [31:0] value;
    read_word(env, addr, value);
    if (value != expected)
      env.fail($sformatf("%s: handler counter %0d, expected %0d", what, value, expected));
  endtask

  task automatic case_irq_basic(gj_sys_env env);
    gj_run              run = new();
    int unsigned        body;
    int unsigned        line = 5;
    logic        [31:0] vector_base = 32'h0400;
    logic        [31:0] counter = data_base(0) + 32'h800;
    logic        [15:0] epcs                             [$];
    logic        [15:0] resumed                          [$];
    gj_program          prog;
    bit                 seen;
    logic        [31:0] value;

    prog = work_program(0, data_base(0), 300, code_base(0), 1'b1, counter, body);
    while (prog.pc() < vector_base + 32 * line) void'(prog.bundle('{c_nop()}));
    handler(prog);
    run.add(0, prog);
    run.model_all(env.cfg);
    load_run(env, run);
    reg_wr(env, treg(0, RegIrqEnable), 32'(1) << line);
    reg_wr(env, treg(0, RegVectorBase), vector_base);
    start_run(env, run);

    // A line that is not enabled stays out of IRQ_PENDING
    env.wait_commit(0, 16'(body), 20000, seen);
    env.irq_pulse(line + 1, 1);
    env.clocks(4);
    reg_expect(env, treg(0, RegIrqPending), 0, "IRQ_PENDING of a disabled line");

    // A long pulse is one edge and one interrupt
    $display("sys: interrupt line %0d held for 60 cycles", line);
    env.irq_pulse(line, 60);
    env.clocks(100);
    reg_expect(env, treg(0, RegIrqPending), 0, "IRQ_PENDING after the interrupt was taken");
    reg_rd(env, treg(0, RegStatus), value);
    if (!value[3]) env.fail("STATUS bit 3 low after RTI");
    env.clocks(200);
    env.irq_pulse(line, 1);

    wait_halted(env, run.mask, 200000);
    expect_halt(env, 0, ReasonHaltOp, 0, "end of run");
    check_entries(env, 0, vector_base + 32 * line, prog.pc(), line, 2, 0, epcs, resumed);
    void'(compare_thread(
        env, 0, run.models[0], HandlerSkipRegs, HandlerSkipAregs, vector_base + 32 * line, prog.pc()
    ));
    compare_memory(env, run.models[0], data_base(0), data_base(0) + 32'h800);
    check_counter(env, counter, 2, "basic interrupt");
  endtask

  // Buffered loops of 1 to 3 bundles with counts 0 to 3, each after a marker
  // and followed by padding, so that an interrupt can be aimed at each bundle.
  task automatic case_irq_loop_end(gj_sys_env env);
    gj_run              run = new();
    gj_program          prog = new(code_base(0));
    int unsigned        line = 2;
    logic        [31:0] vector_base = 32'h1000;
    logic        [31:0] counter = data_base(0) + 32'h800;
    int unsigned        marker                           [12];
    int unsigned        loop_start                       [12];
    int unsigned        loop_end                         [12];
    int unsigned        last_hits                        [12];
    logic        [15:0] epcs                             [ $];
    logic        [15:0] resumed                          [ $];
    logic        [15:0] pcs                              [ $];
    int unsigned        runs = 24;

    handler_setup(prog, counter);
    enable_interrupts(prog);
    for (int unsigned r = 1; r <= 4; r++) void'(prog.bundle('{s_movi(r, 0)}));
    void'(prog.bundle('{s_movi(20, 0)}));
    foreach (marker[n]) begin
      int unsigned body_len = 1 + n / 4;
      int unsigned count = n % 4;
      int unsigned at;
      marker[n] = prog.bundle('{s_alui(SopAddi, 4, 4, 1)});
      at = prog.bundle('{c_loopi(0, count, 0)});
      loop_start[n] = prog.pc();
      for (int unsigned b = 0; b < body_len; b++)
      void'(prog.bundle(
          '{s_alui(SopAddi, 1 + b, 1 + b, int'(b + 1)), s_alu(SopAdd, 20, 20, 4, SlotS1)}
      ));
      close_loopi(prog, at, 0, count);
      loop_end[n] = prog.pc();
      void'(prog.bundle('{s_alu(SopAdd, 21, 1, 2), s_alu(SopXor, 22, 3, 4, SlotS1)}));
      nops(prog, 32);
    end
    void'(prog.bundle('{c_halt()}));
    while (prog.pc() < vector_base + 32 * line) void'(prog.bundle('{c_nop()}));
    handler(prog);
    run.add(0, prog);
    run.image.add_zero(counter, 256);
    run.model_all(env.cfg);
    load_run(env, run);
    reg_wr(env, treg(0, RegIrqEnable), 32'(1) << line);
    reg_wr(env, treg(0, RegVectorBase), vector_base);
    foreach (last_hits[n]) last_hits[n] = 0;

    for (int unsigned delay = 0; delay < runs; delay++) begin
      $display("sys: loop-end interrupts, delay %0d", delay);
      start_run(env, run);
      foreach (marker[n]) begin
        bit seen;
        env.wait_commit(0, 16'(marker[n]), 20000, seen);
        if (!seen) env.fail($sformatf("marker %0d not reached at delay %0d", n, delay));
        env.clocks(delay);
        env.irq_pulse(line, 1);
      end
      wait_halted(env, run.mask, 100000);
      expect_halt(env, 0, ReasonHaltOp, 0, "end of run");
      check_entries(env, 0, vector_base + 32 * line, prog.pc(), line, 12, 0, epcs, resumed);
      void'(compare_thread(
          env,
          0,
          run.models[0],
          HandlerSkipRegs,
          HandlerSkipAregs,
          vector_base + 32 * line,
          prog.pc()
      ));
      check_counter(env, counter, 12, $sformatf("delay %0d", delay));

      // Count interrupts taken right after the last bundle of a body
      env.trace_pcs(0, pcs);
      foreach (pcs[i]) begin
        if (i == 0 || pcs[i] != vector_base + 32 * line) continue;
        foreach (marker[n])
        if (pcs[i-1] + 4 * 2 == loop_end[n] && loop_end[n] != loop_start[n] && n % 4 != 0)
          last_hits[n]++;
      end
    end

    // Every loop with a body that runs must have been interrupted on its last bundle
    foreach (marker[n]) begin
      $display("sys: loop of %0d bundles, count %0d: %0d interrupts after the last bundle",
               1 + n / 4, n % 4, last_hits[n]);
      if (n % 4 != 0 && last_hits[n] == 0)
        env.fail($sformatf("no interrupt landed after the last bundle of loop %0d", n));
    end
  endtask

  task automatic case_irq_multi(gj_sys_env env);
    gj_run              run = new();
    int unsigned        threads = env.cfg.threads;
    int unsigned        line = 9;
    int unsigned        body                      [MaxThreads];
    logic        [15:0] epcs                      [         $];
    logic        [15:0] resumed                   [         $];
    bit                 seen;

    for (int unsigned t = 0; t < threads; t++) begin
      gj_program prog = work_program(
          t, data_base(t), 300, code_base(t), 1'b1, data_base(t) + 32'h800, body[t]
      );
      while (prog.pc() < code_base(t) + 32'h0400 + 32 * line) void'(prog.bundle('{c_nop()}));
      handler(prog);
      run.add(t, prog);
    end
    run.model_all(env.cfg);
    load_run(env, run);
    for (int unsigned t = 0; t < threads; t++) begin
      reg_wr(env, treg(t, RegIrqEnable), t < threads - 1 ? 32'(1) << line : 0);
      reg_wr(env, treg(t, RegVectorBase), code_base(t) + 32'h0400);
    end
    start_run(env, run);
    for (int unsigned t = 0; t < threads; t++) env.wait_commit(t, 16'(body[t]), 20000, seen);
    $display("sys: one edge on line %0d for threads 0 to %0d", line, threads - 2);
    env.irq_pulse(line, 3);
    wait_halted(env, run.mask, 200000);
    for (int unsigned t = 0; t < threads; t++) begin
      int unsigned vector = code_base(t) + 32'h0400 + 32 * line;
      int unsigned taken = t < threads - 1;
      expect_halt(env, t, ReasonHaltOp, 0, "end of run");
      check_entries(env, t, vector, run.progs[t].pc(), line, taken, 0, epcs, resumed);
      void'(compare_thread(
          env, t, run.models[t], HandlerSkipRegs, HandlerSkipAregs, vector, run.progs[t].pc()
      ));
      check_counter(env, data_base(t) + 32'h800, taken, $sformatf("thread %0d", t));
      reg_expect(env, treg(t, RegIrqPending), 0, "IRQ_PENDING at the end");
    end
  endtask

  // Faults ---------------------------------------------------------------

  // Thread 0 faults on a store while its own MACs are in flight and the
  // other threads replay loads into one bank.
  task automatic case_fault_mac(gj_sys_env env);
    int unsigned threads = env.cfg.threads;
    int unsigned vb = env.cfg.vec_bits / 8;
    logic [31:0] guard_lo = 32'h0000_a000;
    logic [31:0] replays;

    for (int unsigned delay = 0; delay < 24; delay += 6) begin
      gj_run       run = new();
      gj_program   prog = new(code_base(0));
      int unsigned fault_pc;
      bit          reached;

      set_areg(prog, 0, data_base(0));
      set_areg(prog, 1, guard_lo + 16);
      prog.load_const(1, 32'h0003_0007);
      prog.load_const(2, 32'hfff9_0005);
      void'(prog.bundle('{v_alu(ValSplat, 1, 1), s_movi(6, 66), s_movi(7, 77, SlotS1)}));
      void'(prog.bundle('{v_alu(ValSplat, 2, 2)}));
      void'(prog.bundle('{v_mac(MacMul, 0, 1, 2), v_mac(MacMul, 1, 2, 2, 0, SlotV1)}));
      nops(prog, 2);
      void'(prog.bundle('{v_rd(3, 0, 1), v_rd(4, 1, 2, SlotV1)}));
      void'(prog.bundle('{v_mac(MacMul, 2, 1, 1), s_alui(SopAddi, 5, 6, 1)}));
      fault_pc = prog.bundle(
          '{
              m_mem(MemStw, 6, 1, 0, SlotM0),
              m_mem(MemStw, 7, 0, 0, SlotM1),
              s_alui(SopAddi, 8, 7, 1),
              v_alu(ValSplat, 5, 7),
              v_mac(MacMul, 3, 1, 1, 0, SlotV1)
          }
      );
      void'(prog.bundle('{s_alui(SopAddi, 9, 7, 2), v_alu(ValSplat, 6, 6)}));
      void'(prog.bundle('{c_halt()}));
      run.add(0, prog);
      for (int unsigned t = 1; t < threads; t++)
      run.add(t, replay_program(env.cfg, t, 32'h4000 + 8 * vb * (t % 2), data_base(t), 40));
      run.image.add_random(data_base(0), 64, 31);
      run.image.add_random(32'h4000, 32 * vb, 32);
      for (int unsigned t = 0; t < threads; t++) begin
        if (run.progs[t] == null) continue;
        run.models[t] = new(env.cfg, t);
        if (t == 0) begin
          run.models[t].regions[0].limit = guard_lo - 1;
          run.models[t].regions[1] = '{
              enable: 1'b1,
              read: 1'b1,
              write: 1'b0,
              exec: 1'b0,
              base: guard_lo,
              limit: guard_lo + 32'hff
          };
        end
        foreach (run.image.addr[i]) run.models[t].load_data(run.image.addr[i], run.image.bytes[i]);
        run.models[t].load_program(run.progs[t].base, run.progs[t].words);
        run.models[t].pc = 16'(run.progs[t].base);
        void'(run.models[t].run(50000));
      end
      if (run.models[0].fault != FaultData || run.models[0].fault_pc != fault_pc)
        env.fail("the fault program does not fault where it should on the model");

      load_run(env, run);
      reg_wr(env, treg(0, RegRegionBase + 4), guard_lo - 1);
      reg_wr(env, treg(0, RegRegionBase + 16), guard_lo);
      reg_wr(env, treg(0, RegRegionBase + 20), guard_lo + 32'hff);
      reg_wr(env, treg(0, RegRegionBase + 24), 32'h3);
      reg_wr(env, treg(0, RegSysEnable), 1);
      reg_wr(env, RegPerfCtrl, 1);
      env.trace_clear();
      for (int unsigned t = 1; t < threads; t++) start_thread(env, t, 16'(code_base(t)));
      env.clocks(40 + delay);
      $display("sys: fault with MACs in flight, delay %0d", delay);
      start_thread(env, 0, 16'(code_base(0)));
      wait_state(env, 0, StateHalted, 20000, reached);
      expect_halt(env, 0, ReasonFault, FaultData, "data permission fault");
      reg_expect(env, treg(0, RegFaultPc), fault_pc, "FAULT_PC");
      reg_expect(env, treg(0, RegSysCause), 1, "SYS_CAUSE after the fault", 32'h1);
      if (!env.events() [0]) env.fail("event_o[0] low after the fault");
      wait_halted(env, run.mask, 200000);
      for (int unsigned t = 0; t < threads; t++) begin
        if (t != 0) expect_halt(env, t, ReasonHaltOp, 0, "end of run");
        void'(compare_thread(env, t, run.models[t]));
        compare_memory(env, run.models[t], data_base(t), data_base(t) + 32'h100, run.image);
      end
      reg_rd(env, RegReplays, replays);
      $display("sys: %0d replays during the run", replays);
      if (threads > 2 && replays == 0)
        env.fail("no access replayed, so the fault did not meet the replay buffer");
      reg_wr(env, treg(0, RegSysCause), 1);
    end
  endtask

  // Illegal bundle, misaligned access, fetch past the end and execute permission
  task automatic case_faults(gj_sys_env env);
    int unsigned threads = env.cfg.threads;
    gj_program progs[4];
    gj_fault_e causes[4];
    int unsigned exec_limit;

    // Illegal: S0 named twice
    progs[0] = new(code_base(0));
    void'(progs[0].bundle('{s_movi(1, 5), s_movi(2, 6, SlotS1)}));
    void'(progs[0].bundle('{s_alui(SopAddi, 3, 1, 1), s_alui(SopAddi, 4, 2, 1)}));
    void'(progs[0].bundle('{s_alui(SopAddi, 5, 1, 2)}));
    void'(progs[0].bundle('{c_halt()}));
    causes[0] = FaultIllegal;

    // Misaligned word load
    progs[1]  = new(code_base(1));
    set_areg(progs[1], 0, data_base(1) + 2);
    void'(progs[1].bundle('{s_movi(1, 9)}));
    void'(progs[1].bundle('{m_mem(MemLdw, 2, 0, 0), s_movi(3, 10, SlotS1)}));
    void'(progs[1].bundle('{s_movi(4, 11)}));
    void'(progs[1].bundle('{c_halt()}));
    causes[1] = FaultMisalign;

    // A bundle without a stop bit in the last packet
    progs[2]  = new(32'hffe0);
    void'(progs[2].bundle('{s_movi(1, 1)}));
    void'(progs[2].bundle('{s_movi(2, 2)}));
    void'(progs[2].bundle('{s_movi(3, 3), s_movi(4, 4, SlotS1)}));
    progs[2].words.push_back(s_movi(5, 5));
    progs[2].words.push_back(s_movi(6, 6, SlotS1));
    progs[2].words.push_back(s_movi(7, 7) & 32'h7fff_ffff);
    causes[2] = FaultFetch;

    // A branch out of the only execute region
    progs[3]  = new(code_base(3));
    void'(progs[3].bundle('{s_movi(1, 1)}));
    void'(progs[3].bundle('{c_br(16)}));
    exec_limit = progs[3].pc() - 1;
    while (progs[3].pc() < code_base(3) + 64) void'(progs[3].bundle('{c_nop()}));
    void'(progs[3].bundle('{s_movi(2, 2)}));
    void'(progs[3].bundle('{c_halt()}));
    causes[3] = FaultExec;

    for (int unsigned first = 0; first < 4; first += threads) begin
      gj_run run = new();
      for (int unsigned k = first; k < first + threads && k < 4; k++) begin
        int unsigned t = k - first;
        gj_program   prog = progs[k];
        if (k != 2) prog.base = code_base(k - first) + (prog.base % 32'h4000);
        run.add(t, prog);
      end
      run.image.add_random(data_base(1), 64, 41);
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        if (run.progs[t] == null) continue;
        run.models[t] = new(env.cfg, t);
        if (first + t == 3) begin
          run.models[t].regions[0].exec = 1'b0;
          run.models[t].regions[1] = '{
              enable: 1'b1,
              read: 1'b0,
              write: 1'b0,
              exec: 1'b1,
              base: run.progs[t].base,
              limit: run.progs[t].base + exec_limit - code_base(3)
          };
        end
        foreach (run.image.addr[i]) run.models[t].load_data(run.image.addr[i], run.image.bytes[i]);
        run.models[t].load_program(run.progs[t].base, run.progs[t].words);
        run.models[t].pc = 16'(run.progs[t].base);
        void'(run.models[t].run(1000));
        if (run.models[t].fault != causes[first+t])
          env.fail(
              $sformatf(
              "fault program %0d ends with cause %0d on the model", first + t, run.models[t].fault
              ));
      end
      load_run(env, run);
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        if (run.progs[t] == null || first + t != 3) continue;
        reg_wr(env, treg(t, RegRegionBase + 8), 32'h7);
        reg_wr(env, treg(t, RegRegionBase + 16), run.progs[t].base);
        reg_wr(env, treg(t, RegRegionBase + 20), run.models[t].regions[1].limit);
        reg_wr(env, treg(t, RegRegionBase + 24), 32'h9);
      end
      start_run(env, run);
      wait_halted(env, run.mask, 20000);
      for (int unsigned t = 0; t < MaxThreads; t++) begin
        if (run.progs[t] == null) continue;
        $display("sys: fault program %0d on thread %0d", first + t, t);
        expect_halt(env, t, ReasonFault, causes[first+t], "fault");
        reg_expect(env, treg(t, RegFaultPc), run.models[t].fault_pc, "FAULT_PC");
        reg_expect(env, treg(t, RegSysCause), 1, "SYS_CAUSE", 32'h1);
        void'(compare_thread(env, t, run.models[t]));
        compare_memory(env, run.models[t], data_base(1), data_base(1) + 64, run.image);
        reg_wr(env, treg(t, RegRegionBase + 8), 32'hf);
        reg_wr(env, treg(t, RegRegionBase + 24), 32'h0);
        reg_wr(env, treg(t, RegSysCause), 1);
      end
    end
  endtask

  // VRD shift legality -------------------------------------------------------

  localparam logic [15:0] RegPcValue = 16'h010;
  localparam logic [15:0] RegDebugAddr = 16'h060;
  localparam logic [15:0] RegDebugData = 16'h064;
  localparam logic [15:0] RegDebugCtrl = 16'h068;
  localparam int unsigned VrdLastShift = 39;
  localparam logic [31:0] VrdOldR5 = 32'd7;
  localparam logic [15:0] VrdOldLane = 16'h0155;

  // Read one word of a register of a halted thread through the debug registers
  task automatic peek_register(input gj_sys_env env, input int unsigned thread,
                               input int unsigned class_id, input int unsigned index,
                               input int unsigned word, output logic [31:0] value);
    logic [31:0] ctrl = '0;
    reg_wr(env, treg(thread, RegDebugAddr), (32'(word) << 16) | (32'(class_id) << 8) | 32'(index));
    reg_wr(env, treg(thread, RegDebugCtrl), 32'h1);
    for (int unsigned poll = 0; poll < 50 && !ctrl[2]; poll++)
      reg_rd(env, treg(thread, RegDebugCtrl), ctrl);
    if (!ctrl[2])
      env.fail($sformatf("thread %0d debug read of class %0d index %0d word %0d never done",
                         thread, class_id, index, word));
    reg_rd(env, treg(thread, RegDebugData), value);
  endtask

  // Fill ACC1 from two loaded vectors and V1 and R5 with known values, then read ACC1 into V1
  // beside MOVI R5, 99 and halt. The padding moves the tested bundle, so that a FAULT_PC left
  // by an earlier run cannot match.
  function automatic gj_program vrd_program(gj_cfg_t cfg, int unsigned shift, int unsigned pad,
                                            output int unsigned bundle_pc);
    gj_program   prog = new(code_base(0));
    int unsigned vec_bytes = cfg.vec_bits / 8;
    set_areg(prog, 0, data_base(0));
    void'(prog.bundle('{s_movi(5, int'(VrdOldR5)), s_movi(6, int'(VrdOldLane), SlotS1)}));
    void'(prog.bundle('{
        m_mem(MemLdv, 2, 0, 0), m_mem(MemLdv, 3, 0, int'(vec_bytes / 2), SlotM1),
        v_alu(ValSplat, 1, 6)
    }));
    nops(prog, 3);
    void'(prog.bundle('{v_mac(MacMul, 1, 2, 3)}));
    void'(prog.bundle('{v_mac(MacMac, 1, 2, 3)}));
    void'(prog.bundle('{v_mac(MacMac, 1, 3, 3)}));
    nops(prog, 2 + pad);
    bundle_pc = prog.bundle('{v_rd(1, 1, shift), s_movi(5, 99)});
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Compare the tested words with the fields of the ISA chapter's operation word
  function automatic void check_vrd_words(gj_sys_env env, gj_program prog, int unsigned at,
                                          int unsigned shift);
    logic [31:0] expected[3];
    string       names   [3] = '{"VRD V1, ACC1", "MOVI R5, 99", "HALT"};
    expected[0] = {1'b0, 3'd0, 1'b0, 3'd0, 6'h10, 5'd1, 5'd1, 8'(shift)};
    expected[1] = {1'b1, 3'd5, 1'b0, 3'd0, 6'h18, 5'd5, 13'd99};
    expected[2] = {1'b1, 3'd7, 1'b0, 3'd0, 6'h13, 18'd0};
    for (int unsigned k = 0; k < 3; k++)
      if (prog.words[(at-prog.base)/4+k] !== expected[k])
        env.fail($sformatf("%s with shift %0d encodes as %h, the ISA gives %h", names[k], shift,
                           prog.words[(at-prog.base)/4+k], expected[k]));
  endfunction

  task automatic case_vrd_shift(gj_sys_env env);
    int unsigned shifts[] = '{0, 39, 40, 47, 63, 64, 255};
    int unsigned vec_words = env.cfg.vec_bits / 32;
    int unsigned failed_runs = 0;

    foreach (shifts[i]) begin
      int unsigned  shift = shifts[i];
      bit           illegal = shift > VrdLastShift;
      int unsigned  errors_before = env.errors;
      gj_program    prog;
      gj_image      image = new();
      gj_ref_thread model;
      int unsigned  at;
      int unsigned  state;
      int unsigned  reason;
      int unsigned  cause;
      logic  [31:0] fault_pc;
      logic  [31:0] pc;
      logic  [31:0] sys_cause;
      logic  [31:0] r5;
      int unsigned  bad_words = 0;

      // Build the run and hold the model to the bundle rules
      prog = vrd_program(env.cfg, shift, i, at);
      check_vrd_words(env, prog, at, shift);
      image.add_random(data_base(0), 2 * env.cfg.vec_bits / 8, 50 + shift);
      model = model_alone(env.cfg, 0, prog, image);
      if (illegal && !(model.state == RunFaulted && model.fault == FaultIllegal &&
                       model.fault_pc == 16'(at)))
        env.fail($sformatf(
                 "shift %0d: the model ends in state %0d, fault %0d at %h, not illegal at %h",
                 shift, model.state, model.fault, model.fault_pc, at));
      if (!illegal && model.state != RunHalted)
        env.fail($sformatf("shift %0d: the model ends in state %0d, fault %0d, not on its HALT",
                           shift, model.state, model.fault));

      // Clear the fault cause of the run before by a soft reset
      if (i != 0) begin
        bit reached;
        run_cmd(env, 0, RunSoftReset);
        env.clocks(10);
        wait_state(env, 0, StateHalted, 2000, reached);
        expect_halt(env, 0, ReasonSoftReset, FaultNone, "soft reset before the run");
      end
      reg_wr(env, treg(0, RegSysCause), 32'h1);
      reg_expect(env, treg(0, RegSysCause), 32'h0, "SYS_CAUSE before the run", 32'h1);

      // Run thread 0 alone
      env.load_program(prog);
      load_image(env, image);
      env.trace_clear();
      start_thread(env, 0, 16'(prog.base));
      wait_halted(env, 1, 20000);

      // Read the status registers
      thread_status(env, 0, state, reason, cause);
      reg_rd(env, treg(0, RegFaultPc), fault_pc);
      reg_rd(env, treg(0, RegPcValue), pc);
      reg_rd(env, treg(0, RegSysCause), sys_cause);
      $display("sys: VRD shift %0d at PC %h: state %0d, halt reason %0d, cause %0d", shift, at,
               state, reason, cause);
      $display("sys: VRD shift %0d: FAULT_PC %h, PC %h, SYS_CAUSE %h", shift, fault_pc, pc,
               sys_cause);
      if (illegal) begin
        if (state != StateHalted || reason != ReasonFault || cause != FaultIllegal)
          env.fail($sformatf(
                   "shift %0d: state %0d reason %0d cause %0d, expected state 0 reason %0d cause %0d",
                   shift, state, reason, cause, ReasonFault, FaultIllegal));
        if (fault_pc != at)
          env.fail($sformatf("shift %0d: FAULT_PC %h, expected %h", shift, fault_pc, at));
        if (pc != at) env.fail($sformatf("shift %0d: PC %h, expected %h", shift, pc, at));
      end else begin
        if (state != StateHalted || reason != ReasonHaltOp || cause != FaultNone)
          env.fail($sformatf("shift %0d: state %0d, reason %0d, cause %0d, expected a halt on HALT",
                             shift, state, reason, cause));
      end
      if (!sys_cause[0]) env.fail($sformatf("shift %0d: SYS_CAUSE bit 0 is clear", shift));

      // Check that R5 and V1 keep their values past an illegal bundle
      peek_register(env, 0, 0, 5, 0, r5);
      if (r5 !== (illegal ? VrdOldR5 : 32'd99))
        env.fail($sformatf("shift %0d: R5 reads %h, expected %h", shift, r5,
                           illegal ? VrdOldR5 : 32'd99));
      for (int unsigned w = 0; w < vec_words; w++) begin
        logic [31:0] value;
        logic [31:0] expected = illegal ? {VrdOldLane, VrdOldLane} : model.v[1][32*w+:32];
        peek_register(env, 0, 4, 1, w, value);
        if (value !== expected) begin
          bad_words++;
          if (bad_words <= 2)
            env.fail($sformatf("shift %0d: V1 word %0d reads %h, expected %h", shift, w, value,
                               expected));
        end
      end
      $display("sys: VRD shift %0d: R5 %h, %0d of %0d V1 words differ from the expected", shift,
               r5, bad_words, vec_words);

      void'(compare_thread(env, 0, model));
      if (env.errors != errors_before) failed_runs++;
    end
    $display("sys: VRD shifts run %0d, runs with a mismatch %0d", shifts.size(), failed_runs);
  endtask

  // Issue share and wait bound -------------------------------------------------

  localparam logic [15:0] RegPerfSbStall = 16'h048;
  localparam logic [15:0] RegPerfCreditStall = 16'h04c;
  localparam int unsigned ShareWindow = 256;
  localparam int unsigned ShareResetBound = 16;
  localparam int unsigned ShareLoadMargin = 3;
  // MFCR reads CYCLE in EX1, two cycles after the issue cycle. The windows are taken to start
  // where CYCLE is a multiple of 256, because both count from the block reset.
  localparam int unsigned CycleReadDelay = 2;

  function automatic logic [31:0] share_out(int unsigned thread);
    return 32'h1_0000 + 32'h1000 * thread;
  endfunction

  // Two-bundle loop body on V0, V1, C and M0 that stores the CYCLE value of every bundle. Each
  // bundle stores what the bundle before it read, so the first word is R11's start value and
  // one bundle after the loop stores the last reading.
  function automatic gj_program share_program(int unsigned thread, int unsigned count);
    gj_program   prog = new(code_base(thread));
    int unsigned at;
    set_areg(prog, 0, share_out(thread));
    void'(prog.bundle('{s_movi(1, 4), s_movi(2, 300 + thread, SlotS1)}));
    void'(prog.bundle('{
        m_mmov(0, 1), v_alu(ValSplat, 1, 2), s_movi(11, -1), v_mac(MacClr, 0, 0, 0),
        v_mac(MacClr, 1, 0, 0, 0, SlotV1)
    }));
    void'(prog.bundle('{v_alu(ValSplat, 2, 1)}));
    void'(prog.bundle('{v_alu(ValSplat, 3, 2)}));
    void'(prog.bundle('{v_alu(ValSplat, 4, 1)}));
    prog.load_const(3, count);
    at = prog.bundle('{c_loop(0, 3, 0)});
    void'(prog.bundle('{
        v_mac(MacMac, 0, 1, 2), v_mac(MacMac, 1, 3, 4, 0, SlotV1), c_mfcr(10, CrCycle),
        m_post(MemStwp, 11, 0, AmodLinear)
    }));
    void'(prog.bundle('{
        v_mac(MacMac, 0, 1, 2), v_mac(MacMac, 1, 3, 4, 0, SlotV1), c_mfcr(11, CrCycle),
        m_post(MemStwp, 10, 0, AmodLinear)
    }));
    close_loop(prog, at, 0, 3);
    void'(prog.bundle('{m_post(MemStwp, 11, 0, AmodLinear)}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Restore the reset values of ISSUE_SHARE and WAIT_BOUND
  task automatic share_restore(gj_sys_env env);
    for (int unsigned t = 0; t < env.cfg.threads; t++) begin
      reg_wr(env, treg(t, RegIssueShare), 32'h0);
      reg_wr(env, treg(t, RegWaitBound), 32'(ShareResetBound));
    end
  endtask

  // Load of a setting as the issue chapter defines it
  function automatic int unsigned share_load(int unsigned shares[], int unsigned bounds[]);
    int unsigned load = 0;
    foreach (shares[t]) begin
      int unsigned pace = (ShareWindow + bounds[t]) / (bounds[t] + 1);
      load += (shares[t] > pace ? shares[t] : pace) + ShareLoadMargin;
    end
    return load;
  endfunction

  // Run every thread with the given shares and wait bounds and check the guarantees of the
  // scheduler from the stored issue cycles
  task automatic share_run(gj_sys_env env, int unsigned shares[], int unsigned bounds[],
                           int unsigned count);
    int unsigned     threads = env.cfg.threads;
    int unsigned     bundles = 2 * count;
    int unsigned     floor_cap = ShareWindow / threads;
    gj_run           run = new();
    longint unsigned issue[MaxThreads][$];
    longint unsigned own_from[MaxThreads];
    longint unsigned own_to[MaxThreads];
    longint unsigned steady_from = 0;
    longint unsigned steady_to = '1;
    longint unsigned written_at;
    longint unsigned first_window;
    longint unsigned last_window;
    int unsigned     floor[MaxThreads];
    int unsigned     load;
    bit              share_rows;
    int unsigned     checked = 0;
    int unsigned     floor_checked = 0;
    int unsigned     short_windows = 0;
    int unsigned     floor_short = 0;
    bit              usable = 1'b1;
    string           label = "";

    if (shares.size() != threads || bounds.size() != threads) begin
      env.fail($sformatf("share run given %0d shares and %0d wait bounds for %0d threads",
                         shares.size(), bounds.size(), threads));
      return;
    end
    foreach (shares[t]) begin
      label = {label, $sformatf("%s%0d", t == 0 ? "shares " : "/", shares[t])};
      floor[t] = shares[t] < floor_cap ? shares[t] : floor_cap;
    end
    foreach (bounds[t]) label = {label, $sformatf("%s%0d", t == 0 ? ", bounds " : "/", bounds[t])};
    load = share_load(shares, bounds);
    share_rows = load <= ShareWindow;
    $display("sys: %s, load %0d, %0d loop passes of 2 bundles per thread", label, load, count);
    $display("sys: %s, floors min(share, %0d), shares %s", label, floor_cap,
             share_rows ? "checked" : "not checked, load over 256");

    // Load the programs and write the shares and wait bounds
    for (int unsigned t = 0; t < threads; t++) run.add(t, share_program(t, count));
    run.model_all(env.cfg);
    load_run(env, run);
    for (int unsigned t = 0; t < threads; t++) begin
      logic [31:0] value;
      reg_rd(env, treg(t, RegWaitBound), value);
      if (value != ShareResetBound)
        env.fail($sformatf("thread %0d WAIT_BOUND reads %0d, reset value %0d", t, value,
                           ShareResetBound));
      reg_wr(env, treg(t, RegIssueShare), 32'(shares[t]));
      reg_wr(env, treg(t, RegWaitBound), 32'(bounds[t]));
      reg_expect(env, treg(t, RegIssueShare), 32'(shares[t]), "ISSUE_SHARE", 32'hff);
      reg_expect(env, treg(t, RegWaitBound), 32'(bounds[t]), "WAIT_BOUND", 32'hff);
    end

    // Note the cycle after the last write, since a window that starts earlier is not checked
    begin
      logic [31:0] value;
      reg_rd(env, RegCycleLo, value);
      written_at = value;
    end

    // Start the threads within a few cycles of each other
    env.trace_clear();
    for (int unsigned t = 0; t < threads; t++)
      reg_wr(env, treg(t, RegStartPc), 32'(run.progs[t].base));
    for (int unsigned t = 0; t < threads; t++) run_cmd(env, t, RunStart);
    wait_halted(env, run.mask, 50000);

    // Check each thread's halt, trace and stall counters, and collect its issue cycles
    for (int unsigned t = 0; t < threads && usable; t++) begin
      byte unsigned back[$];
      logic [31:0]  sb_stall;
      logic [31:0]  credit_stall;
      logic [31:0]  words[$];
      expect_halt(env, t, ReasonHaltOp, FaultNone, "share run");
      void'(compare_thread(env, t, run.models[t], 32'h0000_0c00));
      reg_rd(env, treg(t, RegPerfSbStall), sb_stall);
      reg_rd(env, treg(t, RegPerfCreditStall), credit_stall);
      $display("sys: thread %0d scoreboard stalls %0d, credit stalls %0d", t, sb_stall,
               credit_stall);
      if (sb_stall != 0 || credit_stall != 0)
        env.fail($sformatf(
                 "thread %0d stalled (scoreboard %0d, credits %0d), so it was not always eligible",
                 t, sb_stall, credit_stall));
      env.read_data(share_out(t), 4 * (bundles + 1), back);
      for (int unsigned k = 0; k + 3 < back.size(); k += 4)
        words.push_back({back[k+3], back[k+2], back[k+1], back[k]});
      if (words.size() != bundles + 1 || words[0] !== 32'hffff_ffff) begin
        env.fail($sformatf("thread %0d stored %0d words starting %h, expected %0d from ffffffff",
                           t, words.size(), words.size() ? words[0] : 32'h0, bundles + 1));
        usable = 1'b0;
        break;
      end
      for (int unsigned k = 1; k <= bundles; k++) begin
        if (words[k] < CycleReadDelay || (k > 1 && words[k] <= words[k-1])) begin
          env.fail($sformatf("thread %0d bundle %0d read CYCLE %0d after %0d", t, k - 1, words[k],
                             words[k-1]));
          usable = 1'b0;
          break;
        end
        issue[t].push_back(longint'(words[k] - CycleReadDelay));
      end
      if (!usable) break;

      // Take the thread as eligible in every cycle from its fifth bundle, when the body plays
      // from the loop buffer, to the issue of its last loop bundle
      own_from[t] = issue[t][3] + 1;
      own_to[t]   = issue[t][bundles-1];
      if (own_from[t] > steady_from) steady_from = own_from[t];
      if (own_to[t] < steady_to) steady_to = own_to[t];
    end
    if (!usable) begin
      share_restore(env);
      return;
    end

    // Check that one thread issues a cycle, since every bundle needs V0 and V1
    begin
      bit          seen[longint unsigned];
      int unsigned shared = 0;
      for (int unsigned t = 0; t < threads; t++)
        foreach (issue[t][k]) begin
          if (seen.exists(issue[t][k])) shared++;
          seen[issue[t][k]] = 1'b1;
        end
      if (shared != 0)
        env.fail($sformatf("%0d issue cycles hold two bundles that both need V0 and V1", shared));
    end

    // Count each thread's bundles in every window
    first_window = issue[0][0] / ShareWindow;
    last_window  = issue[0][bundles-1] / ShareWindow;
    for (int unsigned t = 1; t < threads; t++) begin
      if (issue[t][0] / ShareWindow < first_window) first_window = issue[t][0] / ShareWindow;
      if (issue[t][bundles-1] / ShareWindow > last_window)
        last_window = issue[t][bundles-1] / ShareWindow;
    end
    $display("sys: every thread eligible from cycle %0d to %0d, registers written by cycle %0d",
             steady_from, steady_to, written_at);
    for (longint unsigned w = first_window; w <= last_window; w++) begin
      longint unsigned lo = w * ShareWindow;
      longint unsigned hi = lo + ShareWindow - 1;
      bit              whole = lo >= written_at && lo >= steady_from && hi <= steady_to;
      string           counts = "";
      string           floors = "";
      bit              short_one = 1'b0;
      bit              floor_one = 1'b0;
      for (int unsigned t = 0; t < threads; t++) begin
        int unsigned n = 0;
        bit          own = lo >= written_at && lo >= own_from[t] && hi <= own_to[t];
        foreach (issue[t][k]) if (issue[t][k] >= lo && issue[t][k] <= hi) n++;
        counts = {counts, $sformatf(" %0d", n)};

        // Hold the thread to its floor in every window it is eligible throughout
        if (own) begin
          floors = {floors, $sformatf(" %0d", t)};
          floor_checked++;
          if (n < floor[t]) begin
            floor_one = 1'b1;
            env.fail($sformatf(
                     "%s: thread %0d issued %0d in window %0d (cycles %0d to %0d), floor %0d",
                     label, t, n, w, lo, hi, floor[t]));
          end
        end

        // Hold it to its whole share when the load allows it
        if (whole && share_rows && n < shares[t]) begin
          short_one = 1'b1;
          env.fail($sformatf(
                   "%s: thread %0d issued %0d in window %0d (cycles %0d to %0d), share %0d",
                   label, t, n, w, lo, hi, shares[t]));
        end
      end
      if (whole) checked++;
      if (short_one) short_windows++;
      if (floor_one) floor_short++;
      $display("sys: %s, window %0d (cycles %0d to %0d), bundles per thread%s, %s%s", label, w,
               lo, hi, counts, floors == "" ? "no floor checked" : {"floors checked on", floors},
               !whole ? ", not every thread eligible throughout" :
               share_rows ? ", shares checked" : "");
    end
    if (checked == 0)
      env.fail($sformatf("%s: no whole window with every thread eligible, no share checked",
                         label));

    // Check each wait, from the bundle's first eligible cycle to its issue, against wait_bound + T
    for (int unsigned t = 0; t < threads; t++) begin
      longint unsigned longest = 0;
      int unsigned     at = 0;
      int unsigned     over = 0;
      for (int unsigned k = 4; k < bundles; k++) begin
        longint unsigned waited = issue[t][k] - issue[t][k-1] - 1;
        if (waited > longest) begin
          longest = waited;
          at = k;
        end
        if (waited > bounds[t] + threads) over++;
      end
      $display("sys: %s, thread %0d longest wait %0d (bundle %0d in cycle %0d), bound %0d",
               label, t, longest, at, issue[t][at], bounds[t] + threads);
      if (over != 0)
        env.fail($sformatf("%s: thread %0d waited over %0d cycles %0d times, longest %0d",
                           label, t, bounds[t] + threads, over, longest));
    end
    if (share_rows)
      $display("sys: %s, %0d windows with every thread eligible, %0d short of a share", label,
               checked, short_windows);
    else
      $display("sys: %s, %0d windows with every thread eligible, shares not checked", label,
               checked);
    $display("sys: %s, %0d thread windows held to a floor, %0d windows short of one", label,
             floor_checked, floor_short);

    share_restore(env);
  endtask

  task automatic case_issue_share(gj_sys_env env);
    int unsigned first[] = '{60, 110, 20, 40};
    int unsigned second[] = '{110, 40, 60, 20};
    int unsigned reset_bounds[] = '{16, 16, 16, 16};
    int unsigned floor_shares[] = '{64, 0, 0, 0};
    int unsigned floor_bounds[] = '{16, 1, 1, 1};
    int unsigned pair[] = '{230, 20};
    int unsigned pair_bounds[] = '{16, 16};
    int unsigned floor_pair[] = '{128, 0};
    int unsigned floor_pair_bounds[] = '{16, 1};
    if (env.cfg.threads == 4) begin
      share_run(env, first, reset_bounds, 250);
      share_run(env, second, reset_bounds, 250);

      // Thread 0 on a long wait bound against three late threads
      share_run(env, floor_shares, floor_bounds, 250);
    end else begin
      share_run(env, pair, pair_bounds, 500);
      share_run(env, floor_pair, floor_pair_bounds, 500);
    end
  endtask

  // Semaphores and barrier -------------------------------------------------

  task automatic case_sem_barrier(gj_sys_env env);
    int unsigned        threads = env.cfg.threads;
    int unsigned        rounds = 20;
    logic        [31:0] counter = 32'h9000;
    logic        [31:0] slots = 32'h9400;
    logic        [31:0] sums = 32'h9500;
    gj_run              run = new();
    logic        [31:0] value;
    int unsigned        seen_count                [];

    // Two threads share a counter under semaphore 3, each logging what it read
    for (int unsigned t = 0; t < 2; t++) begin
      gj_program   prog = new(code_base(t));
      int unsigned at;
      set_areg(prog, 6, counter);
      set_areg(prog, 5, counter + 32'h100 + 32'h100 * t);
      void'(prog.bundle('{s_movi(26, 4)}));
      void'(prog.bundle('{m_mmov(5, 26)}));
      prog.load_const(3, rounds);
      at = prog.bundle('{c_loop(0, 3, 0)});
      void'(prog.bundle('{c_imm(CopSemtake, 3)}));
      void'(prog.bundle('{m_mem(MemLdw, 4, 6, 0)}));
      nops(prog, 3);
      void'(prog.bundle('{m_post(MemStwp, 4, 5, AmodLinear), s_alui(SopAddi, 7, 4, 1)}));
      void'(prog.bundle('{m_mem(MemStw, 7, 6, 0)}));
      void'(prog.bundle('{c_imm(CopSemgive, 3)}));
      if (t == 1) nops(prog, 3);
      close_loop(prog, at, 0, 3);
      void'(prog.bundle('{c_halt()}));
      run.add(t, prog);
    end
    run.image.add_zero(counter, 32'h300);
    load_run(env, run);
    $display("sys: two threads on semaphore 3");
    start_run(env, run);
    wait_halted(env, run.mask, 200000);
    for (int unsigned t = 0; t < 2; t++) expect_halt(env, t, ReasonHaltOp, 0, "semaphore run");
    read_word(env, counter, value);
    if (value != 2 * rounds)
      env.fail($sformatf("shared counter %0d after %0d locked increments", value, 2 * rounds));
    seen_count = new[2 * rounds];
    for (int unsigned t = 0; t < 2; t++)
      for (int unsigned i = 0; i < rounds; i++) begin
        read_word(env, counter + 32'h100 + 32'h100 * t + 4 * i, value);
        if (value < 2 * rounds) seen_count[value]++;
        else env.fail($sformatf("thread %0d read counter value %0d", t, value));
      end
    foreach (seen_count[v])
      if (seen_count[v] != 1)
        env.fail($sformatf(
                 "counter value %0d was read %0d times under the semaphore", v, seen_count[v]));
    reg_expect(env, RegSemFlags, 0, "SEM_FLAGS after the run");

    // Every thread meets at a barrier three times with staggered arrivals
    run = new();
    for (int unsigned t = 0; t < threads; t++) begin
      gj_program prog = new(code_base(t));
      set_areg(prog, 0, slots);
      set_areg(prog, 1, sums);
      for (int unsigned phase = 0; phase < 3; phase++) begin
        void'(prog.bundle('{s_movi(1, 100 * (phase + 1) + t + 1), s_movi(2, 0, SlotS1)}));
        void'(prog.bundle('{m_mem(MemStw, 1, 0, int'(4 * phase + t))}));
        nops(prog, 5 * ((t + phase) % threads));
        void'(prog.bundle('{c_imm(CopBarrier, (1 << threads) - 1)}));
        for (int unsigned u = 0; u < threads; u++)
        void'(prog.bundle('{m_mem(MemLdw, 10 + u, 0, int'(4 * phase + u))}));
        nops(prog, 3);
        for (int unsigned u = 0; u < threads; u++)
        void'(prog.bundle('{s_alu(SopAdd, 2, 2, 10 + u)}));
        void'(prog.bundle('{m_mem(MemStw, 2, 1, int'(4 * phase + t))}));
      end
      void'(prog.bundle('{c_halt()}));
      run.add(t, prog);
    end
    run.image.add_zero(slots, 32'h200);
    load_run(env, run);
    $display("sys: barrier across %0d threads", threads);
    start_run(env, run);
    wait_halted(env, run.mask, 200000);
    for (int unsigned phase = 0; phase < 3; phase++) begin
      int unsigned expected = 0;
      for (int unsigned t = 0; t < threads; t++) expected += 100 * (phase + 1) + t + 1;
      for (int unsigned t = 0; t < threads; t++) begin
        expect_halt(env, t, ReasonHaltOp, 0, "barrier run");
        read_word(env, sums + 4 * (4 * phase + t), value);
        if (value != expected)
          env.fail($sformatf(
                   "phase %0d thread %0d summed %0d after the barrier, expected %0d",
                   phase,
                   t,
                   value,
                   expected
                   ));
      end
    end
  endtask

  // WAIT woken by an interrupt, with interrupts off and on
  task automatic case_wait_irq(gj_sys_env env);
    int unsigned line = 3;
    logic [31:0] counter = data_base(0) + 32'h800;
    logic [31:0] vector_base = 32'h0400;
    logic [15:0] epcs[$];
    logic [15:0] resumed[$];

    for (int unsigned variant = 0; variant < 2; variant++) begin
      gj_run              run = new();
      gj_program          prog = new(code_base(0));
      int unsigned        wait_pc;
      logic        [15:0] pcs                      [$];
      bit                 reached;
      handler_setup(prog, counter);
      if (variant == 1) enable_interrupts(prog);
      set_areg(prog, 0, data_base(0));
      void'(prog.bundle('{s_movi(1, 40), s_movi(2, 2, SlotS1)}));
      wait_pc = prog.bundle('{c_imm(CopWait, 0)});
      void'(prog.bundle('{s_alu(SopAdd, 3, 1, 2)}));
      void'(prog.bundle('{m_mem(MemStw, 3, 0, 0)}));
      void'(prog.bundle('{c_halt()}));
      while (prog.pc() < vector_base + 32 * line) void'(prog.bundle('{c_nop()}));
      handler(prog, 1);
      run.add(0, prog);
      run.model_all(env.cfg);
      model_continue(run.models[0]);
      load_run(env, run);
      reg_wr(env, treg(0, RegIrqEnable), 32'(1) << line);
      reg_wr(env, treg(0, RegVectorBase), vector_base);
      $display("sys: WAIT with interrupts %s", variant ? "enabled" : "disabled");
      start_run(env, run);
      wait_state(env, 0, StateSleeping, 5000, reached);
      env.clocks(100);
      wait_state(env, 0, StateSleeping, 20, reached);
      env.trace_pcs(0, pcs);
      foreach (pcs[i]) if (pcs[i] == wait_pc) env.fail("WAIT committed before any interrupt");
      env.irq_pulse(line, 1);
      wait_halted(env, run.mask, 20000);
      expect_halt(env, 0, ReasonHaltOp, 0, "after WAIT");
      if (variant == 0) begin
        reg_expect(env, treg(0, RegIrqPending), 32'(1) << line, "IRQ_PENDING after a wake-up");
        reg_wr(env, treg(0, RegIrqPending), 32'(1) << line);
        reg_expect(env, treg(0, RegIrqPending), 0, "IRQ_PENDING after W1C");
        void'(compare_thread(env, 0, run.models[0]));
        check_counter(env, counter, 0, "WAIT without interrupts");
      end else begin
        check_entries(env, 0, vector_base + 32 * line, prog.pc(), line, 1, 1, epcs, resumed);
        if (epcs.size() != 1 || epcs[0] != wait_pc)
          env.fail($sformatf("EPC of a sleeping thread is not its WAIT at %h", wait_pc));
        void'(compare_thread(
            env,
            0,
            run.models[0],
            HandlerSkipRegs,
            HandlerSkipAregs,
            vector_base + 32 * line,
            prog.pc(),
            1'b0,
            wait_pc
        ));
        check_counter(env, counter, 1, "WAIT with interrupts");
      end
      compare_memory(env, run.models[0], data_base(0), data_base(0) + 16);
    end
  endtask

  // A thread asleep at a barrier is interrupted, soft reset or halted
  task automatic case_barrier_sleep(gj_sys_env env);
    int unsigned        line = 7;
    logic        [31:0] vector_base = 32'h0400;
    logic        [31:0] counter = data_base(0) + 32'h800;
    int unsigned        barrier_pc                       [2];
    gj_run              run = new();
    logic        [15:0] epcs                             [$];
    logic        [15:0] resumed                          [$];
    logic        [15:0] pcs                              [$];
    bit                 reached;
    int unsigned        state;
    int unsigned        reason;
    int unsigned        cause;

    if (env.cfg.threads < 2) begin
      env.fail("barrier case needs two threads");
      return;
    end
    for (int unsigned t = 0; t < 2; t++) begin
      gj_program prog = new(code_base(t));
      if (t == 0) begin
        handler_setup(prog, counter);
        enable_interrupts(prog);
      end
      set_areg(prog, 0, data_base(t));
      void'(prog.bundle('{s_movi(1, 11 * (t + 1))}));
      barrier_pc[t] = prog.bundle('{c_imm(CopBarrier, 3)});
      void'(prog.bundle('{s_alui(SopAddi, 2, 1, 1)}));
      void'(prog.bundle('{m_mem(MemStw, 2, 0, 0)}));
      void'(prog.bundle('{c_halt()}));
      if (t == 0) begin
        while (prog.pc() < vector_base + 32 * line) void'(prog.bundle('{c_nop()}));
        handler(prog);
      end
      run.add(t, prog);
    end
    run.model_all(env.cfg);
    load_run(env, run);
    reg_wr(env, treg(0, RegIrqEnable), 32'(1) << line);
    reg_wr(env, treg(0, RegVectorBase), vector_base);

    // Interrupt while asleep: the arrival is withdrawn and made again after RTI
    $display("sys: interrupt at a barrier");
    env.trace_clear();
    start_thread(env, 0, 16'(code_base(0)));
    wait_state(env, 0, StateSleeping, 5000, reached);
    env.irq_pulse(line, 1);
    env.clocks(200);
    wait_state(env, 0, StateSleeping, 20, reached);
    start_thread(env, 1, 16'(code_base(1)));
    wait_halted(env, run.mask, 20000);
    check_entries(env, 0, vector_base + 32 * line, run.progs[0].pc(), line, 1, 0, epcs, resumed);
    if (epcs.size() != 1 || epcs[0] != barrier_pc[0])
      env.fail("EPC of a thread asleep at a barrier is not its BARRIER");
    for (int unsigned t = 0; t < 2; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "barrier after an interrupt");
      void'(compare_thread(
          env,
          t,
          run.models[t],
          HandlerSkipRegs,
          HandlerSkipAregs,
          vector_base + 32 * line,
          run.progs[0].pc()
      ));
      compare_memory(env, run.models[t], data_base(t), data_base(t) + 16);
    end
    check_counter(env, counter, 1, "barrier interrupt");

    // Soft reset while asleep: the other thread must not pass on the stale arrival
    $display("sys: soft reset at a barrier");
    reg_wr(env, treg(0, RegIrqEnable), 0);
    env.trace_clear();
    start_thread(env, 0, 16'(code_base(0)));
    wait_state(env, 0, StateSleeping, 5000, reached);
    run_cmd(env, 0, RunSoftReset);
    wait_state(env, 0, StateHalted, 2000, reached);
    expect_halt(env, 0, ReasonSoftReset, 0, "soft reset at a barrier");
    start_thread(env, 1, 16'(code_base(1)));
    wait_state(env, 1, StateSleeping, 5000, reached);
    env.clocks(200);
    thread_status(env, 1, state, reason, cause);
    if (state != StateSleeping)
      env.fail($sformatf(
               "thread 1 passed a barrier that thread 0 left by soft reset (state %0d)", state));
    env.trace_clear();
    start_thread(env, 0, 16'(code_base(0)));
    wait_halted(env, run.mask, 20000);
    for (int unsigned t = 0; t < 2; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "barrier after a soft reset");
      compare_memory(env, run.models[t], data_base(t), data_base(t) + 16);
    end
    void'(compare_thread(env, 0, run.models[0]));

    // Host halt while asleep, then resume into the barrier again
    $display("sys: halt at a barrier");
    env.trace_clear();
    start_thread(env, 1, 16'(code_base(1)));
    wait_state(env, 1, StateSleeping, 5000, reached);
    run_cmd(env, 1, RunHalt);
    wait_state(env, 1, StateHalted, 2000, reached);
    expect_halt(env, 1, ReasonHost, 0, "halt at a barrier");
    reg_expect(env, treg(1, RegPc), barrier_pc[1], "PC of a thread halted at a barrier");
    run_cmd(env, 1, RunResume);
    wait_state(env, 1, StateSleeping, 5000, reached);
    start_thread(env, 0, 16'(code_base(0)));
    wait_halted(env, run.mask, 20000);
    for (int unsigned t = 0; t < 2; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "barrier after a halt");
      void'(compare_thread(env, t, run.models[t]));
    end
  endtask

  // DMA ------------------------------------------------------------------

  function automatic void mtcr_const(gj_program prog, int unsigned crn, logic [31:0] value);
    prog.load_const(1, value);
    void'(prog.bundle('{c_mtcr(1, crn)}));
  endfunction

  task automatic wait_event(gj_sys_env env, int unsigned thread, int unsigned limit, string what);
    longint unsigned start = env.now();
    while (!env.events() [thread]) begin
      if (env.now() - start > limit) begin
        env.fail($sformatf("no event on thread %0d for %s within %0d cycles", thread, what, limit));
        return;
      end
      env.clocks(1);
    end
  endtask

  // A thread brings a block in with a DMA channel, processes it and sends the
  // result out on another, waiting on semaphores that the host frees.
  task automatic case_dma_thread(gj_sys_env env);
    int unsigned         vb = env.cfg.vec_bits / 8;
    int unsigned         in_channel = 2;
    int unsigned         out_channel = 3;
    logic         [39:0] sys_in = 40'h00_0001_0000;
    logic         [39:0] sys_out = 40'h00_0002_0000;
    logic         [31:0] local_in = 32'h9000;
    logic         [31:0] local_out = 32'ha000;
    gj_run               run = new();
    gj_program           prog = new(code_base(0));
    byte unsigned        block                      [$];
    int unsigned         bad = 0;
    logic         [31:0] value;

    mtcr_const(prog, CrDmaBase + 8 * in_channel + DmaSysLo, sys_in[31:0]);
    mtcr_const(prog, CrDmaBase + 8 * in_channel + DmaSysHi, 32'(sys_in[39:32]));
    mtcr_const(prog, CrDmaBase + 8 * in_channel + DmaLocal, local_in);
    mtcr_const(prog, CrDmaBase + 8 * in_channel + DmaSize, {16'd2, 16'(2 * vb)});
    mtcr_const(prog, CrDmaBase + 8 * in_channel + DmaSysStride, 32'h1000);
    mtcr_const(prog, CrDmaBase + 8 * in_channel + DmaLocalStride, 2 * vb);
    mtcr_const(prog, CrDmaBase + 8 * in_channel + DmaCtrl, DmaMaxLen16 | DmaEventEnable | DmaStart);
    void'(prog.bundle('{c_imm(CopSemtake, 5)}));
    set_areg(prog, 0, local_in);
    set_areg(prog, 1, local_out);
    void'(prog.bundle(
        '{m_mem(MemLdv, 0, 0, 0, SlotM0), m_mem(MemLdv, 1, 0, int'(vb / 2), SlotM1)}
    ));
    void'(prog.bundle(
        '{m_mem(MemLdv, 2, 0, int'(vb), SlotM0), m_mem(MemLdv, 3, 0, int'(3 * vb / 2), SlotM1)}
    ));
    nops(prog, 3);
    void'(prog.bundle('{v_alu(ValAdd, 4, 0, 1)}));
    void'(prog.bundle('{v_alu(ValSubs, 5, 2, 3)}));
    void'(prog.bundle('{v_alu(ValMax, 6, 0, 2)}));
    void'(prog.bundle('{v_alu(ValXor, 7, 1, 3)}));
    void'(prog.bundle(
        '{m_mem(MemStv, 4, 1, 0, SlotM0), m_mem(MemStv, 5, 1, int'(vb / 2), SlotM1)}
    ));
    void'(prog.bundle(
        '{m_mem(MemStv, 6, 1, int'(vb), SlotM0), m_mem(MemStv, 7, 1, int'(3 * vb / 2), SlotM1)}
    ));
    mtcr_const(prog, CrDmaBase + 8 * out_channel + DmaSysLo, sys_out[31:0]);
    mtcr_const(prog, CrDmaBase + 8 * out_channel + DmaSysHi, 32'(sys_out[39:32]));
    mtcr_const(prog, CrDmaBase + 8 * out_channel + DmaLocal, local_out);
    mtcr_const(prog, CrDmaBase + 8 * out_channel + DmaSize, {16'd1, 16'(4 * vb)});
    mtcr_const(prog, CrDmaBase + 8 * out_channel + DmaSysStride, 0);
    mtcr_const(prog, CrDmaBase + 8 * out_channel + DmaLocalStride, 0);
    mtcr_const(prog, CrDmaBase + 8 * out_channel + DmaCtrl,
               DmaMaxLen16 | DmaEventEnable | DmaOutbound | DmaStart);
    void'(prog.bundle('{c_imm(CopSemtake, 6)}));
    void'(prog.bundle('{c_halt()}));
    run.add(0, prog);

    // System memory rows and the image the model sees after the inbound transfer
    for (int unsigned row = 0; row < 2; row++)
      for (int unsigned k = 0; k < 2 * vb; k++) begin
        byte unsigned b = 8'($urandom);
        env.sys_poke(sys_in + 40'h1000 * row + k, b);
        block.push_back(b);
      end
    run.image.add(local_in, block);
    run.model_all(env.cfg);
    begin
      gj_image empty = new();
      load_run(env, run);
      empty.add_zero(local_in, 4 * vb);
      empty.add_zero(local_out, 4 * vb);
      load_image(env, empty);
    end

    // Hold semaphores 5 and 6 so the thread sleeps until each transfer ends
    reg_expect(env, RegSemBase + 20, 0, "SEM5 taken by the host");
    reg_expect(env, RegSemBase + 24, 0, "SEM6 taken by the host");
    reg_wr(env, treg(0, RegSysEnable), 32'h0000_0c00);
    $display("sys: thread 0 starts inbound DMA on channel %0d", in_channel);
    start_run(env, run);
    wait_event(env, 0, 50000, "inbound transfer");
    reg_expect(env, treg(0, RegSysCause), 32'h0000_0400, "SYS_CAUSE after inbound");
    reg_expect(env, dreg(in_channel, DmaStatus), 32'h2, "inbound channel STATUS");
    reg_wr(env, treg(0, RegSysCause), 32'h0000_0400);
    env.clocks(2);
    if (env.events() [0]) env.fail("event_o[0] still high after SYS_CAUSE was cleared");
    reg_wr(env, RegSemBase + 20, 0);
    wait_event(env, 0, 50000, "outbound transfer");
    reg_expect(env, treg(0, RegSysCause), 32'h0000_0800, "SYS_CAUSE after outbound");
    reg_expect(env, dreg(out_channel, DmaStatus), 32'h2, "outbound channel STATUS");
    reg_wr(env, treg(0, RegSysCause), 32'h0000_0800);
    reg_wr(env, RegSemBase + 24, 0);
    wait_halted(env, run.mask, 20000);
    expect_halt(env, 0, ReasonHaltOp, 0, "DMA run");
    void'(compare_thread(env, 0, run.models[0]));
    compare_memory(env, run.models[0], local_in, local_in + 4 * vb, run.image);
    compare_memory(env, run.models[0], local_out, local_out + 4 * vb);
    for (int unsigned k = 0; k < 4 * vb; k++)
      if (env.sys_peek(sys_out + k) !== run.models[0].mem[local_out+k]) begin
        bad++;
        if (bad <= 8)
          env.fail($sformatf(
                   "system memory %h: %h, model %h",
                   sys_out + k,
                   env.sys_peek(
                       sys_out + k
                   ),
                   run.models[0].mem[local_out+k]
                   ));
      end
    reg_rd(env, RegDmaBeats, value);
    $display("sys: outbound block checked, %0d bad bytes, DMA_BEATS %0d", bad, value);
    if (value == 0) env.fail("DMA_BEATS did not count the transfers");
  endtask

  // An AXI error response, the channel event, and EVENT causes cleared by the host
  task automatic case_dma_error_event(gj_sys_env env);
    int unsigned            threads = env.cfg.threads;
    int unsigned            thread = threads - 1;
    int unsigned            channel = 1;
    int unsigned            bus = env.cfg.axi_data_bits / 8;
    logic            [39:0] sys_base = 40'h00_0003_0000;
    logic            [39:0] error_lo = sys_base + 2 * bus;
    logic            [39:0] error_hi = sys_base + 3 * bus - 1;
    logic            [31:0] local_base = 32'hb000;
    int unsigned            length = 8 * bus;
    byte unsigned           held                              [$];
    byte unsigned           back                              [$];
    logic            [31:0] status;
    longint unsigned        start;
    gj_image                fill = new();
    gj_run                  run = new();
    gj_program              prog = new(code_base(0));

    fill.add_random(local_base, length, 51);
    load_image(env, fill);
    held = fill.bytes[0];
    for (int unsigned k = 0; k < length; k++) env.sys_poke(sys_base + k, 8'(k * 7 + 3));
    env.sys_errors(1'b1, error_lo, error_hi);

    $display("sys: DMA inbound with an error response on channel %0d", channel);
    reg_wr(env, treg(thread, RegSysEnable), 32'(1) << (8 + channel));
    reg_wr(env, dreg(channel, DmaSysLo), sys_base[31:0]);
    reg_wr(env, dreg(channel, DmaLocal), local_base);
    reg_wr(env, dreg(channel, DmaSize), {16'd1, 16'(length)});
    reg_wr(env, dreg(channel, DmaCtrl), DmaMaxLen16 | 32'(thread << 4) | DmaEventEnable | DmaStart);
    start = env.now();
    do begin
      env.clocks(20);
      reg_rd(env, dreg(channel, DmaStatus), status);
    end while (status[0] && env.now() - start < 50000);
    if (status[4:0] != 5'b00100)
      env.fail($sformatf(
               "channel %0d STATUS %h after an error response, expected ERROR only", channel, status
               ));
    if (!env.events() [thread]) env.fail("event_o low after the DMA error");
    reg_expect(env, treg(thread, RegSysCause), 32'(1) << (8 + channel),
               "SYS_CAUSE after the error");
    reg_wr(env, treg(thread, RegSysCause), 32'(1) << (8 + channel));
    env.clocks(2);
    if (env.events() [thread]) env.fail("event_o still high after SYS_CAUSE was cleared");
    env.read_data(local_base, length, back);
    for (int unsigned k = 0; k < length; k++) begin
      logic [39:0] sys_addr = sys_base + k;
      byte unsigned expected = (sys_addr >= error_lo && sys_addr <= error_hi) ? held[k] :
          8'(k * 7 + 3);
      if (back[k] !== expected) begin
        env.fail(
            $sformatf(
            "data %h after the error transfer: %h, expected %h", local_base + k, back[k], expected
            ));
        break;
      end
    end
    env.sys_errors(1'b0, 0, 0);

    // EVENT causes reach event_o through EVENT_ENABLE
    $display("sys: EVENT operation on thread 0");
    void'(prog.bundle('{c_imm(CopEvent, 3)}));
    void'(prog.bundle('{c_imm(CopEvent, 17)}));
    void'(prog.bundle('{c_halt()}));
    run.add(0, prog);
    run.model_all(env.cfg);
    load_run(env, run);
    reg_wr(env, treg(0, RegEventEnable), 32'h8);
    start_run(env, run);
    wait_halted(env, run.mask, 20000);
    reg_expect(env, treg(0, RegEventCause), 32'h0002_0008, "EVENT_CAUSE");
    if (!env.events() [0]) env.fail("event_o[0] low with EVENT_CAUSE bit 3 enabled");
    reg_wr(env, treg(0, RegEventCause), 32'h8);
    env.clocks(2);
    if (env.events() [0]) env.fail("event_o[0] high with only a disabled cause left");
    reg_expect(env, treg(0, RegEventCause), 32'h0002_0000, "EVENT_CAUSE after W1C");
    reg_wr(env, treg(0, RegEventCause), 32'h0002_0000);
    void'(compare_thread(env, 0, run.models[0]));
  endtask

  // Reset in mid-traffic ---------------------------------------------------

  task automatic reset_round(gj_sys_env env, int unsigned delay, int unsigned round);
    int unsigned        threads = env.cfg.threads;
    int unsigned        body;
    gj_run              run = new();
    logic        [15:0] seen_flags = '0;
    logic        [31:0] id;
    logic        [31:0] expected_id = {16'h474a, 8'(env.cfg.vec_bits / 64), 8'(threads)};
    logic        [ 1:0] resp;
    beat_t              data                                                             [$];
    logic        [ 7:0] strb                                                             [$];
    beat_t              back                                                             [$];
    logic               error;
    bit                 host_done;
    bit                 apb_done;

    // Traffic on every port
    for (int unsigned t = 0; t < threads; t++)
      run.add(t, work_program(t, data_base(t), 2000, code_base(t), 1'b0, 0, body));
    load_run(env, run);
    for (int unsigned c = 0; c < 2; c++) begin
      reg_wr(env, dreg(c, DmaSysLo), 32'h0004_0000 + 32'h8000 * c);
      reg_wr(env, dreg(c, DmaLocal), 32'h1_0000 + 32'h4000 * c);
      reg_wr(env, dreg(c, DmaSize), {16'd4, 16'h1000});
      reg_wr(env, dreg(c, DmaSysStride), 32'h1000);
      reg_wr(env, dreg(c, DmaLocalStride), 32'h1000);
    end
    start_run(env, run);
    reg_wr(env, dreg(0, DmaCtrl), DmaMaxLen16 | DmaStart);
    reg_wr(env, dreg(1, DmaCtrl), DmaMaxLen16 | DmaOutbound | DmaStart);
    $display("sys: reset round %0d, %0d cycles into traffic", round, delay);
    fork
      begin
        fork
          forever begin
            byte unsigned bytes[$];
            repeat (256) bytes.push_back(8'($urandom));
            env.load_data(32'hc000 + 32'h100 * $urandom_range(15), bytes);
            env.read_data(32'hc000, 64, bytes);
          end
          forever begin
            logic [31:0] value;
            logic        e;
            env.apb(treg($urandom_range(threads - 1), RegStatus), 1'b0, 0, 0, value, e);
            env.apb(RegCycleLo, 1'b0, 0, 0, value, e);
          end
        join_none
        env.clocks(delay);
        env.set_reset(1'b1);
        disable fork;
      end
    join
    env.abandon();

    // Accesses presented while reset is held must wait for it to end
    env.host_pace(0, 100);
    data = '{64'h0123_4567_89ab_cdef, 64'hfedc_ba98_7654_3210};
    strb = '{8'hff, 8'hff};
    host_done = 1'b0;
    apb_done = 1'b0;
    fork
      begin
        fork
          begin
            env.host_write(DmemWindow + 32'hd000, AxiIncr, 3, data, strb, resp);
            host_done = 1'b1;
          end
          begin
            env.apb(RegId, 1'b0, 0, 0, id, error);
            apb_done = 1'b1;
          end
        join_none
        for (int unsigned c = 0; c < 8; c++) begin
          env.clocks(1);
          seen_flags |= env.port_flags();
        end
        env.set_reset(1'b0);
        env.clocks(1);
        seen_flags |= env.port_flags();
        // Poll rather than wait, because Verilator 5.052 evaluates a wait on automatic
        // variables before their task has started and stops on a null pointer
        while (!(host_done && apb_done)) env.clocks(1);
      end
    join
    if (seen_flags != 0)
      env.fail($sformatf(
               "port handshake bits %b seen during reset or its first cycle after", seen_flags));
    if (resp != AxiOkay) env.fail($sformatf("host write in the first cycle answered %0d", resp));
    if (error || id != expected_id)
      env.fail($sformatf("APB read in the first cycle: %h, error %0d", id, error));
    env.host_pace(30, 70);
    env.host_read(DmemWindow + 32'hd000, AxiIncr, 3, 2, back, resp);
    if (resp != AxiOkay || back.size() != 2 || back[0] !== data[0] || back[1] !== data[1])
      env.fail("host data written in the first cycle after reset did not read back");

    // Every control register is back at its reset value
    for (int unsigned t = 0; t < threads; t++) begin
      reg_expect(env, treg(t, RegStatus), 0, "STATUS after reset");
      reg_expect(env, treg(t, RegPc), 0, "PC after reset");
      reg_expect(env, treg(t, RegRegionBase + 8), 32'hf, "REGION0_CTRL after reset");
    end
    for (int unsigned c = 0; c < DmaChannels; c++) begin
      reg_expect(env, dreg(c, DmaStatus), 0, "DMA STATUS after reset");
      reg_expect(env, dreg(c, DmaCtrl), 32'h0f00, "DMA CTRL after reset");
    end
    reg_expect(env, RegSemFlags, 0, "SEM_FLAGS after reset");
  endtask

  task automatic case_reset_traffic(gj_sys_env env);
    int unsigned            delays                    [3] = '{157, 611, 1423};
    int unsigned            threads = env.cfg.threads;
    int unsigned            body;
    gj_run                  run = new();
    logic            [31:0] status;
    longint unsigned        start;
    foreach (delays[r]) reset_round(env, delays[r], r);

    // The block works normally afterwards
    $display("sys: normal run after the resets");
    for (int unsigned t = 0; t < threads; t++)
      run.add(t, work_program(t, data_base(t), 100, code_base(t), 1'b0, 0, body));
    run.model_all(env.cfg);
    load_run(env, run);
    for (int unsigned k = 0; k < 256; k++) env.sys_poke(40'h5_0000 + k, 8'(k ^ 8'h5a));
    reg_wr(env, dreg(4, DmaSysLo), 32'h0005_0000);
    reg_wr(env, dreg(4, DmaLocal), 32'h1_8000);
    reg_wr(env, dreg(4, DmaSize), {16'd1, 16'd256});
    reg_wr(env, dreg(4, DmaCtrl), DmaMaxLen16 | DmaStart);
    start_run(env, run);
    wait_halted(env, run.mask, 200000);
    start = env.now();
    do begin
      env.clocks(20);
      reg_rd(env, dreg(4, DmaStatus), status);
    end while (status[0] && env.now() - start < 50000);
    if (status[4:0] != 5'b00010)
      env.fail($sformatf("DMA STATUS %h after reset, expected DONE", status));
    begin
      byte unsigned back[$];
      env.read_data(32'h1_8000, 256, back);
      foreach (back[k])
      if (back[k] !== 8'(k ^ 8'h5a)) begin
        env.fail($sformatf("DMA data %h after reset: %h", 32'h1_8000 + k, back[k]));
        break;
      end
    end
    for (int unsigned t = 0; t < threads; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "run after reset");
      void'(compare_thread(env, t, run.models[t]));
      compare_memory(env, run.models[t], data_base(t), data_base(t) + 32'h1000);
    end
  endtask


  // Reset in a program memory write ---------------------------------------

  localparam int unsigned PmemBytes = PmemPackets * PacketBits / 8;
  localparam int unsigned SpinStride = 32'h100;
  localparam int unsigned SpinBundles = 40;

  // Fetch all the time, from a body longer than the loop buffer
  function automatic gj_program spin_program(int unsigned thread);
    gj_program prog = new(thread * SpinStride);
    for (int unsigned k = 0; k < SpinBundles; k++) void'(prog.bundle('{c_nop()}));
    void'(prog.bundle('{c_br(-int'(SpinBundles))}));
    return prog;
  endfunction

  // Read the whole program memory and compare it with the image
  task automatic check_pmem(gj_sys_env env, byte unsigned image[], string when);
    int unsigned wrong = 0;
    for (int unsigned base = 0; base < PmemBytes; base += 128) begin
      beat_t       back[$];
      logic  [1:0] resp;
      env.host_read(base, AxiIncr, 3, 16, back, resp);
      if (resp != AxiOkay || back.size() != 16) begin
        env.fail($sformatf("%s: program memory read at %h answered %0d", when, base, resp));
        continue;
      end
      foreach (back[b]) begin
        for (int unsigned i = 0; i < 8; i++) begin
          int unsigned at = base + 8 * b + i;
          if (back[b][8*i+:8] !== image[at]) begin
            if (wrong < 8)
              env.fail($sformatf("%s: program memory byte %h is %h, expected %h", when, at,
                                 back[b][8*i+:8], image[at]));
            wrong++;
          end
        end
      end
    end
    $display("sys: %s, program memory read back, %0d bytes wrong", when, wrong);
  endtask

  task automatic case_reset_pm_write(gj_sys_env env, int unsigned seed);
    int unsigned  offsets[5] = '{100, 500, 1000, 1500, 1900};
    int unsigned  threads = env.cfg.threads;
    byte unsigned image  [] = new[PmemBytes];
    void'($urandom(seed));
    env.host_pace(0, 100);

    // Fill program memory with random bytes, then the spin loops at the bottom
    for (int unsigned k = 0; k < PmemBytes; k++) image[k] = 8'($urandom);
    for (int unsigned base = 0; base < PmemBytes; base += 128) begin
      beat_t            data[$];
      logic       [7:0] strb[$];
      logic       [1:0] resp;
      for (int unsigned b = 0; b < 16; b++) begin
        beat_t beat;
        for (int unsigned i = 0; i < 8; i++) beat[8*i+:8] = image[base+8*b+i];
        data.push_back(beat);
        strb.push_back(8'hff);
      end
      env.host_write(base, AxiIncr, 3, data, strb, resp);
      if (resp != AxiOkay) env.fail($sformatf("program memory fill at %h answered %0d", base, resp));
    end
    for (int unsigned t = 0; t < threads; t++) begin
      gj_program prog = spin_program(t);
      packet_t   packets[$];
      prog.pack(packets);
      foreach (packets[p])
        for (int unsigned k = 0; k < PacketBits / 8; k++)
          image[prog.base / 32 * 32 + 32 * p + k] = packets[p][8*k+:8];
      env.load_program(prog);
    end
    check_pmem(env, image, "after the fill");

    // Cut a write burst by reset at each offset in the clock period, in several of its cycles
    for (int unsigned round = 0; round < 10; round++) begin
      int unsigned      offset = offsets[round%5];
      int unsigned      nth = 1 + round;
      int unsigned      later = round / 5;
      logic      [31:0] start;
      logic      [31:0] read_at;
      beat_t            data   [$];
      logic      [ 7:0] strb   [$];
      int unsigned      count_at_start;
      int unsigned      written;

      // Keep clear of the spin loops and of the 4 KiB boundary
      do start = 32'(8 * $urandom_range(threads * SpinStride / 8, PmemBytes / 8 - 16));
      while (start[11:0] > 12'd3968);
      read_at = 32'(128 * $urandom_range(PmemBytes / 128 - 1));
      for (int unsigned b = 0; b < 16; b++) begin
        data.push_back({$urandom, $urandom});
        strb.push_back(($urandom_range(3) == 0) ? 8'($urandom) : 8'hff);
      end
      for (int unsigned t = 0; t < threads; t++) start_thread(env, t, 16'(t * SpinStride));
      env.clocks(20);
      $display("sys: reset round %0d, burst at %h, write cycle %0d, %0d cycles later, %0d ps",
               round, start, nth, later, offset);

      // Write and read at once, with the threads fetching, until reset cuts them
      count_at_start = env.pm_write_count();
      fork
        begin
          fork
            begin
              logic [1:0] resp;
              env.host_write(start, AxiIncr, 3, data, strb, resp);
              env.fail($sformatf("round %0d: write burst ended before the reset", round));
            end
            forever begin
              beat_t       back[$];
              logic  [1:0] resp;
              env.host_read(read_at, AxiIncr, 3, 4, back, resp);
            end
          join_none
          env.reset_in_pm_write(nth, later, offset);
          disable fork;
        end
      join
      env.abandon();
      written = env.pm_write_count() - count_at_start;
      env.clocks(4);
      env.set_reset(1'b0);
      env.clocks(4);

      // Check that the beats that reached the memory remain and nothing else changed
      if (written > 16)
        env.fail($sformatf("round %0d: %0d program memory writes before the reset", round, written));
      for (int unsigned b = 0; b < written && b < 16; b++)
        for (int unsigned i = 0; i < 8; i++)
          if (strb[b][i]) image[start+8*b+i] = data[b][8*i+:8];
      check_pmem(env, image, $sformatf("round %0d, %0d beats written", round, written));
    end
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_sys_cases;
    static task case_apb_regs(gj_sys_env env);
      gj_sys_tests_pkg::case_apb_regs(env);
    endtask

    static task case_barrier_sleep(gj_sys_env env);
      gj_sys_tests_pkg::case_barrier_sleep(env);
    endtask

    static task case_breakpoint(gj_sys_env env);
      gj_sys_tests_pkg::case_breakpoint(env);
    endtask

    static task case_dma_error_event(gj_sys_env env);
      gj_sys_tests_pkg::case_dma_error_event(env);
    endtask

    static task case_dma_thread(gj_sys_env env);
      gj_sys_tests_pkg::case_dma_thread(env);
    endtask

    static task case_fault_mac(gj_sys_env env);
      gj_sys_tests_pkg::case_fault_mac(env);
    endtask

    static task case_faults(gj_sys_env env);
      gj_sys_tests_pkg::case_faults(env);
    endtask

    static task case_vrd_shift(gj_sys_env env);
      gj_sys_tests_pkg::case_vrd_shift(env);
    endtask

    static task case_issue_share(gj_sys_env env);
      gj_sys_tests_pkg::case_issue_share(env);
    endtask

    static task case_host_bursts(gj_sys_env env, int unsigned seed);
      gj_sys_tests_pkg::case_host_bursts(env, seed);
    endtask

    static task case_irq_basic(gj_sys_env env);
      gj_sys_tests_pkg::case_irq_basic(env);
    endtask

    static task case_irq_loop_end(gj_sys_env env);
      gj_sys_tests_pkg::case_irq_loop_end(env);
    endtask

    static task case_irq_multi(gj_sys_env env);
      gj_sys_tests_pkg::case_irq_multi(env);
    endtask

    static task case_reset_traffic(gj_sys_env env);
      gj_sys_tests_pkg::case_reset_traffic(env);
    endtask

    static task case_reset_pm_write(gj_sys_env env, int unsigned seed);
      gj_sys_tests_pkg::case_reset_pm_write(env, seed);
    endtask

    static task case_run_control(gj_sys_env env);
      gj_sys_tests_pkg::case_run_control(env);
    endtask

    static task case_sem_barrier(gj_sys_env env);
      gj_sys_tests_pkg::case_sem_barrier(env);
    endtask

    static task case_wait_irq(gj_sys_env env);
      gj_sys_tests_pkg::case_wait_irq(env);
    endtask
  endclass

  // Case by name
  task automatic run_sys_case(input string name, input gj_sys_env env, input int unsigned seed,
                              output bit known);
    known = 1'b1;
    case (name)
      "sys_host_bursts": gj_sys_cases::case_host_bursts(env, seed);
      "sys_apb_regs": gj_sys_cases::case_apb_regs(env);
      "sys_run_control": gj_sys_cases::case_run_control(env);
      "sys_breakpoint": gj_sys_cases::case_breakpoint(env);
      "sys_irq_basic": gj_sys_cases::case_irq_basic(env);
      "sys_irq_loop_end": gj_sys_cases::case_irq_loop_end(env);
      "sys_irq_multi": gj_sys_cases::case_irq_multi(env);
      "sys_fault_mac": gj_sys_cases::case_fault_mac(env);
      "sys_faults": gj_sys_cases::case_faults(env);
      "sys_vrd_shift": gj_sys_cases::case_vrd_shift(env);
      "sys_issue_share": gj_sys_cases::case_issue_share(env);
      "sys_sem_barrier": gj_sys_cases::case_sem_barrier(env);
      "sys_wait_irq": gj_sys_cases::case_wait_irq(env);
      "sys_barrier_sleep": gj_sys_cases::case_barrier_sleep(env);
      "sys_dma_thread": gj_sys_cases::case_dma_thread(env);
      "sys_dma_error_event": gj_sys_cases::case_dma_error_event(env);
      "sys_reset_traffic": gj_sys_cases::case_reset_traffic(env);
      "sys_reset_pm_write": gj_sys_cases::case_reset_pm_write(env, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
