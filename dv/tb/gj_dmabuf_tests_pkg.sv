// DMA stream and line buffer cases

package gj_dmabuf_tests_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;
  import gj_ref_pkg::*;
  import gj_tests_pkg::*;
  import gj_sys_tests_pkg::*;
  import gj_lsu_tests_pkg::*;

  localparam logic [31:0] DmaAbortBit = 32'h2;
  localparam logic [15:0] RegErrBase = 16'h0100;
  localparam int unsigned MaxBus = 64;
  localparam int unsigned HotBank = 0;
  localparam logic [31:0] HotSpan = 32'h8000;
  localparam int unsigned WaitReportLimit = 200000;
  localparam int unsigned SoftResetSem = 3;

  // A line waits behind at most the 8 lines a stream holds, and the oldest line that needs a bank
  // is given it after 5 lost cycles, so 6 cycles a line. The rest is the stream's own pipeline.
  localparam int unsigned StreamLines = 8;
  localparam int unsigned LineGrantCycles = 6;
  localparam int unsigned PipelineSlack = 16;
  localparam int unsigned LineWaitBound = StreamLines * LineGrantCycles + PipelineSlack;
  localparam real BusyTarget = 0.90;
  localparam real HotShareFloor = 0.80;
  localparam int unsigned HeldFloor = 3;

  typedef enum int {
    EndDone,
    EndError,
    EndProt,
    EndAbort
  } gj_end_e;

  typedef logic [8*MaxBus-1:0] bus_data_t;
  typedef logic [MaxBus-1:0] bus_strb_t;

  typedef struct {
    int unsigned id;
    logic [39:0] addr;
    int unsigned len;
    int unsigned beat;
    bit          written;
  } burst_t;

  // One watched transfer and what each byte of it has seen
  class gj_dmabuf_job;
    string       name;
    int unsigned channel;
    bit          outbound;
    logic [39:0] sys_addr;
    logic [31:0] local_addr;
    int unsigned row_bytes;
    int unsigned rows;
    int unsigned sys_stride;
    int unsigned local_stride;
    int unsigned max_len = 15;
    int          evt_thread = -1;
    int          by_thread = -1;
    gj_end_e     ending = EndDone;
    int          stop_line = -1;
    logic [39:0] error_lo = '1;
    logic [39:0] error_hi = '0;
    int unsigned line_bytes;

    // Expected bytes by far-side address, and the far side's bytes before the start
    byte unsigned    source   [longint];
    byte unsigned    prior    [longint];
    longint unsigned arrival  [longint];
    bit              bad_beat [longint];
    bit              strobed  [longint];
    bit              written  [longint];
    int              row_last [int];

    // Progress
    bit              armed = 1'b0;
    bit              started = 1'b0;
    bit              reported = 1'b0;
    string           report_how;
    longint unsigned start_stamp;
    longint unsigned busy_stamp = 0;
    longint unsigned report_stamp;
    longint unsigned event_stamp = 0;
    longint unsigned last_write = 0;
    longint unsigned first_w = 0;
    longint unsigned last_w = 0;
    int unsigned     w_beats = 0;
    int unsigned     r_beats = 0;
    int unsigned     line_writes = 0;
    int unsigned     out_of_order = 0;
    int unsigned     max_wait = 0;
    int unsigned     first_wait = 0;
    int unsigned     faults = 0;

    function new(string name, gj_cfg_t cfg, int unsigned channel, bit outbound,
                 logic [39:0] sys_addr, logic [31:0] local_addr, int unsigned row_bytes,
                 int unsigned rows, int unsigned sys_stride, int unsigned local_stride);
      this.name         = name;
      this.channel      = channel;
      this.outbound     = outbound;
      this.sys_addr     = sys_addr;
      this.local_addr   = local_addr;
      this.row_bytes    = row_bytes;
      this.rows         = rows;
      this.sys_stride   = sys_stride;
      this.local_stride = local_stride;
      line_bytes        = cfg.vec_bits / 8;
    endfunction

    // Row and offset of a row byte, on either side
    function bit local_row(longint addr, output int unsigned row, output int unsigned offset);
      longint delta = addr - longint'(local_addr);
      if (delta < 0) return 1'b0;
      row    = int'(delta / local_stride);
      offset = int'(delta % local_stride);
      return row < rows && offset < row_bytes;
    endfunction

    function bit sys_row(longint addr, output int unsigned row, output int unsigned offset);
      longint delta = addr - longint'(sys_addr);
      if (delta < 0) return 1'b0;
      row    = int'(delta / sys_stride);
      offset = int'(delta % sys_stride);
      return row < rows && offset < row_bytes;
    endfunction

    function longint local_of(int unsigned row, int unsigned offset);
      return longint'(local_addr) + longint'(row) * local_stride + offset;
    endfunction

    function longint sys_of(int unsigned row, int unsigned offset);
      return longint'(sys_addr) + longint'(row) * sys_stride + offset;
    endfunction

    // Line of a local byte counted from the transfer's first line
    function int line_index(longint local_byte);
      return int'(local_byte / line_bytes) - int'(local_addr / line_bytes);
    endfunction

    // Extents: every line the rows touch on the local side, with one line each side
    function longint local_lo();
      return longint'(local_addr / line_bytes) * line_bytes - line_bytes;
    endfunction

    function longint local_hi();
      longint last = local_of(rows - 1, row_bytes - 1);
      return (last / line_bytes + 2) * line_bytes;
    endfunction

    function longint sys_lo();
      return longint'(sys_addr) - MaxBus;
    endfunction

    function longint sys_hi();
      return sys_of(rows - 1, row_bytes - 1) + MaxBus + 1;
    endfunction

    function int unsigned row_lines(int unsigned row);
      longint first = local_of(row, 0);
      return int'((first + row_bytes - 1) / line_bytes - first / line_bytes + 1);
    endfunction

    function int unsigned total_lines();
      int unsigned count = 0;
      for (int unsigned r = 0; r < rows; r++) count += row_lines(r);
      return count;
    endfunction

    function logic [31:0] ctrl(bit event_enable);
      int unsigned thread = evt_thread < 0 ? 0 : evt_thread;
      return {16'h0, 8'(max_len), 2'b0, 2'(thread), event_enable, outbound, 2'b00};
    endfunction

    function string describe();
      return $sformatf("%s (channel %0d %s, %0d rows of %0d bytes, system %h stride %0d, local %h stride %0d, bursts of %0d)",
                       name, channel, outbound ? "outbound" : "inbound", rows, row_bytes,
                       sys_addr, sys_stride, local_addr, local_stride, max_len + 1);
    endfunction
  endclass

  // Cycle by cycle checker of the watched transfers, fed at each falling clock edge
  class gj_dmabuf_watch;
    gj_cfg_t         cfg;
    gj_sys_env       env;
    int unsigned     line_bytes;
    int unsigned     bus;
    longint unsigned stamp = 0;
    int unsigned     errors = 0;
    int unsigned     messages = 0;
    byte unsigned    shadow [];
    bit              known  [];
    gj_dmabuf_job    jobs   [$];
    burst_t          reads  [int unsigned] [$];
    burst_t          writes [$];
    logic [MaxThreads-1:0] events_before = '0;

    // Hot bank record
    bit              hot_count = 1'b0;
    longint unsigned hot_cycles = 0;
    longint unsigned hot_taken = 0;
    int unsigned     stray = 0;
    int unsigned     foreign = 0;

    function new(gj_cfg_t cfg, gj_sys_env env);
      this.cfg   = cfg;
      this.env   = env;
      line_bytes = cfg.vec_bits / 8;
      bus        = cfg.axi_data_bits / 8;
      shadow     = new[cfg.dmem_bytes];
      known      = new[cfg.dmem_bytes];
    endfunction

    function void fail(string what);
      errors++;
      messages++;
      if (messages <= 40) $error("dmabuf: cycle %0d: %s", stamp, what);
    endfunction

    // Report the first few faults of a transfer and count the rest
    function void job_fail(gj_dmabuf_job job, string what);
      job.faults++;
      if (job.faults <= 4) fail(what);
      else errors++;
    endfunction

    function void add(gj_dmabuf_job job);
      jobs.push_back(job);
    endfunction

    // Forget every transfer, for a block reset or the end of a round
    function void drop_all();
      jobs.delete();
    endfunction

    function void drop(gj_dmabuf_job job);
      foreach (jobs[i])
        if (jobs[i] == job) begin
          jobs.delete(i);
          return;
        end
    endfunction

    function void in_reset();
      reads.delete();
      writes.delete();
      events_before = '0;
    endfunction

    // Lines with bytes that arrived and are not yet written
    function int unsigned held_lines(gj_dmabuf_job job);
      bit lines[int];
      foreach (job.arrival[a]) if (!job.written.exists(a)) lines[int'(a / line_bytes)] = 1'b1;
      return lines.size();
    endfunction

    // Look in the rows first, because the guard lines of two transfers placed back to back fall
    // on each other's rows
    function gj_dmabuf_job local_job(longint addr);
      int unsigned row;
      int unsigned offset;
      foreach (jobs[i]) if (jobs[i].local_row(addr, row, offset)) return jobs[i];
      foreach (jobs[i])
        if (addr >= jobs[i].local_lo() && addr < jobs[i].local_hi()) return jobs[i];
      return null;
    endfunction

    function gj_dmabuf_job sys_job(longint addr);
      foreach (jobs[i])
        if (addr >= jobs[i].sys_lo() && addr < jobs[i].sys_hi()) return jobs[i];
      return null;
    endfunction

    // Bank writes of every source keep the shadow. Job extents are whole lines, and a line where
    // two extents meet goes to the transfer whose rows hold it.
    function void bank_write(int unsigned source, int unsigned line, logic [63:0] mask,
                             logic [511:0] data);
      longint       base = longint'(line) * line_bytes;
      gj_dmabuf_job job = local_job(base);
      if (hot_count && line % NumBanks == HotBank && source == SrcThread) hot_taken++;
      if (source == SrcDma) begin
        dma_line(line, mask);
        for (int unsigned i = 0; i < line_bytes; i++)
          if (mask[i]) dma_byte(job, line, base + i, data[8*i+:8]);
      end else if (job != null && source == SrcThread) begin
        foreign++;
        if (foreign <= 4)
          fail($sformatf("%s write to data memory line %0d inside %s", source == SrcHost ?
                         "host" : "thread", line, job.name));
      end
      for (int unsigned i = 0; i < line_bytes; i++)
        if (mask[i]) begin
          shadow[base+i] = data[8*i+:8];
          known[base+i]  = 1'b1;
        end
    endfunction

    function void dma_byte(gj_dmabuf_job job, int unsigned line, longint addr,
                           byte unsigned value);
      int unsigned row;
      int unsigned offset;
      longint      sys;
      if (job == null) begin
        stray++;
        if (stray <= 4) fail($sformatf("DMA wrote data memory %h outside every transfer", addr));
        return;
      end
      if (job.outbound || !job.local_row(addr, row, offset)) begin
        job_fail(job, $sformatf("DMA wrote data memory %h of %s, not a byte it may write", addr, job.name));
        return;
      end
      if (job.reported)
        job_fail(job, $sformatf("DMA wrote data memory %h of %s after its end was reported (%s, cycle %0d)",
                       addr, job.name, job.report_how, job.report_stamp));
      if (job.stop_line >= 0 && job.line_index(addr) >= job.stop_line)
        job_fail(job, $sformatf("DMA wrote data memory %h of %s at or past the protection stop", addr,
                       job.name));
      if (job.bad_beat.exists(addr))
        job_fail(job, $sformatf("DMA wrote data memory %h of %s from an R beat with an error response",
                       addr, job.name));
      else if (!job.arrival.exists(addr))
        job_fail(job, $sformatf("DMA wrote data memory %h of %s before its R beat arrived", addr, job.name));
      if (value !== job.source[addr])
        job_fail(job, $sformatf("DMA wrote data memory %h of %s: %h, expected %h", addr, job.name, value,
                       job.source[addr]));
      if (job.arrival.exists(addr)) begin
        int unsigned wait_cycles = int'(stamp - job.arrival[addr]);
        if (wait_cycles > job.max_wait) job.max_wait = wait_cycles;
        if (job.line_index(addr) == 0 && wait_cycles > job.first_wait) job.first_wait = wait_cycles;
      end
      job.written[addr] = 1'b1;
      job.last_write    = stamp;
    endfunction

    // Count a DMA line write once, and whether it came after a later line of its row
    function void dma_line(int unsigned line, logic [63:0] mask);
      gj_dmabuf_job job;
      int unsigned  row;
      int unsigned  offset;
      longint       first = -1;
      for (int unsigned i = 0; i < line_bytes; i++)
        if (mask[i]) begin
          first = longint'(line) * line_bytes + i;
          break;
        end
      if (first < 0) return;
      job = local_job(first);
      if (job == null || !job.local_row(first, row, offset)) return;
      job.line_writes++;
      if (job.row_last.exists(int'(row)) && int'(line) < job.row_last[int'(row)])
        job.out_of_order++;
      if (!job.row_last.exists(int'(row)) || int'(line) > job.row_last[int'(row)])
        job.row_last[int'(row)] = int'(line);
    endfunction

    // AXI handshakes at the block's manager port
    function void ar_taken(int unsigned id, logic [39:0] addr, int unsigned len);
      reads[id].push_back('{id: id, addr: addr, len: len, beat: 0, written: 1'b0});
    endfunction

    function longint beat_addr(burst_t burst);
      longint aligned = longint'(burst.addr / bus) * bus;
      return burst.beat == 0 ? longint'(burst.addr) : aligned + longint'(burst.beat) * bus;
    endfunction

    function void r_taken(int unsigned id, logic [1:0] resp, bit last);
      burst_t       burst;
      longint       first;
      longint       lane_base;
      gj_dmabuf_job job;
      if (!reads.exists(id) || reads[id].size() == 0) begin
        fail($sformatf("R beat of ID %0d with no read burst open", id));
        return;
      end
      burst = reads[id][0];
      first = beat_addr(burst);
      lane_base = (first / bus) * bus;
      job = sys_job(first);
      if (job == null || job.outbound || job.channel != id) begin
        fail($sformatf("R beat at %h of ID %0d belongs to no inbound transfer of that channel",
                       first, id));
      end else begin
        job.r_beats++;
        for (longint x = first; x < lane_base + bus; x++) begin
          int unsigned row;
          int unsigned offset;
          if (!job.sys_row(x, row, offset)) continue;
          if (resp == AxiOkay) job.arrival[job.local_of(row, offset)] = stamp;
          else job.bad_beat[job.local_of(row, offset)] = 1'b1;
        end
      end
      if (last != (burst.beat == burst.len))
        fail($sformatf("RLAST %0d on beat %0d of %0d", last, burst.beat, burst.len + 1));
      if (burst.beat == burst.len) void'(reads[id].pop_front());
      else reads[id][0].beat++;
    endfunction

    function void aw_taken(int unsigned id, logic [39:0] addr, int unsigned len);
      writes.push_back('{id: id, addr: addr, len: len, beat: 0, written: 1'b0});
    endfunction

    function void w_taken(bus_data_t data, bus_strb_t strb, bit last);
      int           open = -1;
      longint       first;
      longint       lane_base;
      gj_dmabuf_job job;
      bit           stopped_line = 1'b0;
      foreach (writes[i])
        if (!writes[i].written) begin
          open = i;
          break;
        end
      if (open < 0) begin
        fail("W beat with no write burst open");
        return;
      end
      first = beat_addr(writes[open]);
      lane_base = (first / bus) * bus;
      job = sys_job(first);
      if (job == null || !job.outbound) begin
        fail($sformatf("W beat at %h belongs to no outbound transfer", first));
      end else begin
        job.w_beats++;
        if (job.first_w == 0) job.first_w = stamp;
        job.last_w = stamp;
        if (job.reported)
          job_fail(job, $sformatf("W beat at %h of %s after its end was reported (%s, cycle %0d)", first,
                         job.name, job.report_how, job.report_stamp));
        for (longint x = first; x < lane_base + bus; x++) begin
          int unsigned row;
          int unsigned offset;
          if (job.stop_line >= 0 && job.sys_row(x, row, offset) &&
              job.line_index(job.local_of(row, offset)) >= job.stop_line)
            stopped_line = 1'b1;
        end
        for (int unsigned i = 0; i < bus; i++) begin
          longint      x = lane_base + i;
          int unsigned row;
          int unsigned offset;
          if (!strb[i]) continue;
          if (!job.sys_row(x, row, offset)) begin
            job_fail(job, $sformatf("WSTRB set on system byte %h of %s, outside its rows", x, job.name));
            continue;
          end
          if (stopped_line)
            job_fail(job, $sformatf("WSTRB set on system byte %h of %s, in a beat of a line at or past the protection stop",
                           x, job.name));
          if (data[8*i+:8] !== job.source[x])
            job_fail(job, $sformatf("W byte %h of %s: %h, expected %h", x, job.name, data[8*i+:8],
                           job.source[x]));
          job.strobed[x] = 1'b1;
        end
      end
      if (last != (writes[open].beat == writes[open].len))
        fail($sformatf("WLAST %0d on beat %0d of %0d", last, writes[open].beat,
                       writes[open].len + 1));
      if (writes[open].beat == writes[open].len) writes[open].written = 1'b1;
      else writes[open].beat++;
    endfunction

    function void b_taken(int unsigned id);
      foreach (writes[i])
        if (writes[i].id == id && writes[i].written) begin
          writes.delete(i);
          return;
        end
      fail($sformatf("B response of ID %0d with no written burst of that ID", id));
    endfunction

    function int unsigned open_writes(gj_dmabuf_job job);
      int unsigned count = 0;
      foreach (writes[i])
        if (writes[i].addr >= job.sys_lo() && writes[i].addr < job.sys_hi()) count++;
      return count;
    endfunction

    // Register accesses seen on APB
    function void apb_access(logic [15:0] addr, bit write, logic [31:0] wdata,
                             logic [31:0] rdata);
      int unsigned channel = (addr - RegDmaBase) / 32;
      int unsigned index = (addr - RegDmaBase) % 32 / 4;
      if (addr < RegDmaBase || addr >= RegDmaBase + 16'(32 * DmaChannels)) return;
      foreach (jobs[i]) begin
        gj_dmabuf_job job = jobs[i];
        if (!job.armed || job.channel != channel) continue;
        if (write && index == DmaCtrl && wdata[0] && !job.started) begin
          job.started     = 1'b1;
          job.start_stamp = stamp;
        end
        if (!write && index == DmaStatus && rdata[0] && !job.started) begin
          job.started     = 1'b1;
          job.start_stamp = stamp;
        end
        if (!write && index == DmaStatus && rdata[0]) job.busy_stamp = stamp;
        if (!write && index == DmaStatus && !rdata[0] && job.started && !job.reported)
          report(job, "STATUS read with BUSY low");
      end
    endfunction

    // End of the cycle: event rises report their transfers
    function void end_cycle(logic [MaxThreads-1:0] events);
      for (int unsigned t = 0; t < cfg.threads; t++) begin
        if (!events[t] || events_before[t]) continue;
        foreach (jobs[i]) begin
          gj_dmabuf_job job = jobs[i];
          if (!job.armed || job.evt_thread != int'(t)) continue;
          if (job.event_stamp == 0) job.event_stamp = stamp;
          if (!job.reported) report(job, $sformatf("event_o[%0d] rise", t));
        end
      end
      events_before = events;
      if (hot_count) hot_cycles++;
      stamp++;
    endfunction

    function bit aligned(gj_dmabuf_job job);
      return job.local_addr % line_bytes == job.sys_addr % bus;
    endfunction

    // Everything the transfer moved is at the far side when its end is reported
    function void report(gj_dmabuf_job job, string how);
      int unsigned missing = 0;
      int unsigned wrong = 0;
      int unsigned lines[$];
      longint      first_bad = -1;
      job.reported     = 1'b1;
      job.report_how   = how;
      job.report_stamp = stamp;
      if (job.outbound) begin
        int unsigned open = open_writes(job);
        for (longint x = job.sys_lo(); x < job.sys_hi(); x++) begin
          int unsigned  row;
          int unsigned  offset;
          bit           in_row = job.sys_row(x, row, offset);
          bit           moved = in_row && job.strobed.exists(x);
          bit           in_error = x >= job.error_lo && x <= job.error_hi;
          byte unsigned expected = moved && !in_error ? job.source[x] : job.prior[x];
          if (in_row && !moved && job.ending == EndDone) missing++;
          // With lines and bus words aligned alike, every line before a protection stop is sent
          if (in_row && !moved && job.ending == EndProt && aligned(job) &&
              job.line_index(job.local_of(row, offset)) < job.stop_line)
            missing++;
          if (env.sys_peek(40'(x)) !== expected) begin
            wrong++;
            if (first_bad < 0) first_bad = x;
          end
        end
        if (open != 0)
          fail($sformatf("%s: end reported by %s with %0d write bursts still waiting for B",
                         job.name, how, open));
        if (missing != 0)
          fail($sformatf("%s: end reported by %s before %0d row bytes were sent on W", job.name,
                         how, missing));
        if (wrong != 0)
          fail($sformatf("%s: end reported by %s with %0d system bytes not as moved, the first at %h: %h, expected %h",
                         job.name, how, wrong, first_bad, env.sys_peek(40'(first_bad)),
                         job.strobed.exists(first_bad) ? job.source[first_bad] :
                         job.prior[first_bad]));
      end else begin
        if (reads.exists(job.channel) && reads[job.channel].size() != 0)
          fail($sformatf("%s: end reported by %s with %0d read bursts still open", job.name, how,
                         reads[job.channel].size()));
        for (longint a = job.local_lo(); a < job.local_hi(); a++) begin
          int unsigned  row;
          int unsigned  offset;
          bit           in_row = job.local_row(a, row, offset);
          bit           moved = in_row && job.arrival.exists(a) &&
              (job.stop_line < 0 || job.line_index(a) < job.stop_line);
          byte unsigned expected = moved ? job.source[a] : job.prior[a];
          if (in_row && !job.arrival.exists(a) && job.ending == EndDone) missing++;
          if (in_row && !job.arrival.exists(a) && job.ending == EndProt &&
              job.line_index(a) < job.stop_line)
            missing++;
          if (!known[a] || shadow[a] !== expected) begin
            wrong++;
            if (first_bad < 0) first_bad = a;
            if (lines.size() == 0 || lines[$] != int'(a / line_bytes)) lines.push_back(a / line_bytes);
          end
        end
        if (missing != 0)
          fail($sformatf("%s: end reported by %s before %0d row bytes arrived on R", job.name, how,
                         missing));
        if (wrong != 0)
          fail($sformatf("%s: end reported by %s with %0d bytes of %0d lines not in data memory, the first at %h (line %0d): %h, expected %h",
                         job.name, how, wrong, lines.size(), first_bad, first_bad / line_bytes,
                         shadow[first_bad], job.arrival.exists(first_bad) ?
                         job.source[first_bad] : job.prior[first_bad]));
      end
      $display("dmabuf: %s ended, reported by %s at cycle %0d, %0d cycles after its last %s",
               job.name, how, stamp, stamp - (job.outbound ? job.last_w : job.last_write),
               job.outbound ? "W beat" : "line write");
    endfunction
  endclass

  // Testbench hooks for the watch
  virtual class gj_dmabuf_probe;
    pure virtual function void attach(gj_dmabuf_watch watch);
    pure virtual function void mem_errors(bit enable, bit reads, bit writes, logic [1:0] resp,
                                          logic [39:0] lo, logic [39:0] hi);
    pure virtual function void memory_pace(int unsigned latency_min, int unsigned latency_max,
                                           int unsigned ready_pct);
    pure virtual function bit replay_empty(int unsigned thread);
    pure virtual function int unsigned wait_causes(string what, int unsigned short_count,
                                                   int unsigned mid_count, int unsigned long_count,
                                                   output int unsigned longest);
  endclass

  // Case helpers ------------------------------------------------------------

  function automatic int unsigned line_size(gj_cfg_t cfg);
    return cfg.vec_bits / 8;
  endfunction

  function automatic logic [31:0] upper_half(gj_cfg_t cfg);
    return cfg.dmem_bytes / 2;
  endfunction

  function automatic logic [15:0] err_reg(int unsigned channel, int unsigned index);
    return RegDmaBase + RegErrBase + 16'(16 * channel + 4 * index);
  endfunction

  // Fill both sides and record the far side's bytes before the start
  task automatic prepare(gj_sys_env env, gj_dmabuf_watch watch, gj_dmabuf_job job,
                         int unsigned seed);
    logic [31:0]  x = 32'h2545_f491 ^ (seed * 32'd2654435761);
    byte unsigned fill[$];
    longint       lo = job.local_lo();
    longint       hi = job.local_hi();
    for (longint a = lo; a < hi; a++) begin
      x = x * 32'd1664525 + 32'd1013904223;
      fill.push_back(x[31:24]);
    end
    env.load_data(32'(lo), fill);
    for (longint s = job.sys_lo(); s < job.sys_hi(); s++) begin
      x = x * 32'd1664525 + 32'd1013904223;
      env.sys_poke(40'(s), x[23:16]);
    end
    job.source.delete();
    job.prior.delete();
    if (job.outbound) begin
      for (longint s = job.sys_lo(); s < job.sys_hi(); s++) job.prior[s] = env.sys_peek(40'(s));
      for (int unsigned r = 0; r < job.rows; r++)
        for (int unsigned k = 0; k < job.row_bytes; k++)
          job.source[job.sys_of(r, k)] = fill[job.local_of(r, k)-lo];
    end else begin
      for (longint a = lo; a < hi; a++) job.prior[a] = fill[a-lo];
      for (int unsigned r = 0; r < job.rows; r++)
        for (int unsigned k = 0; k < job.row_bytes; k++)
          job.source[job.local_of(r, k)] = env.sys_peek(40'(job.sys_of(r, k)));
    end
    // The shadow must hold what the host wrote before the transfer starts
    for (longint a = lo; a < hi; a++)
      if (!watch.known[a] || watch.shadow[a] !== fill[a-lo]) begin
        watch.fail($sformatf("%s: data memory %h was not seen written by the host load", job.name,
                             a));
        break;
      end
  endtask

  task automatic program_job(gj_sys_env env, gj_dmabuf_job job);
    int unsigned c = job.channel;
    reg_wr(env, dreg(c, DmaSysLo), job.sys_addr[31:0]);
    reg_wr(env, dreg(c, DmaSysHi), 32'(job.sys_addr[39:32]));
    reg_wr(env, dreg(c, DmaLocal), job.local_addr);
    reg_wr(env, dreg(c, DmaSize), {16'(job.rows), 16'(job.row_bytes)});
    reg_wr(env, dreg(c, DmaSysStride), job.sys_stride);
    reg_wr(env, dreg(c, DmaLocalStride), job.local_stride);
  endtask

  // Arm the watch, enable the event and start over APB. A restart on an unchanged descriptor
  // can leave the descriptor out, so that only the CTRL write separates the two transfers.
  task automatic start_job(gj_sys_env env, gj_dmabuf_watch watch, gj_dmabuf_job job,
                           bit write_descriptor = 1'b1);
    bit event_enable = job.evt_thread >= 0;
    if (event_enable) begin
      reg_wr(env, treg(job.evt_thread, RegSysCause), 32'hffff_ff00);
      reg_wr(env, treg(job.evt_thread, RegSysEnable), 32'(1) << (8 + job.channel));
    end
    if (write_descriptor) program_job(env, job);
    job.armed = 1'b1;
    watch.add(job);
    reg_wr(env, dreg(job.channel, DmaCtrl), job.ctrl(event_enable) | DmaStart);
    $display("dmabuf: start %s", job.describe());
  endtask

  // Poll STATUS until BUSY falls, then check the outcome and the event
  task automatic finish_job(gj_sys_env env, gj_dmabuf_watch watch, gj_dmabuf_job job,
                            output logic [31:0] status);
    longint unsigned start = env.now();
    logic [31:0]     expected;
    logic [31:0]     cause;
    do begin
      env.clocks(8);
      reg_rd(env, dreg(job.channel, DmaStatus), status);
    end while (status[0] && env.now() - start < WaitReportLimit);
    if (status[0]) begin
      env.fail($sformatf("%s: still busy after %0d cycles", job.name, WaitReportLimit));
      return;
    end
    case (job.ending)
      EndDone: expected = 32'h2;
      EndAbort: expected = 32'h10;
      default: expected = 32'h4;
    endcase
    if (status != expected)
      env.fail($sformatf("%s: STATUS %h, expected %h", job.name, status, expected));
    if (!job.reported)
      env.fail($sformatf("%s: BUSY fell and the watch saw no report", job.name));
    if (job.evt_thread >= 0) begin
      env.clocks(2);
      reg_rd(env, treg(job.evt_thread, RegSysCause), cause);
      if (!cause[8+job.channel])
        env.fail($sformatf("%s: SYS_CAUSE of thread %0d is %h, the channel's event is missing",
                           job.name, job.evt_thread, cause));
      if (job.event_stamp == 0)
        env.fail($sformatf("%s: event_o[%0d] never rose", job.name, job.evt_thread));
      reg_wr(env, treg(job.evt_thread, RegSysCause), 32'(1) << (8 + job.channel));
    end
    $display("dmabuf: %s, STATUS %h, %0d lines, %0d R beats, %0d W beats, longest line wait %0d cycles, %0d line writes out of order",
             job.name, status, job.total_lines(), job.r_beats, job.w_beats, job.max_wait,
             job.out_of_order);
  endtask

  // Host read-back of the local extent against the shadow, which checks the shadow itself
  task automatic check_shadow(gj_sys_env env, gj_dmabuf_watch watch, gj_dmabuf_job job);
    byte unsigned back[$];
    int unsigned  bad = 0;
    longint       lo = job.local_lo();
    env.read_data(32'(lo), int'(job.local_hi() - lo), back);
    foreach (back[k])
      if (!watch.known[lo+k] || back[k] !== watch.shadow[lo+k]) begin
        bad++;
        if (bad <= 4)
          env.fail($sformatf("%s: data memory %h reads %h, the bank writes left %h", job.name,
                             lo + k, back[k], watch.shadow[lo+k]));
      end
  endtask

  // The whole outcome at the end of a transfer
  task automatic close_job(gj_sys_env env, gj_dmabuf_watch watch, gj_dmabuf_job job);
    logic [31:0] status;
    finish_job(env, watch, job, status);
    check_shadow(env, watch, job);
  endtask

  task automatic expect_error_regs(gj_sys_env env, gj_dmabuf_job job, int unsigned cause,
                                   logic [39:0] addr);
    logic [31:0] seen_cause;
    logic [31:0] seen_lo;
    logic [31:0] seen_hi;
    reg_rd(env, err_reg(job.channel, 0), seen_cause);
    reg_rd(env, err_reg(job.channel, 1), seen_lo);
    reg_rd(env, err_reg(job.channel, 2), seen_hi);
    $display("dmabuf: %s, ERR_CAUSE %0d, ERR_ADDR %h_%h", job.name, seen_cause, seen_hi[7:0],
             seen_lo);
    if (seen_cause != cause || {seen_hi[7:0], seen_lo} !== addr)
      env.fail($sformatf("%s: ERR_CAUSE %0d ERR_ADDR %h, expected %0d and %h", job.name,
                         seen_cause, {seen_hi[7:0], seen_lo}, cause, addr));
  endtask

  // Threads --------------------------------------------------------------------

  // Vector stores on both memory slots to the hot bank's lines of the thread's own area
  function automatic gj_program hot_program(gj_cfg_t cfg, int unsigned thread,
                                            int unsigned rounds);
    gj_program   prog = new(code_base(thread));
    int unsigned vb = line_size(cfg);
    logic [31:0] base = thread * HotSpan;
    int unsigned at;
    zero_scalars(prog);
    for (int unsigned v = 1; v <= 8; v++) begin
      void'(prog.bundle('{s_movi(1, int'(97 * v + 13 * thread))}));
      void'(prog.bundle('{v_alu(ValSplat, v, 1)}));
    end
    prog.load_const(30, {16'(128 * vb / 4), 16'(8 * vb)});
    void'(prog.bundle('{m_mmov(0, 30)}));
    void'(prog.bundle('{m_mmov(1, 30)}));
    set_areg(prog, 0, base + HotBank * vb);
    set_areg(prog, 1, base + (64 + HotBank) * vb);
    prog.load_const(2, rounds);
    at = prog.bundle('{c_loop(0, 2, 0)});
    for (int unsigned b = 0; b < 4; b++)
    void'(prog.bundle(
        '{m_post(MemStvp, 1 + 2 * b, 0, AmodCircular, SlotM0),
          m_post(MemStvp, 2 + 2 * b, 1, AmodCircular, SlotM1)}
    ));
    close_loop(prog, at, 0, 2);
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Hot threads keep the hot bank taken in every cycle until halted by the host
  task automatic hot_start(gj_sys_env env, logic [MaxThreads-1:0] mask);
    gj_run run = new();
    for (int unsigned t = 0; t < env.cfg.threads; t++)
      if (mask[t]) run.add(t, hot_program(env.cfg, t, 60000));
    load_run(env, run);
    start_run(env, run);
    env.clocks(100);
  endtask

  task automatic hot_stop(gj_sys_env env, logic [MaxThreads-1:0] mask, string what);
    bit reached;
    for (int unsigned t = 0; t < env.cfg.threads; t++) begin
      int unsigned state;
      int unsigned reason;
      int unsigned cause;
      if (!mask[t]) continue;
      thread_status(env, t, state, reason, cause);
      if (state != StateRunning)
        env.fail($sformatf("%s: hot thread %0d in state %0d reason %0d before its halt, so the bank was not held",
                           what, t, state, reason));
      run_cmd(env, t, RunHalt);
    end
    for (int unsigned t = 0; t < env.cfg.threads; t++)
      if (mask[t]) wait_state(env, t, StateHalted, 4000, reached);
  endtask

  function automatic logic [MaxThreads-1:0] all_threads(gj_cfg_t cfg);
    return MaxThreads'((1 << cfg.threads) - 1);
  endfunction

  task automatic hot_window(gj_dmabuf_watch watch, bit on);
    if (on) begin
      watch.hot_cycles = 0;
      watch.hot_taken  = 0;
    end
    watch.hot_count = on;
  endtask

  // Share of cycles in which thread stores took the hot bank
  function automatic real hot_share(gj_dmabuf_watch watch);
    return watch.hot_cycles == 0 ? 0.0 : real'(watch.hot_taken) / real'(watch.hot_cycles);
  endfunction

  task automatic check_hot(gj_sys_env env, gj_dmabuf_watch watch, string what);
    real share = hot_share(watch);
    $display("dmabuf: %s, thread stores took bank %0d in %0d of %0d cycles (%.1f%%)", what,
             HotBank, watch.hot_taken, watch.hot_cycles, 100.0 * share);
    if (share < HotShareFloor)
      env.fail($sformatf("%s: thread stores took bank %0d in %.1f%% of cycles, under %.0f%%, so the bank was not kept busy",
                         what, HotBank, 100.0 * share, 100.0 * HotShareFloor));
  endtask

  // Layout: local rows in the upper half, system rows 1 MiB apart per slot
  function automatic logic [39:0] sys_slot(int unsigned slot, int unsigned offset = 0);
    return 40'h00_0100_0000 + 40'(32'h10_0000 * slot + offset);
  endfunction

  function automatic logic [31:0] local_slot(gj_cfg_t cfg, int unsigned slot,
                                             int unsigned offset = 0);
    return upper_half(cfg) + 32'(cfg.dmem_bytes / 16 * slot) + offset;
  endfunction

  // RC-6: the first line held behind the hot bank ---------------------------

  function automatic gj_dmabuf_job held_job(gj_cfg_t cfg, string name, int unsigned channel,
                                            bit outbound, int unsigned slot, int unsigned rows,
                                            int unsigned local_offset, int unsigned sys_offset,
                                            int unsigned lines);
    int unsigned   vb = line_size(cfg);
    gj_dmabuf_job job = new(name, cfg, channel, outbound, sys_slot(slot, sys_offset),
                            local_slot(cfg, slot, local_offset), lines * vb, rows, 32'h1000,
                            16 * vb);
    return job;
  endfunction

  task automatic first_line_cases(gj_sys_env env, gj_dmabuf_watch watch, int unsigned seed);
    gj_cfg_t      cfg = env.cfg;
    int unsigned  threads = cfg.threads;
    gj_dmabuf_job cases[$];
    cases.push_back(held_job(cfg, "inbound row of 8 lines, first line on the hot bank", 1, 1'b0,
                             0, 1, 0, 0, 8));
    cases.push_back(held_job(cfg, "inbound rows of 8 lines, each first line on the hot bank", 2,
                             1'b0, 1, 4, 0, 0, 8));
    cases.push_back(held_job(cfg, "inbound unaligned row, partial first line on the hot bank", 3,
                             1'b0, 2, 2, 4, 36, 8));
    cases.push_back(held_job(cfg, "outbound row of 8 lines, first line on the hot bank", 4, 1'b1,
                             3, 1, 0, 0, 8));
    cases.push_back(held_job(cfg, "outbound unaligned rows, partial first line on the hot bank",
                             5, 1'b1, 4, 2, 8, 52, 8));
    hot_start(env, all_threads(cfg));
    foreach (cases[i]) begin
      gj_dmabuf_job job = cases[i];
      job.evt_thread = i % threads;
      prepare(env, watch, job, seed + i);
      hot_window(watch, 1'b1);
      start_job(env, watch, job);
      close_job(env, watch, job);
      hot_window(watch, 1'b0);
      check_hot(env, watch, job.name);

      // The busy bank must have held the first line for at least its lost cycles
      if (!job.outbound) begin
        $display("dmabuf: %s, first line written %0d cycles after its data arrived",
                 job.name, job.first_wait);
        if (job.first_wait < HeldFloor)
          env.fail($sformatf("%s: first line written %0d cycles after its data, under %0d, so it was not held",
                             job.name, job.first_wait, HeldFloor));
      end
    end
    hot_stop(env, all_threads(cfg), "first line cases");
    watch.drop_all();
  endtask

  // RC-6 with a stop: an error response or a protection miss, with traffic behind ---

  task automatic error_stop_cases(gj_sys_env env, gj_dmabuf_probe probe, gj_dmabuf_watch watch,
                                  int unsigned seed);
    gj_cfg_t      cfg = env.cfg;
    gj_dmabuf_job job;
    gj_dmabuf_job other;
    logic [39:0]  error_word;
    hot_start(env, all_threads(cfg));
    for (int unsigned round = 0; round < 2; round++) begin
      bit outbound = round == 1;
      job = held_job(cfg, outbound ? "outbound rows with a write error response" :
                     "inbound rows with a read error response", 1 + round, outbound, round, 2,
                     0, 0, 8);
      job.max_len    = 3;
      job.ending     = EndError;
      job.evt_thread = 0;
      // Error on the sixth bus word of row 0, in the second burst
      error_word     = job.sys_addr + 40'(5 * (cfg.axi_data_bits / 8));
      if (outbound) begin
        job.error_lo = error_word;
        job.error_hi = error_word + 40'(cfg.axi_data_bits / 8 - 1);
      end
      other = held_job(cfg, "transfer beside the error", 6, !outbound, 5 + round, 3, 4, 12, 12);
      other.evt_thread = cfg.threads - 1;
      prepare(env, watch, job, seed + 10 * round);
      prepare(env, watch, other, seed + 10 * round + 1);
      probe.mem_errors(1'b1, !outbound, outbound, AxiSlvErr, error_word,
                       error_word + 40'(cfg.axi_data_bits / 8 - 1));
      start_job(env, watch, other);
      env.clocks(20);
      start_job(env, watch, job);
      close_job(env, watch, job);
      expect_error_regs(env, job, outbound ? 3 : 1, job.sys_addr + 40'(4 * cfg.axi_data_bits / 8));
      close_job(env, watch, other);
      probe.mem_errors(1'b0, 1'b1, 1'b1, AxiSlvErr, 0, 0);
      watch.drop_all();
    end
    hot_stop(env, all_threads(cfg), "error cases");
  endtask

  // Thread programs that start channels by MTCR
  function automatic void add_mtcr(gj_program prog, gj_dmabuf_job job);
    int unsigned base = CrDmaBase + 8 * job.channel;
    mtcr_const(prog, base + DmaSysLo, job.sys_addr[31:0]);
    mtcr_const(prog, base + DmaSysHi, 32'(job.sys_addr[39:32]));
    mtcr_const(prog, base + DmaLocal, job.local_addr);
    mtcr_const(prog, base + DmaSize, {16'(job.rows), 16'(job.row_bytes)});
    mtcr_const(prog, base + DmaSysStride, job.sys_stride);
    mtcr_const(prog, base + DmaLocalStride, job.local_stride);
    mtcr_const(prog, base + DmaCtrl, job.ctrl(job.evt_thread >= 0) | DmaStart);
  endfunction

  function automatic void spin_halt(gj_program prog, int unsigned spin);
    if (spin != 0) begin
      int unsigned at;
      prog.load_const(2, spin);
      at = prog.bundle('{c_loop(0, 2, 0)});
      nops(prog, 3);
      close_loop(prog, at, 0, 2);
    end
    nops(prog, 2);
    void'(prog.bundle('{c_halt()}));
  endfunction

  function automatic gj_program mtcr_program(gj_cfg_t cfg, int unsigned thread, gj_dmabuf_job job,
                                             int unsigned spin = 0);
    gj_program prog = new(code_base(thread));
    add_mtcr(prog, job);
    spin_halt(prog, spin);
    return prog;
  endfunction

  // Start a job by MTCR from its thread, armed in the watch before the thread runs
  task automatic start_by_thread(gj_sys_env env, gj_dmabuf_watch watch, gj_dmabuf_job job,
                                 gj_program prog);
    gj_run run = new();
    bit    reached;
    logic [31:0] status;
    if (job.evt_thread >= 0) begin
      reg_wr(env, treg(job.evt_thread, RegSysCause), 32'hffff_ff00);
      reg_wr(env, treg(job.evt_thread, RegSysEnable), 32'(1) << (8 + job.channel));
    end
    run.add(job.by_thread, prog);
    load_run(env, run);
    job.armed = 1'b1;
    watch.add(job);
    start_run(env, run);
    $display("dmabuf: thread %0d starts %s", job.by_thread, job.describe());
    // The first STATUS read with BUSY high marks the start for the watch
    for (int unsigned poll = 0; poll < 400; poll++) begin
      reg_rd(env, dreg(job.channel, DmaStatus), status);
      if (status[0] || job.reported) break;
    end
    if (!job.started) env.fail($sformatf("%s: never seen busy after the thread's MTCR", job.name));
  endtask

  task automatic prot_stop_cases(gj_sys_env env, gj_dmabuf_watch watch, int unsigned seed);
    gj_cfg_t      cfg = env.cfg;
    int unsigned  vb = line_size(cfg);
    int unsigned  guard = cfg.threads - 1;
    logic [MaxThreads-1:0] hot = all_threads(cfg) & ~(MaxThreads'(1) << guard);
    int unsigned  stop_line = 5;
    gj_dmabuf_job job;
    gj_dmabuf_job other;
    gj_region_t   regions[NumRegions];
    gj_region_t   open_set[NumRegions];
    hot_start(env, hot);
    for (int unsigned round = 0; round < 2; round++) begin
      bit outbound = round == 1;
      job = held_job(cfg, outbound ? "outbound rows stopped by protection" :
                     "inbound rows stopped by protection", 3 + round, outbound, round, 2, 0, 0,
                     8);
      job.ending     = EndProt;
      job.stop_line  = stop_line;
      job.evt_thread = guard;
      job.by_thread  = guard;
      other = held_job(cfg, "transfer beside the protection stop", 7, !outbound, 5 + round, 3,
                       8, 28, 12);
      prepare(env, watch, job, seed + 20 * round);
      prepare(env, watch, other, seed + 20 * round + 1);

      // The guard thread may write or read the transfer's first lines only
      foreach (regions[r]) regions[r] = '0;
      regions[0] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b0, base: job.local_addr,
                     limit: job.local_addr + stop_line * vb - 1};
      regions[1] = '{enable: 1'b1, read: 1'b0, write: 1'b0, exec: 1'b1, base: code_base(guard),
                     limit: code_base(guard) + 32'h3fff};
      write_regions(env, guard, regions);
      start_job(env, watch, other);
      env.clocks(20);
      start_by_thread(env, watch, job, mtcr_program(cfg, guard, job));
      close_job(env, watch, job);
      expect_error_regs(env, job, outbound ? 5 : 6, 40'(job.local_addr + stop_line * vb));
      close_job(env, watch, other);
      foreach (open_set[r]) open_set[r] = '0;
      open_set[0] = '{enable: 1'b1, read: 1'b1, write: 1'b1, exec: 1'b1, base: 32'h0,
                      limit: 32'hffff_ffff};
      write_regions(env, guard, open_set);
      watch.drop_all();
    end
    hot_stop(env, hot, "protection cases");
  endtask

  // RC-7: one bank taken every cycle -------------------------------------------

  // Channel A's rows fill banks 1 to 7 only, channel B's rows need the hot bank once a row
  task automatic starve_inbound(gj_sys_env env, gj_dmabuf_watch watch, int unsigned seed);
    gj_cfg_t      cfg = env.cfg;
    int unsigned  vb = line_size(cfg);
    gj_dmabuf_job avoid = new("channel A, rows on banks 1 to 7", cfg, 2, 1'b0, sys_slot(0),
                              local_slot(cfg, 0, vb), 7 * vb, 64, 32'h1000, 8 * vb);
    gj_dmabuf_job needs = new("channel B, a line of each row on the hot bank", cfg, 5, 1'b0,
                              sys_slot(2), local_slot(cfg, 6), 8 * vb, 8, 32'h1000, 16 * vb);
    logic [31:0]  status;
    avoid.max_len    = 6;
    avoid.evt_thread = 0;
    needs.evt_thread = cfg.threads - 1;
    prepare(env, watch, avoid, seed);
    prepare(env, watch, needs, seed + 1);
    hot_start(env, all_threads(cfg));
    hot_window(watch, 1'b1);
    start_job(env, watch, avoid);
    env.clocks(150);
    start_job(env, watch, needs);
    finish_job(env, watch, needs, status);
    reg_rd(env, dreg(avoid.channel, DmaStatus), status);
    if (!status[0])
      env.fail($sformatf("%s ended before %s, so the contention missed its overlap", avoid.name,
                         needs.name));
    finish_job(env, watch, avoid, status);
    hot_window(watch, 1'b0);
    check_hot(env, watch, "starved inbound line");
    hot_stop(env, all_threads(cfg), "starved inbound line");
    check_shadow(env, watch, avoid);
    check_shadow(env, watch, needs);
    $display("dmabuf: %s waited at most %0d cycles from its R beat to its bank write, bound %0d",
             needs.name, needs.max_wait, LineWaitBound);
    if (needs.max_wait > LineWaitBound)
      env.fail($sformatf("%s: a line waited %0d cycles for its bank, the one-in-four guarantee bounds it at %0d",
                         needs.name, needs.max_wait, LineWaitBound));
    if (avoid.max_wait > LineWaitBound)
      env.fail($sformatf("%s: a line waited %0d cycles for its bank, the bound is %0d",
                         avoid.name, avoid.max_wait, LineWaitBound));
    watch.drop_all();
  endtask

  // W beats busy on an outbound transfer of long bursts, alone and with the hot bank taken
  task automatic starve_outbound(gj_sys_env env, gj_dmabuf_probe probe, gj_dmabuf_watch watch,
                                 int unsigned seed);
    gj_cfg_t     cfg = env.cfg;
    int unsigned bus = cfg.axi_data_bits / 8;
    logic [31:0] status;
    real         busy[2];
    probe.memory_pace(20, 200, 100);
    for (int unsigned round = 0; round < 2; round++) begin
      bit           hot = round == 1;
      gj_dmabuf_job job = new(hot ? "outbound rows with the hot bank taken" :
                              "outbound rows alone", cfg, 3 + round, 1'b1, sys_slot(round),
                              local_slot(cfg, 0), 64 * bus, 8, 128 * bus, 64 * bus);
      job.max_len    = 63;
      job.evt_thread = 0;
      prepare(env, watch, job, seed + round);
      if (hot) hot_start(env, all_threads(cfg));
      hot_window(watch, 1'b1);
      start_job(env, watch, job);
      finish_job(env, watch, job, status);
      hot_window(watch, 1'b0);
      if (hot) begin
        check_hot(env, watch, job.name);
        hot_stop(env, all_threads(cfg), job.name);
      end
      busy[round] = job.last_w > job.first_w ?
          real'(job.w_beats) / real'(job.last_w - job.first_w + 1) : 0.0;
      $display("dmabuf: %s, %0d W beats over %0d cycles, %.1f%% busy", job.name, job.w_beats,
               job.last_w - job.first_w + 1, 100.0 * busy[round]);
      if (busy[round] < BusyTarget)
        env.fail($sformatf("%s: W beats %.1f%% busy, the target is %.0f%%", job.name,
                           100.0 * busy[round], 100.0 * BusyTarget));
      watch.drop_all();
    end
  endtask

  // Random traffic: both directions at once with partial row edges ----------

  function automatic gj_dmabuf_job random_job(gj_cfg_t cfg, string name, int unsigned channel,
                                              bit outbound, int unsigned slot,
                                              ref logic [31:0] state);
    int unsigned  vb = line_size(cfg);
    int unsigned  row_bytes;
    int unsigned  rows;
    int unsigned  local_offset;
    int unsigned  sys_offset;
    int unsigned  local_stride;
    int unsigned  sys_stride;
    int unsigned  lens[4] = '{1, 3, 7, 15};
    gj_dmabuf_job job;
    state        = state * 32'd1664525 + 32'd1013904223;
    row_bytes    = 4 * (1 + state[31:16] % (6 * vb / 4));
    state        = state * 32'd1664525 + 32'd1013904223;
    rows         = 1 + state[31:16] % 6;
    local_offset = 4 * (state[15:8] % (vb / 4));
    sys_offset   = 4 * (state[7:0] % 64);
    state        = state * 32'd1664525 + 32'd1013904223;
    local_stride = ((row_bytes + 2 * vb) / 4 + state[31:24] % 16) * 4;
    sys_stride   = state[8] ? 32'h1000 : ((row_bytes + 64) / 4 + state[23:16] % 64) * 4;
    job = new(name, cfg, channel, outbound, sys_slot(slot, sys_offset),
              local_slot(cfg, slot, local_offset), row_bytes, rows, sys_stride, local_stride);
    job.max_len = lens[state[5:4]];
    return job;
  endfunction

  task automatic random_traffic(gj_sys_env env, gj_dmabuf_watch watch, int unsigned seed,
                                int unsigned rounds);
    gj_cfg_t         cfg = env.cfg;
    int unsigned     threads = cfg.threads;
    int unsigned     repeats = 10000 / (32 * cfg.threads);
    logic [31:0]     state = 32'h6a09_e667 ^ (seed * 32'd2246822519);
    gj_run           run = new();
    gj_dmabuf_job    jobs[$];
    int unsigned     out_of_order = 0;
    int unsigned     longest = 0;
    logic [31:0]     conflicts;

    // Transfers of every round on their own slots, filled before the threads start
    for (int unsigned round = 0; round < rounds; round++)
      for (int unsigned k = 0; k < 4; k++) begin
        bit           outbound = k >= 2;
        gj_dmabuf_job job = random_job(cfg, $sformatf("round %0d %s transfer %0d", round,
                                                       outbound ? "outbound" : "inbound", k % 2),
                                       (2 * round + k) % DmaChannels, outbound,
                                       (4 * round + k) % 8, state);
        job.evt_thread = k < threads ? int'(k) : -1;
        prepare(env, watch, job, seed + 4 * round + k);
        jobs.push_back(job);
      end

    // Random vector loads and stores of every thread in the lower half
    for (int unsigned t = 0; t < threads; t++) begin
      run.add(t, gj_kernels_pkg::replay_program(t, seed, repeats));
      // Cover every byte a load can reach, so that no load reads memory the model never saw
      run.image.add_random(t * 32'h8000, 32'h4100, seed * 16 + t);
    end
    run.model_all(cfg);
    load_run(env, run);
    reg_wr(env, RegPerfCtrl, 32'h1);
    start_run(env, run);

    for (int unsigned round = 0; round < rounds; round++) begin
      $display("dmabuf: random round %0d", round);
      for (int unsigned k = 0; k < 4; k++) start_job(env, watch, jobs[4*round+k]);
      for (int unsigned k = 0; k < 4; k++) begin
        gj_dmabuf_job job = jobs[4*round+k];
        close_job(env, watch, job);
        out_of_order += job.out_of_order;
        if (job.max_wait > longest) longest = job.max_wait;
        watch.drop(job);
      end
    end
    for (int unsigned t = 0; t < threads; t++) begin
      int unsigned state_now;
      int unsigned reason;
      int unsigned cause;
      thread_status(env, t, state_now, reason, cause);
      if (state_now == StateHalted)
        env.fail($sformatf("thread %0d halted before the transfers ended, so their traffic did not cover them",
                           t));
    end
    wait_halted(env, run.mask, 400000);
    reg_rd(env, RegBankConflicts, conflicts);
    $display("dmabuf: random traffic, %0d bank conflicts, longest line wait %0d cycles, %0d line writes out of row order",
             conflicts, longest, out_of_order);
    if (conflicts == 0) env.fail("no bank conflict, so the threads made no contention");
    foreach (run.models[t]) begin
      if (run.models[t] == null) continue;
      expect_halt(env, t, ReasonHaltOp, 0, $sformatf("thread %0d", t));
      void'(compare_thread(env, t, run.models[t]));
      compare_memory(env, run.models[t], t * 32'h8000, t * 32'h8000 + 32'h4100, run.image);
    end
  endtask

  // Resets and abort with lines held ------------------------------------------

  // Wait until the watch sees arrived lines not yet written, within a limit
  task automatic wait_held(gj_sys_env env, gj_dmabuf_watch watch, gj_dmabuf_job job,
                           int unsigned limit, output int unsigned held);
    held = 0;
    for (int unsigned k = 0; k < limit; k++) begin
      held = watch.held_lines(job);
      if (held != 0 && job.r_beats > 4) return;
      env.clocks(1);
    end
  endtask

  task automatic wait_w(gj_sys_env env, gj_dmabuf_job job, int unsigned beats,
                        int unsigned limit);
    for (int unsigned k = 0; k < limit && job.w_beats < beats; k++) env.clocks(1);
  endtask

  // A fresh transfer after the stop must complete exactly
  task automatic fresh_pair(gj_sys_env env, gj_dmabuf_watch watch, string what, int unsigned seed);
    gj_cfg_t      cfg = env.cfg;
    gj_dmabuf_job in_job = held_job(cfg, {"inbound after ", what}, 0, 1'b0, 6, 3, 4, 20, 10);
    gj_dmabuf_job out_job = held_job(cfg, {"outbound after ", what}, 1, 1'b1, 7, 3, 12, 44, 10);
    in_job.evt_thread  = 0;
    out_job.evt_thread = cfg.threads - 1;
    prepare(env, watch, in_job, seed);
    prepare(env, watch, out_job, seed + 1);
    start_job(env, watch, in_job);
    start_job(env, watch, out_job);
    close_job(env, watch, in_job);
    close_job(env, watch, out_job);
    watch.drop_all();
  endtask

  task automatic abort_cases(gj_sys_env env, gj_dmabuf_probe probe, gj_dmabuf_watch watch,
                             int unsigned seed);
    gj_cfg_t cfg = env.cfg;
    hot_start(env, all_threads(cfg));
    for (int unsigned round = 0; round < 2; round++) begin
      bit           outbound = round == 1;
      gj_dmabuf_job job = held_job(cfg, outbound ? "outbound channel aborted" :
                                   "inbound channel aborted", 2 + round, outbound, round, 12, 4,
                                   24, 9);
      gj_dmabuf_job again;
      int unsigned  held;
      job.ending     = EndAbort;
      job.evt_thread = 0;
      prepare(env, watch, job, seed + round);
      start_job(env, watch, job);
      if (outbound) begin
        // Lines read ahead of W are not seen at the ports, so abort after the first W beats
        held = 0;
        wait_w(env, job, 4, 4000);
      end else begin
        wait_held(env, watch, job, 4000, held);
      end
      reg_wr(env, dreg(job.channel, DmaCtrl), DmaAbortBit);
      $display("dmabuf: %s with %0d lines held at the abort, %0d R and %0d W beats so far",
               job.name, held, job.r_beats, job.w_beats);
      close_job(env, watch, job);
      watch.drop(job);

      // The same channel again, to its end
      again = held_job(cfg, {job.name, ", restarted"}, job.channel, outbound, 2 + round, 3, 8, 8,
                       9);
      again.evt_thread = 0;
      prepare(env, watch, again, seed + round + 5);
      start_job(env, watch, again);
      close_job(env, watch, again);
      watch.drop_all();
    end
    fresh_pair(env, watch, "the aborts", seed + 9);
    hot_stop(env, all_threads(cfg), "abort cases");
  endtask

  // Soft reset of the thread that started both channels, while lines are held
  task automatic soft_reset_case(gj_sys_env env, gj_dmabuf_watch watch, int unsigned seed);
    gj_cfg_t      cfg = env.cfg;
    int unsigned  owner = cfg.threads - 1;
    logic [MaxThreads-1:0] hot = all_threads(cfg) & ~(MaxThreads'(1) << owner);
    gj_dmabuf_job in_job = held_job(cfg, "inbound started by the reset thread", 4, 1'b0, 0, 12,
                                    8, 40, 9);
    gj_dmabuf_job out_job = held_job(cfg, "outbound started by the reset thread", 6, 1'b1, 1, 24,
                                     16, 4, 9);
    gj_program    prog;
    int unsigned  held;
    bit           reached;
    logic [31:0]  status;
    in_job.evt_thread  = owner;
    in_job.by_thread   = owner;
    out_job.by_thread  = owner;
    prepare(env, watch, in_job, seed);
    prepare(env, watch, out_job, seed + 1);
    hot_start(env, hot);

    // The thread starts the inbound channel, waits on a semaphore the host holds, starts the
    // outbound channel and spins until the reset
    reg_expect(env, RegSemBase + 4 * SoftResetSem, 0, "semaphore taken by the host");
    prog = new(code_base(owner));
    add_mtcr(prog, in_job);
    void'(prog.bundle('{c_imm(CopSemtake, SoftResetSem)}));
    add_mtcr(prog, out_job);
    spin_halt(prog, 30000);
    out_job.armed = 1'b1;
    watch.add(out_job);
    start_by_thread(env, watch, in_job, prog);
    wait_held(env, watch, in_job, 4000, held);
    reg_wr(env, RegSemBase + 4 * SoftResetSem, 0);
    for (int unsigned poll = 0; poll < 100 && !out_job.started; poll++)
      reg_rd(env, dreg(out_job.channel, DmaStatus), status);
    if (!out_job.started) env.fail($sformatf("%s: never seen busy", out_job.name));
    wait_w(env, out_job, 8, 4000);
    held = watch.held_lines(in_job);
    run_cmd(env, owner, RunSoftReset);
    $display("dmabuf: soft reset of thread %0d with %0d lines held, %0d R and %0d W beats so far",
             owner, held, in_job.r_beats, out_job.w_beats);
    wait_state(env, owner, StateHalted, 2000, reached);
    expect_halt(env, owner, ReasonSoftReset, 0, "soft reset beside the DMA");
    reg_rd(env, dreg(in_job.channel, DmaStatus), status);
    if (!status[0]) env.fail("the inbound channel ended before the soft reset took effect");
    close_job(env, watch, in_job);
    close_job(env, watch, out_job);
    watch.drop_all();
    fresh_pair(env, watch, "the soft reset", seed + 3);
    hot_stop(env, hot, "soft reset case");
  endtask

  // Block reset with both directions running and lines held
  task automatic block_reset_case(gj_sys_env env, gj_dmabuf_watch watch, int unsigned seed);
    gj_cfg_t      cfg = env.cfg;
    gj_dmabuf_job in_job = held_job(cfg, "inbound cut by block reset", 2, 1'b0, 0, 12, 4, 16, 9);
    gj_dmabuf_job out_job = held_job(cfg, "outbound cut by block reset", 3, 1'b1, 1, 24, 0, 0, 9);
    int unsigned  held;
    prepare(env, watch, in_job, seed);
    prepare(env, watch, out_job, seed + 1);
    hot_start(env, all_threads(cfg));
    start_job(env, watch, in_job);
    wait_held(env, watch, in_job, 4000, held);
    start_job(env, watch, out_job);
    wait_w(env, out_job, 8, 4000);
    held = watch.held_lines(in_job);
    $display("dmabuf: block reset with %0d lines held, %0d R and %0d W beats so far", held,
             in_job.r_beats, out_job.w_beats);
    env.set_reset(1'b1);
    env.abandon();
    watch.drop_all();
    env.clocks(8);
    env.set_reset(1'b0);
    env.clocks(40);
    if (watch.stray != 0) env.fail("the DMA wrote the data memory after the block reset");
    if (env.events() != 0) env.fail($sformatf("event_o %b after the block reset", env.events()));
    for (int unsigned c = 0; c < DmaChannels; c++)
      reg_expect(env, dreg(c, DmaStatus), 0, "DMA STATUS after the block reset");
    hot_start(env, all_threads(cfg));
    fresh_pair(env, watch, "the block reset", seed + 3);
    hot_stop(env, all_threads(cfg), "block reset case");
  endtask

  // Replay tail: random vector traffic of every thread beside restarted transfers ------------

  localparam int unsigned TailRounds = 40;
  localparam int unsigned TailBody = 16;
  localparam int unsigned TailRows = 4;
  localparam int unsigned TailRowBeats = 64;
  localparam int unsigned TailMaxLen = 63;
  localparam int unsigned TailStorePercent = 40;
  localparam int unsigned TailShortPercent = 99;
  localparam int unsigned TailCycleLimit = 200000;
  localparam int unsigned TailRestartLimit = 30;
  localparam int unsigned TailDrainLimit = 2000;

  // Each thread owns one sixteenth of the data memory: 16 KiB large, 8 KiB small
  function automatic int unsigned tail_area(gj_cfg_t cfg);
    return cfg.dmem_bytes / 16;
  endfunction

  // One bundle of the loop body: M0 loads Vv on A6, M1 loads or stores Vw on A7, V2 adds
  typedef struct {
    int unsigned v;
    int unsigned w;
    int unsigned d;
    bit          store;
  } tail_bundle_t;

  // A thread's traffic: its area, both buffers' start and modifier, and the loop body
  typedef struct {
    logic [31:0]  base;
    logic [31:0]  up_addr;
    logic [31:0]  up_mod;
    logic [31:0]  down_addr;
    logic [31:0]  down_mod;
    tail_bundle_t body[TailBody];
  } tail_draw_t;

  // Filed draws 0 and 1 are of the large build and draw 2 of the small build. Thread 0's area
  // wraps over the top of the data memory in each, and the threads the small build lacks hold
  // zeros. A body entry v/Lw>d loads Vv on A6, loads (L) or stores (S) Vw on A7, and adds them
  // into Vd.
  localparam int unsigned FiledDraws = 3;
  localparam bit FiledSmall[FiledDraws] = '{1'b0, 1'b0, 1'b1};
  localparam logic [31:0] FiledUpAddr[FiledDraws][MaxThreads] = '{
      '{32'h0003_ed30, 32'h0001_07ac, 32'h0001_82b4, 32'h0002_0ccc},
      '{32'h0003_e960, 32'h0001_0740, 32'h0001_891c, 32'h0002_0974},
      '{32'h0001_f0a0, 32'h0000_825c, 32'h0, 32'h0}};
  localparam logic [31:0] FiledUpMod[FiledDraws][MaxThreads] = '{
      '{32'h0400_021a, 32'h0400_0206, 32'h0400_038e, 32'h0400_01f6},
      '{32'h0400_0402, 32'h0400_01be, 32'h0400_041e, 32'h0400_01ce},
      '{32'h0200_040a, 32'h0200_023a, 32'h0, 32'h0}};
  localparam logic [31:0] FiledDownAddr[FiledDraws][MaxThreads] = '{
      '{32'h0004_0360, 32'h0001_2afc, 32'h0001_a034, 32'h0002_2920},
      '{32'h0004_0680, 32'h0001_2850, 32'h0001_ae30, 32'h0002_2c2c},
      '{32'h0002_0398, 32'h0000_9494, 32'h0, 32'h0}};
  localparam logic [31:0] FiledDownMod[FiledDraws][MaxThreads] = '{
      '{32'h0400_fd48, 32'h0400_fbfe, 32'h0400_fe58, 32'h0400_fe90},
      '{32'h0400_fdfc, 32'h0400_fe6e, 32'h0400_fc48, 32'h0400_fe06},
      '{32'h0200_fcfa, 32'h0200_fd7e, 32'h0, 32'h0}};
  localparam logic [39:0] FiledInSys = 40'h00_0100_0000;
  localparam logic [31:0] FiledInLocal[FiledDraws] = '{32'h2000, 32'h2000, 32'h1000};
  localparam logic [39:0] FiledOutSys = 40'h00_0200_0000;
  localparam logic [31:0] FiledOutLocal[FiledDraws] = '{32'h6000, 32'h6000, 32'h3000};

  function automatic string filed_name(int unsigned draw);
    case (draw)
      0: return "filed replay tail";
      1: return "filed long replay tail";
      2: return "filed small replay tail";
      default: return "";
    endcase
  endfunction

  function automatic gj_cfg_t filed_cfg(int unsigned draw);
    return FiledSmall[draw] ? GjSmallCfg : GjLargeCfg;
  endfunction

  function automatic string filed_body(int unsigned draw, int unsigned thread);
    case ({draw[1:0], thread[1:0]})
      {2'd0, 2'd0}:
      return {"6/L10>9 11/L15>14 8/S9>11 0/L15>3 11/S11>14 5/S15>8 12/S14>15 11/S13>14 ",
              "9/S3>12 15/L9>2 13/S6>0 7/S13>10 14/S10>1 8/L3>11 0/S13>3 14/S5>1"};
      {2'd0, 2'd1}:
      return {"10/L13>14 15/L8>2 15/S0>2 13/L1>0 0/L12>3 4/L6>7 13/S2>0 7/L3>10 11/L10>14 ",
              "2/L5>6 14/S9>1 4/L5>7 12/S1>15 13/L8>0 4/L7>8 4/S5>7"};
      {2'd0, 2'd2}:
      return {"6/L5>9 1/S3>4 14/L5>1 4/S4>7 6/L0>9 12/L5>15 6/L2>9 5/S4>8 10/L0>13 11/L4>14 ",
              "0/L2>3 1/S6>4 1/S15>4 13/S4>0 13/L2>0 5/S9>8"};
      {2'd0, 2'd3}:
      return {"3/S8>6 10/L11>13 0/L13>3 10/S9>13 7/L3>10 7/S4>10 11/L7>14 5/L6>8 1/S13>4 ",
              "4/S3>7 6/S10>9 12/S8>15 7/S12>10 14/L6>1 4/L0>7 2/S15>5"};
      {2'd1, 2'd0}:
      return {"0/L6>3 3/S13>6 14/S0>1 2/L7>5 14/L9>1 11/S13>14 0/L3>4 15/L10>2 8/L9>11 ",
              "5/L8>9 3/S7>6 6/L5>9 8/L9>11 11/L13>14 10/S1>13 7/L11>10"};
      {2'd1, 2'd1}:
      return {"4/S14>7 11/S4>14 14/S1>1 15/L10>2 15/S0>2 13/L6>0 10/S2>13 1/S6>4 13/L15>0 ",
              "6/L8>9 10/L11>13 6/L10>9 9/S10>12 12/L6>15 12/L9>15 7/L13>10"};
      {2'd1, 2'd2}:
      return {"3/S5>6 2/S7>5 8/S12>11 11/L10>14 0/S15>3 11/L3>14 14/S4>1 2/S2>5 0/L9>3 ",
              "6/L8>9 4/S8>7 10/L9>13 8/S7>11 8/L7>11 6/S9>9 0/L1>3"};
      {2'd1, 2'd3}:
      return {"11/L3>14 8/S11>11 3/L11>6 10/L13>14 4/L12>7 13/S7>0 11/S11>14 10/S9>13 ",
              "10/L0>13 11/S12>14 6/L4>9 13/S4>0 13/S7>0 0/S7>3 4/S8>7 1/L4>5"};
      {2'd2, 2'd0}:
      return {"14/S2>1 6/L4>9 12/L9>15 6/L1>9 5/S14>8 13/S8>0 15/L9>2 7/L8>10 3/L15>6 ",
              "4/L5>7 7/L10>11 2/L14>5 4/S3>7 0/L11>3 9/S4>12 14/S1>1"};
      {2'd2, 2'd1}:
      return {"6/S7>9 5/S4>8 14/L15>1 12/L3>15 9/L0>12 10/S7>13 9/L4>12 5/L9>8 8/S6>11 ",
              "3/L5>6 1/L9>4 7/L6>10 12/S9>15 6/L8>9 15/L0>2 3/L7>6"};
      default: return "";
    endcase
  endfunction

  function automatic string tail_entry(tail_bundle_t b);
    return $sformatf("%0d/%s%0d>%0d", b.v, b.store ? "S" : "L", b.w, b.d);
  endfunction

  function automatic string tail_body_text(tail_bundle_t body[TailBody]);
    string text = "";
    foreach (body[b]) text = {text, b == 0 ? "" : " ", tail_entry(body[b])};
    return text;
  endfunction

  // Parse a filed body, one v/Lw>d or v/Sw>d entry per bundle, and count what did not parse
  function automatic int unsigned parse_body(string text, output tail_bundle_t body[TailBody]);
    string       token = "";
    int unsigned count = 0;
    int unsigned bad = 0;
    for (int i = 0; i <= text.len(); i++) begin
      byte c;
      c = i < text.len() ? text[i] : " ";
      if (c != " ") begin
        token = {token, string'(c)};
        continue;
      end
      if (token.len() == 0) continue;
      if (count >= TailBody) begin
        bad++;
      end else begin
        int  v;
        int  w;
        int  d;
        byte kind;
        if ($sscanf(token, "%d/%c%d>%d", v, kind, w, d) != 4 || !(kind inside {"L", "S"}) ||
            v < 0 || v >= NumVregs || w < 0 || w >= NumVregs || d < 0 || d >= NumVregs)
          bad++;
        body[count] = '{v: v, w: w, d: d, store: kind == "S"};
      end
      count++;
      token = "";
    end
    return bad + (count == TailBody ? 0 : 1);
  endfunction

  // Draw A6 stepping up and A7 down over two circular buffers of a quarter area each, and a
  // body of random vector registers loaded, stored and added
  function automatic tail_draw_t tail_drawn(gj_cfg_t cfg, int unsigned thread, int unsigned seed);
    tail_draw_t  draw;
    int unsigned area = tail_area(cfg);
    int unsigned ring = area / 4;
    logic [31:0] state = 32'h5be0_cd19 ^ (seed * 32'd2654435761) ^ (thread * 32'd40503);
    int unsigned up;
    int unsigned down;

    // Draw both steps and start offsets
    draw.base      = thread * area;
    state          = state * 32'd1664525 + 32'd1013904223;
    up             = 402 + 4 * (state[31:16] % 200);
    state          = state * 32'd1664525 + 32'd1013904223;
    down           = 300 + 2 * (state[31:16] % 400);
    draw.up_mod    = {16'(ring / 4), 16'(up)};
    draw.down_mod  = {16'(ring / 4), -16'(down)};
    state          = state * 32'd1664525 + 32'd1013904223;
    draw.up_addr   = draw.base + 4 * (state[31:16] % (ring / 4));
    state          = state * 32'd1664525 + 32'd1013904223;
    draw.down_addr = draw.base + area / 2 + 4 * (state[31:16] % (ring / 4));

    // Draw the body on distinct registers
    foreach (draw.body[b]) begin
      int unsigned v;
      int unsigned w;
      int unsigned d;
      state = state * 32'd1664525 + 32'd1013904223;
      v     = state[19:16];
      w     = (v + 1 + state[23:20] % 15) % 16;
      d     = state[27:24];
      while (d == v || d == w) d = (d + 1) % 16;
      state = state * 32'd1664525 + 32'd1013904223;
      draw.body[b] = '{v: v, w: w, d: d, store: state[31:16] % 100 < TailStorePercent};
    end
    return draw;
  endfunction

  // One thread of a filed draw. The filing gives A6 and A7 only, so the area is taken as the
  // buffer-sized block that holds A6, where the drawn path puts it too.
  function automatic tail_draw_t tail_filed(gj_cfg_t cfg, int unsigned filed, int unsigned thread,
                                            output int unsigned bad);
    tail_draw_t  draw;
    int unsigned ring = tail_area(cfg) / 4;
    draw.up_addr   = FiledUpAddr[filed][thread];
    draw.up_mod    = FiledUpMod[filed][thread];
    draw.down_addr = FiledDownAddr[filed][thread];
    draw.down_mod  = FiledDownMod[filed][thread];
    draw.base      = draw.up_addr & ~32'(ring - 1);
    bad            = parse_body(filed_body(filed, thread), draw.body);
    return draw;
  endfunction

  // Count where a draw leaves the drawn path's lengths, steps and start offsets
  function automatic int unsigned tail_draw_errors(gj_cfg_t cfg, tail_draw_t draw);
    int unsigned area = tail_area(cfg);
    int unsigned ring = area / 4;
    int unsigned errors = 0;
    int          up = int'($signed(draw.up_mod[15:0]));
    int          down = -int'($signed(draw.down_mod[15:0]));
    if (draw.up_mod[31:16] != ring / 4 || draw.down_mod[31:16] != ring / 4) errors++;
    if (up < 402 || up > 1198 || up % 4 != 2) errors++;
    if (down < 300 || down > 1098 || down % 2 != 0) errors++;
    if (draw.up_addr % 4 != 0 || draw.up_addr - draw.base >= ring) errors++;
    if (draw.down_addr % 4 != 0 || draw.down_addr - draw.base - area / 2 >= ring) errors++;
    return errors;
  endfunction

  function automatic gj_program tail_program(gj_cfg_t cfg, int unsigned thread, tail_draw_t draw);
    gj_program   prog = new(code_base(thread));
    int unsigned area = tail_area(cfg);
    int unsigned at;

    // Set both buffers
    prog.load_const(30, draw.up_mod);
    void'(prog.bundle('{m_mmov(6, 30)}));
    prog.load_const(30, draw.down_mod);
    void'(prog.bundle('{m_mmov(7, 30)}));
    set_areg(prog, 6, draw.up_addr);
    set_areg(prog, 7, draw.down_addr);

    // Point A0 at the vector dump between the buffers
    set_areg(prog, 0, draw.base + 3 * area / 8);
    prog.load_const(30, 32'(cfg.vec_bits / 8));
    void'(prog.bundle('{m_mmov(0, 30)}));

    // Fill every vector register from the upward buffer
    for (int unsigned v = 0; v < NumVregs; v++)
      void'(prog.bundle('{m_post(MemLdvp, v, 6, AmodCircular, SlotM0)}));

    // Loop body of load, load or store, and add
    at = prog.bundle('{c_loopi(0, TailRounds, 0)});
    foreach (draw.body[b])
      void'(prog.bundle(
          '{m_post(MemLdvp, draw.body[b].v, 6, AmodCircular, SlotM0),
            m_post(draw.body[b].store ? MemStvp : MemLdvp, draw.body[b].w, 7, AmodCircular,
                   SlotM1),
            v_alu(ValAdd, draw.body[b].d, draw.body[b].v, draw.body[b].w)}
      ));
    close_loopi(prog, at, 0, TailRounds);

    // Store every vector register and halt
    for (int unsigned v = 0; v < NumVregs; v++)
      void'(prog.bundle('{m_post(MemStvp, v, 0, AmodLinear, SlotM0)}));
    void'(prog.bundle('{c_halt()}));
    return prog;
  endfunction

  // Read the loop body back from the assembled words, in the filed notation
  function automatic string tail_body_words(gj_program prog, output int unsigned bad);
    string text = "";
    int    at = -1;
    bad = 0;
    foreach (prog.words[i]) begin
      gj_insn_t op;
      op = prog.words[i];
      if (op.slot == SlotC && op.opc == CopLoopi) begin
        at = i + 1;
        break;
      end
    end
    if (at < 0 || at + 3 * TailBody > prog.words.size()) begin
      bad = 1;
      return "";
    end
    for (int unsigned b = 0; b < TailBody; b++) begin
      gj_insn_t m0;
      gj_insn_t m1;
      gj_insn_t v2;
      bit       store;
      m0    = prog.words[at];
      m1    = prog.words[at+1];
      v2    = prog.words[at+2];
      store = m1.opc == MemStvp;
      if (m0.slot != SlotM0 || m0.opc != MemLdvp || m0.a != 6 || m0.c != AmodCircular ||
          m1.slot != SlotM1 || !(m1.opc inside {MemLdvp, MemStvp}) || m1.a != 7 ||
          m1.c != AmodCircular || v2.slot != SlotV2 || v2.opc != ValAdd || v2.a != m0.d ||
          v2.b != m1.d || !v2.stop)
        bad++;
      text = {text, b == 0 ? "" : " ",
              $sformatf("%0d/%s%0d>%0d", m0.d, store ? "S" : "L", m1.d, v2.d)};
      at += 3;
    end
    return text;
  endfunction

  // The next run of a channel on the same descriptor, with fresh bytes on the far side so that
  // every transfer has to move its own data
  function automatic gj_dmabuf_job tail_restart(gj_sys_env env, gj_dmabuf_job last,
                                                int unsigned count, inout logic [31:0] state);
    gj_dmabuf_job job = new($sformatf("%s transfer %0d", last.outbound ? "outbound" : "inbound",
                                      count), env.cfg, last.channel, last.outbound,
                            last.sys_addr, last.local_addr, last.row_bytes, last.rows,
                            last.sys_stride, last.local_stride);
    job.max_len = last.max_len;
    if (job.outbound) begin
      job.source = last.source;
      for (longint s = job.sys_lo(); s < job.sys_hi(); s++) begin
        state = state * 32'd1664525 + 32'd1013904223;
        env.sys_poke(40'(s), state[23:16]);
        job.prior[s] = state[23:16];
      end
    end else begin
      foreach (last.prior[a]) job.prior[a] = last.source.exists(a) ? last.source[a] : last.prior[a];
      for (int unsigned r = 0; r < job.rows; r++)
        for (int unsigned k = 0; k < job.row_bytes; k++) begin
          state = state * 32'd1664525 + 32'd1013904223;
          env.sys_poke(40'(job.sys_of(r, k)), state[23:16]);
          job.source[job.local_of(r, k)] = state[23:16];
        end
    end
    return job;
  endfunction

  // Bytes of an area below the top of the data memory, the rest wrapping to address 0
  function automatic int unsigned tail_below(gj_cfg_t cfg, logic [31:0] base);
    return base + tail_area(cfg) > cfg.dmem_bytes ? cfg.dmem_bytes - base : tail_area(cfg);
  endfunction

  // Fill a thread's area with random bytes, split where it wraps over the top. Split in place
  // rather than through a second image, because creating an object draws on the thread's random
  // state and would change the run of every drawn seed.
  function automatic void tail_image(gj_image image, gj_cfg_t cfg, logic [31:0] base,
                                     int unsigned seed);
    int unsigned  area = tail_area(cfg);
    int unsigned  below = tail_below(cfg, base);
    byte unsigned data[$];
    image.add_random(base, area, seed);
    if (below == area) return;
    data = image.bytes[$];
    void'(image.addr.pop_back());
    void'(image.bytes.pop_back());
    image.add(base, data[0:below-1]);
    image.add(0, data[below:area-1]);
  endfunction

  // Load again the image bytes in [lo, hi), which a transfer's preparation overwrote
  task automatic tail_reload(gj_sys_env env, gj_image image, longint lo, longint hi);
    foreach (image.addr[i]) begin
      longint first = image.addr[i] > lo ? image.addr[i] : lo;
      longint last = image.addr[i] + image.bytes[i].size();
      if (last > hi) last = hi;
      if (first < last)
        env.load_data(32'(first), image.bytes[i][first-image.addr[i]:last-image.addr[i]-1]);
    end
  endtask

  task automatic tail_compare(gj_sys_env env, gj_ref_thread model, logic [31:0] base,
                              gj_image image);
    int unsigned area = tail_area(env.cfg);
    int unsigned below = tail_below(env.cfg, base);
    compare_memory(env, model, base, base + below, image);
    if (below < area) compare_memory(env, model, 0, area - below, image);
  endtask

  // Print the first accesses of both buffers from the commit trace
  function automatic void tail_addresses(gj_sys_env env, int unsigned thread, tail_draw_t draw,
                                         string what);
    vec_t  up[$];
    vec_t  down[$];
    vec_t  up_mod[$];
    vec_t  down_mod[$];
    string up_text = "";
    string down_text = "";
    env.trace_writes(thread, KindAddr, 6, up);
    env.trace_writes(thread, KindAddr, 7, down);
    env.trace_writes(thread, KindMod, 6, up_mod);
    env.trace_writes(thread, KindMod, 7, down_mod);
    if (up.size() < NumVregs + 4 || down.size() < 4 || up_mod.size() == 0 ||
        down_mod.size() == 0) begin
      env.fail($sformatf("%s: thread %0d wrote A6 %0d, A7 %0d, M6 %0d and M7 %0d times", what,
                         thread, up.size(), down.size(), up_mod.size(), down_mod.size()));
      return;
    end

    // A post-update access uses the value before its update, so write k is access k's address
    for (int unsigned k = 0; k < NumVregs + 4; k++)
      up_text = {up_text, $sformatf(" %0h", up[k][31:0])};
    for (int unsigned k = 0; k < 4; k++) down_text = {down_text, $sformatf(" %0h", down[k][31:0])};
    $display("dmabuf: %s, thread %0d ran with M6 %h and M7 %h", what, thread, up_mod[0][31:0],
             down_mod[0][31:0]);
    $display("dmabuf: %s, thread %0d A6 accesses 1 to %0d (fill, then loop):%s", what, thread,
             NumVregs + 4, up_text);
    $display("dmabuf: %s, thread %0d A7 accesses 1 to 4 (loop):%s", what, thread, down_text);
    if (up[0][31:0] != draw.up_addr || down[0][31:0] != draw.down_addr ||
        up_mod[0][31:0] != draw.up_mod || down_mod[0][31:0] != draw.down_mod)
      env.fail($sformatf("%s: thread %0d started from A6 %h M6 %h A7 %h M7 %h, not its draw",
                         what, thread, up[0][31:0], up_mod[0][31:0], down[0][31:0],
                         down_mod[0][31:0]));
  endfunction

  task automatic replay_tail(gj_sys_env env, gj_dmabuf_probe probe, gj_dmabuf_watch watch,
                             int unsigned seed);
    gj_cfg_t         cfg = env.cfg;
    int unsigned     threads = cfg.threads;
    int unsigned     area = tail_area(cfg);
    int unsigned     row_bytes = TailRowBeats * cfg.axi_data_bits / 8;
    int unsigned     job_beats = TailRows * TailRowBeats;
    logic [31:0]     state = 32'h3c6e_f372 ^ (seed * 32'd2246822519);
    gj_run           run = new();
    gj_dmabuf_job    jobs[2];
    gj_dmabuf_job    ended[$];
    int unsigned     transfers[2] = '{0, 0};
    longint unsigned beats_at_halt[2] = '{0, 0};
    longint unsigned restart_worst[2] = '{0, 0};
    longint unsigned restart_sum[2] = '{0, 0};
    logic [MaxThreads-1:0] halted = '0;
    logic [MaxThreads-1:0] empty;
    int unsigned     turn = 0;
    longint unsigned first;
    longint unsigned ran;
    longint unsigned drained;
    longint unsigned moved = 0;
    logic [31:0]     status;
    logic [31:0]     stall;
    logic [31:0]     replays;
    logic [31:0]     wait_short;
    logic [31:0]     wait_mid;
    logic [31:0]     wait_long;
    logic [31:0]     wait_max;
    logic [31:0]     beats;
    longint unsigned binned;
    int unsigned     monitor_longest;
    real             busy[2];
    real             short_share;
    bit              filed = $test$plusargs("tail_filed");
    int unsigned     filed_draw = 0;
    string           filed_text;
    string           what = "replay tail";
    tail_draw_t      draws[MaxThreads];
    int unsigned     row;
    int unsigned     offset;

    // Pick the filed draw that +tail_filed=N names, draw 0 without a number
    if ($value$plusargs("tail_filed=%s", filed_text)) begin
      if (filed_text.len() != 1 || filed_text[0] < "0" || filed_text[0] >= "0" + FiledDraws) begin
        env.fail($sformatf("%s: +tail_filed=%s names no filed draw, only 0 to %0d exist", what,
                           filed_text, FiledDraws - 1));
        return;
      end
      filed_draw = filed_text[0] - "0";
    end

    // Run a filed draw only in the build it was filed in
    if (filed) begin
      what = filed_name(filed_draw);
      if (cfg != filed_cfg(filed_draw)) begin
        env.fail($sformatf("%s: filed draw %0d is of the %s build", what, filed_draw,
                           FiledSmall[filed_draw] ? "small" : "large"));
        return;
      end
    end
    for (int unsigned t = 0; t < threads; t++) begin
      int unsigned bad = 0;
      draws[t] = filed ? tail_filed(cfg, filed_draw, t, bad) : tail_drawn(cfg, t, seed);
      if (bad != 0)
        env.fail($sformatf("%s: %0d entries of thread %0d's filed body do not parse", what, bad,
                           t));
      if (tail_draw_errors(cfg, draws[t]) != 0)
        env.fail($sformatf("%s: thread %0d's draw is outside the case's ranges", what, t));
    end

    // Threads in their own areas, every byte they can reach loaded
    for (int unsigned t = 0; t < threads; t++) begin
      string       body;
      int unsigned bad;
      run.add(t, tail_program(cfg, t, draws[t]));
      tail_image(run.image, cfg, draws[t].base, seed * 16 + t);
      body = tail_body_words(run.progs[t], bad);
      $display("dmabuf: %s, thread %0d area %h to %h, A6 %h M6 %h, A7 %h M7 %h", what, t,
               draws[t].base, draws[t].base + area, draws[t].up_addr, draws[t].up_mod,
               draws[t].down_addr, draws[t].down_mod);
      $display("dmabuf: %s, thread %0d body %s", what, t, body);
      if (bad != 0 || body != tail_body_text(draws[t].body))
        env.fail($sformatf("%s: thread %0d's assembled body is not its draw", what, t));
      if (filed && body != filed_body(filed_draw, t))
        env.fail($sformatf("%s: thread %0d's assembled body is not the filed one", what, t));

      // List the bundles that name one register twice, which only filed draws have. Every
      // source is read before any write, so a store of the register M0 loads sends the old value.
      foreach (draws[t].body[b]) begin
        tail_bundle_t e;
        e = draws[t].body[b];
        if (e.v == e.w || e.v == e.d || e.w == e.d)
          $display("dmabuf: %s, thread %0d bundle %0d (%s) names a register twice", what, t, b,
                   tail_entry(e));
      end
    end
    run.model_all(cfg);
    load_run(env, run);

    // Four rows of 64 beats in and out, clear of the threads' areas
    jobs[0] = new("inbound transfer 0", cfg, 0, 1'b0, filed ? FiledInSys : sys_slot(0),
                  filed ? FiledInLocal[filed_draw] : local_slot(cfg, 0), row_bytes, TailRows,
                  row_bytes, row_bytes);
    jobs[1] = new("outbound transfer 0", cfg, 1, 1'b1, filed ? FiledOutSys : sys_slot(1),
                  filed ? FiledOutLocal[filed_draw] : local_slot(cfg, 2), row_bytes, TailRows,
                  row_bytes, row_bytes);
    $display("dmabuf: %s, inbound %0d rows of %0d bytes from %h to %h, outbound from %h to %h, strides %0d",
             what, TailRows, row_bytes, jobs[0].sys_addr, jobs[0].local_addr, jobs[1].local_addr,
             jobs[1].sys_addr, row_bytes);
    foreach (jobs[c]) begin
      jobs[c].max_len = TailMaxLen;
      prepare(env, watch, jobs[c], seed + c);
    end

    // Give the threads back their bytes under the guard lines, and expect in the inbound guard
    // lines what memory holds now. Both matter only where the rows meet a thread's area or each
    // other, as in the filed draws.
    foreach (jobs[c]) tail_reload(env, run.image, jobs[c].local_lo(), jobs[c].local_hi());
    foreach (jobs[0].prior[a])
      if (!jobs[0].local_row(a, row, offset) && watch.known[a]) jobs[0].prior[a] = watch.shadow[a];
    probe.memory_pace(1, 4, 100);

    // Start both channels and every thread from cleared counters
    reg_wr(env, RegPerfCtrl, 32'h1);
    first = env.now();
    foreach (jobs[c]) start_job(env, watch, jobs[c]);
    start_run(env, run);

    // Restart each channel as soon as STATUS shows it ended, and look at one thread a pass
    while ((halted & run.mask) != run.mask && env.now() - first < TailCycleLimit) begin
      int unsigned t = turn % threads;
      int unsigned thread_state;
      int unsigned reason;
      int unsigned cause;
      for (int unsigned c = 0; c < 2; c++) begin
        gj_dmabuf_job last;
        longint unsigned gap;
        reg_rd(env, dreg(c, DmaStatus), status);
        if (status[0]) continue;
        if (status != 32'h2)
          env.fail($sformatf("%s: %s ended with STATUS %h", what, jobs[c].name, status));
        if (!jobs[c].reported)
          env.fail($sformatf("%s: %s ended and the watch saw no report", what, jobs[c].name));
        last = jobs[c];
        ended.push_back(last);
        watch.drop(last);
        transfers[c]++;
        jobs[c] = tail_restart(env, last, transfers[c], state);
        start_job(env, watch, jobs[c], 1'b0);

        // BUSY fell after the last STATUS read that showed it, so this bounds the idle time
        gap = jobs[c].start_stamp - (last.busy_stamp != 0 ? last.busy_stamp : last.start_stamp);
        restart_sum[c] += gap;
        if (gap > restart_worst[c]) restart_worst[c] = gap;
      end
      turn++;
      if (halted[t]) continue;
      thread_status(env, t, thread_state, reason, cause);
      if (thread_state == StateHalted) begin
        halted[t] = 1'b1;
        $display("dmabuf: %s, thread %0d halted after %0d cycles", what, t, env.now() - first);
      end
    end
    ran = env.now() - first;
    foreach (ended[i]) beats_at_halt[ended[i].outbound] += ended[i].r_beats + ended[i].w_beats;
    foreach (jobs[c]) beats_at_halt[c] += jobs[c].r_beats + jobs[c].w_beats;
    foreach (busy[c]) busy[c] = 100.0 * real'(beats_at_halt[c]) / real'(ran);
    if ((halted & run.mask) != run.mask)
      env.fail($sformatf("%s: threads %b still running after %0d cycles", what,
                         run.mask & ~halted, TailCycleLimit));
    $display("dmabuf: %s, %0d threads ran %0d cycles beside %0d inbound and %0d outbound transfers that ended",
             what, threads, ran, transfers[0], transfers[1]);
    $display("dmabuf: %s, DMA busy over the run: %0d R beats (%.1f%% of cycles), %0d W beats (%.1f%%)",
             what, beats_at_halt[0], busy[0], beats_at_halt[1], busy[1]);
    for (int unsigned c = 0; c < 2; c++) begin
      if (transfers[c] == 0) begin
        env.fail($sformatf("%s: no %s transfer ended while the threads ran", what,
                           c ? "outbound" : "inbound"));
        continue;
      end
      $display("dmabuf: %s, %s restarts at most %0d cycles (mean %.1f) after the last STATUS read that showed BUSY",
               what, c ? "outbound" : "inbound", restart_worst[c],
               real'(restart_sum[c]) / real'(transfers[c]));
      if (restart_worst[c] > TailRestartLimit)
        env.fail($sformatf("%s: a %s restart came %0d cycles after the last busy STATUS read, over %0d, so the DMA ran below the traffic's rate",
                           what, c ? "outbound" : "inbound", restart_worst[c], TailRestartLimit));
    end

    // Read the replay counters once every replay buffer is empty
    drained = env.now();
    do begin
      empty = '0;
      for (int unsigned t = 0; t < threads; t++) empty[t] = probe.replay_empty(t);
      if ((empty & run.mask) == run.mask) break;
      env.clocks(1);
    end while (env.now() - drained < TailDrainLimit);
    if ((empty & run.mask) != run.mask)
      env.fail($sformatf("%s: replay buffers of threads %b still hold entries %0d cycles after the last halt",
                         what, run.mask & ~empty, TailDrainLimit));
    env.clocks(4);
    reg_rd(env, RegReplays, replays);
    reg_rd(env, gj_stream_tests_pkg::RegWaitShort, wait_short);
    reg_rd(env, gj_stream_tests_pkg::RegWaitMid, wait_mid);
    reg_rd(env, gj_stream_tests_pkg::RegWaitLong, wait_long);
    reg_rd(env, gj_stream_tests_pkg::RegWaitMax, wait_max);
    reg_rd(env, RegIssueStall, stall);
    binned = longint'(wait_short) + wait_mid + wait_long;
    if (binned != replays)
      env.fail($sformatf("%s: the wait bins hold %0d of %0d replays with every replay buffer empty",
                         what, binned, replays));
    if (replays == 0) env.fail($sformatf("%s: no access replayed", what));
    if ((wait_long != 0) != (wait_max > gj_stream_tests_pkg::WaitLimit))
      env.fail($sformatf("%s: WAIT_LONG %0d does not agree with WAIT_MAX %0d", what, wait_long,
                         wait_max));

    // Check the counters against the wait monitor, which also names the causes
    if (probe.wait_causes(what, wait_short, wait_mid, wait_long, monitor_longest) != 0)
      env.fail($sformatf("%s: the wait monitor's table does not match its waits or the counters",
                         what));
    if (monitor_longest != wait_max)
      env.fail($sformatf("%s: the wait monitor's longest wait is %0d cycles, WAIT_MAX reads %0d",
                         what, monitor_longest, wait_max));

    // Let both last transfers end and check them
    foreach (jobs[c]) begin
      close_job(env, watch, jobs[c]);
      ended.push_back(jobs[c]);
      watch.drop(jobs[c]);
    end
    env.clocks(4);
    reg_rd(env, RegDmaBeats, beats);
    foreach (ended[i]) begin
      moved += ended[i].r_beats + ended[i].w_beats;
      if (ended[i].r_beats + ended[i].w_beats != job_beats)
        env.fail($sformatf("%s: %s moved %0d R and %0d W beats, expected %0d", what,
                           ended[i].name, ended[i].r_beats, ended[i].w_beats, job_beats));
    end
    $display("dmabuf: %s, %0d transfers moved %0d beats, DMA_BEATS %0d", what, ended.size(),
             moved, beats);
    if (beats != moved)
      env.fail($sformatf("%s: DMA_BEATS %0d, the port saw %0d beats", what, beats, moved));

    // Each thread against the model of it alone
    foreach (run.models[t]) begin
      if (run.models[t] == null) continue;
      expect_halt(env, t, ReasonHaltOp, 0, $sformatf("thread %0d", t));
      void'(compare_thread(env, t, run.models[t]));
      tail_compare(env, run.models[t], draws[t].base, run.image);
      tail_addresses(env, t, draws[t], what);
    end

    // Targets of the specification
    short_share = binned == 0 ? 0.0 : 100.0 * real'(wait_short) / real'(binned);
    $display("dmabuf: %s, seed %0d, REPLAYS %0d, within 3 cycles %0d (%.2f%%), WAIT_MID %0d, WAIT_LONG %0d, WAIT_MAX %0d, ISSUE_STALL %0d, DMA busy %.1f%% R and %.1f%% W",
             what, seed, replays, wait_short, short_share, wait_mid, wait_long, wait_max, stall,
             busy[0], busy[1]);
    if (stall != 0)
      env.fail($sformatf("%s: %0d issue-stall cycles, the specification allows none", what, stall));
    if (wait_long != 0 || wait_max > gj_stream_tests_pkg::WaitLimit)
      env.fail($sformatf("%s: %0d replays waited over %0d cycles, the longest %0d, the specification allows %0d",
                         what, wait_long, gj_stream_tests_pkg::WaitLimit, wait_max,
                         gj_stream_tests_pkg::WaitLimit));
    if (100 * longint'(wait_short) < TailShortPercent * binned)
      env.fail($sformatf("%s: %0d of %0d replays within 3 cycles (%.2f%%), under the specification's %0d%%",
                         what, wait_short, binned, short_share, TailShortPercent));
  endtask

  // Dispatch ---------------------------------------------------------------------

  class gj_dmabuf_cases;
    static task run(string name, gj_sys_env env, gj_dmabuf_probe probe, int unsigned seed,
                    output bit known);
      gj_dmabuf_watch watch = new(env.cfg, env);
      known = 1'b1;
      probe.attach(watch);
      probe.memory_pace(20, 200, 90);
      case (name)
        "dmabuf_first_line": first_line_cases(env, watch, seed);
        "dmabuf_error_stop": error_stop_cases(env, probe, watch, seed);
        "dmabuf_prot_stop": prot_stop_cases(env, watch, seed);
        "dmabuf_starve_in": starve_inbound(env, watch, seed);
        "dmabuf_starve_out": starve_outbound(env, probe, watch, seed);
        "dmabuf_random": random_traffic(env, watch, seed, 2);
        "dmabuf_abort": abort_cases(env, probe, watch, seed);
        "dmabuf_soft_reset": soft_reset_case(env, watch, seed);
        "dmabuf_block_reset": block_reset_case(env, watch, seed);
        "dmabuf_replay_tail": replay_tail(env, probe, watch, seed);
        default: known = 1'b0;
      endcase
      $display("dmabuf: %s, %0d watch errors, %0d stray DMA writes", name, watch.errors,
               watch.stray);
      env.errors += watch.errors;
      probe.attach(null);
    endtask
  endclass

  task automatic run_dmabuf_case(input string name, input gj_sys_env env,
                                 input gj_dmabuf_probe probe, input int seed, output bit known);
    gj_dmabuf_cases::run(name, env, probe, seed, known);
  endtask

endpackage
