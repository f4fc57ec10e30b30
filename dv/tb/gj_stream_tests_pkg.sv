// Replay credit and replay wait cases under DMA streams

package gj_stream_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;

  localparam logic [15:0] RegWaitShort = 16'h0028;
  localparam logic [15:0] RegWaitMid = 16'h002c;
  localparam logic [15:0] RegWaitLong = 16'h0030;
  localparam logic [15:0] RegWaitMax = 16'h0034;
  localparam logic [15:0] RegPerfOps = 16'h044;
  localparam logic [15:0] RegPerfCredit = 16'h04c;
  localparam int unsigned ReplayEntries = 8;
  localparam int unsigned StreamCycles = 2000;
  localparam int unsigned FullCycles = 20000;
  localparam int unsigned ShortBinTop = 3;
  localparam int unsigned WaitLimit = 12;
  localparam int unsigned PercentileLimit = 3;
  localparam logic [31:0] BufferBytes = 32'h4000;

  // Loss and landing reports, credit stalls and DMA beats, cycle by cycle
  virtual class gj_stream_probe;
    pure virtual function void clear();
    pure virtual function int unsigned losses(int unsigned thread);
    pure virtual function int unsigned lands(int unsigned thread);
    pure virtual function int unsigned stall_cycles(int unsigned thread);
    pure virtual function int unsigned early_stalls(int unsigned thread);
    pure virtual function longint unsigned first_early(int unsigned thread);
    pure virtual function int unsigned most_waiting(int unsigned thread);
    pure virtual function void load_waits(output int unsigned waits[$]);
    pure virtual function int unsigned unmatched();
    pure virtual function longint unsigned read_beats();
    pure virtual function longint unsigned write_beats();
    pure virtual function int unsigned wait_causes(string what, int unsigned short_count,
                                                   int unsigned mid_count, int unsigned long_count,
                                                   output int unsigned long_loads);
  endclass

  function automatic logic [31:0] stream_local(gj_cfg_t cfg, bit outbound);
    return cfg.dmem_bytes / 2 + (outbound ? cfg.dmem_bytes / 4 : 0);
  endfunction

  // Repeat one 4 KiB row in place until aborted
  task automatic stream_start(gj_sys_env env, int unsigned channel, bit outbound,
                              logic [31:0] local_addr, logic [39:0] sys_addr, int unsigned max_len);
    reg_wr(env, dreg(channel, DmaSysLo), sys_addr[31:0]);
    reg_wr(env, dreg(channel, DmaSysHi), 32'(sys_addr[39:32]));
    reg_wr(env, dreg(channel, DmaLocal), local_addr);
    reg_wr(env, dreg(channel, DmaSize), {16'hffff, 16'h1000});
    reg_wr(env, dreg(channel, DmaSysStride), 32'h0);
    reg_wr(env, dreg(channel, DmaLocalStride), 32'h0);
    reg_wr(env, dreg(channel, DmaCtrl), {16'h0, 8'(max_len), 5'h0, outbound, 2'b01});
  endtask

  // Check that the channel still runs, then abort it and wait for it to stop
  task automatic stream_stop(gj_sys_env env, int unsigned channel, string what);
    logic [31:0] status;
    reg_rd(env, dreg(channel, DmaStatus), status);
    if (!status[0])
      env.fail($sformatf("%s: DMA channel %0d ended before the threads, status %h", what, channel,
                         status));
    reg_wr(env, dreg(channel, DmaCtrl), 32'h2);
    for (int unsigned poll = 0; poll < 400 && status[0]; poll++) begin
      env.clocks(10);
      reg_rd(env, dreg(channel, DmaStatus), status);
    end
    if (status[0]) env.fail($sformatf("%s: DMA channel %0d did not stop after abort", what,
                                      channel));
  endtask

  // Compare every thread's trace and its part of the data memory with the model
  task automatic compare_run(gj_sys_env env, gj_run run, logic [31:0] span);
    foreach (run.models[t]) begin
      if (run.models[t] == null) continue;
      if (run.models[t].state != RunHalted)
        env.fail($sformatf("model thread %0d ended in state %0d", t, run.models[t].state));
      expect_halt(env, t, ReasonHaltOp, 0, $sformatf("thread %0d", t));
      void'(compare_thread(env, t, run.models[t]));
      compare_memory(env, run.models[t], t * span, t * span + BufferBytes + 32'h100, run.image);
    end
  endtask

  // Loads only, two a bundle, over a circular buffer of thread 0
  function automatic gj_program load_program(gj_cfg_t cfg, int unsigned rounds, int unsigned seed);
    gj_program   prog = new(code_base(0));
    logic [31:0] state = 32'h7f4a_7c15 ^ (seed * 32'd2654435761);
    int unsigned at;

    for (int unsigned k = 0; k < 4; k++) begin
      int increment;
      state = state * 32'd1664525 + 32'd1013904223;
      increment = 2 * (cfg.vec_bits / 16 + int'(state[28:16] % 2000));
      prog.load_const(30, {16'(BufferBytes / 4), 16'(increment)});
      void'(prog.bundle('{m_mmov(k, 30)}));
      state = state * 32'd1664525 + 32'd1013904223;
      set_areg(prog, k, 2 * (state[23:8] % (BufferBytes / 2)));
    end
    prog.load_const(2, rounds);
    at = prog.bundle('{c_loop(0, 2, 0)});
    for (int unsigned b = 0; b < 16; b++) begin
      int unsigned first = b % 4;
      int unsigned second = (b + 1 + b / 4) % 4;
      if (second == first) second = (first + 2) % 4;
      void'(prog.bundle(
          '{m_post(MemLdvp, (2 * b) % 8, first, AmodCircular, SlotM0),
            m_post(MemLdvp, (2 * b + 1) % 8, second, AmodCircular, SlotM1)}
      ));
    end
    close_loop(prog, at, 0, 2);
    nops(prog, 4);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // One thread's loads beside one inbound stream: no credit stall while fewer than eight
  // accesses wait
  task automatic lsu_stream(gj_sys_env env, gj_lsu_probe pace, gj_stream_probe probe,
                            int unsigned seed);
    gj_run           run = new();
    int unsigned     rounds = StreamCycles / 16 + 40;
    logic [31:0]     first_cycle;
    logic [31:0]     last_cycle;
    logic [31:0]     credit;
    logic [31:0]     ops;
    longint unsigned ran;
    string           what = "lsu_stream";

    run.add(0, load_program(env.cfg, rounds, seed));
    run.image.add_random(0, BufferBytes + 32'h100, seed);
    foreach (run.progs[t]) if (run.progs[t] != null) run.models[t] = model_alone(env.cfg, t,
                                                                                 run.progs[t],
                                                                                 run.image);
    load_run(env, run);

    pace.memory_pace(2, 6);
    stream_start(env, 0, 1'b0, stream_local(env.cfg, 1'b0), 40'h00_0100_0000, 15);
    env.clocks(100);
    reg_wr(env, RegPerfCtrl, 32'h1);
    probe.clear();
    reg_rd(env, RegCycleLo, first_cycle);
    start_run(env, run);
    wait_halted(env, run.mask, 200000);
    reg_rd(env, RegCycleLo, last_cycle);
    ran = last_cycle - first_cycle;
    stream_stop(env, 0, what);

    reg_rd(env, treg(0, RegPerfCredit), credit);
    reg_rd(env, treg(0, RegPerfOps), ops);
    $display("stream: %s ran %0d cycles, %0d operations, %0d losses, %0d landings, most waiting %0d",
             what, ran, ops, probe.losses(0), probe.lands(0), probe.most_waiting(0));
    $display("stream: %s credit stall cycles %0d (PERF_CREDIT %0d), %0d with fewer than %0d waiting",
             what, probe.stall_cycles(0), credit, probe.early_stalls(0), ReplayEntries);
    if (ran < StreamCycles)
      env.fail($sformatf("%s: the thread ran %0d cycles, under %0d", what, ran, StreamCycles));
    if (probe.losses(0) < 10)
      env.fail($sformatf("%s: only %0d bank losses, so the stream did not reach the thread", what,
                         probe.losses(0)));
    if (probe.losses(0) != probe.lands(0) || probe.unmatched() != 0)
      env.fail($sformatf("%s: %0d losses against %0d landings, %0d landings unmatched", what,
                         probe.losses(0), probe.lands(0), probe.unmatched()));
    if (credit != probe.stall_cycles(0))
      env.fail($sformatf("%s: PERF_CREDIT %0d, the scheduler reported %0d stall cycles", what,
                         credit, probe.stall_cycles(0)));
    if (probe.early_stalls(0) != 0)
      env.fail($sformatf(
               "%s: %0d credit stall cycles with fewer than %0d accesses waiting, the first in cycle %0d",
               what, probe.early_stalls(0), ReplayEntries, probe.first_early(0)));
    compare_run(env, run, 32'h0);
  endtask

  // Index of the 99th percentile in a sorted list
  function automatic int unsigned rank99(int unsigned count);
    return (99 * count + 99) / 100;
  endfunction

  // Random vector loads and stores of every thread with an inbound and an outbound stream
  task automatic replay_full(gj_sys_env env, gj_lsu_probe pace, gj_stream_probe probe,
                             int unsigned seed);
    gj_kernels_pkg::gj_kernel_case kc;
    gj_run           run = new();
    int unsigned     threads = env.cfg.threads;
    int unsigned     rounds = (FullCycles + FullCycles / 10) / (32 * threads) + 1;
    int unsigned     max_len = env.cfg.axi_data_bits == 512 ? 63 : 127;
    logic [31:0]     first_cycle;
    logic [31:0]     last_cycle;
    logic [31:0]     stall;
    logic [31:0]     replays;
    logic [31:0]     wait_short;
    logic [31:0]     wait_mid;
    logic [31:0]     wait_long;
    logic [31:0]     wait_max;
    logic [31:0]     conflicts;
    logic [31:0]     beats;
    int unsigned     waits[$];
    int unsigned     load_p99 = 0;
    int unsigned     load_max = 0;
    int unsigned     rank;
    int unsigned     monitor_long;
    int unsigned     report_long = 0;
    longint unsigned ran;
    longint unsigned reads;
    longint unsigned writes;
    string           bin;
    string           what = "kern_replay_full";

    kc = gj_kernels_pkg::replay_case(env.cfg, seed, rounds);
    foreach (kc.progs[t]) if (kc.progs[t] != null && t < threads) run.add(t, kc.progs[t]);
    foreach (kc.data_addr[i]) run.image.add(kc.data_addr[i], kc.data[i]);
    run.model_all(env.cfg);
    load_run(env, run);

    // Both streams at full rate, past the threads' buffers
    pace.memory_pace(20, 200);
    stream_start(env, 0, 1'b0, stream_local(env.cfg, 1'b0), 40'h00_0100_0000, max_len);
    stream_start(env, 1, 1'b1, stream_local(env.cfg, 1'b1), 40'h00_0200_0000, max_len);
    env.clocks(400);
    reg_wr(env, RegPerfCtrl, 32'h1);
    probe.clear();
    reg_rd(env, RegCycleLo, first_cycle);
    start_run(env, run);
    wait_halted(env, run.mask, 400000);
    reg_rd(env, RegCycleLo, last_cycle);
    reads = probe.read_beats();
    writes = probe.write_beats();
    ran = last_cycle - first_cycle;
    reg_rd(env, RegIssueStall, stall);
    reg_rd(env, RegReplays, replays);
    reg_rd(env, RegWaitShort, wait_short);
    reg_rd(env, RegWaitMid, wait_mid);
    reg_rd(env, RegWaitLong, wait_long);
    reg_rd(env, RegWaitMax, wait_max);
    reg_rd(env, RegBankConflicts, conflicts);
    reg_rd(env, RegDmaBeats, beats);
    stream_stop(env, 0, what);
    stream_stop(env, 1, what);

    // Percentile bin from the counters, exact percentile of the loads from the reports
    rank = rank99(replays);
    if (replays == 0) bin = "none";
    else if (rank <= wait_short) bin = "1 to 3 cycles";
    else if (rank <= wait_short + wait_mid) bin = "4 to 12 cycles";
    else bin = "over 12 cycles";
    probe.load_waits(waits);
    waits.sort();
    if (waits.size() != 0) begin
      load_p99 = waits[rank99(waits.size())-1];
      load_max = waits[$];
    end

    $display("stream: %s ran %0d cycles on %0d threads, %0d rounds", what, ran, threads, rounds);
    $display("stream: %s DMA %0d R beats (%.1f%%), %0d W beats (%.1f%%), DMA_BEATS %0d", what,
             reads, 100.0 * real'(reads) / real'(ran), writes, 100.0 * real'(writes) / real'(ran),
             beats);
    $display("stream: %s issue stalls %0d, bank conflicts %0d, replays %0d", what, stall,
             conflicts, replays);
    $display("stream: %s waits short %0d, middle %0d, long %0d, longest %0d, 99th percentile %s",
             what, wait_short, wait_mid, wait_long, wait_max, bin);
    $display("stream: %s %0d replayed loads, 99th percentile %0d cycles, longest %0d", what,
             waits.size(), load_p99, load_max);

    if (ran < FullCycles)
      env.fail($sformatf("%s: the threads ran %0d cycles, under %0d", what, ran, FullCycles));
    if (replays == 0 || waits.size() == 0)
      env.fail($sformatf("%s: %0d replays and %0d replayed loads, so the figures are empty", what,
                         replays, waits.size()));
    if (reads == 0 || writes == 0)
      env.fail($sformatf("%s: %0d R and %0d W beats, so a stream did not run", what, reads,
                         writes));
    if (wait_short + wait_mid + wait_long != replays)
      env.fail("the replay wait bins do not add up to the replay count");
    if (probe.unmatched() != 0)
      env.fail($sformatf("%s: %0d landing reports matched no loss", what, probe.unmatched()));
    // Check the wait monitor's cause table against the reports and the counters
    if (probe.wait_causes(what, wait_short, wait_mid, wait_long, monitor_long) != 0)
      env.fail($sformatf("%s: the wait monitor's table does not match its waits or the counters",
                         what));
    foreach (waits[i]) if (waits[i] > ShortBinTop) report_long++;
    if (monitor_long != report_long)
      env.fail($sformatf("%s: the wait monitor saw %0d loads wait over %0d cycles, the reports %0d",
                         what, monitor_long, ShortBinTop, report_long));
    if (load_max > wait_max)
      env.fail($sformatf("%s: a load waited %0d cycles, WAIT_MAX reads %0d", what, load_max,
                         wait_max));

    // Targets of the specification
    if (stall != 0)
      env.fail($sformatf("%s: %0d issue-stall cycles, the specification allows none", what, stall));
    if (wait_max > WaitLimit)
      env.fail($sformatf("%s: a replay waited %0d cycles, the specification allows %0d", what,
                         wait_max, WaitLimit));
    if (rank > wait_short)
      env.fail($sformatf("%s: 99th percentile of the replay wait %s, the specification allows %0d",
                         what, bin, PercentileLimit));
    if (load_p99 > PercentileLimit)
      env.fail($sformatf("%s: 99th percentile of the load replay wait %0d cycles, the specification allows %0d",
                         what, load_p99, PercentileLimit));
    compare_run(env, run, 32'h8000);
  endtask

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_stream_cases;
    static task lsu_stream(gj_sys_env env, gj_lsu_probe pace, gj_stream_probe probe,
                           int unsigned seed);
      gj_stream_tests_pkg::lsu_stream(env, pace, probe, seed);
    endtask

    static task replay_full(gj_sys_env env, gj_lsu_probe pace, gj_stream_probe probe,
                            int unsigned seed);
      gj_stream_tests_pkg::replay_full(env, pace, probe, seed);
    endtask
  endclass

  task automatic run_stream_case(input string name, input gj_sys_env env,
                                 input gj_lsu_probe pace, input gj_stream_probe probe,
                                 input int seed, output bit known);
    known = 1'b1;
    case (name)
      "stream_lsu": gj_stream_cases::lsu_stream(env, pace, probe, seed);
      "stream_replay_full": gj_stream_cases::replay_full(env, pace, probe, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
