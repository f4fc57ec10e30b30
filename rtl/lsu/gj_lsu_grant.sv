// LSU bank grants and lane claims

module gj_lsu_grant
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type span_t = logic,
    parameter type lane_ctl_t = logic,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Entries = MemCredits,
    localparam int unsigned AllEntries = Threads * Entries,
    localparam int unsigned EntryBits = $clog2(AllEntries)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The grants read the fields of a request that a lane carries
    input  gj_mreq_t  [            1:0]                 mreq_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  span_t     [            1:0]                 new_span_i,
    input  logic      [            1:0]                 new_req_i,
    input  logic      [            1:0]                 killed_i,
    input  logic      [            1:0][ThreadBits-1:0] new_thread_i,
    input  logic      [            1:0]                 fwd_i,
    input  logic      [            1:0]                 behind_i,
    input  logic      [   NumBanks-1:0]                 forced_bank_i,
    input  logic      [   NumBanks-1:0]                 pick_live_i,
    input  logic      [   NumBanks-1:0][AllEntries-1:0] pick_hot_i,
    input  logic      [   NumBanks-1:0][ EntryBits-1:0] pick_entry_i,
    input  logic      [   NumBanks-1:0]                 pick_line1_i,
    input  logic      [   NumBanks-1:0]                 pick_both_i,
    input  logic      [   NumBanks-1:0]                 pick_store_i,
    input  logic                                        hold_live_i,
    input  logic      [ AllEntries-1:0]                 hold_hot_i,
    input  logic      [  EntryBits-1:0]                 hold_entry_i,
    input  logic      [ AllEntries-1:0][AllEntries-1:0] older_i,
    input  logic      [ AllEntries-1:0]                 entry_vector_i,
    input  logic      [ AllEntries-1:0][           4:0] entry_dest_i,
    input  logic      [ AllEntries-1:0][           1:0] entry_size_i,
    input  logic      [ AllEntries-1:0]                 entry_sign_i,
    input  span_t     [ AllEntries-1:0]                 entry_span_i,
    output logic      [   NumBanks-1:0]                 thread_bank_o,
    output logic      [   NumBanks-1:0]                 use_bank_o,
    output logic      [   NumBanks-1:0]                 part_bank_o,
    output logic      [ AllEntries-1:0]                 use0_o,
    output logic      [ AllEntries-1:0]                 use1_o,
    output logic      [ AllEntries-1:0]                 replay_done_o,
    output logic      [            1:0]                 new_done_o,
    output logic      [            1:0]                 new_use0_o,
    output logic      [            1:0]                 new_use1_o,
    output logic      [            1:0]                 new_lane_ok_o,
    output lane_ctl_t [ReturnLanes-1:0]                 claim_o,
    output gj_mdest_t [ReturnLanes-1:0]                 land_o
);

  localparam int unsigned LaneBits = $clog2(ReturnLanes);
  localparam int unsigned Claimers = NumBanks + 1;
  localparam int unsigned RankBits = ($clog2(Claimers) > LaneBits + 1) ? $clog2(Claimers) : LaneBits + 1;

  typedef logic [EntryBits-1:0] entry_t;

  // Grant the picks
  logic [NumBanks-1:0] replay_bank;
  logic [NumBanks-1:0] mate_gnt;
  logic [NumBanks-1:0] complete;
  logic [NumBanks-1:0] lead;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      replay_bank[b] = pick_live_i[b] && !forced_bank_i[b];
    end
    for (int b = 0; b < NumBanks; b++) begin
      int up;
      int down;
      up   = (b + 1) % NumBanks;
      down = (b + NumBanks - 1) % NumBanks;
      if (pick_line1_i[b]) begin
        mate_gnt[b] = replay_bank[down] && !pick_line1_i[down]
                      && |(pick_hot_i[down] & pick_hot_i[b]);
      end else begin
        mate_gnt[b] = replay_bank[up] && pick_line1_i[up] && |(pick_hot_i[up] & pick_hot_i[b]);
      end
      complete[b] = replay_bank[b] && (!pick_both_i[b] || mate_gnt[b]);
      lead[b] = !pick_line1_i[b] || !pick_both_i[b];
    end
  end

  // Lanes go to replayed loads first, oldest first
  logic   [Claimers-1:0]                 claim_req;
  entry_t [Claimers-1:0]                 claim_entry;
  logic   [Claimers-1:0][AllEntries-1:0] claim_hot;
  logic   [Claimers-1:0][  Claimers-1:0] claim_older;
  logic   [Claimers-1:0][  RankBits-1:0] claim_rank;
  logic   [Claimers-1:0]                 claim_ok;
  logic   [  LaneBits:0]                 replay_lanes;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      claim_req[b]   = lead[b] && complete[b] && !pick_store_i[b];
      claim_entry[b] = pick_entry_i[b];
      claim_hot[b]   = pick_hot_i[b];
    end
    claim_req[NumBanks]   = hold_live_i;
    claim_entry[NumBanks] = hold_entry_i;
    claim_hot[NumBanks]   = hold_hot_i;

    // Read the age bits through the one-hot picks
    // The encoded entry numbers also drive the bank data selects, and their buffer trees made
    // them arrive late at the lane ranks.
    for (int i = 0; i < Claimers; i++) begin
      logic [AllEntries-1:0] row;
      row = '0;
      for (int e = 0; e < AllEntries; e++) begin
        if (claim_hot[i][e]) row = row | older_i[e];
      end
      for (int j = 0; j < Claimers; j++) begin
        claim_older[i][j] = j != i && |(row & claim_hot[j]);
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The claims need their ranks only
  gj_lsu_oldest #(
      .Width   (Claimers),
      .Ranked  (1'b1),
      .RankBits(RankBits)
  ) u_claim_oldest (
      .req_i  (claim_req),
      .older_i(claim_older),
      .first_o(),
      .rank_o (claim_rank)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    for (int i = 0; i < Claimers; i++) begin
      claim_ok[i] = claim_req[i] && claim_rank[i] < RankBits'(ReturnLanes);
    end
    replay_lanes = $countones(claim_req) > ReturnLanes ?
        (LaneBits + 1)'(ReturnLanes) : (LaneBits + 1)'($countones(claim_req));
  end

  // A load that gets no lane drops its grants for this cycle
  logic [NumBanks-1:0] use_bank;
  logic [NumBanks-1:0] done_bank;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic lane_ok;
      lane_ok = lead[b] ? claim_ok[b] : claim_ok[(b+NumBanks-1)%NumBanks];
      use_bank[b] = replay_bank[b] && (pick_store_i[b] || !complete[b] || lane_ok);
      part_bank_o[b] = use_bank[b] && !pick_store_i[b] && !complete[b];
      done_bank[b] = lead[b] && complete[b] && (pick_store_i[b] || claim_ok[b]);
    end
    use0_o = '0;
    use1_o = '0;
    replay_done_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (use_bank[b] && !pick_line1_i[b]) use0_o = use0_o | pick_hot_i[b];
      if (use_bank[b] && pick_line1_i[b]) use1_o = use1_o | pick_hot_i[b];
      if (done_bank[b]) replay_done_o = replay_done_o | pick_hot_i[b];
    end
    if (claim_ok[NumBanks]) replay_done_o = replay_done_o | hold_hot_i;
  end

  assign use_bank_o = use_bank;

  // New accesses take the banks left, physical M0 first
  logic [         1:0] new_gnt0;
  logic [         1:0] new_gnt1;
  logic [NumBanks-1:0] slot0_bank;
  logic [NumBanks-1:0] free_bank;

  always_comb begin
    free_bank  = ~forced_bank_i & ~replay_bank;
    slot0_bank = '0;
    if (new_req_i[0]) begin
      slot0_bank[bank_of_line(new_span_i[0].line0)] = 1'b1;
      if (new_span_i[0].two) slot0_bank[bank_of_line(new_span_i[0].line1)] = 1'b1;
    end
    new_gnt0[0] = new_req_i[0] && free_bank[bank_of_line(new_span_i[0].line0)];
    new_gnt1[0] = new_req_i[0] && new_span_i[0].two
        && free_bank[bank_of_line(new_span_i[0].line1)];
    new_gnt0[1] = new_req_i[1] && free_bank[bank_of_line(new_span_i[1].line0)] &&
        !slot0_bank[bank_of_line(new_span_i[1].line0)];
    new_gnt1[1] = new_req_i[1] && new_span_i[1].two
        && free_bank[bank_of_line(new_span_i[1].line1)]
        && !slot0_bank[bank_of_line(new_span_i[1].line1)];
  end

  // Banks taken by replays and new accesses
  always_comb begin
    thread_bank_o = replay_bank;
    if (new_req_i[0]) begin
      thread_bank_o[bank_of_line(new_span_i[0].line0)] = 1'b1;
      if (new_span_i[0].two) thread_bank_o[bank_of_line(new_span_i[0].line1)] = 1'b1;
    end
    if (new_req_i[1]) begin
      thread_bank_o[bank_of_line(new_span_i[1].line0)] = 1'b1;
      if (new_span_i[1].two) thread_bank_o[bank_of_line(new_span_i[1].line1)] = 1'b1;
    end
  end

  // Lanes left for new loads, physical M0 first
  logic [1:0]               bank_complete;
  logic [1:0]               new_lane_req;
  logic [1:0]               new_lane_ok;
  logic [1:0][LaneBits-1:0] new_lane;
  logic [1:0]               new_use0;
  logic [1:0]               new_use1;

  always_comb begin
    logic [LaneBits:0] next_lane;
    next_lane = replay_lanes;
    for (int s = 0; s < 2; s++) begin
      bank_complete[s] = !behind_i[s] && !fwd_i[s] && new_gnt0[s]
          && (!new_span_i[s].two || new_gnt1[s]);
      new_lane_req[s] = new_req_i[s] && !mreq_i[s].store && (bank_complete[s] || fwd_i[s]);
      new_lane_ok[s] = new_lane_req[s] && next_lane != (LaneBits + 1)'(ReturnLanes);
      new_lane[s] = next_lane[LaneBits-1:0];
      if (new_lane_ok[s]) next_lane = next_lane + 1'b1;
      new_done_o[s] = new_req_i[s] && ((bank_complete[s] && mreq_i[s].store) || new_lane_ok[s]);
      new_use0[s] = new_gnt0[s] && !behind_i[s] && !fwd_i[s]
          && (mreq_i[s].store || !bank_complete[s] || new_lane_ok[s]);
      new_use1[s] = new_gnt1[s] && !behind_i[s] && !fwd_i[s]
          && (mreq_i[s].store || !bank_complete[s] || new_lane_ok[s]);
    end
  end

  assign new_use0_o    = new_use0;
  assign new_use1_o    = new_use1;
  assign new_lane_ok_o = new_lane_ok;

  // Lanes claimed this cycle
  always_comb begin
    claim_o = '0;
    land_o  = '0;
    for (int l = 0; l < ReturnLanes; l++) begin
      for (int i = 0; i < Claimers; i++) begin
        entry_t e;
        e = claim_entry[i];
        if (claim_ok[i] && claim_rank[i][LaneBits-1:0] == LaneBits'(l)) begin
          claim_o[l].valid = 1'b1;
          claim_o[l].thread = ThreadBits'(e / Entries);
          claim_o[l].vector = entry_vector_i[e];
          claim_o[l].dest = entry_dest_i[e];
          claim_o[l].size = entry_size_i[e];
          claim_o[l].sign = entry_sign_i[e];
          claim_o[l].off = entry_span_i[e].off;
          if (i < NumBanks) begin
            claim_o[l].use0 = !pick_line1_i[i];
            claim_o[l].use1 = pick_line1_i[i] || pick_both_i[i];
          end
          claim_o[l].bank0 = bank_of_line(entry_span_i[e].line0);
          claim_o[l].bank1 = bank_of_line(entry_span_i[e].line1);
          claim_o[l].mask0 = entry_span_i[e].mask0;
          claim_o[l].mask1 = entry_span_i[e].mask1;
          claim_o[l].from_entry = 1'b1;
          claim_o[l].entry = e;
          land_o[l].valid = 1'b1;
          land_o[l].thread = ThreadBits'(e / Entries);
          land_o[l].vector = entry_vector_i[e];
          land_o[l].dest = entry_dest_i[e];
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (new_lane_ok[s] && !killed_i[s] && new_lane[s] == LaneBits'(l)) begin
          claim_o[l].valid = 1'b1;
          claim_o[l].thread = new_thread_i[s];
          claim_o[l].vector = mreq_i[s].vector;
          claim_o[l].dest = mreq_i[s].dest;
          claim_o[l].size = mreq_i[s].size;
          claim_o[l].sign = mreq_i[s].sign;
          claim_o[l].off = new_span_i[s].off;
          claim_o[l].use0 = new_use0[s];
          claim_o[l].use1 = new_use1[s];
          claim_o[l].bank0 = bank_of_line(new_span_i[s].line0);
          claim_o[l].bank1 = bank_of_line(new_span_i[s].line1);
          claim_o[l].mask0 = new_span_i[s].mask0;
          claim_o[l].mask1 = new_span_i[s].mask1;
          claim_o[l].from_slot = fwd_i[s];
          claim_o[l].slot = 1'(s);
        end
      end
    end
  end

endmodule
