// Host read, loop length and step corner cases

package gj_corner_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;

  localparam logic [31:0] PmemBytes = 32'h0001_0000;
  localparam logic [31:0] PageBytes = 32'h0000_1000;
  localparam int unsigned StepLimit = 2000;
  localparam int unsigned BreakSlot = 2;

  // Host reads at the window edges -------------------------------------------

  // Fill one page with full-width writes so that every byte of it is known
  task automatic fill_page(gj_sys_env env, gj_shadow shadow, logic [31:0] page);
    for (int unsigned k = 0; k < PageBytes / 128; k++)
      do_write_burst(env, shadow, page + 128 * k, AxiIncr, 3, 16, 1'b1, "page fill");
  endtask

  // Expect DECERR and zero data on every beat of a read
  task automatic check_unmapped_read(gj_sys_env env, logic [31:0] start, logic [1:0] burst,
                                     int unsigned size, int unsigned len, string what);
    beat_t       data[$];
    logic  [1:0] resp;
    env.host_read(start, burst, 3'(size), len, data, resp);
    if (resp != AxiDecErr)
      env.fail($sformatf("%s: read at %h answered %0d, expected DECERR", what, start, resp));
    if (data.size() != len)
      env.fail($sformatf("%s: read at %h gave %0d beats of %0d", what, start, data.size(), len));
    foreach (data[n])
      if (data[n] !== '0) begin
        env.fail($sformatf("%s: beat %0d at %h returned %h", what, n, start, data[n]));
        break;
      end
  endtask

  task automatic case_host_reads(gj_sys_env env, int unsigned seed);
    gj_shadow           shadow = new();
    logic        [31:0] pages             [4];
    logic        [31:0] unmapped          [3];
    string              burst_names       [3] = '{"fixed", "incr", "wrap"};
    int unsigned        reads = 0;
    void'($urandom(seed));
    env.host_pace(20, 60);

    // Pick the first and last page of both windows
    pages[0] = PmemWindow;
    pages[1] = PmemWindow + PmemBytes - PageBytes;
    pages[2] = DmemWindow;
    pages[3] = DmemWindow + env.cfg.dmem_bytes - PageBytes;
    unmapped = '{PmemWindow + PmemBytes, DmemWindow - PageBytes, DmemWindow + env.cfg.dmem_bytes};
    $display("corner: fill the first and last page of each window");
    foreach (pages[p]) fill_page(env, shadow, pages[p]);

    // Run INCR reads against either edge of a page, every length up to 40 beats and a spread
    // of longer ones around the 64, 128 and 256 beat marks
    $display("corner: INCR reads of 1 to 256 beats at every size");
    for (int unsigned size = 0; size < 4; size++) begin
      int unsigned bytes = 1 << size;
      for (int unsigned len = 1; len <= 256; len++) begin
        logic [31:0] page = pages[(len+size)%4];
        logic [31:0] start;
        int unsigned skew = $urandom_range(bytes - 1);
        if (len > 40 && len % 23 != 0 && !(len inside {[63:65], [127:129], [254:256]})) continue;
        if (len % 2) start = page + PageBytes - len * bytes + skew;
        else start = page + skew;
        check_read_burst(env, shadow, start, AxiIncr, size, len,
                         $sformatf("incr %0dx%0d at %h", len, bytes, start));
        reads++;
      end
    end

    // Start WRAP reads on every beat of the top and bottom wrap block of each page
    $display("corner: WRAP reads of every length and size from every beat");
    for (int unsigned size = 0; size < 4; size++) begin
      int unsigned bytes = 1 << size;
      for (int unsigned len = 2; len <= 16; len *= 2) begin
        int unsigned block = len * bytes;
        for (int unsigned beat = 0; beat < len; beat++) begin
          foreach (pages[p]) begin
            logic [31:0] start = (p % 2 ? pages[p] + PageBytes - block : pages[p]) + beat * bytes;
            check_read_burst(env, shadow, start, AxiWrap, size, len,
                             $sformatf("wrap %0dx%0d at %h", len, bytes, start));
            reads++;
          end
        end
      end
    end

    // Run FIXED reads of every length on the first and last bytes of each page
    $display("corner: FIXED reads of 1 to 16 beats at every size");
    for (int unsigned size = 0; size < 4; size++) begin
      int unsigned bytes = 1 << size;
      for (int unsigned len = 1; len <= 16; len++) begin
        foreach (pages[p]) begin
          logic [31:0] start = p % 2 ? pages[p] + PageBytes - bytes : pages[p] + $urandom_range(
              bytes - 1);
          check_read_burst(env, shadow, start, AxiFixed, size, len,
                           $sformatf("fixed %0dx%0d at %h", len, bytes, start));
          reads++;
        end
      end
    end

    // Read the unmapped pages next to each window edge
    $display("corner: reads of the unmapped pages beside the windows");
    foreach (unmapped[u]) begin
      for (int unsigned size = 0; size < 4; size++) begin
        int unsigned bytes = 1 << size;
        check_unmapped_read(env, unmapped[u], AxiIncr, size, 256 / bytes, "unmapped incr");
        check_unmapped_read(env, unmapped[u] + PageBytes - 16 * bytes, AxiWrap, size, 16,
                            "unmapped wrap");
        check_unmapped_read(env, unmapped[u] + PageBytes - bytes, AxiFixed, size, 16,
                            "unmapped fixed");
        reads += 3;
      end
    end

    // Read each page whole once more, after the unmapped reads
    foreach (pages[p]) check_read_burst(env, shadow, pages[p], AxiIncr, 3, 256, "final page read");
    foreach (pages[p])
      check_read_burst(env, shadow, pages[p] + PageBytes / 2, AxiIncr, 3, 256, "final page read");
    $display("corner: %0d host reads checked", reads + 8);
    env.host_pace(30, 70);
  endtask

  // Loops of every body length -------------------------------------------------

  // One loop body of a given length. Bundle k holds one to three operations, so
  // bodies start at every word of a packet and cross packets.
  function automatic void loop_body(gj_program prog, int unsigned length, int unsigned salt);
    for (int unsigned k = 0; k < length; k++) begin
      int unsigned ops = 1 + (k + salt) % 3;
      word_t       words[$];
      if (ops == 3) words.push_back(m_aaddi(1 + k % 3, 1 + k % 3, int'((k + salt) % 5) + 1));
      words.push_back(s_alui(SopAddi, 1 + k % 10, 1 + k % 10, int'((7 * k + salt) % 100) + 1));
      if (ops >= 2) words.push_back(s_alui(SopXori, 11 + k % 5, 11 + k % 5, int'(k % 64) + 1,
                                           SlotS1));
      void'(prog.bundle(words));
    end
  endfunction

  // A loop set up by LOOPI behind a taken branch
  function automatic void counted_loop(gj_program prog, int unsigned length, int unsigned count,
                                       int unsigned level, int unsigned salt);
    int unsigned at;
    void'(prog.bundle('{c_br(2)}));
    void'(prog.bundle('{s_movi(20, 0)}));
    at = prog.bundle('{c_loopi(level, count, 0)});
    loop_body(prog, length, salt);
    close_loopi(prog, at, level, count);
    void'(prog.bundle('{s_alui(SopXori, 16, 1, int'(length))}));
  endfunction

  // A loop set up by MTCR and entered in the middle of its body by a branch
  function automatic void entered_loop(gj_program prog, int unsigned length, int unsigned count,
                                       int unsigned level, int unsigned entry, int unsigned salt);
    int unsigned body_start;
    int unsigned body_end;
    int unsigned entry_pc;
    int unsigned branch_at;
    gj_program   sizing = new(0);

    // Measure the body with a copy, as its bundles differ in size
    loop_body(sizing, entry, salt);
    entry_pc = sizing.pc();
    loop_body(sizing, length - entry, salt + entry);
    body_end = sizing.pc();

    // Place the entry branch behind two constants of three bundles each and three MTCRs
    prog.load_const(21, count);
    branch_at = prog.pc() + 4 * 9;
    body_start = branch_at + 4;
    prog.load_const(22, body_start);
    prog.load_const(23, body_start + body_end);
    void'(prog.bundle('{c_mtcr(22, CrLoopBase + 3 * level)}));
    void'(prog.bundle('{c_mtcr(23, CrLoopBase + 3 * level + 1)}));
    void'(prog.bundle('{c_mtcr(21, CrLoopBase + 3 * level + 2)}));
    if (prog.pc() != branch_at) $fatal(1, "corner: entry branch placed at %h, not %h", prog.pc(),
                                       branch_at);
    void'(prog.bundle('{c_br(1 + entry_pc / 4)}));
    loop_body(prog, entry, salt);
    loop_body(prog, length - entry, salt + entry);
    if (prog.pc() != body_start + body_end)
      $fatal(1, "corner: loop body ends at %h, not %h", prog.pc(), body_start + body_end);
    void'(prog.bundle('{s_alui(SopXori, 17, 2, int'(length))}));
  endfunction

  function automatic gj_program loop_program(gj_cfg_t cfg, int unsigned thread, int unsigned seed);
    gj_program prog = new(code_base(thread));
    int unsigned first = (9 * thread + seed) % 34;
    for (int unsigned r = 1; r <= 23; r++) void'(prog.bundle('{s_movi(r, 0)}));
    for (int unsigned a = 1; a <= 3; a++) set_areg(prog, a, 32'h100 * a);
    for (int unsigned n = 0; n < 34; n++) begin
      int unsigned length = 1 + (first + n) % 34;
      int unsigned salt = length + thread + seed;
      repeat ((3 * length + seed) % 8) void'(prog.bundle('{s_movi(19, int'(length))}));
      counted_loop(prog, length, 2 + (length + seed) % 5, (length + thread) % LoopLevels, salt);
      if (length <= 5 || length >= 30) counted_loop(prog, length, 9, length % LoopLevels, salt + 1);
      if (length > 1 && length % 3 == thread % 3)
        entered_loop(prog, length, 3, (length + 1) % LoopLevels, 1 + (length + seed) % (length - 1),
                     salt + 2);
    end
    set_areg(prog, 0, data_base(thread));
    for (int unsigned r = 1; r <= 17; r++) void'(prog.bundle('{m_mem(MemStw, r, 0, r - 1)}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  task automatic case_loop_lengths(gj_sys_env env, int unsigned seed);
    gj_run run = new();
    int unsigned threads = env.cfg.threads;
    for (int unsigned t = 0; t < threads; t++) run.add(t, loop_program(env.cfg, t, seed));
    run.model_all(env.cfg);
    for (int unsigned t = 0; t < threads; t++) begin
      if (run.models[t].state != RunHalted || run.models[t].fault != FaultNone)
        env.fail($sformatf("corner: loop program of thread %0d does not halt cleanly on the model",
                           t));
      if (run.progs[t].pc() - run.progs[t].base > 32'h4000)
        env.fail($sformatf("corner: loop program of thread %0d overruns its code window", t));
    end
    load_run(env, run);
    $display("corner: loop bodies of 1 to 34 bundles on %0d threads", threads);
    start_run(env, run);
    wait_halted(env, run.mask, 400000);
    for (int unsigned t = 0; t < threads; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "loop lengths");
      void'(compare_thread(env, t, run.models[t]));
      compare_memory(env, run.models[t], data_base(t), data_base(t) + 17 * 4);
    end
  endtask

  // Single steps beside running threads ------------------------------------

  // Step once and check that exactly one bundle committed
  task automatic step_once(gj_sys_env env, int unsigned thread, gj_ref_thread model,
                           string what);
    logic [15:0] pcs[$];
    int unsigned start;
    bit          reached;
    env.trace_pcs(thread, pcs);
    start = pcs.size();
    run_cmd(env, thread, RunStep);
    wait_state(env, thread, StateHalted, StepLimit, reached);
    env.clocks(4);
    expect_halt(env, thread, ReasonStep, 0, what);
    env.trace_pcs(thread, pcs);
    if (pcs.size() != start + 1)
      env.fail($sformatf("%s: thread %0d committed %0d bundles in one step", what, thread,
                         pcs.size() - start));
    else if (pcs[start] !== model.pc_trace[start])
      env.fail($sformatf("%s: thread %0d stepped %h, model %h", what, thread, pcs[start],
                         model.pc_trace[start]));
    check_pc_at(env, thread, model, what);
  endtask

  task automatic host_halt(gj_sys_env env, int unsigned thread, gj_ref_thread model,
                           string what);
    bit reached;
    run_cmd(env, thread, RunHalt);
    wait_state(env, thread, StateHalted, StepLimit, reached);
    expect_halt(env, thread, ReasonHost, 0, what);
    check_pc_at(env, thread, model, what);
  endtask

  // Position of the next commit of pc at or after position from, or -1
  function automatic int next_visit(gj_ref_thread model, int unsigned from, logic [15:0] pc);
    for (int unsigned i = from; i < model.pc_trace.size(); i++)
      if (model.pc_trace[i] == pc) return i;
    return -1;
  endfunction

  task automatic step_round(gj_sys_env env, gj_run run, int unsigned thread, int unsigned body);
    gj_ref_thread        model = run.models[thread];
    logic         [15:0] pcs     [$];
    logic         [31:0] pc;
    int                  visit;
    bit                  seen;
    bit                  reached;

    env.wait_commit(thread, 16'(body), 20000, seen);
    if (!seen) env.fail($sformatf("thread %0d never reached its loop body", thread));
    env.clocks($urandom_range(40));
    host_halt(env, thread, model, "host halt");

    // Step again as soon as each step ends
    for (int unsigned s = 0; s < 5; s++)
      step_once(env, thread, model, $sformatf("back-to-back step %0d", s));

    // Resume, halt at once or a few cycles later, and step
    for (int unsigned r = 0; r < 3; r++) begin
      run_cmd(env, thread, RunResume);
      env.clocks(r == 0 ? 0 : $urandom_range(12));
      host_halt(env, thread, model, $sformatf("halt %0d after resume", r));
      step_once(env, thread, model, $sformatf("step %0d after resume and halt", r));
    end

    // Step off an enabled breakpoint at the halted PC, then stop on it again
    reg_rd(env, treg(thread, RegPc), pc);
    reg_wr(env, treg(thread, RegBreakBase + 16'(8 * BreakSlot)), pc);
    reg_wr(env, treg(thread, RegBreakBase + 16'(8 * BreakSlot + 4)), 1);
    step_once(env, thread, model, "step at a breakpoint");
    env.trace_pcs(thread, pcs);
    visit = next_visit(model, pcs.size(), pc[15:0]);
    if (visit < 0) begin
      env.fail($sformatf("thread %0d does not reach %h again on the model", thread, pc));
    end else begin
      run_cmd(env, thread, RunResume);
      wait_state(env, thread, StateHalted, 20000, reached);
      expect_halt(env, thread, ReasonBreak, 0, "breakpoint after a step");
      reg_expect(env, treg(thread, RegFaultPc), pc, "FAULT_PC at the breakpoint");
      env.trace_pcs(thread, pcs);
      if (pcs.size() != visit)
        env.fail($sformatf("thread %0d stopped after %0d bundles, model reaches %h after %0d",
                           thread, pcs.size(), pc, visit));
      step_once(env, thread, model, "step after the breakpoint");
      step_once(env, thread, model, "second step after the breakpoint");
    end
    reg_wr(env, treg(thread, RegBreakBase + 16'(8 * BreakSlot + 4)), 0);
    run_cmd(env, thread, RunResume);
  endtask

  // Each thread stores one word per pass into a 16 KiB region of its own
  function automatic logic [31:0] step_data(int unsigned thread);
    return 32'h8000 + 32'h4000 * thread;
  endfunction

  task automatic case_step_busy(gj_sys_env env, int unsigned seed);
    gj_run              run = new();
    int unsigned        body [MaxThreads];
    int unsigned        threads = env.cfg.threads;
    int unsigned        state;
    int unsigned        reason;
    int unsigned        cause;
    int unsigned        running;
    void'($urandom(seed));

    // Give a thread stepped later a longer run, so that it still runs at its turn
    for (int unsigned t = 0; t < threads; t++)
      run.add(t, work_program(t, step_data(t), 800 * (threads - t) + 600, code_base(t), 1'b0, 0,
                              body[t]));
    run.model_all(env.cfg);
    load_run(env, run);
    start_run(env, run);

    // Step each thread in turn, last thread first, while the others run
    for (int t = int'(threads) - 1; t >= 0; t--) begin
      thread_status(env, t, state, reason, cause);
      if (state != StateRunning) begin
        env.fail($sformatf("thread %0d is in state %0d at its turn, not running", t, state));
        continue;
      end
      running = 0;
      for (int unsigned other = 0; other < threads; other++) begin
        thread_status(env, other, state, reason, cause);
        if (other != t && state == StateRunning) running++;
      end
      if (threads > 1 && running == 0)
        env.fail($sformatf("no thread runs beside thread %0d at its turn", t));
      $display("corner: steps of thread %0d beside %0d running threads", t, running);
      step_round(env, run, t, body[t]);
    end

    wait_halted(env, run.mask, 400000);
    for (int unsigned t = 0; t < threads; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "end of run");
      void'(compare_thread(env, t, run.models[t]));
      compare_memory(env, run.models[t], step_data(t), step_data(t) + 32'h4000);
    end
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  class gj_corner_cases;
    static task case_host_reads(gj_sys_env env, int unsigned seed);
      gj_corner_tests_pkg::case_host_reads(env, seed);
    endtask

    static task case_loop_lengths(gj_sys_env env, int unsigned seed);
      gj_corner_tests_pkg::case_loop_lengths(env, seed);
    endtask

    static task case_step_busy(gj_sys_env env, int unsigned seed);
      gj_corner_tests_pkg::case_step_busy(env, seed);
    endtask
  endclass

  // Case by name
  task automatic run_corner_case(input string name, input gj_sys_env env, input int unsigned seed,
                                 output bit known);
    known = 1'b1;
    case (name)
      "corner_host_reads": gj_corner_cases::case_host_reads(env, seed);
      "corner_loop_lengths": gj_corner_cases::case_loop_lengths(env, seed);
      "corner_step_busy": gj_corner_cases::case_step_busy(env, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
