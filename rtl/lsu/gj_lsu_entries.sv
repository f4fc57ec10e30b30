// LSU replay and holding entries

module gj_lsu_entries
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type span_t = logic,
    parameter type record_t = logic,
    parameter int unsigned WaitBits = 16,
    parameter int unsigned StampBits = 16,
    parameter int unsigned ReplayBound = 1000,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned VecBits = Cfg.vec_bits,
    localparam int unsigned VecBytes = VecBits / 8,
    localparam int unsigned Entries = MemCredits,
    localparam int unsigned AllEntries = Threads * Entries,
    localparam int unsigned EntryBits = $clog2(AllEntries),
    localparam int unsigned EntrySpan = 2 ** EntryBits,
    localparam int unsigned ThreadSel = (Threads > 1) ? $clog2(Threads) : 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The entries keep the fields of a request that its replay and its lane need
    input  gj_mreq_t [           1:0]               mreq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [   Threads-1:0]               kill_i,
    input  span_t    [           1:0]               new_span_i,
    input  logic     [           1:0]               new_req_i,
    input  logic     [           1:0]               killed_i,
    input  logic     [           1:0][ThreadBits-1:0] new_thread_i,
    input  logic     [           1:0][   VecBits-1:0] new_line_data_i,
    input  logic     [           1:0][   Entries-1:0] hazard_i,
    input  logic                                    pair_i,
    input  logic                                    pair_hazard_i,
    input  logic                                    pair_fwd_i,
    input  logic                                    elder_i,
    input  logic                                    young_i,
    input  logic     [           1:0]               fwd_i,
    input  logic     [           1:0]               fwd_pair_i,
    input  logic     [           1:0][ EntryBits-1:0] fwd_entry_i,
    input  logic     [           1:0]               new_done_i,
    input  logic     [           1:0]               new_lane_ok_i,
    input  logic     [           1:0]               new_use0_i,
    input  logic     [           1:0]               new_use1_i,
    input  logic     [AllEntries-1:0]               use0_i,
    input  logic     [AllEntries-1:0]               use1_i,
    input  logic     [AllEntries-1:0]               replay_done_i,
    input  logic     [  NumBanks-1:0]               part_bank_i,
    input  logic     [  NumBanks-1:0][ EntryBits-1:0] bank_entry_i,
    input  logic     [  NumBanks-1:0][  VecBytes-1:0] bank_mask_i,
    input  logic     [  NumBanks-1:0][   VecBits-1:0] ram_rdata_i,
    output record_t  [AllEntries-1:0]               entry_o,
    output logic     [AllEntries-1:0]               blocked_o,
    output logic     [           1:0]               alloc_o,
    output logic     [           1:0]               lane_only_o,
    output logic     [           1:0][ EntryBits-1:0] alloc_entry_o,
    output logic     [           1:0]               fresh_pend0_o,
    output logic     [           1:0]               fresh_pend1_o,
    output logic     [           1:0][   VecBits-1:0] fwd_data_o,
    output logic     [   Threads-1:0][           3:0] credit_ret_o,
    output logic     [   Threads-1:0]               replay_empty_o
);

  localparam int unsigned LocalBits = $clog2(Entries);
  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [VecBytes-1:0] mask_t;
  typedef logic [VecBits-1:0] data_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [StampBits-1:0] stamp_t;

  // Entry control state
  logic   [AllEntries-1:0]               valid_q;
  logic   [AllEntries-1:0]               pend0_q;
  logic   [AllEntries-1:0]               pend1_q;
  logic   [AllEntries-1:0]               lane_wait_q;
  logic   [AllEntries-1:0]               drain_q;
  logic   [AllEntries-1:0][ Entries-1:0] deps_q;
  logic   [AllEntries-1:0][WaitBits-1:0] wait_q;

  // Entry fields, written into the chosen free entry in every EX2
  logic   [AllEntries-1:0]               store_q;
  logic   [AllEntries-1:0]               vector_q;
  logic   [AllEntries-1:0]               sign_q;
  logic   [AllEntries-1:0][         1:0] size_q;
  logic   [AllEntries-1:0][         4:0] dest_q;
  span_t  [AllEntries-1:0]               span_q;
  stamp_t [AllEntries-1:0]               stamp_q;
  data_t  [AllEntries-1:0]               data_q;

  logic   [AllEntries-1:0]               active;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      active[e]             = valid_q[e] && (pend0_q[e] || pend1_q[e]);
      entry_o[e].valid      = valid_q[e];
      entry_o[e].store      = store_q[e];
      entry_o[e].vector     = vector_q[e];
      entry_o[e].sign       = sign_q[e];
      entry_o[e].size       = size_q[e];
      entry_o[e].dest       = dest_q[e];
      entry_o[e].span       = span_q[e];
      entry_o[e].pend0      = pend0_q[e];
      entry_o[e].pend1      = pend1_q[e];
      entry_o[e].lane_wait  = lane_wait_q[e];
      entry_o[e].drain      = drain_q[e];
      entry_o[e].deps       = deps_q[e];
      entry_o[e].stamp      = stamp_q[e];
      entry_o[e].waited     = wait_q[e];
      entry_o[e].data       = data_q[e];
    end
  end


  // New accesses that take an entry
  logic [1:0] settle;
  logic [1:0] alloc;
  logic [1:0] lane_only;
  logic [1:0] fresh_pend0;
  logic [1:0] fresh_pend1;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      settle[s]      = new_req_i[s] && !new_done_i[s];
      alloc[s]       = settle[s] && !killed_i[s];
      lane_only[s]   = fwd_i[s] && !new_lane_ok_i[s];
      fresh_pend0[s] = !lane_only[s] && !new_use0_i[s];
      fresh_pend1[s] = !lane_only[s] && new_span_i[s].two && !new_use1_i[s];
    end
  end

  assign alloc_o       = alloc;
  assign lane_only_o   = lane_only;
  assign fresh_pend0_o = fresh_pend0;
  assign fresh_pend1_o = fresh_pend1;

  // Free entries of each thread, from registered state
  logic [Threads-1:0][LocalBits-1:0] first_free;
  logic [Threads-1:0][LocalBits-1:0] second_free;
  logic [Threads-1:0]                first_found;
  logic [Threads-1:0]                second_found;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      first_found[t]  = 1'b0;
      second_found[t] = 1'b0;
      first_free[t]   = '0;
      second_free[t]  = '0;
      for (int i = 0; i < Entries; i++) begin
        if (!valid_q[t*Entries+i] && first_found[t] && !second_found[t]) begin
          second_found[t] = 1'b1;
          second_free[t]  = LocalBits'(i);
        end
        if (!valid_q[t*Entries+i] && !first_found[t]) begin
          first_found[t] = 1'b1;
          first_free[t]  = LocalBits'(i);
        end
      end
    end
  end

  // Choose each access's entry before the outcome of the cycle is known
  // Physical M1 takes its thread's second free entry when M0 carries the same thread.
  entry_t [1:0]                alloc_entry;
  logic   [1:0][LocalBits-1:0] alloc_local;
  logic   [1:0]                alloc_found;
  logic                        share;

  assign share = mreq_i[0].valid && mreq_i[1].valid && new_thread_i[0] == new_thread_i[1];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      int t;
      t = int'(new_thread_i[s][ThreadSel-1:0]);
      if (s == 1 && share) begin
        alloc_local[s] = second_free[t];
        alloc_found[s] = second_found[t];
      end else begin
        alloc_local[s] = first_free[t];
        alloc_found[s] = first_found[t];
      end
      alloc_entry[s] = entry_t'(t * Entries) + entry_t'(alloc_local[s]);
    end
  end

  assign alloc_entry_o = alloc_entry;

  // Allocation stamps
  // The cycle count orders the entries of different cycles and the low bit the older and younger
  // access of one cycle. A wait under the replay bound keeps every live pair of stamps within
  // half the range.
  logic [StampBits-2:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // Entry state after this cycle
  logic [AllEntries-1:0] pend0_next;
  logic [AllEntries-1:0] pend1_next;
  logic [AllEntries-1:0] free_now;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      pend0_next[e] = pend0_q[e] && !use0_i[e];
      pend1_next[e] = pend1_q[e] && !use1_i[e];
      free_now[e]   = valid_q[e] && (drain_q[e] || (replay_done_i[e] && store_q[e]));
    end
  end

  // Same-bundle dependence of the younger access on the older one
  // It is set whenever the two overlap, and is harmless when the older access took no entry or
  // holds no line, because a dependence counts only while its entry is active.
  logic [1:0] pair_dep;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      pair_dep[s] = pair_i && s != int'(elder_i) && pair_hazard_i && !pair_fwd_i;
    end
  end

  // Entries that wait for an older entry of their thread
  // A dependence bit on an entry that finished is masked by its active flag until the bit is
  // cleared, because the entry can be taken again by then. The flag is formed from registers
  // only, so that no grant of this cycle reaches the dependence bits through it.
  logic [         1:0][Entries-1:0] fresh_deps;
  logic [AllEntries-1:0]            blocked;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      fresh_deps[s] = lane_only[s] ? '0 : hazard_i[s];
      if (pair_dep[s] && !lane_only[s]) fresh_deps[s][alloc_local[elder_i]] = 1'b1;
    end
    for (int e = 0; e < AllEntries; e++) begin
      blocked[e] = |(deps_q[e] & active[(e/Entries)*Entries+:Entries]);
    end
  end

  assign blocked_o = blocked;

  // Part-line load data lands in its entry in EX4
  // A new access's part lines are placed on their banks in EX3, from registers, so that the grants
  // and the kill of EX2 reach only the slot flags.
  logic   [         1:0] slot_part0_q;
  logic   [         1:0] slot_part1_q;
  entry_t [         1:0] slot_entry_q;
  bank_t  [         1:0] slot_bank0_q;
  bank_t  [         1:0] slot_bank1_q;
  mask_t  [         1:0] slot_mask0_q;
  mask_t  [         1:0] slot_mask1_q;
  logic   [NumBanks-1:0] replay_part_q;
  entry_t [NumBanks-1:0] replay_entry_q;
  mask_t  [NumBanks-1:0] replay_mask_q;
  logic   [NumBanks-1:0] part_valid;
  entry_t [NumBanks-1:0] part_entry;
  mask_t  [NumBanks-1:0] part_mask;
  logic   [NumBanks-1:0] part2_valid_q;
  entry_t [NumBanks-1:0] part2_entry_q;
  mask_t  [NumBanks-1:0] part2_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_part0_q  <= '0;
      slot_part1_q  <= '0;
      replay_part_q <= '0;
      part2_valid_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        slot_part0_q[s] <= alloc[s] && !mreq_i[s].store && new_use0_i[s];
        slot_part1_q[s] <= alloc[s] && !mreq_i[s].store && new_use1_i[s];
      end
      replay_part_q <= part_bank_i;
      part2_valid_q <= part_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      slot_entry_q[s] <= alloc_entry[s];
      slot_bank0_q[s] <= bank_of_line(new_span_i[s].line0);
      slot_bank1_q[s] <= bank_of_line(new_span_i[s].line1);
      slot_mask0_q[s] <= new_span_i[s].mask0;
      slot_mask1_q[s] <= new_span_i[s].mask1;
    end
    replay_entry_q <= bank_entry_i;
    replay_mask_q  <= bank_mask_i;
    part2_entry_q  <= part_entry;
    part2_mask_q   <= part_mask;
  end

  // Place the part lines of the previous EX2 on their banks
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      part_valid[b] = replay_part_q[b];
      part_entry[b] = replay_entry_q[b];
      part_mask[b]  = replay_mask_q[b];
      for (int s = 0; s < 2; s++) begin
        if (slot_part0_q[s] && slot_bank0_q[s] == bank_t'(b)) begin
          part_valid[b] = 1'b1;
          part_entry[b] = slot_entry_q[s];
          part_mask[b]  = slot_mask0_q[s];
        end
        if (slot_part1_q[s] && slot_bank1_q[s] == bank_t'(b)) begin
          part_valid[b] = 1'b1;
          part_entry[b] = slot_entry_q[s];
          part_mask[b]  = slot_mask1_q[s];
        end
      end
    end
  end

  // Forwarding choice, read in EX3
  logic   [1:0] fwd_pair_q;
  entry_t [1:0] fwd_entry_q;
  data_t  [1:0] pair_data_q;
  logic   [1:0] copy_q;
  entry_t [1:0] copy_entry_q;
  data_t  [1:0] fwd_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) copy_q[s] <= alloc[s] && lane_only[s];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < 2; s++) begin
      fwd_pair_q[s]   <= fwd_pair_i[s];
      fwd_entry_q[s]  <= fwd_entry_i[s];
      copy_entry_q[s] <= alloc_entry[s];
      if (fwd_pair_i[s]) pair_data_q[s] <= new_line_data_i[elder_i];
    end
  end

  // Pad the payload to every index the choice can hold, so that no read passes its end
  data_t  [EntrySpan-1:0] data_pad;

  assign data_pad = (EntrySpan * VecBits)'(data_q);

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      fwd_data[s] = fwd_pair_q[s] ? pair_data_q[s] : data_pad[fwd_entry_q[s]];
    end
  end

  assign fwd_data_o = fwd_data;

  // Entry control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      pend0_q     <= '0;
      pend1_q     <= '0;
      lane_wait_q <= '0;
      drain_q     <= '0;
      deps_q      <= '0;
      wait_q      <= '0;
    end else begin
      for (int e = 0; e < AllEntries; e++) begin
        if (valid_q[e]) begin
          pend0_q[e] <= pend0_next[e];
          pend1_q[e] <= pend1_next[e];
          if (replay_done_i[e]) begin
            lane_wait_q[e] <= 1'b0;
            drain_q[e] <= !store_q[e];
          end
          if (free_now[e]) begin
            valid_q[e] <= 1'b0;
            drain_q[e] <= 1'b0;
          end
          if (!replay_done_i[e] && !drain_q[e] && wait_q[e] != '1) begin
            wait_q[e] <= wait_q[e] + 1'b1;
          end
        end
        deps_q[e] <= deps_q[e] & active[(e/Entries)*Entries+:Entries];
      end
      for (int s = 0; s < 2; s++) begin
        if (alloc[s]) begin
          valid_q[alloc_entry[s]] <= 1'b1;
          pend0_q[alloc_entry[s]] <= fresh_pend0[s];
          pend1_q[alloc_entry[s]] <= fresh_pend1[s];
          lane_wait_q[alloc_entry[s]] <= lane_only[s];
          drain_q[alloc_entry[s]] <= 1'b0;
          wait_q[alloc_entry[s]] <= '0;
          deps_q[alloc_entry[s]] <= fresh_deps[s];
        end
      end
    end
  end

  // Entry fields and payload
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < AllEntries; e++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (part2_valid_q[b] && part2_entry_q[b] == EntryBits'(e)) begin
          for (int k = 0; k < VecBytes; k++) begin
            if (part2_mask_q[b][k]) data_q[e][8*k+:8] <= ram_rdata_i[b][8*k+:8];
          end
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (copy_q[s] && copy_entry_q[s] == EntryBits'(e)) data_q[e] <= fwd_data[s];
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (mreq_i[s].valid) begin
        store_q[alloc_entry[s]]  <= mreq_i[s].store;
        vector_q[alloc_entry[s]] <= mreq_i[s].vector;
        sign_q[alloc_entry[s]]   <= mreq_i[s].sign;
        size_q[alloc_entry[s]]   <= mreq_i[s].size;
        dest_q[alloc_entry[s]]   <= mreq_i[s].dest;
        span_q[alloc_entry[s]]   <= new_span_i[s];
        stamp_q[alloc_entry[s]]  <= {now_q, 1'(s == int'(young_i))};
        if (mreq_i[s].store) data_q[alloc_entry[s]] <= new_line_data_i[s];
      end
    end
  end

  // Credits back to the scheduler, from a register
  // Every access of EX2 that takes no entry (complete, guarded off or killed) and every entry
  // freed in the cycle return their credits in the next one, so no grant, lane claim or kill
  // reaches the scheduler's count in the same cycle.
  logic [Threads-1:0][3:0] returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        logic [3:0] passed;
        passed = '0;
        for (int s = 0; s < 2; s++) begin
          if (mreq_i[s].valid && new_thread_i[s] == ThreadBits'(t) && !alloc[s]) begin
            passed = passed + 1'b1;
          end
        end
        returned_q[t] <= 4'($countones(free_now[t*Entries+:Entries])) + passed;
      end
    end
  end

  assign credit_ret_o = returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_empty_o <= '1;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        logic held;
        held = 1'b0;
        for (int i = 0; i < Entries; i++) begin
          if (valid_q[t*Entries+i] && !free_now[t*Entries+i]) held = 1'b1;
        end
        for (int s = 0; s < 2; s++) begin
          if (alloc[s] && new_thread_i[s] == ThreadBits'(t)) held = 1'b1;
        end
        replay_empty_o[t] <= !held;
      end
    end
  end

`ifndef SYNTHESIS
  // Credits cover the entries, so every access of EX2 has a free entry chosen for it
  for (genvar s = 0; s < 2; s++) begin : g_alloc_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) mreq_i[s].valid |-> alloc_found[s])
    else $error("slot %0d has no free entry: replay buffer full", s);
  end

  // The kill reaches only registers
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < 2; s++) begin
        assert (!(alloc[s] && |(kill_i & (Threads'(1) << new_thread_i[s]))))
        else $error("slot %0d: a killed access took an entry", s);
      end
    end
  end

  // Every entry finishes within the replay bound
  for (genvar e = 0; e < AllEntries; e++) begin : g_entry_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[e] |-> wait_q[e] < WaitBits'(ReplayBound))
    else $error("replay entry %0d waited past the bound", e);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !valid_q[e] |-> !(pend0_q[e] || pend1_q[e] || lane_wait_q[e] || drain_q[e]))
    else $error("free entry %0d holds state", e);
  end
`endif

endmodule
