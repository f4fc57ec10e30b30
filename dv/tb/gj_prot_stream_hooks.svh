// Protection and stream case services

  // Stream record: losses, landings, credit stalls and DMA beats
  longint unsigned stream_stamp = 0;
  int unsigned     stream_losses  [MaxThreads];
  int unsigned     stream_lands   [MaxThreads];
  int unsigned     stream_stalls  [MaxThreads];
  int unsigned     stream_early   [MaxThreads];
  longint unsigned stream_first   [MaxThreads];
  int unsigned     stream_most    [MaxThreads];
  int unsigned     stream_landed  [MaxThreads] [4];
  longint unsigned stream_pending [MaxThreads*64] [$];
  int unsigned     stream_waits   [$];
  int unsigned     stream_unmatched = 0;
  longint unsigned stream_reads = 0;
  longint unsigned stream_writes = 0;

  // Beat record for the DMA_BEATS clear
  longint unsigned beat_stamps    [$];
  int unsigned     beat_counts    [$];
  longint unsigned beat_clear_at = 0;

  function automatic void stream_clear();
    foreach (stream_losses[t]) begin
      stream_losses[t] = 0;
      stream_lands[t]  = 0;
      stream_stalls[t] = 0;
      stream_early[t]  = 0;
      stream_first[t]  = 0;
      stream_most[t]   = 0;
      foreach (stream_landed[t][k]) stream_landed[t][k] = 0;
    end
    foreach (stream_pending[k]) stream_pending[k].delete();
    stream_waits.delete();
    stream_unmatched = 0;
    stream_reads = 0;
    stream_writes = 0;
  endfunction

  initial stream_clear();

  // Count an entry as waiting from its loss report until three cycles after its landing report.
  // The stall report comes a cycle late, and a landed entry is freed and returns its credit in
  // the two cycles after its lane claim, so these are the entries that can hold its credits.
  always @(posedge clk) begin
    stream_stamp++;
    if (rst_n) begin
      int unsigned beats_now;
      for (int s = 0; s < 2; s++)
      if (u_dut.u_lsu.mloss_o[s].valid) begin
        automatic int unsigned t = u_dut.u_lsu.mloss_o[s].thread;
        automatic int unsigned key = 64 * t + 32 * u_dut.u_lsu.mloss_o[s].vector +
            u_dut.u_lsu.mloss_o[s].dest;
        stream_losses[t]++;
        stream_pending[key].push_back(stream_stamp);
      end
      for (int n = 0; n < ReturnLanes; n++)
      if (u_dut.u_lsu.mland_o[n].valid) begin
        automatic int unsigned t = u_dut.u_lsu.mland_o[n].thread;
        automatic int unsigned key = 64 * t + 32 * u_dut.u_lsu.mland_o[n].vector +
            u_dut.u_lsu.mland_o[n].dest;
        stream_lands[t]++;
        if (stream_pending[key].size() == 0) begin
          stream_unmatched++;
        end else begin
          stream_waits.push_back(int'(stream_stamp - stream_pending[key].pop_front()));
        end
      end
      for (int t = 0; t < Threads; t++) begin
        automatic int unsigned held = stream_losses[t] - stream_landed[t][(stream_stamp+1)%4];
        if (stream_losses[t] - stream_lands[t] > stream_most[t])
          stream_most[t] = stream_losses[t] - stream_lands[t];
        if (u_dut.u_sched.perf_o.credit_stall[t]) begin
          stream_stalls[t]++;
          if (held < 8) begin
            if (stream_early[t] == 0) stream_first[t] = stream_stamp - 1;
            stream_early[t]++;
          end
        end
        stream_landed[t][stream_stamp%4] = stream_lands[t];
      end

      // DMA data beats
      beats_now = 0;
      if (dma_rsp.r_valid && dma_req.r_ready) begin
        stream_reads++;
        beats_now++;
      end
      if (dma_req.w_valid && dma_rsp.w_ready) begin
        stream_writes++;
        beats_now++;
      end
      if (beats_now != 0) begin
        beat_stamps.push_back(stream_stamp);
        beat_counts.push_back(beats_now);
      end
      if (apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
          apb_req.paddr == RegPerfCtrl && apb_req.pwdata[0])
        beat_clear_at = stream_stamp;
    end
  end

  class tb_prot_probe extends gj_prot_tests_pkg::gj_prot_probe;
    virtual function void beats_clear();
      beat_stamps.delete();
      beat_counts.delete();
    endfunction

    virtual function longint unsigned last_clear();
      return beat_clear_at;
    endfunction

    virtual function int unsigned beats_from(longint unsigned first);
      int unsigned total = 0;
      foreach (beat_stamps[i]) if (beat_stamps[i] >= first) total += beat_counts[i];
      return total;
    endfunction

    virtual function int unsigned beat_cycles_from(longint unsigned first);
      int unsigned total = 0;
      foreach (beat_stamps[i]) if (beat_stamps[i] >= first) total++;
      return total;
    endfunction

    virtual function bit beat_at(longint unsigned at);
      foreach (beat_stamps[i]) if (beat_stamps[i] == at) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  class tb_stream_probe extends gj_stream_tests_pkg::gj_stream_probe;
    virtual function void clear();
      stream_clear();
    endfunction

    virtual function int unsigned losses(int unsigned thread);
      return stream_losses[thread];
    endfunction

    virtual function int unsigned lands(int unsigned thread);
      return stream_lands[thread];
    endfunction

    virtual function int unsigned stall_cycles(int unsigned thread);
      return stream_stalls[thread];
    endfunction

    virtual function int unsigned early_stalls(int unsigned thread);
      return stream_early[thread];
    endfunction

    virtual function longint unsigned first_early(int unsigned thread);
      return stream_first[thread];
    endfunction

    virtual function int unsigned most_waiting(int unsigned thread);
      return stream_most[thread];
    endfunction

    virtual function void load_waits(output int unsigned waits[$]);
      waits = stream_waits;
    endfunction

    virtual function int unsigned unmatched();
      return stream_unmatched;
    endfunction

    virtual function longint unsigned read_beats();
      return stream_reads;
    endfunction

    virtual function longint unsigned write_beats();
      return stream_writes;
    endfunction

    virtual function int unsigned wait_causes(string what, int unsigned short_count,
                                              int unsigned mid_count, int unsigned long_count,
                                              output int unsigned long_loads);
      long_loads = u_wait_mon.long_loads;
      return u_wait_mon.report(what, short_count, mid_count, long_count);
    endfunction
  endclass
