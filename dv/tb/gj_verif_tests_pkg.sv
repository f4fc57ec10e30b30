// Top-level verification cases

package gj_verif_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_gen_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;
  import gj_regs_tests_pkg::*;

  localparam logic [31:0] DmaAbort = 32'h2;
  localparam int unsigned SysStride = 4096;
  localparam int unsigned BurstBeats = 2;
  localparam int unsigned RowBursts = 8;

  // System memory model services beyond the system ones
  virtual class gj_verif_probe;
    pure virtual function void mem_errors(bit enable, bit reads, bit writes, logic [1:0] resp,
                                          logic [39:0] lo, logic [39:0] hi);
    pure virtual function void mem_log(bit enable);
    pure virtual function void mem_bursts(input bit writes, input int unsigned id,
                                          output logic [39:0] addrs[$],
                                          output int unsigned lens[$],
                                          output longint unsigned cycles[$]);
    pure virtual function void mem_done(input bit writes, input int unsigned id,
                                        output longint unsigned cycles[$]);
    pure virtual function void mem_error_log(input int unsigned id,
                                             output longint unsigned cycles[$],
                                             output logic [1:0] resps[$], output bit writes[$]);
    pure virtual function int unsigned mem_outstanding(int unsigned id);
    pure virtual task timed_write(input logic [15:0] addr, input logic [31:0] value,
                                  output logic error, output longint unsigned at);
  endclass

  // DMA transfers with error responses --------------------------------------

  // One channel's transfer, rows 4 KiB apart in system memory. The constructor lays out 2-beat
  // bursts, eight to a row, which bursts() and burst_addr() assume. A case may change the layout
  // and the burst length in ctrl afterwards.
  class gj_dma_job;
    int unsigned channel;
    bit          outbound;
    int unsigned rows;
    int unsigned bus;
    int unsigned row_bytes;
    int unsigned local_stride;
    logic [39:0] sys_base;
    logic [31:0] local_base;
    bit          evt_en;
    int unsigned evt_thread;
    logic [31:0] ctrl;
    bit          has_error;
    logic [39:0] error_word;

    // Data expected at the far side of a completed transfer, and the near side's bytes
    byte unsigned local_before[$];
    byte unsigned sys_before  [$];
    byte unsigned source      [$];

    function new(gj_cfg_t cfg, int unsigned channel, bit outbound, int unsigned rows,
                 bit evt_en, int unsigned evt_thread);
      this.channel    = channel;
      this.outbound   = outbound;
      this.rows       = rows;
      this.evt_en     = evt_en;
      this.evt_thread = evt_thread;
      bus             = cfg.axi_data_bits / 8;
      row_bytes       = RowBursts * BurstBeats * bus;
      local_stride    = row_bytes + 2 * bus;
      sys_base        = {8'h01, 32'h0020_0000 + 32'h2_0000 * channel};
      local_base      = 32'h8000 + cfg.dmem_bytes / 16 * channel;
      ctrl            = {16'h0, 8'(BurstBeats - 1), 2'b0, 2'(evt_thread), evt_en, outbound, 2'b00};
    endfunction

    function int unsigned bursts();
      return rows * RowBursts;
    endfunction

    function logic [39:0] burst_addr(int unsigned index);
      return sys_base + 40'(SysStride * (index / RowBursts)) +
          40'((index % RowBursts) * BurstBeats * bus);
    endfunction

    function logic [39:0] sys_addr(int unsigned row, int unsigned offset);
      return sys_base + 40'(SysStride * row + offset);
    endfunction

    function logic [31:0] local_addr(int unsigned row, int unsigned offset);
      return local_base + local_stride * row + offset;
    endfunction

    function int unsigned local_span();
      return local_stride * rows;
    endfunction
  endclass

  // Fill both sides and keep what each held
  task automatic dma_job_prepare(gj_sys_env env, gj_dma_job job, int unsigned seed);
    gj_image     fill = new();
    byte unsigned back[$];
    fill.add_random(job.local_base, job.local_span(), seed);
    load_image(env, fill);
    job.local_before = fill.bytes[0];
    job.source.delete();
    job.sys_before.delete();
    for (int unsigned r = 0; r < job.rows; r++)
      for (int unsigned k = 0; k < job.row_bytes; k++) begin
        logic [39:0] at = job.sys_addr(r, k);
        if (!job.outbound) env.sys_poke(at, 8'(at[7:0] * 8'd13 + at[15:8] + 8'(seed)));
        job.sys_before.push_back(env.sys_peek(at));
      end
  endtask

  task automatic dma_job_start(gj_sys_env env, gj_dma_job job, bit restart = 1'b0);
    int unsigned c = job.channel;
    if (!restart) begin
      reg_wr(env, dreg(c, DmaSysLo), job.sys_base[31:0]);
      reg_wr(env, dreg(c, DmaSysHi), 32'(job.sys_base[39:32]));
      reg_wr(env, dreg(c, DmaLocal), job.local_base);
      reg_wr(env, dreg(c, DmaSize), {16'(job.rows), 16'(job.row_bytes)});
      reg_wr(env, dreg(c, DmaSysStride), SysStride);
      reg_wr(env, dreg(c, DmaLocalStride), job.local_stride);
    end
    if (job.evt_en && job.evt_thread < env.cfg.threads) begin
      logic [31:0] enable;
      reg_rd(env, treg(job.evt_thread, RegSysEnable), enable);
      reg_wr(env, treg(job.evt_thread, RegSysEnable), enable | 32'(1) << (8 + c));
    end
    reg_wr(env, dreg(c, DmaCtrl), job.ctrl | DmaStart);
  endtask

  task automatic dma_job_wait(input gj_sys_env env, input gj_dma_job job,
                              output logic [31:0] status);
    longint unsigned start = env.now();
    do begin
      env.clocks(16);
      reg_rd(env, dreg(job.channel, DmaStatus), status);
    end while (status[0] && env.now() - start < 200000);
    if (status[0]) env.fail($sformatf("channel %0d still busy after 200000 cycles", job.channel));
  endtask

  // The descriptor reads back as written, START and ABORT as zero
  task automatic dma_job_registers(gj_sys_env env, gj_dma_job job, string what);
    int unsigned c = job.channel;
    reg_expect(env, dreg(c, DmaCtrl), job.ctrl, {what, ": CTRL"});
    reg_expect(env, dreg(c, DmaSysLo), job.sys_base[31:0], {what, ": SYS_ADDR_LO"});
    reg_expect(env, dreg(c, DmaSysHi), 32'(job.sys_base[39:32]), {what, ": SYS_ADDR_HI"});
    reg_expect(env, dreg(c, DmaLocal), job.local_base, {what, ": LOCAL_ADDR"});
    reg_expect(env, dreg(c, DmaSize), {16'(job.rows), 16'(job.row_bytes)}, {what, ": SIZE"});
    reg_expect(env, dreg(c, DmaSysStride), SysStride, {what, ": SYS_STRIDE"});
    reg_expect(env, dreg(c, DmaLocalStride), job.local_stride, {what, ": LOCAL_STRIDE"});
  endtask

  // Check the issued bursts against the descriptor and return how many were issued
  function automatic int unsigned dma_job_bursts(gj_sys_env env, gj_verif_probe probe,
                                                 gj_dma_job job, string what,
                                                 output longint unsigned issued_at[$]);
    logic [39:0] addrs[$];
    int unsigned lens [$];
    longint unsigned done[$];
    probe.mem_bursts(job.outbound, job.channel, addrs, lens, issued_at);
    probe.mem_done(job.outbound, job.channel, done);
    if (addrs.size() > job.bursts())
      env.fail($sformatf("%s: %0d bursts issued, the descriptor holds %0d", what, addrs.size(),
                         job.bursts()));
    foreach (addrs[i]) begin
      if (i >= job.bursts()) break;
      if (addrs[i] !== job.burst_addr(i) || lens[i] != BurstBeats - 1) begin
        env.fail($sformatf("%s: burst %0d at %h length %0d, expected %h length %0d", what, i,
                           addrs[i], lens[i] + 1, job.burst_addr(i), BurstBeats));
        break;
      end
    end
    if (done.size() != addrs.size())
      env.fail($sformatf("%s: %0d of %0d issued bursts answered when BUSY fell", what, done.size(),
                         addrs.size()));
    if (probe.mem_outstanding(job.channel) != 0)
      env.fail($sformatf("%s: %0d bursts still open when BUSY fell", what,
                         probe.mem_outstanding(job.channel)));
    return addrs.size();
  endfunction

  // Most bursts of one direction in flight over every channel, from the logged handshakes. A
  // burst answered in a cycle leaves before one taken in the same cycle is counted.
  function automatic int unsigned most_in_flight(gj_verif_probe probe, bit writes);
    longint unsigned taken[$];
    longint unsigned answered[$];
    int unsigned     open = 0;
    int unsigned     most = 0;
    int unsigned     next_taken = 0;
    int unsigned     next_answered = 0;
    for (int unsigned c = 0; c < DmaChannels; c++) begin
      logic [39:0]     addrs[$];
      int unsigned     lens[$];
      longint unsigned cycles[$];
      longint unsigned done[$];
      probe.mem_bursts(writes, c, addrs, lens, cycles);
      probe.mem_done(writes, c, done);
      foreach (cycles[i]) taken.push_back(cycles[i]);
      foreach (done[i]) answered.push_back(done[i]);
    end
    taken.sort();
    answered.sort();
    while (next_taken < taken.size()) begin
      if (next_answered < answered.size() && answered[next_answered] <= taken[next_taken]) begin
        open--;
        next_answered++;
      end else begin
        open++;
        next_taken++;
        if (open > most) most = open;
      end
    end
    return most;
  endfunction

  task automatic check_in_flight(gj_sys_env env, gj_verif_probe probe, string what);
    int unsigned reads = most_in_flight(probe, 1'b0);
    int unsigned writes = most_in_flight(probe, 1'b1);
    $display("verif: %s, at most %0d read and %0d write bursts in flight", what, reads, writes);
    if (reads > 16) env.fail($sformatf("%s: %0d read bursts in flight, at most 16 allowed", what,
                                       reads));
    if (writes > 8) env.fail($sformatf("%s: %0d write bursts in flight, at most 8 allowed", what,
                                       writes));
  endtask

  // Compare both sides: the first issued bursts moved their beats except the error beat
  task automatic dma_job_memory(gj_sys_env env, gj_dma_job job, int unsigned issued,
                                bit has_error, logic [39:0] error_word, string what);
    byte unsigned back[$];
    int unsigned  bad = 0;
    int unsigned  beat_count = job.row_bytes / job.bus;
    env.read_data(job.local_base, job.local_span(), back);
    for (int unsigned r = 0; r < job.rows; r++)
      for (int unsigned beat = 0; beat < beat_count; beat++) begin
        int unsigned index = r * RowBursts + beat / BurstBeats;
        bit moved = index < issued;
        logic [39:0] word = job.sys_addr(r, beat * job.bus);
        if (has_error && word == error_word) moved = 1'b0;
        for (int unsigned k = 0; k < job.bus; k++) begin
          int unsigned  offset = beat * job.bus + k;
          int unsigned  local_index = job.local_stride * r + offset;
          byte unsigned local_now = back[local_index];
          byte unsigned sys_now = env.sys_peek(job.sys_addr(r, offset));
          byte unsigned expected;
          if (job.outbound) begin
            expected = moved ? job.local_before[local_index] :
                job.sys_before[r*job.row_bytes+offset];
            if (sys_now !== expected) begin
              bad++;
              if (bad <= 6)
                env.fail($sformatf("%s: system byte %h is %h, expected %h (%s)", what,
                                   job.sys_addr(r, offset), sys_now, expected,
                                   moved ? "moved" : "not moved"));
            end
          end else begin
            expected = moved ? job.sys_before[r*job.row_bytes+offset] :
                job.local_before[local_index];
            if (local_now !== expected) begin
              bad++;
              if (bad <= 6)
                env.fail($sformatf("%s: data byte %h is %h, expected %h (%s)", what,
                                   job.local_addr(r, offset), local_now, expected,
                                   moved ? "moved" : "not moved"));
            end
          end
        end
      end

    // Bytes between the rows are never written
    for (int unsigned r = 0; r < job.rows; r++)
      for (int unsigned k = job.row_bytes; k < job.local_stride; k++)
        if (back[job.local_stride*r+k] !== job.local_before[job.local_stride*r+k]) begin
          bad++;
          if (bad <= 6)
            env.fail($sformatf("%s: data byte %h between rows changed", what,
                               job.local_addr(r, k)));
        end
    $display("verif: %s, %0d of %0d bursts moved, %0d bad bytes", what, issued, job.bursts(), bad);
  endtask

  // The channel's event reached its thread's SYS_CAUSE and event_o, then clear it
  task automatic dma_job_event(gj_sys_env env, gj_dma_job job, string what);
    logic [31:0] bit_of = 32'(1) << (8 + job.channel);
    for (int unsigned t = 0; t < env.cfg.threads; t++) begin
      logic [31:0] cause;
      reg_rd(env, treg(t, RegSysCause), cause);
      if (job.evt_en && t == job.evt_thread) begin
        if ((cause & bit_of) == 0)
          env.fail($sformatf("%s: SYS_CAUSE of thread %0d is %h, channel %0d bit clear", what, t,
                             cause, job.channel));
        if (!env.events() [t]) env.fail($sformatf("%s: event_o[%0d] low", what, t));
      end else if ((cause & bit_of) != 0) begin
        env.fail($sformatf("%s: SYS_CAUSE of thread %0d is %h, an event went to the wrong thread",
                           what, t, cause));
      end
    end
    if (job.evt_en && job.evt_thread < env.cfg.threads) begin
      reg_wr(env, treg(job.evt_thread, RegSysCause), bit_of);
      env.clocks(2);
      if (env.events() [job.evt_thread])
        env.fail($sformatf("%s: event_o[%0d] high after SYS_CAUSE was cleared", what,
                           job.evt_thread));
    end
  endtask

  // An error response on one beat of a chosen burst, the stop, and a restart that completes.
  // With beside set, another channel runs the other direction throughout.
  task automatic dma_error_round(gj_sys_env env, gj_verif_probe probe, int unsigned channel,
                                 bit outbound, logic [1:0] resp, int unsigned error_row,
                                 int unsigned error_burst, int unsigned error_beat, bit beside,
                                 int unsigned seed);
    int unsigned            threads = env.cfg.threads;
    gj_dma_job              job = new(env.cfg, channel, outbound, 4, 1'b1, seed % threads);
    gj_dma_job              other;
    bit                     other_outbound;
    logic            [39:0] error_word;
    logic            [31:0] status;
    longint unsigned        error_cycles[$];
    logic            [ 1:0] error_resps [$];
    bit                     error_writes[$];
    longint unsigned        issued_at   [$];
    longint unsigned        other_at    [$];
    longint unsigned        other_done  [$];
    int unsigned            issued;
    int unsigned            late = 0;
    string                  what;

    what = $sformatf("channel %0d %s %s on row %0d burst %0d beat %0d%s", channel,
                     outbound ? "outbound" : "inbound", resp == AxiDecErr ? "DECERR" : "SLVERR",
                     error_row, error_burst, error_beat, beside ? " beside the other direction" : "");
    $display("verif: %s", what);
    error_word = job.sys_addr(error_row, (error_burst * BurstBeats + error_beat) * job.bus);
    dma_job_prepare(env, job, seed);
    if (beside) begin
      // Pass the other direction through a variable, because Verilator 5.052 hands a
      // constructor the unmasked complement of a bit, and CTRL was then built as 0x3fc
      other_outbound = !outbound;
      other = new(env.cfg, (channel + 3) % DmaChannels, other_outbound, 8, 1'b0, 0);
      dma_job_prepare(env, other, seed + 7);
    end

    // Errors only in the tested direction, on one bus word
    probe.mem_errors(1'b1, !outbound, outbound, resp, error_word, error_word + job.bus - 1);
    probe.mem_log(1'b1);
    if (beside) dma_job_start(env, other);
    if (beside) env.clocks(40);
    dma_job_start(env, job);
    dma_job_wait(env, job, status);
    if (status != 32'h4)
      env.fail($sformatf("%s: STATUS %h, expected ERROR alone", what, status));
    issued = dma_job_bursts(env, probe, job, what, issued_at);

    // The error response and the bursts taken from its cycle on
    probe.mem_error_log(channel, error_cycles, error_resps, error_writes);
    if (error_cycles.size() == 0) begin
      env.fail($sformatf("%s: no error response was given, so the case missed its error", what));
    end else begin
      if (error_resps[0] != resp || error_writes[0] != outbound)
        env.fail($sformatf("%s: first error response %0d on the %s channel", what, error_resps[0],
                           error_writes[0] ? "B" : "R"));
      foreach (issued_at[i]) if (issued_at[i] >= error_cycles[0]) late++;
      $display("verif: %s, error response at cycle %0d, %0d bursts issued, %0d of them after it",
               what, error_cycles[0], issued, late);
      if (late > 2)
        env.fail($sformatf("%s: %0d bursts issued after the error response, at most 2 allowed",
                           what, late));
    end
    if (issued <= error_row * RowBursts + error_burst)
      env.fail($sformatf("%s: the burst with the error was never issued", what));
    // Read bursts of one channel share an ID and return in order, so this follows from the rule
    // above for reads. Write bursts have one ID per slot, so later ones may complete and free
    // their slots before the error response, and no such bound holds for them.
    if (!outbound && issued > error_row * RowBursts + error_burst + 16 + 2)
      env.fail($sformatf("%s: %0d bursts issued, more than the error allows", what, issued));
    dma_job_memory(env, job, issued, 1'b1, error_word, what);
    dma_job_registers(env, job, what);
    dma_job_event(env, job, what);

    // The other direction runs on to its end undisturbed
    if (beside) begin
      string other_what = $sformatf("channel %0d beside the error", other.channel);
      dma_job_wait(env, other, status);
      if (status != 32'h2)
        env.fail($sformatf("%s: STATUS %h, expected DONE", other_what, status));
      issued = dma_job_bursts(env, probe, other, other_what, other_at);
      if (issued != other.bursts())
        env.fail($sformatf("%s: %0d of %0d bursts issued", other_what, issued, other.bursts()));
      probe.mem_done(other.outbound, other.channel, other_done);
      if (error_cycles.size() != 0) begin
        int unsigned open = 0;
        foreach (other_at[i])
          if (other_at[i] <= error_cycles[0] && i < other_done.size() &&
              other_done[i] > error_cycles[0])
            open++;
        $display("verif: %s, %0d bursts in flight at the error response", other_what, open);
        if (open == 0)
          env.fail($sformatf("%s: no burst in flight at the error, so the case missed its overlap",
                             other_what));
      end
      dma_job_memory(env, other, other.bursts(), 1'b0, 0, other_what);
      dma_job_registers(env, other, other_what);
      dma_job_event(env, other, other_what);
      check_in_flight(env, probe, what);
    end

    // Restart the same descriptor without errors
    probe.mem_errors(1'b0, 1'b1, 1'b1, AxiSlvErr, 0, 0);
    probe.mem_log(1'b1);
    if (job.outbound) begin
      // Outbound moves the same data again, so the system side starts from what it holds now
      job.sys_before.delete();
      for (int unsigned r = 0; r < job.rows; r++)
        for (int unsigned k = 0; k < job.row_bytes; k++)
          job.sys_before.push_back(env.sys_peek(job.sys_addr(r, k)));
    end
    dma_job_start(env, job, 1'b1);
    dma_job_wait(env, job, status);
    if (status != 32'h2)
      env.fail($sformatf("%s, restart: STATUS %h, expected DONE alone", what, status));
    issued = dma_job_bursts(env, probe, job, {what, ", restart"}, issued_at);
    if (issued != job.bursts())
      env.fail($sformatf("%s, restart: %0d of %0d bursts issued", what, issued, job.bursts()));
    dma_job_memory(env, job, issued, 1'b0, 0, {what, ", restart"});
    dma_job_registers(env, job, {what, ", restart"});
    dma_job_event(env, job, {what, ", restart"});
    reg_wr(env, treg(job.evt_thread, RegSysEnable), 0);
    probe.mem_log(1'b0);
  endtask

  // Positions of the error: first burst of the transfer, first, middle and last of a later row,
  // and the last burst of the transfer
  task automatic dma_error_positions(gj_sys_env env, gj_verif_probe probe, bit outbound,
                                     logic [1:0] resp, int unsigned seed);
    int unsigned rows  [5] = '{0, 1, 1, 1, 3};
    int unsigned bursts[5] = '{0, 0, 3, 7, 7};
    int unsigned beats [5] = '{0, 1, 0, 1, 1};
    foreach (rows[i])
      dma_error_round(env, probe, (seed + 2 * i) % DmaChannels, outbound, resp, rows[i],
                      bursts[i], beats[i], 1'b0, seed + i);
  endtask

  // Kill windows swept by the delay of the faulting bundle -----------------

  localparam string KillGrant = "older store granted in the kill cycle";
  localparam string KillWait = "older store waits while the thread is killed";

  // Pairs of vector stores on one bank, each pair's M1 store losing to its M0 store and the
  // pairs before it, so the last M1 store is granted about depth cycles after its EX2. A
  // faulting store follows after gap bundles, so the grant falls in the kill cycle for one gap.
  function automatic gj_lsu_case kill_sweep_case(gj_cfg_t cfg, int unsigned depth,
                                                 int unsigned gap, bit traffic,
                                                 int unsigned seed, int unsigned round);
    gj_lsu_case  lc = new($sformatf("kill sweep depth %0d gap %0d%s", depth, gap,
                                    traffic ? " with traffic" : ""));
    gj_program   prog = new(code_base(0));
    logic [31:0] guard_lo = 3 * cfg.dmem_bytes / 4;
    int unsigned banks[$] = '{HotBank};
    int unsigned older;
    logic [31:0] watched;

    thread_init(cfg, prog, HotBank, line_addr(cfg, SeedLine));
    set_areg(prog, 7, guard_lo);
    nops(prog, 6);

    // Store pairs on the hot bank, A4 and A5 first, A0 and A1 last
    for (int unsigned pair = 3 - depth; pair < 3; pair++) begin
      int unsigned first = 4 - 2 * pair;
      older = prog.bundle(
          '{m_mem(MemStv, 2 * pair, first, 0, SlotM0),
            m_mem(MemStv, 2 * pair + 1, first + 1, 0, SlotM1)}
      );
    end
    watched = line_addr(cfg, HotLine + HotBank + 8);

    // Scalar bundles, then the store into the read-only page
    for (int unsigned g = 0; g < gap; g++) void'(prog.bundle('{s_movi(20 + g % 4, int'(g))}));
    void'(prog.bundle(
        '{
            m_mem(MemStw, 6, 7, 4 + int'(round % 16), (round % 2) ? SlotM1 : SlotM0),
            s_movi(25, 99),
            v_alu(ValSplat, 14, 25)
        }
    ));
    void'(prog.bundle('{s_movi(26, 7), m_mem(MemStv, 1, 0, 0)}));
    void'(prog.bundle('{c_halt()}));
    lc.run.add(0, prog);
    hot_image(cfg, lc.run.image, HotBank, seed + round);

    // Read-only page at guard_lo, the rest open
    lc.own_regions[0] = 1'b1;
    foreach (lc.regions[0][r]) lc.regions[0][r] = '0;
    lc.regions[0][0] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1, base: 32'h0,
                         limit: guard_lo - 1};
    lc.regions[0][1] = '{enable: 1'b1, read: 1'b1, write: 1'b0, exec: 1'b0, base: guard_lo,
                         limit: guard_lo + 32'hff};
    lc.regions[0][2] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1,
                         base: guard_lo + 32'h100, limit: 32'hffff_ffff};

    lc.window(KillGrant, 0, 16'(older), 16'(older), line_of(cfg, watched),
              line_mask(cfg, watched, vbytes(cfg), line_of(cfg, watched)), 1, 1, -1, 1'b1);
    lc.window(KillWait, 0, 16'(older), 16'(older), line_of(cfg, watched),
              line_mask(cfg, watched, vbytes(cfg), line_of(cfg, watched)), 1, 1000, -1, 1'b1);
    if (traffic) begin
      add_hammers(cfg, lc, banks, 40, seed + round, 1 + round % 3);
      if (round % 2) add_dma(cfg, lc, HotBank);
      lc.start_delay = 20 + 7 * (round % 8);
    end
    return lc;
  endfunction

  // Sweep the gap over every depth. Alone, the pick order of the LSU chapter fixes the grant
  // cycle, so exactly one gap of each depth must land the grant in the kill cycle. Beside other
  // threads and the DMA the grant moves, and at least one hit over the sweep is required.
  task automatic kill_sweep(gj_sys_env env, gj_lsu_probe probe, int unsigned seed, bit traffic);
    gj_window_stats stats = new();
    int unsigned    round = 0;
    int unsigned    depths = 3;
    int unsigned    needed = traffic ? 1 : depths;
    for (int unsigned depth = 1; depth <= depths; depth++)
      for (int unsigned gap = 0; gap <= depth + 1; gap++) begin
        run_lsu_case(env, probe, kill_sweep_case(env.cfg, depth, gap, traffic, seed, round),
                     stats);
        round++;
      end
    stats.report(env);
    $display("verif: grant in the kill cycle in %0d of %0d rounds%s, at least %0d needed",
             stats.hits[KillGrant], round, traffic ? " beside traffic" : "", needed);
    if (stats.hits[KillGrant] < needed)
      env.fail($sformatf("the grant fell in the kill cycle in %0d rounds, at least %0d needed",
                         stats.hits[KillGrant], needed));

    // Alone, the store is still waiting at the kill for every gap below the depth
    if (!traffic && stats.hits[KillWait] < depths * (depths + 1) / 2)
      env.fail($sformatf("the older store waited through the kill in %0d rounds, %0d expected",
                         stats.hits[KillWait], depths * (depths + 1) / 2));
  endtask

  // Same-thread ordering stress over a few lines ---------------------------

  // Random bundles whose loads and stores of every size stay within two lines either side of
  // four bases, and half of which go back to the bytes of the thread's previous access
  class gj_order_gen extends gj_gen;
    int          last_areg = -1;
    int          last_offset;
    logic [31:0] window_lo;
    int unsigned window_bytes;

    // Bases A0 and A1 sit on word but not line boundaries around center, which may be the top
    function new(gj_cfg_t cfg, int unsigned seed, int unsigned thread, logic [31:0] center);
      super.new(cfg, seed, thread);
      body_bundles = 200;
      mem_pct      = 80;
      dual_mem     = 1'b1;
      data_base    = center - 2 * vec_bytes + 12 - 1024;
      data_bytes   = 2 * (center + vec_bytes / 2 + 4 - data_base);
      dump_base    = cfg.dmem_bytes / 2 + 4096 * thread;
      // The prologue's vector loads reach 256 bytes below and above the bases
      window_lo    = center - 2 * vec_bytes - 256;
      window_bytes = 6 * vec_bytes + 544;
    endfunction

    virtual function automatic bit mem_op(gj_slot_e slot, ref word_t ops[$],
                                          ref int unsigned writes[$], ref int unsigned lats[$]);
      int unsigned sizes[4] = '{1, 2, 4, vec_bytes};
      int unsigned bytes = sizes[pick(4)];
      bit          store = chance(50);
      int unsigned areg = pick(4);
      int          offset = int'(pick(4 * vec_bytes)) - 2 * int'(vec_bytes);
      int          scale = bytes == vec_bytes ? 2 : int'(bytes);
      int          reg_num;
      gj_memop_e   opc;

      // Go back to the previous access's bytes, a little to either side
      if (last_areg >= 0 && chance(50)) begin
        areg   = last_areg;
        offset = last_offset + int'(pick(9)) - 4;
      end
      if (offset >= 2 * int'(vec_bytes)) offset = 2 * int'(vec_bytes) - 4;
      if (offset < -2 * int'(vec_bytes)) offset = -2 * int'(vec_bytes);
      offset = offset & ~(scale - 1);
      if (bytes == vec_bytes) begin
        reg_num = store ? pick_src(RegV, NumVregs) : pick_free(RegV, NumVregs, writes);
      end else begin
        reg_num = store ? pick_src(RegR, NumSregs) :
            pick_free(RegR, NumSregs, writes, FirstReserved);
      end
      if (reg_num < 0) return 1'b0;
      case (bytes)
        1: opc = store ? MemStb : (pick(2) ? MemLdb : MemLdbu);
        2: opc = store ? MemSth : (pick(2) ? MemLdh : MemLdhu);
        4: opc = store ? MemStw : MemLdw;
        default: opc = store ? MemStv : MemLdv;
      endcase
      ops.push_back(guarded(m_mem(opc, reg_num, areg, offset / scale, slot)));
      if (!store) begin
        writes.push_back((bytes == vec_bytes ? RegV : RegR) + reg_num);
        lats.push_back(LatLoad);
      end
      last_areg   = areg;
      last_offset = offset;
      return 1'b1;
    endfunction
  endclass

  // Every thread on its own few lines, all on the same banks 32 lines apart, one of them
  // wrapping over the top of memory, with both DMA streams running over the same banks
  function automatic gj_lsu_case order_case(gj_cfg_t cfg, int unsigned seed);
    gj_lsu_case  lc = new($sformatf("ordering stress seed %0d", seed));
    int unsigned vb = vbytes(cfg);
    logic [31:0] centers[MaxThreads];
    for (int unsigned t = 0; t < cfg.threads; t++) begin
      logic [31:0] center = cfg.dmem_bytes - 32 * vb * ((t + seed) % cfg.threads);
      gj_order_gen gen = new(cfg, seed, t, center);
      byte unsigned bytes[$];
      logic [31:0] x = 32'h2545_f491 ^ (seed << 4) ^ t;
      centers[t] = center;
      lc.run.add(t, gen.build());
      for (int unsigned k = 0; k < gen.window_bytes; k++) begin
        x = x * 32'd1664525 + 32'd1013904223;
        bytes.push_back(x[31:24]);
      end

      // Split the image where it wraps, because the host port stops at the top
      if (gen.window_lo + gen.window_bytes > cfg.dmem_bytes) begin
        int unsigned below = cfg.dmem_bytes - gen.window_lo;
        lc.run.image.add(gen.window_lo, bytes[0:below-1]);
        lc.run.image.add(0, bytes[below:$]);
      end else begin
        lc.run.image.add(gen.window_lo, bytes);
      end
      $display("verif: thread %0d works around %h%s", t, center,
               center == cfg.dmem_bytes ? ", over the top" : "");
    end

    // Inbound rows into free lines, outbound reads over a thread's lines, eight lines each
    lc.dma_traffic(1'b1, cfg.dmem_bytes / 4, 8 * vb, 1'b1, cfg.dmem_bytes - 36 * vb, 8 * vb);
    lc.latency_min = 2;
    lc.latency_max = 8;
    lc.start_delay = 0;
    return lc;
  endfunction

  task automatic order_stress(gj_sys_env env, gj_lsu_probe probe, int unsigned seed);
    gj_window_stats stats = new();
    run_lsu_case(env, probe, order_case(env.cfg, seed), stats);
  endtask

  // Resets applied alone in mid-traffic -------------------------------------

  localparam logic [31:0] HostArea = 32'h3000;
  localparam int unsigned IrqLine = 5;

  // Stores and loads of the thread's own lines on the shared hot bank, in a counted loop
  function automatic gj_program busy_program(gj_cfg_t cfg, int unsigned thread,
                                             int unsigned rounds, bit enable_ie,
                                             int abort_channel = -1);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = vbytes(cfg);
    int unsigned first = ThreadLines * thread + HotLine + HotBank;
    int unsigned at;
    zero_scalars(prog);
    if (enable_ie) enable_interrupts(prog);
    for (int unsigned k = 0; k < 4; k++) set_areg(prog, k, line_addr(cfg, first + 8 * k));
    void'(prog.bundle('{s_movi(1, int'(1000 + thread)), s_movi(4, int'(77 * thread + 5), SlotS1)}));
    void'(prog.bundle('{v_alu(ValSplat, 1, 1)}));
    void'(prog.bundle('{v_alu(ValSplat, 2, 4)}));
    void'(prog.bundle('{v_alu(ValXor, 3, 1, 2)}));
    prog.load_const(2, rounds);
    at = prog.bundle('{c_loop(0, 2, 0)});
    void'(prog.bundle('{m_mem(MemStv, 1, 0, 0, SlotM0), m_mem(MemLdv, 8, 1, 0, SlotM1)}));
    void'(prog.bundle(
        '{m_mem(MemStv, 2, 2, 0, SlotM0), m_mem(MemStv, 3, 1, int'(vb / 4), SlotM1)}
    ));
    void'(prog.bundle('{m_mem(MemLdv, 9, 2, 0, SlotM0), m_mem(MemStw, 1, 0, 1, SlotM1)}));
    void'(prog.bundle('{m_mem(MemLdv, 10, 3, int'(vb / 4), SlotM1), s_alui(SopAddi, 5, 5, 1)}));
    close_loop(prog, at, 0, 2);
    void'(prog.bundle('{m_mem(MemStw, 5, 3, 2)}));
    if (abort_channel >= 0) mtcr_const(prog, CrDmaBase + 8 * abort_channel + DmaCtrl, DmaAbort);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  function automatic logic [31:0] thread_lo(gj_cfg_t cfg, int unsigned thread);
    return line_addr(cfg, ThreadLines * thread + HotLine + HotBank);
  endfunction

  // Host writes and reads back its own area until told to stop
  class gj_host_traffic;
    bit          stop = 1'b0;
    bit          stopped = 1'b0;
    int unsigned rounds = 0;
    int unsigned bad = 0;

    task run(gj_sys_env env, int unsigned seed);
      logic [31:0] x = 32'h1357_9bdf ^ seed;
      while (!stop) begin
        byte unsigned bytes[$];
        byte unsigned back [$];
        logic [31:0]  at = HostArea + 64 * (rounds % 16);
        for (int unsigned k = 0; k < 64; k++) begin
          x = x * 32'd1664525 + 32'd1013904223;
          bytes.push_back(x[31:24]);
        end
        env.load_data(at, bytes);
        env.read_data(at, 64, back);
        foreach (bytes[k])
          if (back[k] !== bytes[k]) begin
            bad++;
            if (bad <= 4)
              env.fail($sformatf("host read back %h: %h, written %h", at + k, back[k], bytes[k]));
          end
        rounds++;
      end
      stopped = 1'b1;
    endtask

    task finish(gj_sys_env env);
      stop = 1'b1;
      while (!stopped) env.clocks(1);
      $display("verif: host wrote and read back %0d blocks, %0d bad bytes", rounds, bad);
      if (rounds == 0) env.fail("the host made no access, so the case missed its host traffic");
    endtask
  endclass

  // Threads on the hot bank, for every thread but the one given
  // With an abort channel, thread 0 runs a short loop and then aborts that channel by MTCR
  function automatic gj_run busy_run(gj_cfg_t cfg, int unsigned rounds, int unsigned seed,
                                     int subject = -1, bit subject_ie = 1'b0,
                                     int abort_channel = -1);
    gj_run run = new();
    for (int unsigned t = 0; t < cfg.threads; t++) begin
      if (t == 0 && abort_channel >= 0)
        run.add(t, busy_program(cfg, t, 20, 1'b0, abort_channel));
      else run.add(t, busy_program(cfg, t, rounds + 7 * t, t == subject && subject_ie));
      hammer_image(cfg, run.image, t, HotBank, 100 * seed + t);
    end
    run.model_all(cfg);
    return run;
  endfunction

  task automatic busy_compare(gj_sys_env env, gj_run run, int subject = -1);
    for (int unsigned t = 0; t < env.cfg.threads; t++) begin
      expect_halt(env, t, ReasonHaltOp, 0, "thread beside the reset");
      void'(compare_thread(env, t, run.models[t], '0, '0, 0, 0, t == subject));
      compare_memory(env, run.models[t], thread_lo(env.cfg, t),
                     thread_lo(env.cfg, t) + 32 * vbytes(env.cfg), run.image);
    end
  endtask

  // A DMA job at a chosen place of the data memory
  function automatic gj_dma_job placed_job(gj_cfg_t cfg, int unsigned channel, bit outbound,
                                           int unsigned rows, logic [31:0] local_base,
                                           int unsigned evt_thread);
    gj_dma_job job = new(cfg, channel, outbound, rows, 1'b1, evt_thread);
    job.local_base = local_base;
    return job;
  endfunction

  // Soft reset of one thread while the others, both DMA directions and the host run
  task automatic soft_reset_round(gj_sys_env env, int unsigned subject, int unsigned seed);
    int unsigned    threads = env.cfg.threads;
    bit             with_ie = subject % 2 == 0;
    gj_run          run = busy_run(env.cfg, 60, seed, subject, with_ie);
    gj_dma_job      dma_in = placed_job(env.cfg, 2, 1'b0, 8, env.cfg.dmem_bytes / 2, 0);
    gj_dma_job      dma_out = placed_job(env.cfg, 6, 1'b1, 8, env.cfg.dmem_bytes / 2 +
                                         env.cfg.dmem_bytes / 8, threads - 1);
    gj_host_traffic host = new();
    logic [31:0]    value;
    int unsigned    state;
    int unsigned    reason;
    int unsigned    cause;
    bit             reached;

    $display("verif: soft reset of thread %0d in mid-traffic, interrupts %s", subject,
             with_ie ? "enabled" : "pending");
    load_run(env, run);
    dma_job_prepare(env, dma_in, seed);
    dma_job_prepare(env, dma_out, seed + 1);
    reg_wr(env, treg(subject, RegIrqEnable), with_ie ? 32'h0 : 32'(1) << IrqLine);
    start_run(env, run);
    dma_job_start(env, dma_in);
    dma_job_start(env, dma_out);
    fork
      host.run(env, seed);
    join_none
    env.clocks(150 + 61 * subject);

    // The thread holds interrupt state that soft reset must clear
    if (!with_ie) begin
      env.irq_pulse(IrqLine, 2);
      env.clocks(4);
      reg_expect(env, treg(subject, RegIrqPending), 32'(1) << IrqLine, "IRQ_PENDING before");
    end
    thread_status(env, subject, state, reason, cause);
    reg_rd(env, treg(subject, RegStatus), value);
    if (state != StateRunning || value[3] != with_ie)
      env.fail($sformatf("thread %0d STATUS %h before the soft reset, expected running with IE %0d",
                         subject, value, with_ie));

    // Soft reset, then the specified state
    run_cmd(env, subject, RunSoftReset);
    wait_state(env, subject, StateHalted, 2000, reached);
    expect_halt(env, subject, ReasonSoftReset, 0, "soft reset");
    reg_rd(env, treg(subject, RegStatus), value);
    if (value[3]) env.fail($sformatf("thread %0d STATUS %h, IE still set after soft reset",
                                     subject, value));
    reg_expect(env, treg(subject, RegIrqPending), 0, "IRQ_PENDING after soft reset");
    reg_expect(env, treg(subject, RegPc), code_base(subject), "PC after soft reset");
    for (int unsigned level = 0; level < 3; level++) begin
      dbg_read(env, subject, ClassCtrl, 'h0a + 3 * level, 0, value);
      if (value != 0)
        env.fail($sformatf("thread %0d LC%0d is %h after soft reset", subject, level, value));
    end
    // Everything else was still running across the reset
    for (int unsigned t = 0; t < threads; t++) begin
      if (t == subject) continue;
      thread_status(env, t, state, reason, cause);
      if (state != StateRunning)
        env.fail($sformatf("thread %0d in state %0d reason %0d after the soft reset, so it did not run beside it",
                           t, state, reason));
    end
    reg_rd(env, dreg(dma_in.channel, DmaStatus), value);
    if (!value[0]) env.fail("the inbound channel ended before the soft reset was checked");
    reg_rd(env, dreg(dma_out.channel, DmaStatus), value);
    if (!value[0]) env.fail("the outbound channel ended before the soft reset was checked");

    // Give the thread its lines back as loaded, then start it again and let everything finish
    begin
      gj_image fresh = new();
      hammer_image(env.cfg, fresh, subject, HotBank, 100 * seed + subject);
      load_image(env, fresh);
    end
    run_cmd(env, subject, RunStart);
    wait_halted(env, run.mask, 100000);
    dma_job_wait(env, dma_in, value);
    if (value != 32'h2) env.fail($sformatf("inbound channel STATUS %h beside the reset", value));
    dma_job_wait(env, dma_out, value);
    if (value != 32'h2) env.fail($sformatf("outbound channel STATUS %h beside the reset", value));
    host.finish(env);
    dma_job_memory(env, dma_in, dma_in.bursts(), 1'b0, 0, "inbound beside the reset");
    dma_job_memory(env, dma_out, dma_out.bursts(), 1'b0, 0, "outbound beside the reset");
    dma_job_event(env, dma_in, "inbound beside the reset");
    dma_job_event(env, dma_out, "outbound beside the reset");
    busy_compare(env, run, subject);
    reg_wr(env, treg(subject, RegIrqEnable), 0);
    for (int unsigned t = 0; t < threads; t++) reg_wr(env, treg(t, RegSysEnable), 0);
  endtask

  // Abort one channel while the other direction, the threads and the host run, then restart it
  task automatic abort_round(gj_sys_env env, gj_verif_probe probe, bit outbound,
                             int unsigned seed, bit by_thread = 1'b0);
    int unsigned     threads = env.cfg.threads;
    int unsigned     channel = by_thread ? 2 : outbound ? 4 : 1;
    gj_run           run = busy_run(env.cfg, 60, seed, -1, 1'b0, by_thread ? int'(channel) : -1);
    gj_dma_job       job = placed_job(env.cfg, channel, outbound, 12,
                                      env.cfg.dmem_bytes / 2, seed % threads);
    gj_dma_job       other = placed_job(env.cfg, outbound ? 0 : 7, !outbound, 16,
                                        env.cfg.dmem_bytes / 2 + env.cfg.dmem_bytes / 8,
                                        (seed + 1) % threads);
    gj_host_traffic  host = new();
    logic [31:0]     status;
    longint unsigned issued_at[$];
    longint unsigned abort_cycle;
    int unsigned     issued;
    int unsigned     late = 0;
    string           what = $sformatf("abort of %s channel %0d%s",
                                      outbound ? "outbound" : "inbound", job.channel,
                                      by_thread ? " by MTCR" : "");

    $display("verif: %s in mid-traffic", what);
    load_run(env, run);
    dma_job_prepare(env, job, seed);
    dma_job_prepare(env, other, seed + 1);
    probe.mem_log(1'b1);
    if (by_thread) begin
      dma_job_start(env, other);
      dma_job_start(env, job);
      start_run(env, run);
    end else begin
      start_run(env, run);
      dma_job_start(env, other);
      dma_job_start(env, job);
    end
    fork
      host.run(env, seed);
    join_none
    if (by_thread) begin
      bit reached;
      wait_state(env, 0, StateHalted, 5000, reached);
    end else begin
      env.clocks(240);
      reg_rd(env, dreg(job.channel, DmaStatus), status);
      if (!status[0]) env.fail($sformatf("%s: channel not busy before the abort", what));
      begin
        logic error;
        probe.timed_write(dreg(job.channel, DmaCtrl), job.ctrl | DmaAbort, error, abort_cycle);
        if (error) env.fail($sformatf("%s: the abort write answered PSLVERR", what));
      end
    end
    dma_job_wait(env, job, status);
    if (status != 32'h10) env.fail($sformatf("%s: STATUS %h, expected ABORTED alone", what, status));
    issued = dma_job_bursts(env, probe, job, what, issued_at);

    // The write reaches the DMA in its first access cycle at the earliest. The MTCR's cycle is
    // not known in the memory model's count, so only the APB abort is measured.
    if (!by_thread) foreach (issued_at[i]) if (issued_at[i] + 1 >= abort_cycle) late++;
    $display("verif: %s, %0d of %0d bursts issued, %0d from the abort write's access phase on",
             what, issued, job.bursts(), late);
    if (late > 2)
      env.fail($sformatf("%s: %0d bursts issued after the abort write, at most 2 allowed", what,
                         late));
    if (issued == job.bursts())
      env.fail($sformatf("%s: every burst was issued, so the abort came too late", what));
    dma_job_memory(env, job, issued, 1'b0, 0, what);
    dma_job_registers(env, job, what);
    dma_job_event(env, job, what);

    // The rest runs to its end
    dma_job_wait(env, other, status);
    if (status != 32'h2) env.fail($sformatf("%s: the other channel's STATUS %h", what, status));
    issued = dma_job_bursts(env, probe, other, {what, ", other channel"}, issued_at);
    if (issued != other.bursts())
      env.fail($sformatf("%s: the other channel issued %0d of %0d bursts", what, issued,
                         other.bursts()));
    dma_job_memory(env, other, other.bursts(), 1'b0, 0, {what, ", other channel"});
    dma_job_event(env, other, {what, ", other channel"});
    check_in_flight(env, probe, what);
    wait_halted(env, run.mask, 100000);
    host.finish(env);
    busy_compare(env, run);

    // Restart the aborted channel
    probe.mem_log(1'b1);
    dma_job_start(env, job, 1'b1);
    dma_job_wait(env, job, status);
    if (status != 32'h2) env.fail($sformatf("%s, restart: STATUS %h", what, status));
    issued = dma_job_bursts(env, probe, job, {what, ", restart"}, issued_at);
    if (issued != job.bursts())
      env.fail($sformatf("%s, restart: %0d of %0d bursts issued", what, issued, job.bursts()));
    dma_job_memory(env, job, issued, 1'b0, 0, {what, ", restart"});
    dma_job_event(env, job, {what, ", restart"});
    for (int unsigned t = 0; t < threads; t++) reg_wr(env, treg(t, RegSysEnable), 0);
    probe.mem_log(1'b0);
  endtask

  // Block reset with every register away from its reset value, then a normal run
  task automatic block_reset(gj_sys_env env, gj_verif_probe probe, int unsigned seed);
    int unsigned threads = env.cfg.threads;
    gj_run       run = busy_run(env.cfg, 80, seed, 0, 1'b1);
    gj_dma_job   dma_in = placed_job(env.cfg, 0, 1'b0, 8, env.cfg.dmem_bytes / 2, 0);
    gj_dma_job   dma_out = placed_job(env.cfg, 1, 1'b1, 8, env.cfg.dmem_bytes / 2 +
                                      env.cfg.dmem_bytes / 8, threads - 1);
    logic [31:0] value;
    longint unsigned issued_at_unused[$];

    // Move every writable register away from its reset value
    $display("verif: block reset with every register written");
    load_run(env, run);
    dma_job_prepare(env, dma_in, seed);
    dma_job_prepare(env, dma_out, seed + 1);
    for (int unsigned t = 0; t < threads; t++) begin
      reg_wr(env, treg(t, RegIrqEnable), t == 1 ? 32'(1) << IrqLine : 32'h0);
      reg_wr(env, treg(t, RegVectorBase), 32'h0000_3c00);
      reg_wr(env, treg(t, RegEventEnable), 32'hffff_ffff);
      reg_wr(env, treg(t, RegSysEnable), 32'h0000_ff01);
      reg_wr(env, treg(t, RegIssueShare), 32'd3);
      reg_wr(env, treg(t, RegWaitBound), 32'd7);
      reg_wr(env, treg(t, RegDbgAddr), 32'h0001_0405);
      reg_wr(env, treg(t, RegDbgData), 32'h1234_5678);
      for (int unsigned r = 1; r < 8; r++) begin
        reg_wr(env, treg(t, RegRegionBase + 16'(16 * r)), 32'h100 * r);
        reg_wr(env, treg(t, RegRegionBase + 16'(16 * r + 4)), 32'h100 * r + 32'hff);
        reg_wr(env, treg(t, RegRegionBase + 16'(16 * r + 8)), 32'h3);
      end
      for (int unsigned b = 0; b < 4; b++) begin
        reg_wr(env, treg(t, RegBreakBase + 16'(8 * b)), 32'hfff0 - 32'h10 * b);
        reg_wr(env, treg(t, RegBreakBase + 16'(8 * b + 4)), 32'h1);
      end
    end
    for (int unsigned c = 2; c < DmaChannels; c++) begin
      reg_wr(env, dreg(c, DmaSysLo), 32'h0040_0000 + c);
      reg_wr(env, dreg(c, DmaSysHi), 32'h3);
      reg_wr(env, dreg(c, DmaLocal), 32'h100 * c);
      reg_wr(env, dreg(c, DmaSize), 32'h0002_0040);
      reg_wr(env, dreg(c, DmaSysStride), 32'h1000);
      reg_wr(env, dreg(c, DmaLocalStride), 32'h40);
      reg_wr(env, dreg(c, DmaCtrl), 32'h0000_073c);
    end
    for (int unsigned n = 0; n < 4; n++) reg_expect(env, RegSemBase + 16'(4 * n), 0, "SEM taken");

    // Traffic everywhere, then the reset
    start_run(env, run);
    dma_job_start(env, dma_in);
    dma_job_start(env, dma_out);
    env.clocks(60);
    env.irq_pulse(IrqLine, 2);
    env.clocks(200);
    reg_expect(env, treg(1, RegIrqPending), 32'(1) << IrqLine, "IRQ_PENDING before reset");
    fork
      begin
        fork
          forever begin
            byte unsigned bytes[$];
            repeat (128) bytes.push_back(8'($urandom));
            env.load_data(HostArea, bytes);
            env.read_data(HostArea, 128, bytes);
          end
        join_none
        env.clocks(37 + seed % 50);
        reg_rd(env, dreg(0, DmaStatus), value);
        if (!value[0]) env.fail("the inbound channel was not busy at the reset");
        env.set_reset(1'b1);
        disable fork;
      end
    join
    env.abandon();
    env.clocks(8);
    env.set_reset(1'b0);
    env.clocks(8);
    if (env.events() != 0) env.fail($sformatf("event_o %b after reset", env.events()));

    // Every register of the thread and DMA tables is at its reset value
    for (int unsigned t = 0; t < threads; t++) begin
      reg_expect(env, treg(t, RegStartPc), 0, "START_PC after reset");
      reg_expect(env, treg(t, RegStatus), 0, "STATUS after reset");
      reg_expect(env, treg(t, RegFaultPc), 0, "FAULT_PC after reset");
      reg_expect(env, treg(t, RegPc), 0, "PC after reset");
      reg_expect(env, treg(t, RegIrqEnable), 0, "IRQ_ENABLE after reset");
      reg_expect(env, treg(t, RegIrqPending), 0, "IRQ_PENDING after reset");
      reg_expect(env, treg(t, RegVectorBase), 0, "VECTOR_BASE after reset");
      reg_expect(env, treg(t, RegEventCause), 0, "EVENT_CAUSE after reset");
      reg_expect(env, treg(t, RegEventEnable), 0, "EVENT_ENABLE after reset");
      reg_expect(env, treg(t, RegSysCause), 0, "SYS_CAUSE after reset");
      reg_expect(env, treg(t, RegSysEnable), 0, "SYS_ENABLE after reset");
      reg_expect(env, treg(t, RegIssueShare), 0, "ISSUE_SHARE after reset");
      reg_expect(env, treg(t, RegWaitBound), 16, "WAIT_BOUND after reset");
      for (int unsigned k = 0; k < 4; k++)
        reg_expect(env, treg(t, RegPerfBundles + 16'(4 * k)), 0, "performance counter after reset");
      reg_expect(env, treg(t, RegDbgAddr), 0, "DBG_ADDR after reset");
      reg_expect(env, treg(t, RegDbgData), 0, "DBG_DATA after reset");
      reg_expect(env, treg(t, RegDbgCtrl), 0, "DBG_CTRL after reset");
      reg_expect(env, treg(t, RegRegionBase), 0, "REGION0_BASE after reset");
      reg_expect(env, treg(t, RegRegionBase + 4), 32'hffff_ffff, "REGION0_LIMIT after reset");
      reg_expect(env, treg(t, RegRegionBase + 8), 32'hf, "REGION0_CTRL after reset");
      for (int unsigned r = 1; r < 8; r++)
        for (int unsigned k = 0; k < 3; k++)
          reg_expect(env, treg(t, RegRegionBase + 16'(16 * r + 4 * k)),
                     k == 1 ? 32'(env.cfg.vec_bits / 8 - 1) : 0, "region after reset");
      for (int unsigned b = 0; b < 4; b++)
        for (int unsigned k = 0; k < 2; k++)
          reg_expect(env, treg(t, RegBreakBase + 16'(8 * b + 4 * k)), 0,
                     "breakpoint after reset");
    end
    for (int unsigned c = 0; c < DmaChannels; c++) begin
      reg_expect(env, dreg(c, DmaCtrl), 32'h0f00, "DMA CTRL after reset");
      for (int unsigned i = 1; i < 8; i++)
        reg_expect(env, dreg(c, i), 0, $sformatf("DMA register %0d after reset", i));
    end
    reg_expect(env, RegSemFlags, 0, "SEM_FLAGS after reset");

    // A normal run afterwards, its memory as the model has it
    $display("verif: normal run after the block reset");
    run = busy_run(env.cfg, 30, seed + 1);
    load_run(env, run);
    probe.mem_log(1'b1);
    dma_job_prepare(env, dma_in, seed + 2);
    dma_job_start(env, dma_in);
    start_run(env, run);
    wait_halted(env, run.mask, 100000);
    dma_job_wait(env, dma_in, value);
    if (value != 32'h2) env.fail($sformatf("inbound STATUS %h after the reset", value));
    void'(dma_job_bursts(env, probe, dma_in, "inbound after the reset", issued_at_unused));
    dma_job_memory(env, dma_in, dma_in.bursts(), 1'b0, 0, "inbound after the reset");
    busy_compare(env, run);
    probe.mem_log(1'b0);
  endtask

  // DMA rules without a top-level test elsewhere ----------------------------

  task automatic apb_expect_error(gj_sys_env env, logic [15:0] addr, bit write,
                                  logic [31:0] wdata, bit error_expected, string what);
    logic [31:0] rdata;
    logic        error;
    env.apb(addr, write, wdata, 4'hf, rdata, error);
    if (error != error_expected)
      env.fail($sformatf("%s: PSLVERR %0d, expected %0d", what, error, error_expected));
  endtask

  // One row at chosen addresses, checked beat for beat against the bursts it must be cut into
  task automatic dma_row(gj_sys_env env, gj_verif_probe probe, int unsigned channel,
                         bit outbound, logic [39:0] sys_addr, logic [31:0] local_addr,
                         int unsigned row_bytes, int unsigned max_len, string what);
    int unsigned     bus = env.cfg.axi_data_bits / 8;
    logic [39:0]     addrs[$];
    int unsigned     lens[$];
    longint unsigned cycles[$];
    logic [39:0]     expected_addrs[$];
    int unsigned     expected_lens[$];
    byte unsigned    local_bytes[$];
    byte unsigned    sys_bytes[$];
    byte unsigned    back[$];
    logic [31:0]     status;
    logic [39:0]     word;
    logic [39:0]     last_word;
    longint unsigned start;
    int unsigned     bad = 0;

    // Bursts end at the row's end, at 4 KiB and after max_len + 1 beats
    word      = sys_addr & ~40'(bus - 1);
    last_word = (sys_addr + 40'(row_bytes - 1)) & ~40'(bus - 1);
    while (1) begin
      int unsigned beats = 0;
      logic [39:0] first = word;
      do begin
        beats++;
        word += 40'(bus);
      end while (word != last_word + 40'(bus) && word[11:0] != 0 && beats < max_len + 1);
      expected_addrs.push_back(first);
      expected_lens.push_back(beats - 1);
      if (word == last_word + 40'(bus)) break;
    end

    // Both sides start from known bytes, and the bytes next to the row must stay
    for (int unsigned k = 0; k < row_bytes + 2 * bus; k++) begin
      local_bytes.push_back(8'($urandom));
      sys_bytes.push_back(8'($urandom));
    end
    env.load_data(local_addr - bus, local_bytes);
    for (int unsigned k = 0; k < row_bytes + 2 * bus; k++)
      env.sys_poke(sys_addr - 40'(bus) + 40'(k), sys_bytes[k]);

    probe.mem_log(1'b1);
    reg_wr(env, dreg(channel, DmaSysLo), sys_addr[31:0]);
    reg_wr(env, dreg(channel, DmaSysHi), 32'(sys_addr[39:32]));
    reg_wr(env, dreg(channel, DmaLocal), local_addr);
    reg_wr(env, dreg(channel, DmaSize), {16'd1, 16'(row_bytes)});
    reg_wr(env, dreg(channel, DmaCtrl), {16'h0, 8'(max_len), 5'h0, outbound, 2'b01});
    start = env.now();
    do begin
      env.clocks(16);
      reg_rd(env, dreg(channel, DmaStatus), status);
    end while (status[0] && env.now() - start < 50000);
    if (status != 32'h2) env.fail($sformatf("%s: STATUS %h, expected DONE", what, status));

    probe.mem_bursts(outbound, channel, addrs, lens, cycles);
    if (addrs.size() != expected_addrs.size())
      env.fail($sformatf("%s: %0d bursts, expected %0d", what, addrs.size(),
                         expected_addrs.size()));
    foreach (addrs[i])
      if (i < expected_addrs.size() &&
          ((addrs[i] & ~40'(bus - 1)) !== expected_addrs[i] || lens[i] != expected_lens[i]))
        env.fail($sformatf("%s: burst %0d at %h of %0d beats, expected bus word %h of %0d", what,
                           i, addrs[i], lens[i] + 1, expected_addrs[i], expected_lens[i] + 1));

    // The row moved, and the bytes either side of it are as loaded
    env.read_data(local_addr - bus, row_bytes + 2 * bus, back);
    for (int unsigned k = 0; k < row_bytes + 2 * bus; k++) begin
      bit          in_row = k >= bus && k < bus + row_bytes;
      byte unsigned sys_now = env.sys_peek(sys_addr - 40'(bus) + 40'(k));
      byte unsigned local_expected = in_row && !outbound ? sys_bytes[k] : local_bytes[k];
      byte unsigned sys_expected = in_row && outbound ? local_bytes[k] : sys_bytes[k];
      if (back[k] !== local_expected || sys_now !== sys_expected) begin
        bad++;
        if (bad <= 4)
          env.fail($sformatf("%s: byte %0d of the row (%0d bytes before it): data %h, system %h, expected %h and %h",
                             what, int'(k) - int'(bus), bus, back[k], sys_now, local_expected,
                             sys_expected));
      end
    end
    $display("verif: %s, %0d bursts, %0d bad bytes", what, addrs.size(), bad);
    probe.mem_log(1'b0);
  endtask

  task automatic dma_rules(gj_sys_env env, gj_verif_probe probe, int unsigned seed);
    int unsigned threads = env.cfg.threads;
    int unsigned bus = env.cfg.axi_data_bits / 8;
    logic [31:0] local_base = env.cfg.dmem_bytes / 2;
    logic [31:0] status;
    logic [11:0] offsets[4] = '{12'h10c, 12'h180, 12'h800, 12'hffc};
    gj_dma_job   job;

    // Offsets past the channels and their error registers answer with an error
    $display("verif: DMA window past the channels");
    foreach (offsets[i]) begin
      apb_expect_error(env, RegDmaBase + 16'(offsets[i]), 1'b0, 0, 1'b1, "read past the channels");
      apb_expect_error(env, RegDmaBase + 16'(offsets[i]), 1'b1, 32'h1, 1'b1,
                       "write past the channels");
    end
    apb_expect_error(env, dreg(5, DmaStatus), 1'b1, 32'h0, 1'b1, "STATUS write while idle");

    // Writes to a busy channel
    $display("verif: writes to a busy channel");
    job = placed_job(env.cfg, 3, 1'b0, 8, local_base, 0);
    job.evt_en = 1'b0;
    job.ctrl[3] = 1'b0;
    dma_job_prepare(env, job, seed);
    probe.mem_log(1'b1);
    dma_job_start(env, job);
    env.clocks(20);
    for (int unsigned i = 2; i < 8; i++)
      apb_expect_error(env, dreg(3, i), 1'b1, 32'h40, 1'b1,
                       $sformatf("write of register %0d while busy", i));
    apb_expect_error(env, dreg(3, DmaStatus), 1'b1, 32'h0, 1'b1, "STATUS write while busy");
    apb_expect_error(env, dreg(3, DmaCtrl), 1'b1, 32'h0000_3f05, 1'b0, "CTRL write while busy");
    reg_rd(env, dreg(3, DmaStatus), status);
    if (!status[0]) env.fail("the channel was no longer busy after the writes");
    dma_job_registers(env, job, "descriptor written while busy");
    dma_job_wait(env, job, status);
    if (status != 32'h2) env.fail($sformatf("busy-write channel STATUS %h, expected DONE", status));
    begin
      longint unsigned issued_at[$];
      int unsigned issued = dma_job_bursts(env, probe, job, "descriptor written while busy",
                                           issued_at);
      if (issued != job.bursts())
        env.fail($sformatf("busy-write channel issued %0d of %0d bursts", issued, job.bursts()));
    end
    dma_job_memory(env, job, job.bursts(), 1'b0, 0, "descriptor written while busy");

    // An event thread past the build's threads raises no event
    if (threads < 4) begin
      $display("verif: event thread %0d past the build's threads", threads);
      for (int unsigned t = 0; t < threads; t++) reg_wr(env, treg(t, RegSysEnable), 32'hff00);
      job = placed_job(env.cfg, 2, 1'b1, 2, local_base, threads);
      dma_job_prepare(env, job, seed + 1);
      dma_job_start(env, job);
      for (int unsigned poll = 0; poll < 400; poll++) begin
        if (env.events() != 0) env.fail($sformatf("event_o %b for an absent thread", env.events()));
        env.clocks(5);
      end
      dma_job_wait(env, job, status);
      if (status != 32'h2) env.fail($sformatf("absent-thread channel STATUS %h", status));
      dma_job_event(env, job, "event to an absent thread");
      for (int unsigned t = 0; t < threads; t++) reg_wr(env, treg(t, RegSysEnable), 0);
    end

    // Burst cuts, rotation and the address wrap
    dma_row(env, probe, 4, 1'b0, 40'h00_0050_1000 - 20, local_base + 8, 3 * bus, 15,
            "inbound row over a 4 KiB boundary");
    dma_row(env, probe, 4, 1'b1, 40'h00_0050_3000 - 20, local_base + 4 * bus + 12, 3 * bus, 15,
            "outbound row over a 4 KiB boundary");
    dma_row(env, probe, 5, 1'b0, 40'h00_0050_5000 + 4, local_base + 8 * bus + 24, 20 * bus, 3,
            "inbound row of 4-beat bursts");
    dma_row(env, probe, 5, 1'b1, 40'h00_0050_7000 + 8, local_base + 32 * bus + 4, 20 * bus, 3,
            "outbound row of 4-beat bursts");
    dma_row(env, probe, 6, 1'b0, 40'h0 - 40'(2 * bus) + 4, local_base + 64 * bus, 6 * bus, 15,
            "inbound row over the top of the system address space");
    dma_row(env, probe, 6, 1'b1, 40'h0 - 40'(3 * bus) + 8, local_base + 72 * bus, 6 * bus, 15,
            "outbound row over the top of the system address space");
    probe.mem_errors(1'b0, 1'b1, 1'b1, AxiSlvErr, 0, 0);
  endtask

  // Case by name -----------------------------------------------------------

  // Reach each case through a static method, which Verilator compiles as a function of its own
  // where it would copy a package task into the dispatch below
  class gj_verif_cases;
    static task dma_error_positions(gj_sys_env env, gj_verif_probe probe, bit outbound,
                                    logic [1:0] resp, int unsigned seed);
      gj_verif_tests_pkg::dma_error_positions(env, probe, outbound, resp, seed);
    endtask

    static task dma_error_round(gj_sys_env env, gj_verif_probe probe, int unsigned channel,
                                bit outbound, logic [1:0] resp, int unsigned error_row,
                                int unsigned error_burst, int unsigned error_beat, bit beside,
                                int unsigned seed);
      gj_verif_tests_pkg::dma_error_round(env, probe, channel, outbound, resp, error_row,
                                          error_burst, error_beat, beside, seed);
    endtask

    static task kill_sweep(gj_sys_env env, gj_lsu_probe probe, int unsigned seed, bit traffic);
      gj_verif_tests_pkg::kill_sweep(env, probe, seed, traffic);
    endtask

    static task order_stress(gj_sys_env env, gj_lsu_probe probe, int unsigned seed);
      gj_verif_tests_pkg::order_stress(env, probe, seed);
    endtask

    static task soft_reset_round(gj_sys_env env, int unsigned subject, int unsigned seed);
      gj_verif_tests_pkg::soft_reset_round(env, subject, seed);
    endtask

    static task abort_round(gj_sys_env env, gj_verif_probe probe, bit outbound,
                            int unsigned seed, bit by_thread = 1'b0);
      gj_verif_tests_pkg::abort_round(env, probe, outbound, seed, by_thread);
    endtask

    static task block_reset(gj_sys_env env, gj_verif_probe probe, int unsigned seed);
      gj_verif_tests_pkg::block_reset(env, probe, seed);
    endtask

    static task dma_rules(gj_sys_env env, gj_verif_probe probe, int unsigned seed);
      gj_verif_tests_pkg::dma_rules(env, probe, seed);
    endtask
  endclass

  task automatic run_verif_case(input string name, input gj_sys_env env,
                                input gj_verif_probe probe, input gj_lsu_probe lsu_probe,
                                input int unsigned seed, output bit known);
    known = 1'b1;
    case (name)
      "verif_dma_read_decerr":
        gj_verif_cases::dma_error_positions(env, probe, 1'b0, AxiDecErr, seed);
      "verif_dma_read_slverr":
        gj_verif_cases::dma_error_positions(env, probe, 1'b0, AxiSlvErr, seed);
      "verif_dma_write_slverr":
        gj_verif_cases::dma_error_positions(env, probe, 1'b1, AxiSlvErr, seed);
      "verif_dma_write_decerr":
        gj_verif_cases::dma_error_positions(env, probe, 1'b1, AxiDecErr, seed);
      "verif_dma_error_cross": begin
        gj_verif_cases::dma_error_round(env, probe, seed % DmaChannels, 1'b0, AxiSlvErr, 1, 3, 0,
                                        1'b1, seed);
        gj_verif_cases::dma_error_round(env, probe, (seed + 1) % DmaChannels, 1'b1, AxiDecErr, 1,
                                        3, 1, 1'b1, seed + 1);
        gj_verif_cases::dma_error_round(env, probe, (seed + 2) % DmaChannels, 1'b0, AxiDecErr, 2,
                                        7, 1, 1'b1, seed + 2);
        gj_verif_cases::dma_error_round(env, probe, (seed + 5) % DmaChannels, 1'b1, AxiSlvErr, 0,
                                        0, 0, 1'b1, seed + 3);
      end
      "verif_kill_sweep": gj_verif_cases::kill_sweep(env, lsu_probe, seed, 1'b0);
      "verif_kill_sweep_traffic": gj_verif_cases::kill_sweep(env, lsu_probe, seed, 1'b1);
      "verif_order_stress": gj_verif_cases::order_stress(env, lsu_probe, seed);
      "verif_soft_reset_t0": gj_verif_cases::soft_reset_round(env, 0, seed);
      "verif_soft_reset_t1": gj_verif_cases::soft_reset_round(env, 1, seed);
      "verif_soft_reset_t2":
        if (env.cfg.threads > 2) gj_verif_cases::soft_reset_round(env, 2, seed);
        else known = 1'b0;
      "verif_soft_reset_t3":
        if (env.cfg.threads > 3) gj_verif_cases::soft_reset_round(env, 3, seed);
        else known = 1'b0;
      "verif_dma_abort": begin
        gj_verif_cases::abort_round(env, probe, 1'b0, seed);
        gj_verif_cases::abort_round(env, probe, 1'b1, seed + 1);
      end
      "verif_dma_abort_mtcr": gj_verif_cases::abort_round(env, probe, 1'b0, seed, 1'b1);
      "verif_block_reset": gj_verif_cases::block_reset(env, probe, seed);
      "verif_dma_rules": gj_verif_cases::dma_rules(env, probe, seed);
      default: known = 1'b0;
    endcase
  endtask

endpackage
