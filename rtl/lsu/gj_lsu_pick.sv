// LSU bank and lane-wait picks

module gj_lsu_pick
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type span_t = logic,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Entries = MemCredits,
    localparam int unsigned AllEntries = Threads * Entries,
    localparam int unsigned EntryBits = $clog2(AllEntries),
    localparam int unsigned ThreadSel = (Threads > 1) ? $clog2(Threads) : 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The picks read the store and slot order flags of a request only
    input  gj_mreq_t [           1:0]                 mreq_i,
    input  span_t    [           1:0]                 new_span_i,
    input  span_t    [AllEntries-1:0]                 entry_span_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [           1:0]                 killed_i,
    input  logic     [           1:0][   Entries-1:0] hazard_i,
    input  logic                                      pair_i,
    input  logic                                      pair_hazard_i,
    input  logic                                      pair_fwd_i,
    input  logic                                      young_i,
    input  logic     [           1:0]                 new_use0_i,
    input  logic     [           1:0]                 new_use1_i,
    input  logic     [           1:0]                 settle_i,
    input  logic     [           1:0]                 lane_only_i,
    input  logic     [           1:0][ EntryBits-1:0] alloc_entry_i,
    input  logic     [AllEntries-1:0]                 valid_i,
    input  logic     [AllEntries-1:0]                 store_i,
    input  logic     [AllEntries-1:0]                 pend0_i,
    input  logic     [AllEntries-1:0]                 pend1_i,
    input  logic     [AllEntries-1:0]                 lane_wait_i,
    input  logic     [AllEntries-1:0][AllEntries-1:0] older_i,
    input  logic     [AllEntries-1:0]                 pend0_next_i,
    input  logic     [AllEntries-1:0]                 pend1_next_i,
    input  logic     [AllEntries-1:0]                 active_next_i,
    input  logic     [AllEntries-1:0]                 blocked_next_i,
    input  logic     [AllEntries-1:0]                 replay_done_i,
    output logic     [           1:0]                 fresh_pend0_o,
    output logic     [           1:0]                 fresh_pend1_o,
    output logic     [           1:0]                 fresh_active_o,
    output logic     [  NumBanks-1:0]                 pick_live_o,
    output logic     [  NumBanks-1:0][AllEntries-1:0] pick_hot_o,
    output logic     [  NumBanks-1:0][ EntryBits-1:0] pick_entry_o,
    output logic     [  NumBanks-1:0]                 pick_line1_o,
    output logic     [  NumBanks-1:0]                 pick_both_o,
    output logic     [  NumBanks-1:0]                 pick_store_o,
    output logic                                      hold_live_o,
    output logic     [AllEntries-1:0]                 hold_hot_o,
    output logic     [ EntryBits-1:0]                 hold_entry_o
);

  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [EntryBits-1:0] entry_t;

  function automatic entry_t entry_of(input logic [AllEntries-1:0] hot);
    entry_t index;
    index = '0;
    for (int e = 0; e < AllEntries; e++) begin
      if (hot[e]) index = index | entry_t'(e);
    end
    return index;
  endfunction

  // Bank picks for this cycle, chosen at the end of the last one
  logic   [  NumBanks-1:0]                 pick_valid_q;
  logic   [  NumBanks-1:0][AllEntries-1:0] pick_hot_q;
  entry_t [  NumBanks-1:0]                 pick_entry_q;
  logic   [  NumBanks-1:0]                 pick_line1_q;
  logic   [  NumBanks-1:0]                 pick_both_q;
  logic   [  NumBanks-1:0]                 pick_fresh_q;
  logic   [  NumBanks-1:0]                 pick_slot_q;
  logic   [  NumBanks-1:0]                 pick_store_q;

  // Entry that waits only for a lane, chosen the same way
  logic                                    hold_valid_q;
  logic   [AllEntries-1:0]                 hold_hot_q;
  entry_t                                  hold_entry_q;
  logic                                    hold_fresh_q;
  logic                                    hold_slot_q;

  // A fresh entry picked for this cycle is dropped when its bundle was killed
  logic   [           1:0]                 killed_q;

  logic   [  NumBanks-1:0]                 pick_live;
  logic                                    hold_live;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pick_live[b] = pick_valid_q[b] && !(pick_fresh_q[b] && killed_q[pick_slot_q[b]]);
    end
    hold_live = hold_valid_q && !(hold_fresh_q && killed_q[hold_slot_q]);
  end

  assign pick_live_o  = pick_live;
  assign pick_hot_o   = pick_hot_q;
  assign pick_entry_o = pick_entry_q;
  assign pick_line1_o = pick_line1_q;
  assign pick_both_o  = pick_both_q;
  assign pick_store_o = pick_store_q;
  assign hold_live_o  = hold_live;
  assign hold_hot_o   = hold_hot_q;
  assign hold_entry_o = hold_entry_q;

  // State of the new entries after this cycle
  logic       elder;
  logic [1:0] fresh_pend0;
  logic [1:0] fresh_pend1;
  logic [1:0] fresh_active;
  logic [1:0] fresh_blocked;

  always_comb begin
    elder = mreq_i[0].enc_m1;
    for (int s = 0; s < 2; s++) begin
      fresh_pend0[s]  = !lane_only_i[s] && !new_use0_i[s];
      fresh_pend1[s]  = !lane_only_i[s] && new_span_i[s].two && !new_use1_i[s];
      fresh_active[s] = settle_i[s] && (fresh_pend0[s] || fresh_pend1[s]);
    end
    for (int s = 0; s < 2; s++) begin
      fresh_blocked[s] = |(hazard_i[s]
          & active_next_i[int'(mreq_i[s].thread[ThreadSel-1:0])*Entries+:Entries]);
      if (pair_i && s != int'(elder) && pair_hazard_i && !pair_fwd_i && fresh_active[elder]) begin
        fresh_blocked[s] = 1'b1;
      end
    end
  end

  assign fresh_pend0_o  = fresh_pend0;
  assign fresh_pend1_o  = fresh_pend1;
  assign fresh_active_o = fresh_active;

  // Pick each bank's oldest ready entry for the next cycle
  logic   [NumBanks-1:0][AllEntries-1:0] ready_req;
  logic   [NumBanks-1:0][AllEntries-1:0] ready_sel;
  logic   [NumBanks-1:0]                 pick_valid_d;
  logic   [NumBanks-1:0][AllEntries-1:0] pick_hot_d;
  entry_t [NumBanks-1:0]                 pick_entry_d;
  logic   [NumBanks-1:0]                 pick_line1_d;
  logic   [NumBanks-1:0]                 pick_both_d;
  logic   [NumBanks-1:0]                 pick_fresh_d;
  logic   [NumBanks-1:0]                 pick_slot_d;
  logic   [NumBanks-1:0]                 pick_store_d;

  always_comb begin
    ready_req = '0;
    for (int e = 0; e < AllEntries; e++) begin
      if (!blocked_next_i[e]) begin
        if (pend0_next_i[e]) ready_req[bank_of_line(entry_span_i[e].line0)][e] = 1'b1;
        if (pend1_next_i[e]) ready_req[bank_of_line(entry_span_i[e].line1)][e] = 1'b1;
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The picks need the oldest requester only, not the ranks
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_pick
    gj_lsu_oldest #(
        .Width(AllEntries)
    ) u_oldest (
        .req_i  (ready_req[b]),
        .older_i(older_i),
        .first_o(ready_sel[b]),
        .rank_o ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pick_valid_d[b] = |ready_sel[b];
      pick_hot_d[b]   = ready_sel[b];
      pick_entry_d[b] = entry_of(ready_sel[b]);
      pick_line1_d[b] = !(|(ready_sel[b] & pend0_next_i & ready_line0_bank(b)));
      pick_both_d[b]  = |(ready_sel[b] & pend0_next_i & pend1_next_i);
      pick_store_d[b] = |(ready_sel[b] & store_i);
      pick_fresh_d[b] = 1'b0;
      pick_slot_d[b]  = 1'b0;
      for (int k = 0; k < 2; k++) begin
        int   s;
        logic want0;
        logic want1;
        s = k == 0 ? int'(!young_i) : int'(young_i);
        want0 = fresh_pend0[s] && bank_of_line(new_span_i[s].line0) == bank_t'(b);
        want1 = fresh_pend1[s] && bank_of_line(new_span_i[s].line1) == bank_t'(b);
        if (!pick_valid_d[b] && fresh_active[s] && !fresh_blocked[s]) begin
          if (want0 || want1) begin
            pick_valid_d[b] = 1'b1;
            pick_hot_d[b]   = AllEntries'(1) << alloc_entry_i[s];
            pick_entry_d[b] = alloc_entry_i[s];
            pick_line1_d[b] = !want0;
            pick_both_d[b]  = fresh_pend0[s] && fresh_pend1[s];
            pick_store_d[b] = mreq_i[s].store;
            pick_fresh_d[b] = 1'b1;
            pick_slot_d[b]  = 1'(s);
          end
        end
      end
    end
  end

  // Entries whose first line lies in a bank
  function automatic logic [AllEntries-1:0] ready_line0_bank(input int b);
    logic [AllEntries-1:0] hits;
    for (int e = 0; e < AllEntries; e++) begin
      hits[e] = bank_of_line(entry_span_i[e].line0) == bank_t'(b);
    end
    return hits;
  endfunction

  // Pick the oldest entry that waits only for a lane
  logic [AllEntries-1:0] hold_req;
  logic [AllEntries-1:0] hold_sel;
  logic                  hold_valid_d;
  logic [AllEntries-1:0] hold_hot_d;
  logic                  hold_fresh_d;
  logic                  hold_slot_d;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      hold_req[e] = valid_i[e] && lane_wait_i[e] && !replay_done_i[e];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  gj_lsu_oldest #(
      .Width(AllEntries)
  ) u_hold_oldest (
      .req_i  (hold_req),
      .older_i(older_i),
      .first_o(hold_sel),
      .rank_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    hold_valid_d = |hold_sel;
    hold_hot_d   = hold_sel;
    hold_fresh_d = 1'b0;
    hold_slot_d  = 1'b0;
    for (int k = 0; k < 2; k++) begin
      int s;
      s = k == 0 ? int'(!young_i) : int'(young_i);
      if (!hold_valid_d && settle_i[s] && lane_only_i[s]) begin
        hold_valid_d = 1'b1;
        hold_hot_d   = AllEntries'(1) << alloc_entry_i[s];
        hold_fresh_d = 1'b1;
        hold_slot_d  = 1'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= '0;
      pick_hot_q <= '0;
      pick_entry_q <= '0;
      pick_line1_q <= '0;
      pick_both_q <= '0;
      pick_fresh_q <= '0;
      pick_slot_q <= '0;
      pick_store_q <= '0;
      hold_valid_q <= 1'b0;
      hold_hot_q <= '0;
      hold_entry_q <= '0;
      hold_fresh_q <= 1'b0;
      hold_slot_q <= 1'b0;
      killed_q <= '0;
    end else begin
      pick_valid_q <= pick_valid_d;
      pick_hot_q <= pick_hot_d;
      pick_entry_q <= pick_entry_d;
      pick_line1_q <= pick_line1_d;
      pick_both_q <= pick_both_d;
      pick_fresh_q <= pick_fresh_d;
      pick_slot_q <= pick_slot_d;
      pick_store_q <= pick_store_d;
      hold_valid_q <= hold_valid_d;
      hold_hot_q <= hold_hot_d;
      hold_entry_q <= entry_of(hold_hot_d);
      hold_fresh_q <= hold_fresh_d;
      hold_slot_q <= hold_slot_d;
      killed_q <= killed_i;
    end
  end

`ifndef SYNTHESIS
  // A pick names a live entry that still has that line to do
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_live[b] |-> valid_i[pick_entry_q[b]]
        && (pick_line1_q[b] ? pend1_i[pick_entry_q[b]] : pend0_i[pick_entry_q[b]]))
    else $error("bank %0d picked entry %0d with nothing to do", b, pick_entry_q[b]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_q[b] |-> $onehot(
        pick_hot_q[b]
    ) && pick_hot_q[b][pick_entry_q[b]])
    else $error("bank %0d pick is not one entry", b);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_store_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_live[b] |-> pick_store_q[b] == store_i[pick_entry_q[b]])
    else $error("bank %0d pick carries the wrong store flag", b);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_live |-> valid_i[hold_entry_q] && lane_wait_i[hold_entry_q])
  else $error("lane pick names an entry that does not wait for a lane");
`endif

endmodule
