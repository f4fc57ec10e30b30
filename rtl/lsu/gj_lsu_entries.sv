// LSU replay and holding entries

module gj_lsu_entries
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type span_t = logic,
    parameter int unsigned WaitBits = 16,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned VecBits = Cfg.vec_bits,
    localparam int unsigned VecBytes = VecBits / 8,
    localparam int unsigned OffBits = $clog2(VecBytes),
    localparam int unsigned Entries = MemCredits,
    localparam int unsigned AllEntries = Threads * Entries,
    localparam int unsigned EntryBits = $clog2(AllEntries),
    localparam int unsigned ThreadSel = (Threads > 1) ? $clog2(Threads) : 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The entries keep the fields of a request that its replay and its lane need
    input  gj_mreq_t [           1:0]                 mreq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [   Threads-1:0]                 kill_i,
    input  span_t    [           1:0]                 new_span_i,
    input  logic     [           1:0]                 new_req_i,
    input  logic     [           1:0]                 killed_i,
    input  logic     [           1:0][ThreadBits-1:0] new_thread_i,
    input  logic     [           1:0][   VecBits-1:0] new_line_data_i,
    input  logic     [           1:0][   Entries-1:0] hazard_i,
    input  logic                                      pair_i,
    input  logic                                      pair_hazard_i,
    input  logic                                      pair_fwd_i,
    input  logic                                      young_i,
    input  logic     [           1:0]                 fwd_i,
    input  logic     [           1:0]                 fwd_pair_i,
    input  logic     [           1:0][ EntryBits-1:0] fwd_entry_i,
    input  logic     [           1:0]                 new_done_i,
    input  logic     [           1:0]                 new_lane_ok_i,
    input  logic     [           1:0]                 new_use0_i,
    input  logic     [           1:0]                 new_use1_i,
    input  logic     [           1:0]                 fresh_pend0_i,
    input  logic     [           1:0]                 fresh_pend1_i,
    input  logic     [           1:0]                 fresh_active_i,
    input  logic     [AllEntries-1:0]                 use0_i,
    input  logic     [AllEntries-1:0]                 use1_i,
    input  logic     [AllEntries-1:0]                 replay_done_i,
    input  logic     [  NumBanks-1:0]                 part_bank_i,
    input  logic     [  NumBanks-1:0][ EntryBits-1:0] pick_entry_i,
    input  logic     [  NumBanks-1:0][  VecBytes-1:0] bank_mask_i,
    input  logic     [  NumBanks-1:0][   VecBits-1:0] ram_rdata_i,
    output logic     [AllEntries-1:0]                 valid_o,
    output logic     [AllEntries-1:0]                 store_o,
    output logic     [AllEntries-1:0]                 vector_o,
    output logic     [AllEntries-1:0]                 sign_o,
    output logic     [AllEntries-1:0][           1:0] size_o,
    output logic     [AllEntries-1:0][           4:0] dest_o,
    output logic     [AllEntries-1:0][  LineBits-1:0] line_o,
    output logic     [AllEntries-1:0][   OffBits-1:0] off_o,
    output logic     [AllEntries-1:0]                 pend0_o,
    output logic     [AllEntries-1:0]                 pend1_o,
    output logic     [AllEntries-1:0]                 lane_wait_o,
    output logic     [AllEntries-1:0][   Entries-1:0] deps_o,
    output logic     [AllEntries-1:0][AllEntries-1:0] older_o,
    output logic     [AllEntries-1:0][  WaitBits-1:0] wait_o,
    output logic     [AllEntries-1:0][   VecBits-1:0] data_o,
    output logic     [AllEntries-1:0]                 pend0_next_o,
    output logic     [AllEntries-1:0]                 pend1_next_o,
    output logic     [AllEntries-1:0]                 active_next_o,
    output logic     [AllEntries-1:0]                 blocked_next_o,
    output logic     [           1:0]                 settle_o,
    output logic     [           1:0]                 alloc_o,
    output logic     [           1:0]                 lane_only_o,
    output logic     [           1:0][ EntryBits-1:0] alloc_entry_o,
    output logic     [           1:0][   VecBits-1:0] fwd_data_o,
    output logic     [   Threads-1:0][           3:0] credit_ret_o,
    output logic     [   Threads-1:0]                 replay_empty_o
);

  localparam int unsigned LocalBits = $clog2(Entries);
  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [VecBytes-1:0] mask_t;
  typedef logic [VecBits-1:0] data_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [OffBits-1:0] off_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [EntryBits-1:0] entry_t;

  // Entry registers
  logic  [AllEntries-1:0]                 valid_q;
  logic  [AllEntries-1:0]                 store_q;
  logic  [AllEntries-1:0]                 vector_q;
  logic  [AllEntries-1:0]                 sign_q;
  logic  [AllEntries-1:0][           1:0] size_q;
  logic  [AllEntries-1:0][           4:0] dest_q;
  line_t [AllEntries-1:0]                 line_q;
  off_t  [AllEntries-1:0]                 off_q;
  logic  [AllEntries-1:0]                 pend0_q;
  logic  [AllEntries-1:0]                 pend1_q;
  logic  [AllEntries-1:0]                 lane_wait_q;
  logic  [AllEntries-1:0]                 drain_q;
  logic  [AllEntries-1:0][   Entries-1:0] deps_q;
  logic  [AllEntries-1:0][AllEntries-1:0] older_q;
  logic  [AllEntries-1:0][  WaitBits-1:0] wait_q;
  data_t [AllEntries-1:0]                 data_q;

  assign valid_o     = valid_q;
  assign store_o     = store_q;
  assign vector_o    = vector_q;
  assign sign_o      = sign_q;
  assign size_o      = size_q;
  assign dest_o      = dest_q;
  assign line_o      = line_q;
  assign off_o       = off_q;
  assign pend0_o     = pend0_q;
  assign pend1_o     = pend1_q;
  assign lane_wait_o = lane_wait_q;
  assign deps_o      = deps_q;
  assign older_o     = older_q;
  assign wait_o      = wait_q;
  assign data_o      = data_q;

  // New accesses that take an entry
  logic       elder;
  logic [1:0] settle;
  logic [1:0] alloc;
  logic [1:0] lane_only;

  always_comb begin
    elder = mreq_i[0].enc_m1;
    for (int s = 0; s < 2; s++) begin
      settle[s] = new_req_i[s] && !new_done_i[s];
      alloc[s] = settle[s] && !killed_i[s];
      lane_only[s] = fwd_i[s] && !new_lane_ok_i[s];
    end
  end

  assign settle_o    = settle;
  assign alloc_o     = alloc;
  assign lane_only_o = lane_only;

  // Free entries for the new accesses
  logic [1:0][EntryBits-1:0] alloc_entry;
  logic [1:0]                alloc_found;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [  Entries-1:0] free;
      logic                 skip;
      logic                 found_first;
      logic                 found_second;
      logic [LocalBits-1:0] first;
      logic [LocalBits-1:0] second;
      free = ~valid_q[int'(new_thread_i[s][ThreadSel-1:0])*Entries+:Entries];
      skip = pair_i && s != int'(elder) && settle[elder];
      found_first = 1'b0;
      found_second = 1'b0;
      first = '0;
      second = '0;
      for (int i = 0; i < Entries; i++) begin
        if (free[i] && found_first && !found_second) begin
          found_second = 1'b1;
          second = LocalBits'(i);
        end
        if (free[i] && !found_first) begin
          found_first = 1'b1;
          first = LocalBits'(i);
        end
      end
      alloc_entry[s] = EntryBits'(int'(new_thread_i[s][ThreadSel-1:0]) * Entries)
          + EntryBits'(skip ? second : first);
      alloc_found[s] = skip ? found_second : found_first;
    end
  end

  assign alloc_entry_o = alloc_entry;

  // Entry state after this cycle
  logic [AllEntries-1:0] pend0_next;
  logic [AllEntries-1:0] pend1_next;
  logic [AllEntries-1:0] active_next;
  logic [AllEntries-1:0] free_now;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      pend0_next[e] = valid_q[e] && pend0_q[e] && !use0_i[e];
      pend1_next[e] = valid_q[e] && pend1_q[e] && !use1_i[e];
      active_next[e] = pend0_next[e] || pend1_next[e];
      free_now[e] = drain_q[e] || (replay_done_i[e] && store_q[e]);
    end
    for (int e = 0; e < AllEntries; e++) begin
      blocked_next_o[e] = |(deps_q[e] & active_next[(e/Entries)*Entries+:Entries]);
    end
  end

  assign pend0_next_o  = pend0_next;
  assign pend1_next_o  = pend1_next;
  assign active_next_o = active_next;

  // Part-line load data lands in its entry in EX4
  logic   [NumBanks-1:0] part_valid;
  entry_t [NumBanks-1:0] part_entry;
  mask_t  [NumBanks-1:0] part_mask;
  logic   [NumBanks-1:0] part1_valid_q;
  entry_t [NumBanks-1:0] part1_entry_q;
  mask_t  [NumBanks-1:0] part1_mask_q;
  logic   [NumBanks-1:0] part2_valid_q;
  entry_t [NumBanks-1:0] part2_entry_q;
  mask_t  [NumBanks-1:0] part2_mask_q;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      part_valid[b] = part_bank_i[b];
      part_entry[b] = pick_entry_i[b];
      part_mask[b]  = bank_mask_i[b];
      for (int s = 0; s < 2; s++) begin
        if (alloc[s] && !mreq_i[s].store) begin
          if (new_use0_i[s] && bank_of_line(new_span_i[s].line0) == bank_t'(b)) begin
            part_valid[b] = 1'b1;
            part_entry[b] = alloc_entry[s];
            part_mask[b]  = new_span_i[s].mask0;
          end
          if (new_use1_i[s] && bank_of_line(new_span_i[s].line1) == bank_t'(b)) begin
            part_valid[b] = 1'b1;
            part_entry[b] = alloc_entry[s];
            part_mask[b]  = new_span_i[s].mask1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part1_valid_q <= '0;
      part2_valid_q <= '0;
    end else begin
      part1_valid_q <= part_valid;
      part2_valid_q <= part1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    part1_entry_q <= part_entry;
    part1_mask_q  <= part_mask;
    part2_entry_q <= part1_entry_q;
    part2_mask_q  <= part1_mask_q;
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
      if (fwd_pair_i[s]) pair_data_q[s] <= new_line_data_i[elder];
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      fwd_data[s] = fwd_pair_q[s] ? pair_data_q[s] : data_q[fwd_entry_q[s]];
    end
  end

  assign fwd_data_o = fwd_data;

  // Entry control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pend0_q <= '0;
      pend1_q <= '0;
      lane_wait_q <= '0;
      drain_q <= '0;
      deps_q <= '0;
      older_q <= '0;
      wait_q <= '0;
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
        for (int o = 0; o < Entries; o++) begin
          deps_q[e][o] <= deps_q[e][o] && active_next[(e/Entries)*Entries+o];
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (alloc[s]) begin
          valid_q[alloc_entry[s]] <= 1'b1;
          pend0_q[alloc_entry[s]] <= fresh_pend0_i[s];
          pend1_q[alloc_entry[s]] <= fresh_pend1_i[s];
          lane_wait_q[alloc_entry[s]] <= lane_only[s];
          drain_q[alloc_entry[s]] <= 1'b0;
          wait_q[alloc_entry[s]] <= '0;
          for (int o = 0; o < Entries; o++) begin
            deps_q[alloc_entry[s]][o] <= !lane_only[s] && hazard_i[s][o]
                && active_next[int'(new_thread_i[s][ThreadSel-1:0])*Entries+o];
          end
          if (pair_i && s != int'(elder) && pair_hazard_i && !pair_fwd_i && alloc[elder]
              && fresh_active_i[elder]) begin
            deps_q[alloc_entry[s]][alloc_entry[elder][LocalBits-1:0]] <= 1'b1;
          end
          for (int o = 0; o < AllEntries; o++) begin
            older_q[alloc_entry[s]][o] <= valid_q[o];
            older_q[o][alloc_entry[s]] <= 1'b0;
          end
        end
      end

      // Two entries taken in one cycle: the encoded M0 of a bundle, else physical M0, is older
      if (alloc[0] && alloc[1]) begin
        older_q[alloc_entry[young_i]][alloc_entry[!young_i]] <= 1'b1;
      end
    end
  end

  // Entry payload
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
      if (alloc[s]) begin
        store_q[alloc_entry[s]] <= mreq_i[s].store;
        vector_q[alloc_entry[s]] <= mreq_i[s].vector;
        sign_q[alloc_entry[s]] <= mreq_i[s].sign;
        size_q[alloc_entry[s]] <= mreq_i[s].size;
        dest_q[alloc_entry[s]] <= mreq_i[s].dest;
        line_q[alloc_entry[s]] <= new_span_i[s].line0;
        off_q[alloc_entry[s]] <= new_span_i[s].off;
        if (mreq_i[s].store) begin
          data_q[alloc_entry[s]] <= new_line_data_i[s];
        end
      end
    end
  end

  // Credits back to the scheduler
  // Entries freed in a cycle return their credits in the next one from a register, which keeps
  // the grants and lane claims out of the scheduler's credit count. A new access that would have
  // waited in an entry but is killed on arrival returns its credit with that register as well, so
  // that the late kill reaches only registers and no output.
  logic [Threads-1:0][3:0] freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        logic [3:0] dropped;
        dropped = '0;
        for (int s = 0; s < 2; s++) begin
          if (settle[s] && kill_i[t] && new_thread_i[s] == ThreadBits'(t)) begin
            dropped = dropped + 1'b1;
          end
        end
        freed_q[t] <= 4'($countones(free_now[t*Entries+:Entries])) + dropped;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      credit_ret_o[t] = freed_q[t];
      for (int s = 0; s < 2; s++) begin
        if (mreq_i[s].valid && new_thread_i[s] == ThreadBits'(t)
            && (!mreq_i[s].exec || new_done_i[s])) begin
          credit_ret_o[t] = credit_ret_o[t] + 1'b1;
        end
      end
    end
  end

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
  // Credits cover the entries, so a losing access always finds one
  for (genvar s = 0; s < 2; s++) begin : g_alloc_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc[s] |-> alloc_found[s])
    else $error("slot %0d lost an access: replay buffer full", s);
  end

  // Every entry finishes within this many cycles of its EX2, 154 at four threads
  localparam int unsigned ReplayBound = (16 * AllEntries + 55) / 7;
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
