// LSU bank grants and lane claims

module gj_lsu_grant
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type span_t = logic,
    parameter type record_t = logic,
    parameter type elem_t = logic,
    parameter type lane_ctl_t = logic,
    parameter int unsigned StampBits = 16,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Entries = MemCredits,
    localparam int unsigned AllEntries = Threads * Entries,
    localparam int unsigned EntryBits = $clog2(AllEntries),
    localparam int unsigned EntrySpan = 2 ** EntryBits
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The grants read the fields of a request and of an entry that a lane carries
    input  gj_mreq_t  [            1:0]                 mreq_i,
    input  span_t     [            1:0]                 new_span_i,
    input  record_t   [  EntrySpan-1:0]                 entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [            1:0]                 new_req_i,
    input  logic      [            1:0]                 killed_i,
    input  logic      [            1:0][ThreadBits-1:0] new_thread_i,
    input  logic      [            1:0]                 fwd_i,
    input  logic      [            1:0]                 behind_i,
    input  logic      [   NumBanks-1:0]                 forced_bank_i,
    input  logic      [   NumBanks-1:0]                 head_valid_i,
    input  logic      [   NumBanks-1:0]                 head_blocked_i,
    input  elem_t     [   NumBanks-1:0]                 head_i,
    input  logic                                        hold_valid_i,
    input  logic      [  EntryBits-1:0]                 hold_entry_i,
    output logic      [   NumBanks-1:0]                 thread_bank_o,
    output logic      [   NumBanks-1:0]                 use_bank_o,
    output logic      [   NumBanks-1:0]                 part_bank_o,
    output logic      [   NumBanks-1:0]                 bank_store_o,
    output logic      [ AllEntries-1:0]                 use0_o,
    output logic      [ AllEntries-1:0]                 use1_o,
    output logic      [ AllEntries-1:0]                 replay_done_o,
    output logic                                        hold_pop_o,
    output logic      [            1:0]                 new_done_o,
    output logic      [            1:0]                 new_use0_o,
    output logic      [            1:0]                 new_use1_o,
    output logic      [            1:0]                 new_lane_ok_o,
    output lane_ctl_t [ReturnLanes-1:0]                 claim_o,
    output gj_mdest_t [ReturnLanes-1:0]                 land_o
);

  localparam int unsigned LaneBits = $clog2(ReturnLanes);
  localparam int unsigned Claimers = NumBanks + 1;
  localparam int unsigned RankBits = $clog2(Claimers + 1);

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [StampBits-1:0] stamp_t;

  // Thread of an entry, from its group
  function automatic logic [ThreadBits-1:0] thread_of(input entry_t entry);
    logic [ThreadBits-1:0] thread;
    thread = '0;
    for (int t = 1; t < Threads; t++) begin
      if (entry >= entry_t'(t * Entries)) thread = ThreadBits'(t);
    end
    return thread;
  endfunction

  // Read the heads' entries
  entry_t [NumBanks-1:0] head_entry;
  logic   [NumBanks-1:0] head_line1;
  logic   [NumBanks-1:0] head_both;
  logic   [NumBanks-1:0] head_store;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      head_entry[b] = head_i[b].entry;
      head_line1[b] = head_i[b].line1;
      head_both[b]  = entry_i[head_entry[b]].pend0 && entry_i[head_entry[b]].pend1;
      head_store[b] = entry_i[head_entry[b]].store;
    end
  end

  assign bank_store_o = head_store;

  // Grant the heads that wait for no one
  logic [NumBanks-1:0] replay_bank;
  logic [NumBanks-1:0] mate_gnt;
  logic [NumBanks-1:0] complete;
  logic [NumBanks-1:0] lead;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      replay_bank[b] = head_valid_i[b] && !head_blocked_i[b] && !forced_bank_i[b];
    end
    for (int b = 0; b < NumBanks; b++) begin
      int up;
      int down;
      up   = (b + 1) % NumBanks;
      down = (b + NumBanks - 1) % NumBanks;
      if (head_line1[b]) begin
        mate_gnt[b] = replay_bank[down] && !head_line1[down] && head_entry[down] == head_entry[b];
      end else begin
        mate_gnt[b] = replay_bank[up] && head_line1[up] && head_entry[up] == head_entry[b];
      end
      complete[b] = replay_bank[b] && (!head_both[b] || mate_gnt[b]);
      lead[b] = !head_line1[b] || !head_both[b];
    end
  end

  // Lanes go to replayed loads first, oldest first by stamp
  logic   [Claimers-1:0]                claim_req;
  entry_t [Claimers-1:0]                claim_entry;
  stamp_t [Claimers-1:0]                claim_stamp;
  logic   [Claimers-1:0][Claimers-1:0]  claim_older;
  logic   [Claimers-1:0][RankBits-1:0]  claim_rank;
  logic   [Claimers-1:0]                claim_ok;
  logic   [  LaneBits:0]                replay_lanes;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      claim_req[b]   = lead[b] && complete[b] && !head_store[b];
      claim_entry[b] = head_entry[b];
    end
    claim_req[NumBanks]   = hold_valid_i;
    claim_entry[NumBanks] = hold_entry_i;

    // Stamps compare by the sign of their difference
    for (int i = 0; i < Claimers; i++) claim_stamp[i] = entry_i[claim_entry[i]].stamp;
    for (int i = 0; i < Claimers; i++) begin
      for (int j = 0; j < Claimers; j++) begin
        stamp_t diff;
        diff = claim_stamp[j] - claim_stamp[i];
        claim_older[i][j] = j != i && diff[StampBits-1];
      end
    end
    for (int i = 0; i < Claimers; i++) begin
      claim_rank[i] = RankBits'($countones(claim_req & claim_older[i]));
      claim_ok[i]   = claim_req[i] && claim_rank[i] < RankBits'(ReturnLanes);
    end
    replay_lanes = $countones(claim_req) > ReturnLanes ?
        (LaneBits + 1)'(ReturnLanes) : (LaneBits + 1)'($countones(claim_req));
  end

  assign hold_pop_o = claim_ok[NumBanks];

  // A load that gets no lane drops its grants for this cycle
  logic [NumBanks-1:0] use_bank;
  logic [NumBanks-1:0] done_bank;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic lane_ok;
      lane_ok = lead[b] ? claim_ok[b] : claim_ok[(b+NumBanks-1)%NumBanks];
      use_bank[b] = replay_bank[b] && (head_store[b] || !complete[b] || lane_ok);
      part_bank_o[b] = use_bank[b] && !head_store[b] && !complete[b];
      done_bank[b] = lead[b] && complete[b] && (head_store[b] || claim_ok[b]);
    end
    use0_o = '0;
    use1_o = '0;
    replay_done_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (use_bank[b] && !head_line1[b]) use0_o[head_entry[b]] = 1'b1;
      if (use_bank[b] && head_line1[b]) use1_o[head_entry[b]] = 1'b1;
      if (done_bank[b]) replay_done_o[head_entry[b]] = 1'b1;
    end
    if (claim_ok[NumBanks]) replay_done_o[hold_entry_i] = 1'b1;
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
          claim_o[l].thread = thread_of(e);
          claim_o[l].vector = entry_i[e].vector;
          claim_o[l].dest = entry_i[e].dest;
          claim_o[l].size = entry_i[e].size;
          claim_o[l].sign = entry_i[e].sign;
          claim_o[l].off = entry_i[e].span.off;
          if (i < NumBanks) begin
            claim_o[l].use0 = !head_line1[i];
            claim_o[l].use1 = head_line1[i] || head_both[i];
          end
          claim_o[l].bank0 = bank_of_line(entry_i[e].span.line0);
          claim_o[l].bank1 = bank_of_line(entry_i[e].span.line1);
          claim_o[l].mask0 = entry_i[e].span.mask0;
          claim_o[l].mask1 = entry_i[e].span.mask1;
          claim_o[l].from_entry = 1'b1;
          claim_o[l].entry = e;
          land_o[l].valid = 1'b1;
          land_o[l].thread = thread_of(e);
          land_o[l].vector = entry_i[e].vector;
          land_o[l].dest = entry_i[e].dest;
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
