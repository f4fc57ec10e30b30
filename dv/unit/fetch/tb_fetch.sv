// Fetch unit testbench

module tb_fetch
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned MemWords = PmemPackets * PacketOps;
  localparam int unsigned StopBit = 31;
  localparam int unsigned LineBytes = vec_bytes(Cfg);

  // Memory map of the test
  localparam int unsigned RandomPcLimit = 'h6000;
  localparam int unsigned DirectedPacket = 1536;
  localparam int unsigned ScratchFirst = 1800;
  localparam int unsigned ScratchLast = 1999;
  localparam int unsigned ParkPc = 'h7f00;

  typedef gj_loop_t [LoopLevels-1:0] loops_t;

  typedef struct {
    logic [PcBits:0] pc;
    loops_t          loops;
    bit              stopped;
    bit              filling;
    int unsigned     fill_count;
    bit              playing;
  } model_t;

  logic                                             clk;
  logic                                             rst_n;
  gj_redirect_t    [   Threads-1:0]                 redirect;
  logic            [   Threads-1:0]                 run;
  gj_region_t      [   Threads-1:0][NumRegions-1:0] regions;
  gj_fe_bundle_t   [   Threads-1:0]                 bundle;
  logic            [   Threads-1:0]                 ready;
  gj_pm_req_t                                       pm_req;
  logic            [PacketBits-1:0]                 pm_wdata;
  logic                                             pm_gnt;
  logic            [PacketBits-1:0]                 pm_rdata;

  logic            [PacketBits-1:0]                 image            [PmemPackets];
  model_t                                           model            [    Threads];
  gj_fe_bundle_t                                    held             [    Threads];
  bit                                               was_held         [    Threads];
  int unsigned                                      ready_percent    [    Threads];
  bit                                               no_bubbles       [    Threads];
  int unsigned                                      taken            [    Threads];
  int unsigned                                      played           [    Threads];
  int unsigned                                      grants           [    Threads];
  int unsigned                                      faults           [    Threads];
  int unsigned                                      cross_faults     [    Threads];
  gj_fault_e                                        fault_kind       [    Threads];
  logic            [    PcBits-1:0]                 fault_pc         [    Threads];
  int unsigned                                      since_redirect   [    Threads];
  int                                               first_latency    [    Threads];

  int unsigned                                      errors = 0;
  longint unsigned                                  cycle = 0;
  bit                                               read_pending = 0;
  logic            [PacketBits-1:0]                 read_expect;
  bit                                               read_late = 0;
  logic            [PacketBits-1:0]                 read_late_expect;
  int unsigned                                      host_reads = 0;
  int unsigned                                      host_writes = 0;
  bit                                               host_traffic = 0;
  bit                                               host_busy = 0;
  int unsigned                                      seed;

  // Clock and watchdog
  initial clk = 1'b0;
  always #1ns clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  gj_fetch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .redirect_i    (redirect),
      .run_i         (run),
      .regions_i     (regions),
      .bundle_o      (bundle),
      .bundle_ready_i(ready),
      .pm_req_i      (pm_req),
      .pm_wdata_i    (pm_wdata),
      .pm_gnt_o      (pm_gnt),
      .pm_rdata_o    (pm_rdata)
  );

  function automatic string per_thread(int unsigned values[Threads]);
    string text;

    text = "";
    foreach (values[t]) begin
      text = {text, $sformatf(" %0d", values[t])};
    end
    return text;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $fatal(1, "TEST FAILED: too many errors");
    end
  endfunction

  // Reference model
  function automatic logic [31:0] word_at(int unsigned word);
    return image[word/PacketOps][32*(word%PacketOps)+:32];
  endfunction

  // Regions are whole lines, so the low bits of a base count as zero and those of a limit as one
  function automatic bit exec_allowed(int t, logic [PcBits-1:0] pc);
    logic [31:0] line_low;

    line_low = 32'(LineBytes - 1);
    for (int r = 0; r < NumRegions; r++) begin
      if (regions[t][r].enable && regions[t][r].exec
          && (regions[t][r].base & ~line_low) <= {16'd0, pc}
          && {16'd0, pc} <= (regions[t][r].limit | line_low)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic gj_fe_bundle_t bundle_at(int t, logic [PcBits:0] pc);
    gj_fe_bundle_t expect_bundle;
    int unsigned   word;

    expect_bundle         = '0;
    expect_bundle.valid   = 1'b1;
    expect_bundle.pc      = pc[PcBits-1:0];
    expect_bundle.next_pc = pc[PcBits-1:0];
    expect_bundle.fault   = FaultNone;
    if (pc[PcBits]) begin
      expect_bundle.fault = FaultFetch;
      return expect_bundle;
    end
    if (!exec_allowed(t, pc[PcBits-1:0])) begin
      expect_bundle.fault = FaultExec;
      return expect_bundle;
    end
    word = pc[PcBits-1:2];
    for (int k = 0; k < PacketOps; k++) begin
      if (word + k >= MemWords) begin
        expect_bundle.ops     = '0;
        expect_bundle.num_ops = 0;
        expect_bundle.fault   = FaultFetch;
        return expect_bundle;
      end
      expect_bundle.ops[k]  = word_at(word + k);
      expect_bundle.num_ops = 4'(k + 1);
      if (expect_bundle.ops[k][StopBit]) begin
        break;
      end
    end

    // Check every byte of the bundle
    for (int unsigned b = 0; b < 4 * expect_bundle.num_ops; b++) begin
      if (!exec_allowed(t, pc[PcBits-1:0] + 16'(b))) begin
        expect_bundle.ops     = '0;
        expect_bundle.num_ops = 0;
        expect_bundle.fault   = FaultExec;
        return expect_bundle;
      end
    end
    expect_bundle.next_pc = pc[PcBits-1:0] + {10'd0, expect_bundle.num_ops, 2'b00};
    return expect_bundle;
  endfunction

  function automatic int innermost(int t);
    int level;

    level = -1;
    for (int l = 0; l < LoopLevels; l++) begin
      if (model[t].loops[l].active) begin
        level = l;
      end
    end
    return level;
  endfunction

  // Step the model past one bundle, loop rules first, buffer use beside them
  function automatic void step(int t, gj_fe_bundle_t got);
    int          level;
    bit          end_hit;
    bit          again;
    int unsigned count;

    if (got.fault != FaultNone) begin
      model[t].stopped = 1'b1;
      model[t].filling = 1'b0;
      model[t].playing = 1'b0;
      faults[t]++;
      fault_kind[t] = got.fault;
      fault_pc[t]   = got.pc;
      if (got.fault == FaultExec && exec_allowed(t, got.pc)) begin
        cross_faults[t]++;
      end
      return;
    end
    level   = innermost(t);
    end_hit = level >= 0 && got.next_pc == model[t].loops[level].end_pc;
    again   = end_hit && model[t].loops[level].count > 1;

    if (model[t].playing) begin
      played[t]++;
      if (end_hit && !again) begin
        model[t].playing = 1'b0;
      end
    end else if (level >= 0 && (model[t].filling || got.pc == model[t].loops[level].start)) begin
      count = model[t].filling ? model[t].fill_count : 0;
      if (end_hit) begin
        model[t].filling = 1'b0;
        model[t].playing = again;
      end else begin
        model[t].fill_count = count + 1;
        model[t].filling    = count + 1 < LoopBufBundles;
      end
    end

    if (again) begin
      model[t].loops[level].count--;
      model[t].pc = {1'b0, model[t].loops[level].start};
    end else begin
      if (end_hit) begin
        model[t].loops[level].active = 1'b0;
      end
      model[t].pc = model[t].pc + {13'd0, got.num_ops, 2'b00};
    end
  endfunction

  // The unit leaves its buffer when it takes the last loop-end bundle, before the handshake
  function automatic bit final_end_held(int t);
    int level;

    level = innermost(t);
    return bundle[t].valid && level >= 0 && model[t].loops[level].count <= 1
        && bundle[t].next_pc == model[t].loops[level].end_pc;
  endfunction

  // Check every bundle handshake and every port grant
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      if (pm_req.valid && pm_gnt) begin
        if (pm_req.write) begin
          image[pm_req.packet] = pm_wdata;
          host_writes++;
        end
      end
      if (read_late) begin
        host_reads++;
        if (pm_rdata !== read_late_expect) begin
          fail($sformatf("host read data mismatch at cycle %0d", cycle));
        end
      end
      read_late = read_pending;
      read_late_expect = read_expect;
      read_pending = pm_req.valid && pm_gnt && !pm_req.write;
      if (read_pending) begin
        read_expect = image[pm_req.packet];
      end

      for (int t = 0; t < Threads; t++) begin
        if (u_dut.fetch_gnt[t]) begin
          grants[t]++;
          if (model[t].playing && !redirect[t].valid && !final_end_held(t)) begin
            fail($sformatf(
                 "thread %0d used the program memory port while playing its loop buffer", t));
          end
        end
        if (no_bubbles[t] && model[t].playing && ready[t] && !bundle[t].valid) begin
          fail($sformatf("thread %0d bubble during loop buffer playback at cycle %0d", t, cycle));
        end
        if (was_held[t] && !redirect[t].valid && bundle[t] !== held[t]) begin
          fail($sformatf("thread %0d bundle changed while held", t));
        end
        was_held[t] = bundle[t].valid && !ready[t];
        held[t] = bundle[t];

        if (redirect[t].valid) begin
          model[t].pc = {1'b0, redirect[t].pc[PcBits-1:2], 2'b00};
          model[t].loops = redirect[t].loops;
          model[t].stopped = 1'b0;
          model[t].filling = 1'b0;
          model[t].playing = 1'b0;
          since_redirect[t] = 0;
          first_latency[t] = -1;
          was_held[t] = 1'b0;
        end else begin
          since_redirect[t]++;
          if (bundle[t].valid && first_latency[t] < 0) begin
            first_latency[t] = since_redirect[t];
          end
          if (bundle[t].valid && ready[t]) begin
            check_bundle(t);
          end
        end
      end
    end
  end

  function automatic void check_bundle(int t);
    gj_fe_bundle_t expect_bundle;

    if (model[t].stopped) begin
      fail($sformatf("thread %0d delivered pc %h after a fault", t, bundle[t].pc));
      return;
    end
    expect_bundle = bundle_at(t, model[t].pc);
    if (bundle[t] !== expect_bundle) begin
      fail($sformatf(
           "thread %0d bundle %0d: got pc %h next %h ops %0d fault %0d, expected pc %h next %h ops %0d fault %0d%s",
           t,
           taken[t],
           bundle[t].pc,
           bundle[t].next_pc,
           bundle[t].num_ops,
           bundle[t].fault,
           expect_bundle.pc,
           expect_bundle.next_pc,
           expect_bundle.num_ops,
           expect_bundle.fault,
           (bundle[t].ops !== expect_bundle.ops) ? ", ops differ" : ""
           ));
    end
    if (bundle[t].fault == FaultNone && bundle[t].pc >= 16'(ScratchFirst * 32)
        && bundle[t].pc <= 16'(ScratchLast * 32 + 31)) begin
      fail($sformatf("thread %0d ran into the host scratch area", t));
    end
    taken[t]++;
    step(t, bundle[t]);
  endfunction

  // Random backpressure
  always @(negedge clk) begin
    for (int t = 0; t < Threads; t++) begin
      ready[t] <= $urandom_range(99) < ready_percent[t];
    end
  end

  // Stimulus tasks
  // Serialize the host port between the background traffic and the directed tests
  task automatic host_access(bit write, int unsigned packet, logic [PacketBits-1:0] data);
    @(negedge clk);
    while (host_busy) begin
      @(negedge clk);
    end
    host_busy     = 1'b1;
    pm_req.valid  = 1'b1;
    pm_req.write  = write;
    pm_req.packet = 11'(packet);
    pm_wdata      = data;
    do begin
      @(posedge clk);
    end while (!pm_gnt);
    @(negedge clk);
    pm_req.valid = 1'b0;
    host_busy = 1'b0;
  endtask

  function automatic loops_t no_loops();
    return '0;
  endfunction

  task automatic send_redirect(int t, logic [PcBits-1:0] pc, loops_t loops);
    @(negedge clk);
    redirect[t].valid = 1'b1;
    redirect[t].pc    = pc;
    redirect[t].loops = loops;
    @(negedge clk);
    redirect[t].valid = 1'b0;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Wait until the thread has passed a number of bundles or stopped
  task automatic wait_bundles(int t, int unsigned count);
    int unsigned target;

    target = taken[t] + count;
    while (taken[t] < target && !model[t].stopped) begin
      @(posedge clk);
    end
  endtask

  // PC after a number of bundles from a start, no loops
  function automatic logic [PcBits-1:0] walk(int t, logic [PcBits-1:0] pc, int unsigned count);
    gj_fe_bundle_t next_bundle;

    for (int i = 0; i < count; i++) begin
      next_bundle = bundle_at(t, {1'b0, pc});
      pc = next_bundle.next_pc;
    end
    return pc;
  endfunction

  function automatic gj_loop_t make_loop(logic [PcBits-1:0] start, logic [PcBits-1:0] end_pc,
                                         int unsigned count);
    gj_loop_t level;

    level.active = 1'b1;
    level.start  = start;
    level.end_pc = end_pc;
    level.count  = 16'(count);
    return level;
  endfunction

  // Keep a thread busy on a one-bundle buffered loop, away from the memory port
  task automatic park(int t);
    loops_t loops;

    loops    = '0;
    loops[0] = make_loop(16'(ParkPc), walk(t, 16'(ParkPc), 1), 16'hffff);
    send_redirect(t, 16'(ParkPc), loops);
  endtask

  function automatic logic [PcBits-1:0] random_pc();
    return 16'($urandom_range(RandomPcLimit / 4 - 1) * 4);
  endfunction

  // Write a random program with bundles of one to eight words, and some runs without a stop bit
  task automatic make_program();
    int unsigned word;
    int unsigned size;
    bit          no_stop;

    word = 0;
    while (word < MemWords) begin
      no_stop = $urandom_range(19) == 0;
      size    = no_stop ? $urandom_range(12, 9) : $urandom_range(PacketOps, 1);
      for (int k = 0; k < size && word < MemWords; k++) begin
        image[word/PacketOps][32*(word%PacketOps)+:32] = {
          !no_stop && k == size - 1, 31'($urandom())
        };
        word++;
      end
    end
  endtask

  // Background host traffic, reads anywhere and writes to the scratch area
  initial begin
    logic [PacketBits-1:0] data;

    wait (rst_n);
    forever begin
      if (host_traffic && $urandom_range(7) == 0) begin
        repeat ($urandom_range(
            4, 1
        )) begin
          if ($urandom_range(1)) begin
            host_access(1'b0, $urandom_range(PmemPackets - 1), '0);
          end else begin
            for (int w = 0; w < PacketOps; w++) begin
              data[32*w+:32] = $urandom();
            end
            host_access(1'b1, $urandom_range(ScratchLast, ScratchFirst), data);
          end
        end
      end else begin
        @(negedge clk);
      end
    end
  end

  // Redirect latency with the other threads fetching
  task automatic test_latency();
    logic          [PcBits-1:0] pc;
    int unsigned                checked;
    gj_fe_bundle_t              target;

    $display("[%0d] latency: redirect to aligned bundle", cycle);
    checked = 0;
    for (int t = 1; t < Threads; t++) begin
      send_redirect(t, random_pc(), no_loops());
    end
    while (checked < 40) begin
      do begin
        pc     = random_pc();
        target = bundle_at(0, {1'b0, pc});
      end while (int'(pc[4:2]) + int'(target.num_ops) > PacketOps);
      send_redirect(0, pc, no_loops());
      wait_cycles(6);
      if (first_latency[0] != 3) begin
        fail($sformatf("redirect to %h: bundle after %0d cycles, expected 3", pc, first_latency[0]
             ));
      end
      checked++;
      wait_cycles($urandom_range(20, 1));
    end
    $display("[%0d] latency: %0d redirects checked", cycle, checked);
  endtask

  // Random streams with random redirects and run gaps
  task automatic test_stream(int unsigned cycles);
    $display("[%0d] stream: %0d cycles, random redirects and backpressure", cycle, cycles);
    for (int t = 0; t < Threads; t++) begin
      ready_percent[t] = $urandom_range(100, 30);
      send_redirect(t, random_pc(), no_loops());
    end
    host_traffic = 1'b1;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      for (int t = 0; t < Threads; t++) begin
        if ($urandom_range(149) == 0) begin
          redirect[t].valid = 1'b1;
          redirect[t].pc    = random_pc();
          redirect[t].loops = '0;
        end else begin
          redirect[t].valid = 1'b0;
        end
        if ($urandom_range(999) == 0) begin
          ready_percent[t] = $urandom_range(100, 10);
        end
      end
      if ($urandom_range(99) == 0) begin
        run[Threads-1] = !run[Threads-1];
      end
    end
    @(negedge clk);
    for (int t = 0; t < Threads; t++) begin
      redirect[t].valid = 1'b0;
    end
    run = '1;
    host_traffic = 1'b0;
    $display("[%0d] stream: bundles%s, host reads %0d writes %0d", cycle, per_thread(taken),
             host_reads, host_writes);
  endtask

  // One loop from its set-up, checked for buffer use
  task automatic run_loop(int t, int unsigned body, int unsigned count, int level);
    loops_t                   loops;
    logic        [PcBits-1:0] start;
    int unsigned              played_before;
    int unsigned              expect_played;

    start        = random_pc();
    loops        = '0;
    loops[level] = make_loop(start, walk(t, start, body), count);
    send_redirect(t, start, loops);
    played_before = played[t];
    while (model[t].loops[level].active && !model[t].stopped) begin
      @(posedge clk);
    end
    expect_played = (body <= LoopBufBundles) ? body * (count - 1) : 0;
    if (played[t] - played_before != expect_played) begin
      fail($sformatf(
           "thread %0d loop of %0d bundles x %0d: %0d bundles from the buffer, expected %0d",
           t,
           body,
           count,
           played[t] - played_before,
           expect_played
           ));
    end
    wait_bundles(t, 4);
  endtask

  task automatic test_loops();
    int unsigned bodies[] = '{1, 2, 3, 4, 5, 7, 8, 12, 16, 23, 31, 32, 33, 36, 40};

    $display("[%0d] loops: counts 1 to 5, bodies of 1 to 40 bundles", cycle);
    host_traffic = 1'b1;
    for (int t = 0; t < Threads; t++) begin
      ready_percent[t] = $urandom_range(100, 40);
    end
    for (int t = 0; t < Threads; t++) begin
      automatic int thread = t;
      fork
        begin
          for (int b = thread; b < bodies.size(); b += Threads) begin
            for (int count = 1; count <= 5; count++) begin
              run_loop(thread, bodies[b], count, $urandom_range(LoopLevels - 1));
            end
          end
          park(thread);
        end
      join_none
    end
    wait fork;
    host_traffic = 1'b0;
    $display("[%0d] loops: bundles from buffers%s, port grants%s", cycle, per_thread(played),
             per_thread(grants));
  endtask

  // Two nested levels, the inner one buffered
  task automatic test_nested();
    loops_t                   loops;
    logic        [PcBits-1:0] start;
    logic        [PcBits-1:0] inner_start;
    logic        [PcBits-1:0] inner_end;
    int unsigned              played_before;

    $display("[%0d] nested: inner buffered loop inside an outer loop", cycle);
    for (int trial = 0; trial < 6; trial++) begin
      start = random_pc();
      inner_start = walk(1, start, $urandom_range(4, 1));
      inner_end = walk(1, inner_start, $urandom_range(6, 1));
      loops = '0;
      loops[trial%2] =
          make_loop(start, walk(1, inner_end, $urandom_range(4, 1)), $urandom_range(4, 2));
      loops[trial%2+1] = make_loop(inner_start, inner_end, $urandom_range(5, 2));
      ready_percent[1] = $urandom_range(100, 50);
      send_redirect(1, start, loops);
      played_before = played[1];
      while (innermost(
          1
      ) >= 0 && !model[1].stopped) begin
        @(posedge clk);
      end
      if (played[1] == played_before) begin
        fail("nested: inner loop never played from the buffer");
      end
    end
    park(1);
  endtask

  // Redirects into loop bodies at random times, as after interrupts
  task automatic loop_restarts(int t, int unsigned trials);
    loops_t                   loops;
    logic        [PcBits-1:0] start;
    int unsigned              body;

    for (int trial = 0; trial < trials; trial++) begin
      ready_percent[t] = $urandom_range(100, 30);
      body             = $urandom_range(40, 1);
      start            = random_pc();
      loops            = '0;
      loops[2]         = make_loop(start, walk(t, start, body), $urandom_range(6, 1));
      send_redirect(t, walk(t, start, $urandom_range(body - 1)), loops);
      wait_cycles($urandom_range(120, 1));
    end
    park(t);
  endtask

  task automatic test_loop_redirects();
    $display("[%0d] loop redirects: restarts inside buffered and unbuffered bodies", cycle);
    host_traffic = 1'b1;
    for (int t = 0; t < Threads; t++) begin
      automatic int thread = t;
      fork
        loop_restarts(thread, 30);
      join_none
    end
    wait fork;
    host_traffic = 1'b0;
  endtask

  // Directed body of 32 eight-word bundles starting at word 3 of a packet
  task automatic test_full_body(int unsigned bundles);
    loops_t                       loops;
    logic        [PacketBits-1:0] data;
    logic        [    PcBits-1:0] start;
    int unsigned                  first_word;
    int unsigned                  word;
    int unsigned                  played_before;
    int unsigned                  grants_before;

    $display("[%0d] full body: %0d bundles of 8 words starting mid-packet", cycle, bundles);
    first_word = DirectedPacket * PacketOps + 3;
    for (int p = DirectedPacket; p < DirectedPacket + 40; p++) begin
      for (int w = 0; w < PacketOps; w++) begin
        word = p * PacketOps + w;
        data[32*w+:32] = {
          word >= first_word && (word - first_word) % PacketOps == 7, 31'($urandom())
        };
      end
      host_access(1'b1, p, data);
    end
    start    = 16'(first_word * 4);
    loops    = '0;
    loops[0] = make_loop(start, start + 16'(bundles * 32), 4);
    ready_percent[Threads-1] = 100;
    no_bubbles[Threads-1] = 1'b1;
    send_redirect(Threads - 1, start, loops);
    played_before = played[Threads-1];
    grants_before = grants[Threads-1];
    while (model[Threads-1].loops[0].active) begin
      @(posedge clk);
    end
    no_bubbles[Threads-1] = 1'b0;
    if (bundles <= LoopBufBundles && played[Threads-1] - played_before != bundles * 3) begin
      fail($sformatf(
           "full body: %0d bundles from the buffer, expected %0d",
           played[Threads-1] - played_before,
           bundles * 3
           ));
    end
    if (bundles > LoopBufBundles && played[Threads-1] != played_before) begin
      fail("full body: a body over the buffer size played from the buffer");
    end
    $display("[%0d] full body: %0d from the buffer, %0d port grants", cycle,
             played[Threads-1] - played_before, grants[Threads-1] - grants_before);
    park(Threads - 1);
  endtask

  // One-bundle body, which needs the read bypass of the buffer
  task automatic test_short_bodies();
    loops_t              loops;
    logic   [PcBits-1:0] start;

    $display("[%0d] short bodies: one bundle per cycle from the buffer", cycle);
    for (int body = 1; body <= 4; body++) begin
      start    = random_pc();
      loops    = '0;
      loops[1] = make_loop(start, walk(Threads - 1, start, body), 20);
      ready_percent[Threads-1] = 100;
      no_bubbles[Threads-1] = 1'b1;
      send_redirect(Threads - 1, start, loops);
      while (model[Threads-1].loops[1].active) begin
        @(posedge clk);
      end
      no_bubbles[Threads-1] = 1'b0;
    end
    park(Threads - 1);
  endtask

  // Execute and fetch faults
  task automatic test_faults();
    localparam logic [PcBits-1:0] Gap = 16'h5000;
    localparam int unsigned GapBytes = 'h40;
    logic [PacketBits-1:0] data;
    int unsigned faults_before;
    logic [PcBits-1:0] edges[] = '{16'h5000, 16'h4ffc, 16'h503c, 16'h5040, 16'h5020};

    $display("[%0d] faults: execute permission and end of program memory", cycle);
    ready_percent[0] = 70;
    regions[0] = '0;
    regions[0][0] = '{enable: 1, read: 1, write: 1, exec: 1, base: 0, limit: Gap - 1};
    regions[0][1] = '{
        enable: 1,
        read: 1,
        write: 1,
        exec: 0,
        base: Gap,
        limit: Gap + GapBytes - 1
    };
    regions[0][2] = '{enable: 0, read: 1, write: 1, exec: 1, base: Gap, limit: Gap + 4};
    regions[0][5] = '{
        enable: 1,
        read: 0,
        write: 0,
        exec: 1,
        base: Gap + GapBytes,
        limit: 'hffff
    };

    // Run into the gap, then start inside it and at its edges
    faults_before = faults[0];
    send_redirect(0, Gap - 16'h100, no_loops());
    wait_bundles(0, 200);
    wait_cycles(40);
    foreach (edges[i]) begin
      send_redirect(0, edges[i], no_loops());
      wait_bundles(0, 3);
      wait_cycles(20);
    end
    if (faults[0] - faults_before < 4) begin
      fail($sformatf("faults: %0d execute faults, expected at least 4", faults[0] - faults_before));
    end

    // Bundles that run past the last word, then ones that end on it
    regions[0] = '0;
    regions[0][0] = '{enable: 1, read: 1, write: 1, exec: 1, base: 0, limit: 'hffff};
    for (int w = 0; w < PacketOps; w++) begin
      data[32*w+:32] = {1'b0, 31'($urandom())};
    end
    host_access(1'b1, PmemPackets - 2, data);
    for (int variant = 0; variant < 2; variant++) begin
      for (int w = 0; w < PacketOps; w++) begin
        data[32*w+:32] = {w == 2 || (variant == 1 && w == PacketOps - 1), 31'($urandom())};
      end
      host_access(1'b1, PmemPackets - 1, data);
      faults_before = faults[0];
      for (int w = 0; w < 2 * PacketOps; w++) begin
        send_redirect(0, 16'((PmemPackets - 2) * 32 + 4 * w), no_loops());
        wait_bundles(0, 6);
        wait_cycles(20);
      end
      if (faults[0] - faults_before != 2 * PacketOps) begin
        fail($sformatf(
             "faults: %0d fetch faults, expected %0d", faults[0] - faults_before, 2 * PacketOps));
      end
    end
    park(0);
  endtask

  // Write bundles of the given sizes from a PC through the host port
  task automatic write_bundles(logic [PcBits-1:0] pc, int unsigned sizes[$]);
    logic        [PacketBits-1:0] packets[int unsigned];
    int unsigned                  word;
    int unsigned                  packet;

    word = int'(pc) / 4;
    foreach (sizes[i]) begin
      for (int unsigned k = 0; k < sizes[i]; k++) begin
        packet = word / PacketOps;
        if (!packets.exists(packet)) begin
          packets[packet] = image[packet];
        end
        packets[packet][32*(word%PacketOps)+:32] = {k == sizes[i] - 1, 31'($urandom())};
        word++;
      end
    end
    foreach (packets[p]) begin
      host_access(1'b1, p, packets[p]);
    end
  endtask

  function automatic gj_region_t exec_region(logic [31:0] base, logic [31:0] limit);
    return '{enable: 1, read: 1, write: 1, exec: 1, base: base, limit: limit};
  endfunction

  // Keep the parking loop executable, so that a region change never meets a parked thread
  function automatic gj_region_t park_region();
    return exec_region(ParkPc, ParkPc + LineBytes - 1);
  endfunction

  // Redirect thread 0 and wait for the fault that ends the case
  task automatic expect_fault(string name, logic [PcBits-1:0] start, int unsigned bundles,
                              gj_fault_e kind, logic [PcBits-1:0] pc);
    int unsigned taken_before;
    int unsigned waited;

    send_redirect(0, start, no_loops());
    taken_before = taken[0];
    waited = 0;
    while (!model[0].stopped && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (!model[0].stopped) begin
      fail($sformatf("%s: no fault within %0d cycles", name, waited));
    end else if (fault_kind[0] != kind || fault_pc[0] != pc
                 || taken[0] - taken_before != bundles + 1) begin
      fail($sformatf(
           "%s: fault %0d at pc %h after %0d bundles, expected fault %0d at pc %h after %0d",
           name,
           fault_kind[0],
           fault_pc[0],
           taken[0] - taken_before - 1,
           kind,
           pc,
           bundles
           ));
    end else begin
      $display("[%0d] lines: %s, fault %0d at pc %h after %0d bundles", cycle, name, kind, pc,
               bundles);
    end
  endtask

  // Directed bundles across line edges, with lines of the build's size
  task automatic test_exec_lines();
    localparam logic [PcBits-1:0] Area = 16'hd000;
    localparam int unsigned Top = 'h10000;
    logic        [PcBits-1:0] edge_pc;
    logic        [PcBits-1:0] pc;
    int unsigned              good_bundles;
    int unsigned              left;
    int unsigned              sizes        [$];
    logic        [      31:0] limits       [2] = '{32'h0000_ffff, 32'hffff_ffff};

    $display("[%0d] lines: bundles across the edges of %0d-byte lines", cycle, LineBytes);
    ready_percent[0] = 100;

    // Run from an execute line into one without it
    edge_pc = Area + 16'(LineBytes);
    write_bundles(edge_pc - 8, '{4, 1});
    regions[0] = '0;
    regions[0][0] = exec_region(0, 32'(edge_pc) - 1);
    regions[0][6] = park_region();
    expect_fault("straddle into a line without execute", edge_pc - 8, 0, FaultExec, edge_pc - 8);

    // End exactly on the last word of the execute line
    edge_pc = Area + 16'(3 * LineBytes);
    write_bundles(edge_pc - 12, '{3, 2});
    regions[0][0] = exec_region(0, 32'(edge_pc) - 1);
    expect_fault("end on the edge of a line without execute", edge_pc - 12, 1, FaultExec, edge_pc);

    // Run into one execute line of another region, then on into a line without it
    edge_pc      = Area + 16'(5 * LineBytes);
    sizes        = '{4};
    pc           = edge_pc + 8;
    good_bundles = 1;
    while (pc + 32 <= edge_pc + 16'(LineBytes)) begin
      sizes.push_back(8);
      pc += 32;
      good_bundles++;
    end
    sizes.push_back(8);
    write_bundles(edge_pc - 8, sizes);
    regions[0][0] = exec_region(0, 32'(edge_pc) - 1);
    regions[0][3] = exec_region(32'(edge_pc), 32'(edge_pc) + LineBytes - 1);
    expect_fault("straddle into another region, then out of it", edge_pc - 8, good_bundles,
                 FaultExec, pc);

    // Cross into the top line and end on the last word of program memory, with line 0 outside
    // every execute region
    foreach (limits[i]) begin
      sizes = '{4};
      left  = LineBytes / 4 - 2;
      while (left > 8) begin
        sizes.push_back(8);
        left -= 8;
      end
      sizes.push_back(left);
      write_bundles(16'(Top - LineBytes - 8), sizes);
      regions[0] = '0;
      regions[0][6] = park_region();
      regions[0][7] = exec_region(Top - 2 * LineBytes, limits[i]);
      expect_fault($sformatf("end of the top region, limit %h", limits[i]),
                   16'(Top - LineBytes - 8), sizes.size(), FaultFetch, 16'd0);
    end

    regions[0] = '0;
    regions[0][0] = exec_region(0, 'hffff);
    park(0);
  endtask

  // Random execute lines in every thread, checked against the model
  task automatic exec_map_trials(int t, int unsigned trials);
    localparam logic [PcBits-1:0] StopPc = 16'h8000;
    logic [      31:0] base;
    logic [PcBits-1:0] start;

    for (int trial = 0; trial < trials; trial++) begin
      ready_percent[t] = $urandom_range(100, 40);
      regions[t] = '0;
      regions[t][NumRegions-1] = park_region();
      for (int r = 0; r < NumRegions - 1; r++) begin
        base = 32'($urandom_range(RandomPcLimit / LineBytes - 1) * LineBytes);
        regions[t][r] = '{
            enable: $urandom_range(3) != 0,
            read: 1'($urandom()),
            write: 1'($urandom()),
            exec: $urandom_range(4) != 0,
            base: base,
            limit: base + 32'($urandom_range(6, 1) * LineBytes) - 1
        };
      end
      start = 16'(regions[t][$urandom_range(NumRegions-2)].base);
      start += 16'($urandom_range(LineBytes / 4 - 1) * 4);
      send_redirect(t, start, no_loops());
      wait_bundles(t, 200);

      // Stop a thread that is still running before the regions change
      if (!model[t].stopped) begin
        send_redirect(t, StopPc, no_loops());
        while (!model[t].stopped) begin
          @(posedge clk);
        end
      end
      wait_cycles(4);
    end
    regions[t] = '0;
    regions[t][0] = exec_region(0, 'hffff);
    park(t);
  endtask

  task automatic test_exec_maps();
    int unsigned crossed_before;

    $display("[%0d] execute maps: random execute lines in every thread", cycle);
    crossed_before = cross_faults.sum();
    for (int t = 0; t < Threads; t++) begin
      automatic int thread = t;
      fork
        exec_map_trials(thread, 60);
      join_none
    end
    wait fork;
    if (cross_faults.sum() == crossed_before) begin
      fail("execute maps: no bundle ran from an execute line into one without it");
    end
    $display("[%0d] execute maps: faults%s, of them crossing into a line without execute%s", cycle,
             per_thread(faults), per_thread(cross_faults));
  endtask

  // Host reads against the image
  task automatic test_host_reads(int unsigned count);
    $display("[%0d] host: %0d reads", cycle, count);
    repeat (count) begin
      host_access(1'b0, $urandom_range(PmemPackets - 1), '0);
      if ($urandom_range(1)) begin
        @(negedge clk);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_fetch: seed %0d", seed);

    // Reset with every thread idle and region 0 covering the space
    rst_n    = 1'b0;
    redirect = '0;
    run      = '1;
    pm_req   = '0;
    pm_wdata = '0;
    regions  = '0;
    for (int t = 0; t < Threads; t++) begin
      regions[t][0] = '{enable: 1, read: 1, write: 1, exec: 1, base: 0, limit: 'hffff};
      ready_percent[t] = 100;
      no_bubbles[t] = 1'b0;
      cross_faults[t] = 0;
      model[t] = '{
          pc: '0,
          loops: '0,
          stopped: 1'b1,
          filling: 1'b0,
          fill_count: 0,
          playing: 1'b0
      };
      first_latency[t] = -1;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Load the program through the host port
    make_program();
    $display("[%0d] preload: %0d packets", cycle, PmemPackets);
    for (int p = 0; p < PmemPackets; p++) begin
      host_access(1'b1, p, image[p]);
    end
    test_host_reads(64);

    test_latency();
    test_stream(20000);
    test_loops();
    test_nested();
    test_loop_redirects();
    test_full_body(32);
    test_full_body(33);
    test_short_bodies();
    test_faults();
    test_exec_lines();
    test_exec_maps();
    test_host_reads(64);
    wait_cycles(20);

    $display("[%0d] totals: bundles%s, from buffers%s", cycle, per_thread(taken), per_thread(played
             ));
    $display("[%0d] totals: host reads %0d writes %0d, faults%s", cycle, host_reads, host_writes,
             per_thread(faults));
    if (errors != 0) begin
      $error("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
