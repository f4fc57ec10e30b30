// Load-store unit

module gj_lsu
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  gj_mreq_t     [               1:0]                   mreq_i,
    input  logic         [               1:0][Cfg.vec_bits-1:0] mreq_data_i,
    input  logic         [   Cfg.threads-1:0]                   kill_i,
    output gj_mdest_t    [               1:0]                   mloss_o,
    output gj_mdest_t    [   ReturnLanes-1:0]                   mland_o,
    output gj_lane_t     [   ReturnLanes-1:0]                   lane_o,
    output gj_lane_t     [   ReturnLanes-1:0]                   lane_next_o,
    output logic         [   ReturnLanes-1:0][Cfg.vec_bits-1:0] lane_data_o,
    output logic         [   Cfg.threads-1:0][             3:0] credit_ret_o,
    output logic         [   Cfg.threads-1:0]                   replay_empty_o,
    input  gj_bank_req_t                                        dma_wr_req_i,
    input  logic         [Cfg.vec_bits/8-1:0]                   dma_wr_mask_i,
    input  logic         [  Cfg.vec_bits-1:0]                   dma_wr_data_i,
    output logic                                                dma_wr_gnt_o,
    input  gj_bank_req_t                                        dma_rd_req_i,
    output logic                                                dma_rd_gnt_o,
    output logic                                                dma_rd_valid_o,
    output logic         [  Cfg.vec_bits-1:0]                   dma_rd_data_o,
    input  gj_bank_req_t                                        host_req_i,
    input  logic         [Cfg.vec_bits/8-1:0]                   host_mask_i,
    input  logic         [  Cfg.vec_bits-1:0]                   host_wdata_i,
    output logic                                                host_gnt_o,
    output logic                                                host_rvalid_o,
    output logic         [  Cfg.vec_bits-1:0]                   host_rdata_o,
    input  logic                                                perf_clear_i,
    output gj_lsu_perf_t                                        perf_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned VecBytes = VecBits / 8;
  localparam int unsigned OffBits = $clog2(VecBytes);
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned Entries = MemCredits;
  localparam int unsigned AllEntries = Threads * Entries;
  localparam int unsigned EntryBits = $clog2(AllEntries);
  localparam int unsigned LocalBits = $clog2(Entries);
  localparam int unsigned LaneBits = $clog2(ReturnLanes);
  localparam int unsigned Claimers = NumBanks + 1;
  localparam int unsigned WaitBits = 16;

  typedef logic [VecBytes-1:0] mask_t;
  typedef logic [VecBits-1:0] data_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [OffBits-1:0] off_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [OffBits:0] end_t;

  // Lines and byte masks of one access, in line byte order
  typedef struct packed {
    line_t line0;
    line_t line1;
    logic  two;
    off_t  off;
    mask_t mask0;
    mask_t mask1;
  } span_t;

  // Load on its way to a return lane
  typedef struct packed {
    logic                  valid;
    logic [ThreadBits-1:0] thread;
    logic                  vector;
    logic [4:0]            dest;
    logic [1:0]            size;
    logic                  sign;
    off_t                  off;
    logic                  use0;
    logic                  use1;
    bank_t                 bank0;
    bank_t                 bank1;
    mask_t                 mask0;
    mask_t                 mask1;
    logic                  from_entry;
    entry_t                entry;
    logic                  from_slot;
    logic                  slot;
  } lane_ctl_t;

  // Compute the lines and masks of an access
  function automatic span_t span_of(input line_t line, input off_t off, input logic vector,
                                    input logic [1:0] size);
    span_t result;
    mask_t scalar_bytes;
    result.line0 = line;
    result.line1 = line + 1'b1;
    result.off   = off;
    if (vector) begin
      result.two   = off != '0;
      result.mask0 = {VecBytes{1'b1}} << off;
      result.mask1 = result.two ? ~result.mask0 : '0;
    end else begin
      unique case (size)
        2'd0: scalar_bytes = mask_t'(4'b0001);
        2'd1: scalar_bytes = mask_t'(4'b0011);
        default: scalar_bytes = mask_t'(4'b1111);
      endcase
      result.two   = 1'b0;
      result.mask0 = scalar_bytes << off;
      result.mask1 = '0;
    end
    return result;
  endfunction

  function automatic logic overlap(input span_t a, input span_t b);
    return (a.line0 == b.line0 && |(a.mask0 & b.mask0))
        || (b.two && a.line0 == b.line1 && |(a.mask0 & b.mask1))
        || (a.two && a.line1 == b.line0 && |(a.mask1 & b.mask0))
        || (a.two && b.two && a.line0 == b.line0 && |(a.mask1 & b.mask1));
  endfunction

  // One past the last byte of an access in its first line
  function automatic end_t end_of(input off_t off, input logic vector, input logic [1:0] size);
    end_t last;
    if (vector) return end_t'(VecBytes);
    unique case (size)
      2'd0: last = end_t'(off) + end_t'(1);
      2'd1: last = end_t'(off) + end_t'(2);
      default: last = end_t'(off) + end_t'(4);
    endcase
    return last > end_t'(VecBytes) ? end_t'(VecBytes) : last;
  endfunction

  // The same test as overlap, from byte offsets instead of shifted masks
  // Each first-line byte range is [off, end) and each second-line range [0, off), and the line
  // matches arrive as flags so that the entry side can form them from its own registers.
  function automatic logic overlap_at(input logic same00, input logic same01, input logic same10,
                                      input off_t a_off, input end_t a_end, input logic a_two,
                                      input off_t b_off, input end_t b_end, input logic b_two);
    return (same00 && end_t'(a_off) < b_end && end_t'(b_off) < a_end)
        || (b_two && same01 && a_off < b_off)
        || (a_two && same10 && b_off < a_off)
        || (a_two && b_two && same00);
  endfunction

  // Every byte of inner is written by outer
  function automatic logic contains(input span_t outer, input span_t inner);
    logic first_ok;
    logic second_ok;
    first_ok = (inner.line0 == outer.line0 && (inner.mask0 & ~outer.mask0) == '0)
            || (outer.two && inner.line0 == outer.line1 && (inner.mask0 & ~outer.mask1) == '0);
    second_ok = !inner.two
             || (inner.line1 == outer.line0 && (inner.mask1 & ~outer.mask0) == '0)
             || (outer.two && inner.line1 == outer.line1 && (inner.mask1 & ~outer.mask1) == '0);
    return first_ok && second_ok;
  endfunction

  // The same test as contains, from byte offsets
  // Flag same_io is set when line i of inner equals line o of outer.
  function automatic logic contains_at(input logic same00, input logic same01, input logic same10,
                                       input logic same11, input off_t out_off, input end_t out_end,
                                       input logic out_two, input off_t in_off, input end_t in_end,
                                       input logic in_two);
    logic first_ok;
    logic second_ok;
    first_ok = (same00 && in_off >= out_off && in_end <= out_end)
            || (out_two && same01 && in_end <= end_t'(out_off));
    second_ok = !in_two
             || (same10 && out_off == '0 && end_t'(in_off) <= out_end)
             || (out_two && same11 && in_off <= out_off);
    return first_ok && second_ok;
  endfunction

  function automatic bank_t bank_of(input line_t line);
    return line[BankBits-1:0];
  endfunction

  function automatic entry_t entry_of(input logic [AllEntries-1:0] hot);
    entry_t index;
    index = '0;
    for (int e = 0; e < AllEntries; e++) begin
      if (hot[e]) index = index | entry_t'(e);
    end
    return index;
  endfunction

  // Replay and holding entries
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

  span_t [AllEntries-1:0]                 entry_span;
  end_t  [AllEntries-1:0]                 entry_end;
  line_t [AllEntries-1:0]                 entry_before;
  logic  [AllEntries-1:0]                 active;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      entry_span[e] = span_of(line_q[e], off_q[e], vector_q[e], size_q[e]);
      entry_end[e] = end_of(off_q[e], vector_q[e], size_q[e]);
      entry_before[e] = line_q[e] - 1'b1;
      active[e] = valid_q[e] && (pend0_q[e] || pend1_q[e]);
    end
  end

  // Bank picks for this cycle, chosen at the end of the last one
  logic   [NumBanks-1:0]                 pick_valid_q;
  logic   [NumBanks-1:0][AllEntries-1:0] pick_hot_q;
  entry_t [NumBanks-1:0]                 pick_entry_q;
  logic   [NumBanks-1:0]                 pick_line1_q;
  logic   [NumBanks-1:0]                 pick_both_q;
  logic   [NumBanks-1:0]                 pick_fresh_q;
  logic   [NumBanks-1:0]                 pick_slot_q;
  logic   [NumBanks-1:0]                 pick_store_q;

  // Entry that waits only for a lane, chosen the same way
  logic                                  hold_valid_q;
  logic   [AllEntries-1:0]               hold_hot_q;
  entry_t                                hold_entry_q;
  logic                                  hold_fresh_q;
  logic                                  hold_slot_q;

  // A fresh entry picked for this cycle is dropped when its bundle was killed
  logic   [         1:0]                 killed_q;

  // Decode the new accesses
  span_t [1:0]                 new_span;
  end_t  [1:0]                 new_end;
  logic  [1:0]                 new_req;
  logic  [1:0]                 killed;
  logic  [1:0][ThreadBits-1:0] new_thread;
  data_t [1:0]                 new_line_data;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      new_span[s] = span_of(
        mreq_i[s].addr[OffBits+:LineBits],
        mreq_i[s].addr[OffBits-1:0],
        mreq_i[s].vector,
        mreq_i[s].size
      );
      new_end[s] = end_of(mreq_i[s].addr[OffBits-1:0], mreq_i[s].vector, mreq_i[s].size);
      new_req[s] = mreq_i[s].valid && mreq_i[s].exec;
      new_thread[s] = mreq_i[s].thread;
      killed[s] = |(kill_i & (Threads'(1) << mreq_i[s].thread));
      new_line_data[s] = data_t'({mreq_data_i[s], mreq_data_i[s]} << (8 * int'(mreq_i[s].addr[OffBits-1:0])) >> VecBits);
    end
  end

  // DMA and host take the banks the threads leave
  logic  [NumBanks-1:0] forced_bank;
  logic  [NumBanks-1:0] thread_bank;
  logic                 wr_gnt;
  logic                 rd_gnt;
  logic                 host_gnt;
  data_t [NumBanks-1:0] ram_rdata;

  // Grant the picks
  logic   [NumBanks-1:0] pick_live;
  logic   [NumBanks-1:0] replay_bank;
  logic   [NumBanks-1:0] pick_store;
  logic   [NumBanks-1:0] mate_gnt;
  logic   [NumBanks-1:0] complete;
  logic   [NumBanks-1:0] lead;
  logic                  hold_live;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      pick_live[b] = pick_valid_q[b] && !(pick_fresh_q[b] && killed_q[pick_slot_q[b]]);
      replay_bank[b] = pick_live[b] && !forced_bank[b];
      pick_store[b] = pick_store_q[b];
    end
    for (int b = 0; b < NumBanks; b++) begin
      int up;
      int down;
      up = (b + 1) % NumBanks;
      down = (b + NumBanks - 1) % NumBanks;
      if (pick_line1_q[b]) begin
        mate_gnt[b] = replay_bank[down] && !pick_line1_q[down]
                      && |(pick_hot_q[down] & pick_hot_q[b]);
      end else begin
        mate_gnt[b] = replay_bank[up] && pick_line1_q[up] && |(pick_hot_q[up] & pick_hot_q[b]);
      end
      complete[b] = replay_bank[b] && (!pick_both_q[b] || mate_gnt[b]);
      lead[b] = !pick_line1_q[b] || !pick_both_q[b];
    end
    hold_live = hold_valid_q && !(hold_fresh_q && killed_q[hold_slot_q]);
  end

  // Lanes go to replayed loads first, oldest first
  logic   [Claimers-1:0]                claim_req;
  entry_t [Claimers-1:0]                claim_entry;
  logic   [Claimers-1:0][AllEntries-1:0] claim_hot;
  logic   [Claimers-1:0][Claimers-1:0]  claim_older;
  logic   [Claimers-1:0][ LaneBits:0]   claim_rank;
  logic   [Claimers-1:0]                claim_ok;
  logic   [ LaneBits:0]                 replay_lanes;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      claim_req[b] = lead[b] && complete[b] && !pick_store[b];
      claim_entry[b] = pick_entry_q[b];
      claim_hot[b] = pick_hot_q[b];
    end
    claim_req[NumBanks] = hold_live;
    claim_entry[NumBanks] = hold_entry_q;
    claim_hot[NumBanks] = hold_hot_q;

    // Read the age bits through the one-hot picks
    // The encoded entry numbers also drive the bank data selects, and their buffer trees made
    // them arrive late at the lane ranks.
    for (int i = 0; i < Claimers; i++) begin
      logic [AllEntries-1:0] row;
      row = '0;
      for (int e = 0; e < AllEntries; e++) begin
        if (claim_hot[i][e]) row = row | older_q[e];
      end
      for (int j = 0; j < Claimers; j++) begin
        claim_older[i][j] = j != i && |(row & claim_hot[j]);
      end
    end
    for (int i = 0; i < Claimers; i++) begin
      claim_rank[i] = (LaneBits + 1)'($countones(claim_req & claim_older[i]));
      claim_ok[i] = claim_req[i] && claim_rank[i] < (LaneBits + 1)'(ReturnLanes);
    end
    replay_lanes = $countones(claim_req) > ReturnLanes ?
        (LaneBits + 1)'(ReturnLanes) : (LaneBits + 1)'($countones(claim_req));
  end

  // A load that gets no lane drops its grants for this cycle
  logic [  NumBanks-1:0] use_bank;
  logic [  NumBanks-1:0] part_bank;
  logic [  NumBanks-1:0] done_bank;
  logic [AllEntries-1:0] use0;
  logic [AllEntries-1:0] use1;
  logic [AllEntries-1:0] replay_done;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic lane_ok;
      lane_ok = lead[b] ? claim_ok[b] : claim_ok[(b+NumBanks-1)%NumBanks];
      use_bank[b] = replay_bank[b] && (pick_store[b] || !complete[b] || lane_ok);
      part_bank[b] = use_bank[b] && !pick_store[b] && !complete[b];
      done_bank[b] = lead[b] && complete[b] && (pick_store[b] || claim_ok[b]);
    end
    use0 = '0;
    use1 = '0;
    replay_done = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (use_bank[b] && !pick_line1_q[b]) use0 = use0 | pick_hot_q[b];
      if (use_bank[b] && pick_line1_q[b]) use1 = use1 | pick_hot_q[b];
      if (done_bank[b]) replay_done = replay_done | pick_hot_q[b];
    end
    if (claim_ok[NumBanks]) replay_done = replay_done | hold_hot_q;
  end

  // New accesses take the banks left, physical M0 first
  logic [         1:0] new_gnt0;
  logic [         1:0] new_gnt1;
  logic [NumBanks-1:0] slot0_bank;
  logic [NumBanks-1:0] free_bank;

  always_comb begin
    free_bank  = ~forced_bank & ~replay_bank;
    slot0_bank = '0;
    if (new_req[0]) begin
      slot0_bank[bank_of(new_span[0].line0)] = 1'b1;
      if (new_span[0].two) slot0_bank[bank_of(new_span[0].line1)] = 1'b1;
    end
    new_gnt0[0] = new_req[0] && free_bank[bank_of(new_span[0].line0)];
    new_gnt1[0] = new_req[0] && new_span[0].two && free_bank[bank_of(new_span[0].line1)];
    new_gnt0[1] = new_req[1] && free_bank[bank_of(new_span[1].line0)] &&
        !slot0_bank[bank_of(new_span[1].line0)];
    new_gnt1[1] = new_req[1] && new_span[1].two && free_bank[bank_of(new_span[1].line1)] &&
        !slot0_bank[bank_of(new_span[1].line1)];
  end

  // Order against the older entries of the issuing thread
  logic  [1:0][Entries-1:0] hazard;
  logic  [1:0][Entries-1:0] fwd_hot;
  logic  [1:0]              entry_fwd;
  logic  [1:0]              entry_behind;
  entry_t [1:0]             fwd_entry;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic  [Entries-1:0]              hit;
      logic  [Entries-1:0]              contained;
      logic  [Entries-1:0]              store_hit;
      logic  [Entries-1:0]              youngest;
      logic  [Entries-1:0][Entries-1:0] local_older;
      int                               base;
      base = int'(new_thread[s]) * Entries;
      for (int i = 0; i < Entries; i++) begin
        logic same_line;
        logic next_line;
        logic line_before;
        same_line = new_span[s].line0 == line_q[base+i];
        next_line = new_span[s].line0 == entry_span[base+i].line1;
        line_before = new_span[s].line0 == entry_before[base+i];
        hit[i] = active[base+i] && overlap_at(
            same_line, next_line, line_before,
            new_span[s].off, new_end[s], new_span[s].two,
            off_q[base+i], entry_end[base+i], entry_span[base+i].two
        );
        contained[i] = contains_at(
            same_line, next_line, line_before, same_line,
            off_q[base+i], entry_end[base+i], entry_span[base+i].two,
            new_span[s].off, new_end[s], new_span[s].two
        );
        hazard[s][i] = hit[i] && (store_q[base+i] || mreq_i[s].store);
        store_hit[i] = hit[i] && store_q[base+i];
        for (int j = 0; j < Entries; j++) local_older[i][j] = older_q[base+i][base+j];
      end
      for (int i = 0; i < Entries; i++) begin
        logic younger_hit;
        younger_hit = 1'b0;
        for (int j = 0; j < Entries; j++) begin
          if (store_hit[j] && local_older[j][i]) younger_hit = 1'b1;
        end
        youngest[i] = store_hit[i] && !younger_hit;
        fwd_hot[s][i] = youngest[i] && !mreq_i[s].store && contained[i];
      end
      entry_fwd[s] = |fwd_hot[s];
      entry_behind[s] = |hazard[s] && !entry_fwd[s];
      fwd_entry[s] = entry_t'(base);
      for (int i = 0; i < Entries; i++) begin
        if (fwd_hot[s][i]) fwd_entry[s] = fwd_entry[s] | entry_t'(i);
      end
    end
  end

  // Same-bundle order by encoded slot
  logic       pair;
  logic       pair_hazard;
  logic       pair_fwd;
  logic       elder;
  logic       young;
  logic [1:0] fwd;
  logic [1:0] fwd_pair;
  logic [1:0] behind;

  assign pair = new_req[0] && new_req[1] && new_thread[0] == new_thread[1];
  assign elder = mreq_i[0].enc_m1;
  assign young = pair ? !elder : 1'b1;
  // Line matches of the two new accesses
  logic pair_same;
  logic pair_next0;
  logic pair_next1;

  assign pair_same  = new_span[0].line0 == new_span[1].line0;
  assign pair_next0 = new_span[0].line0 == new_span[1].line1;
  assign pair_next1 = new_span[0].line1 == new_span[1].line0;
  assign pair_hazard = pair && overlap_at(
      pair_same, pair_next0, pair_next1,
      new_span[0].off, new_end[0], new_span[0].two,
      new_span[1].off, new_end[1], new_span[1].two
  ) && (mreq_i[0].store || mreq_i[1].store);
  assign pair_fwd = pair_hazard && mreq_i[elder].store && !mreq_i[!elder].store && contains_at(
      pair_same, elder ? pair_next0 : pair_next1, elder ? pair_next1 : pair_next0, pair_same,
      new_span[elder].off, new_end[elder], new_span[elder].two,
      new_span[!elder].off, new_end[!elder], new_span[!elder].two
  );

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (pair_hazard && s != int'(elder)) begin
        fwd[s] = pair_fwd;
        fwd_pair[s] = 1'b1;
        behind[s] = !pair_fwd;
      end else begin
        fwd[s] = entry_fwd[s];
        fwd_pair[s] = 1'b0;
        behind[s] = entry_behind[s];
      end
    end
  end

  // Lanes left for new loads, physical M0 first
  logic [1:0]               bank_complete;
  logic [1:0]               new_lane_req;
  logic [1:0]               new_lane_ok;
  logic [1:0][LaneBits-1:0] new_lane;
  logic [1:0]               new_done;
  logic [1:0]               new_use0;
  logic [1:0]               new_use1;
  logic [1:0]               settle;
  logic [1:0]               alloc;
  logic [1:0]               lane_only;

  always_comb begin
    logic [LaneBits:0] next_lane;
    next_lane = replay_lanes;
    for (int s = 0; s < 2; s++) begin
      bank_complete[s] = !behind[s] && !fwd[s] && new_gnt0[s] && (!new_span[s].two || new_gnt1[s]);
      new_lane_req[s] = new_req[s] && !mreq_i[s].store && (bank_complete[s] || fwd[s]);
      new_lane_ok[s] = new_lane_req[s] && next_lane != (LaneBits + 1)'(ReturnLanes);
      new_lane[s] = next_lane[LaneBits-1:0];
      if (new_lane_ok[s]) next_lane = next_lane + 1'b1;
      new_done[s] = new_req[s] && ((bank_complete[s] && mreq_i[s].store) || new_lane_ok[s]);
      new_use0[s] = new_gnt0[s] && !behind[s] && !fwd[s] && (mreq_i[s].store || !bank_complete[s] || new_lane_ok[s]);
      new_use1[s] = new_gnt1[s] && !behind[s] && !fwd[s] && (mreq_i[s].store || !bank_complete[s] || new_lane_ok[s]);
      settle[s] = new_req[s] && !new_done[s];
      alloc[s] = settle[s] && !killed[s];
      lane_only[s] = fwd[s] && !new_lane_ok[s];
    end
  end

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
      free = ~valid_q[int'(new_thread[s])*Entries+:Entries];
      skip = pair && s != int'(elder) && settle[elder];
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
      alloc_entry[s] = EntryBits'(int'(new_thread[s]) * Entries) + EntryBits'(skip ? second : first);
      alloc_found[s] = skip ? found_second : found_first;
    end
  end

  // Banks taken by replays and new accesses
  always_comb begin
    thread_bank = replay_bank;
    if (new_req[0]) begin
      thread_bank[bank_of(new_span[0].line0)] = 1'b1;
      if (new_span[0].two) thread_bank[bank_of(new_span[0].line1)] = 1'b1;
    end
    if (new_req[1]) begin
      thread_bank[bank_of(new_span[1].line0)] = 1'b1;
      if (new_span[1].two) thread_bank[bank_of(new_span[1].line1)] = 1'b1;
    end
  end

  gj_lsu_agents #(
      .Cfg(Cfg)
  ) u_agents (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dma_wr_req_i  (dma_wr_req_i),
      .dma_rd_req_i  (dma_rd_req_i),
      .host_req_i    (host_req_i),
      .thread_bank_i (thread_bank),
      .ram_rdata_i   (ram_rdata),
      .forced_bank_o (forced_bank),
      .dma_wr_gnt_o  (wr_gnt),
      .dma_rd_gnt_o  (rd_gnt),
      .dma_rd_valid_o(dma_rd_valid_o),
      .dma_rd_data_o (dma_rd_data_o),
      .host_gnt_o    (host_gnt),
      .host_rvalid_o (host_rvalid_o),
      .host_rdata_o  (host_rdata_o)
  );

  assign dma_wr_gnt_o = wr_gnt;
  assign dma_rd_gnt_o = rd_gnt;
  assign host_gnt_o   = host_gnt;

  // Thread access of each bank
  logic  [NumBanks-1:0]                 bank_use;
  logic  [NumBanks-1:0]                 bank_we;
  logic  [NumBanks-1:0][ThreadBits-1:0] bank_thread;
  line_t [NumBanks-1:0]                 bank_line;
  mask_t [NumBanks-1:0]                 bank_mask;
  data_t [NumBanks-1:0]                 bank_data;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      entry_t e;
      e = pick_entry_q[b];
      bank_use[b] = use_bank[b];
      bank_we[b] = pick_store[b];
      bank_thread[b] = ThreadBits'(e / Entries);
      bank_line[b] = pick_line1_q[b] ? entry_span[e].line1 : entry_span[e].line0;
      bank_mask[b] = pick_line1_q[b] ? entry_span[e].mask1 : entry_span[e].mask0;
      bank_data[b] = data_q[pick_entry_q[b]];
      for (int s = 0; s < 2; s++) begin
        if (new_use0[s] && bank_of(new_span[s].line0) == bank_t'(b)) begin
          bank_use[b] = 1'b1;
          bank_we[b] = mreq_i[s].store && !killed[s];
          bank_thread[b] = new_thread[s];
          bank_line[b] = new_span[s].line0;
          bank_mask[b] = new_span[s].mask0;
          bank_data[b] = new_line_data[s];
        end
        if (new_use1[s] && bank_of(new_span[s].line1) == bank_t'(b)) begin
          bank_use[b] = 1'b1;
          bank_we[b] = mreq_i[s].store && !killed[s];
          bank_thread[b] = new_thread[s];
          bank_line[b] = new_span[s].line1;
          bank_mask[b] = new_span[s].mask1;
          bank_data[b] = new_line_data[s];
        end
      end
    end
  end

  gj_memw_t [NumBanks-1:0] bank_write;
  mask_t    [NumBanks-1:0] ram_be;
  data_t    [NumBanks-1:0] ram_wdata;

  gj_lsu_banks #(
      .Cfg(Cfg)
  ) u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .thread_use_i (bank_use),
      .thread_we_i  (bank_we),
      .thread_id_i  (bank_thread),
      .thread_line_i(bank_line),
      .thread_mask_i(bank_mask),
      .thread_data_i(bank_data),
      .dma_wr_gnt_i (wr_gnt),
      .dma_wr_req_i (dma_wr_req_i),
      .dma_wr_mask_i(dma_wr_mask_i),
      .dma_wr_data_i(dma_wr_data_i),
      .dma_rd_gnt_i (rd_gnt),
      .dma_rd_req_i (dma_rd_req_i),
      .host_gnt_i   (host_gnt),
      .host_req_i   (host_req_i),
      .host_mask_i  (host_mask_i),
      .host_wdata_i (host_wdata_i),
      .ram_rdata_o  (ram_rdata),
      .bank_write_o (bank_write),
      .ram_be_o     (ram_be),
      .ram_wdata_o  (ram_wdata)
  );

  // Commit trace of bank writes, in the cycle the macros take them
  gj_memw_t [NumBanks-1:0]               trace_memw;
  logic     [NumBanks-1:0][VecBytes-1:0] trace_mask;
  logic     [NumBanks-1:0][ VecBits-1:0] trace_wdata;

  assign trace_memw  = bank_write;
  assign trace_mask  = ram_be;
  assign trace_wdata = ram_wdata;

  // Lanes claimed this cycle
  lane_ctl_t [ReturnLanes-1:0] claim;
  gj_mdest_t [ReturnLanes-1:0] land_now;

  always_comb begin
    claim    = '0;
    land_now = '0;
    for (int l = 0; l < ReturnLanes; l++) begin
      for (int i = 0; i < Claimers; i++) begin
        entry_t e;
        e = claim_entry[i];
        if (claim_ok[i] && claim_rank[i][LaneBits-1:0] == LaneBits'(l)) begin
          claim[l].valid = 1'b1;
          claim[l].thread = ThreadBits'(e / Entries);
          claim[l].vector = vector_q[e];
          claim[l].dest = dest_q[e];
          claim[l].size = size_q[e];
          claim[l].sign = sign_q[e];
          claim[l].off = off_q[e];
          if (i < NumBanks) begin
            claim[l].use0 = !pick_line1_q[i];
            claim[l].use1 = pick_line1_q[i] || pick_both_q[i];
          end
          claim[l].bank0 = bank_of(entry_span[e].line0);
          claim[l].bank1 = bank_of(entry_span[e].line1);
          claim[l].mask0 = entry_span[e].mask0;
          claim[l].mask1 = entry_span[e].mask1;
          claim[l].from_entry = 1'b1;
          claim[l].entry = e;
          land_now[l].valid = 1'b1;
          land_now[l].thread = ThreadBits'(e / Entries);
          land_now[l].vector = vector_q[e];
          land_now[l].dest = dest_q[e];
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (new_lane_ok[s] && !killed[s] && new_lane[s] == LaneBits'(l)) begin
          claim[l].valid = 1'b1;
          claim[l].thread = new_thread[s];
          claim[l].vector = mreq_i[s].vector;
          claim[l].dest = mreq_i[s].dest;
          claim[l].size = mreq_i[s].size;
          claim[l].sign = mreq_i[s].sign;
          claim[l].off = new_span[s].off;
          claim[l].use0 = new_use0[s];
          claim[l].use1 = new_use1[s];
          claim[l].bank0 = bank_of(new_span[s].line0);
          claim[l].bank1 = bank_of(new_span[s].line1);
          claim[l].mask0 = new_span[s].mask0;
          claim[l].mask1 = new_span[s].mask1;
          claim[l].from_slot = fwd[s];
          claim[l].slot = 1'(s);
        end
      end
    end
  end

  // Loss reports
  gj_mdest_t [1:0] loss_now;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      loss_now[s].valid  = new_req[s] && !mreq_i[s].store && !killed[s] && !new_lane_ok[s];
      loss_now[s].thread = new_thread[s];
      loss_now[s].vector = mreq_i[s].vector;
      loss_now[s].dest   = mreq_i[s].dest;
    end
  end

  // Report losses and landings from registers
  // Both reach the scoreboard one cycle after the EX2 or grant that they describe, and the
  // scoreboard counts that cycle in, so no load lands later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mloss_o <= '0;
      mland_o <= '0;
    end else begin
      mloss_o <= loss_now;
      mland_o <= land_now;
    end
  end

  // Entry state after this cycle
  logic [AllEntries-1:0] pend0_next;
  logic [AllEntries-1:0] pend1_next;
  logic [AllEntries-1:0] active_next;
  logic [AllEntries-1:0] blocked_next;
  logic [AllEntries-1:0] free_now;
  logic [         1:0] fresh_pend0;
  logic [         1:0] fresh_pend1;
  logic [         1:0] fresh_active;
  logic [         1:0] fresh_blocked;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      pend0_next[e] = valid_q[e] && pend0_q[e] && !use0[e];
      pend1_next[e] = valid_q[e] && pend1_q[e] && !use1[e];
      active_next[e] = pend0_next[e] || pend1_next[e];
      free_now[e] = drain_q[e] || (replay_done[e] && store_q[e]);
    end
    for (int e = 0; e < AllEntries; e++) begin
      blocked_next[e] = |(deps_q[e] & active_next[(e/Entries)*Entries+:Entries]);
    end
    for (int s = 0; s < 2; s++) begin
      fresh_pend0[s] = !lane_only[s] && !new_use0[s];
      fresh_pend1[s] = !lane_only[s] && new_span[s].two && !new_use1[s];
      fresh_active[s] = settle[s] && (fresh_pend0[s] || fresh_pend1[s]);
    end
    for (int s = 0; s < 2; s++) begin
      fresh_blocked[s] = |(hazard[s] & active_next[int'(new_thread[s])*Entries+:Entries]);
      if (pair && s != int'(elder) && pair_hazard && !pair_fwd && fresh_active[elder]) begin
        fresh_blocked[s] = 1'b1;
      end
    end
  end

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
      if (!blocked_next[e]) begin
        if (pend0_next[e]) ready_req[bank_of(entry_span[e].line0)][e] = 1'b1;
        if (pend1_next[e]) ready_req[bank_of(entry_span[e].line1)][e] = 1'b1;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int e = 0; e < AllEntries; e++) begin
        ready_sel[b][e] = ready_req[b][e] && !(|(ready_req[b] & older_q[e]));
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      pick_valid_d[b] = |ready_sel[b];
      pick_hot_d[b] = ready_sel[b];
      pick_entry_d[b] = entry_of(ready_sel[b]);
      pick_line1_d[b] = !(|(ready_sel[b] & pend0_next & ready_line0_bank(b)));
      pick_both_d[b] = |(ready_sel[b] & pend0_next & pend1_next);
      pick_store_d[b] = |(ready_sel[b] & store_q);
      pick_fresh_d[b] = 1'b0;
      pick_slot_d[b] = 1'b0;
      for (int k = 0; k < 2; k++) begin
        int   s;
        logic want0;
        logic want1;
        s = k == 0 ? int'(!young) : int'(young);
        want0 = fresh_pend0[s] && bank_of(new_span[s].line0) == bank_t'(b);
        want1 = fresh_pend1[s] && bank_of(new_span[s].line1) == bank_t'(b);
        if (!pick_valid_d[b] && fresh_active[s] && !fresh_blocked[s]) begin
          if (want0 || want1) begin
            pick_valid_d[b] = 1'b1;
            pick_hot_d[b] = AllEntries'(1) << alloc_entry[s];
            pick_entry_d[b] = alloc_entry[s];
            pick_line1_d[b] = !want0;
            pick_both_d[b] = fresh_pend0[s] && fresh_pend1[s];
            pick_store_d[b] = mreq_i[s].store;
            pick_fresh_d[b] = 1'b1;
            pick_slot_d[b] = 1'(s);
          end
        end
      end
    end
  end

  // Entries whose first line lies in a bank
  function automatic logic [AllEntries-1:0] ready_line0_bank(input int b);
    logic [AllEntries-1:0] hits;
    for (int e = 0; e < AllEntries; e++) hits[e] = bank_of(line_q[e]) == bank_t'(b);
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
      hold_req[e] = valid_q[e] && lane_wait_q[e] && !replay_done[e];
    end
    for (int e = 0; e < AllEntries; e++) begin
      hold_sel[e] = hold_req[e] && !(|(hold_req & older_q[e]));
    end
    hold_valid_d = |hold_sel;
    hold_hot_d = hold_sel;
    hold_fresh_d = 1'b0;
    hold_slot_d = 1'b0;
    for (int k = 0; k < 2; k++) begin
      int s;
      s = k == 0 ? int'(!young) : int'(young);
      if (!hold_valid_d && settle[s] && lane_only[s]) begin
        hold_valid_d = 1'b1;
        hold_hot_d = AllEntries'(1) << alloc_entry[s];
        hold_fresh_d = 1'b1;
        hold_slot_d = 1'(s);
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
      killed_q <= killed;
    end
  end

  // Part-line load data lands in its entry in EX4
  logic  [NumBanks-1:0]                part_valid;
  entry_t [NumBanks-1:0]               part_entry;
  mask_t [NumBanks-1:0]                part_mask;
  logic  [NumBanks-1:0]                part1_valid_q;
  entry_t [NumBanks-1:0]               part1_entry_q;
  mask_t [NumBanks-1:0]                part1_mask_q;
  logic  [NumBanks-1:0]                part2_valid_q;
  entry_t [NumBanks-1:0]               part2_entry_q;
  mask_t [NumBanks-1:0]                part2_mask_q;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      part_valid[b] = part_bank[b];
      part_entry[b] = pick_entry_q[b];
      part_mask[b] = bank_mask[b];
      for (int s = 0; s < 2; s++) begin
        if (alloc[s] && !mreq_i[s].store) begin
          if (new_use0[s] && bank_of(new_span[s].line0) == bank_t'(b)) begin
            part_valid[b] = 1'b1;
            part_entry[b] = alloc_entry[s];
            part_mask[b] = new_span[s].mask0;
          end
          if (new_use1[s] && bank_of(new_span[s].line1) == bank_t'(b)) begin
            part_valid[b] = 1'b1;
            part_entry[b] = alloc_entry[s];
            part_mask[b] = new_span[s].mask1;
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
      fwd_pair_q[s] <= fwd_pair[s];
      fwd_entry_q[s] <= fwd_entry[s];
      copy_entry_q[s] <= alloc_entry[s];
      if (fwd_pair[s]) pair_data_q[s] <= new_line_data[elder];
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      fwd_data[s] = fwd_pair_q[s] ? pair_data_q[s] : data_q[fwd_entry_q[s]];
    end
  end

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
          if (replay_done[e]) begin
            lane_wait_q[e] <= 1'b0;
            drain_q[e] <= !store_q[e];
          end
          if (free_now[e]) begin
            valid_q[e] <= 1'b0;
            drain_q[e] <= 1'b0;
          end
          if (!replay_done[e] && !drain_q[e] && wait_q[e] != '1) begin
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
          pend0_q[alloc_entry[s]] <= fresh_pend0[s];
          pend1_q[alloc_entry[s]] <= fresh_pend1[s];
          lane_wait_q[alloc_entry[s]] <= lane_only[s];
          drain_q[alloc_entry[s]] <= 1'b0;
          wait_q[alloc_entry[s]] <= '0;
          for (int o = 0; o < Entries; o++) begin
            deps_q[alloc_entry[s]][o] <= !lane_only[s] && hazard[s][o]
                && active_next[int'(new_thread[s])*Entries+o];
          end
          if (pair && s != int'(elder) && pair_hazard && !pair_fwd && alloc[elder]
              && fresh_active[elder]) begin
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
        older_q[alloc_entry[young]][alloc_entry[!young]] <= 1'b1;
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < AllEntries; e++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (part2_valid_q[b] && part2_entry_q[b] == EntryBits'(e)) begin
          for (int k = 0; k < VecBytes; k++) begin
            if (part2_mask_q[b][k]) data_q[e][8*k+:8] <= ram_rdata[b][8*k+:8];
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
        line_q[alloc_entry[s]] <= new_span[s].line0;
        off_q[alloc_entry[s]] <= new_span[s].off;
        if (mreq_i[s].store) begin
          data_q[alloc_entry[s]] <= new_line_data[s];
        end
      end
    end
  end

  // EX3 and EX4 to the lane write ports
  gj_lsu_return #(
      .Cfg       (Cfg),
      .lane_ctl_t(lane_ctl_t)
  ) u_return (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .claim_i     (claim),
      .fwd_data_i  (fwd_data),
      .entry_data_i(data_q),
      .ram_rdata_i (ram_rdata),
      .lane_o      (lane_o),
      .lane_next_o (lane_next_o),
      .lane_data_o (lane_data_o)
  );

  // Credits back to the scheduler
  // Entries freed in a cycle return their credits in the next one from a register, which keeps
  // the grants and lane claims out of the scheduler's credit count. Both counts are formed
  // before the late kill, which only selects one of them.
  logic [Threads-1:0][3:0] freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        freed_q[t] <= 4'($countones(free_now[t*Entries+:Entries]));
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      logic [3:0] live_count;
      logic [3:0] killed_count;
      live_count = freed_q[t];
      killed_count = freed_q[t];
      for (int s = 0; s < 2; s++) begin
        if (mreq_i[s].valid && new_thread[s] == ThreadBits'(t)) begin
          killed_count = killed_count + 1'b1;
          if (!mreq_i[s].exec || new_done[s]) live_count = live_count + 1'b1;
        end
      end
      credit_ret_o[t] = kill_i[t] ? killed_count : live_count;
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
          if (alloc[s] && new_thread[s] == ThreadBits'(t)) held = 1'b1;
        end
        replay_empty_o[t] <= !held;
      end
    end
  end

  // Bank conflicts for the counters, from the entries' registered state
  // Requesters are merged as one-or-more and two-or-more flags in a tree, because a running
  // count over 133 requesters is a chain of adders far longer than the clock.
  localparam int unsigned Requesters = 2 * AllEntries + 5;

  logic [NumBanks-1:0] conflict;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [Requesters-1:0] wants;
      logic [Requesters-1:0] any;
      logic [Requesters-1:0] many;
      wants = '0;
      for (int e = 0; e < AllEntries; e++) begin
        if (valid_q[e] && !(|(deps_q[e] & active[(e/Entries)*Entries+:Entries]))) begin
          wants[2*e] = pend0_q[e] && bank_of(entry_span[e].line0) == bank_t'(b);
          wants[2*e+1] = pend1_q[e] && bank_of(entry_span[e].line1) == bank_t'(b);
        end
      end
      for (int s = 0; s < 2; s++) begin
        wants[2*AllEntries+s] = new_req[s] && (bank_of(new_span[s].line0) == bank_t'(b)
            || (new_span[s].two && bank_of(new_span[s].line1) == bank_t'(b)));
      end
      wants[2*AllEntries+2] = dma_wr_req_i.valid && bank_of(dma_wr_req_i.line) == bank_t'(b);
      wants[2*AllEntries+3] = dma_rd_req_i.valid && bank_of(dma_rd_req_i.line) == bank_t'(b);
      wants[2*AllEntries+4] = host_req_i.valid && bank_of(host_req_i.line) == bank_t'(b);

      // Pairwise merge, halving the width each level
      any = wants;
      many = '0;
      for (int width = Requesters; width > 1; width = (width + 1) / 2) begin
        for (int i = 0; i < (width + 1) / 2; i++) begin
          if (2 * i + 1 < width) begin
            many[i] = many[2*i] || many[2*i+1] || (any[2*i] && any[2*i+1]);
            any[i] = any[2*i] || any[2*i+1];
          end else begin
            many[i] = many[2*i];
            any[i] = any[2*i];
          end
        end
      end
      conflict[b] = many[0];
    end
  end

  gj_lsu_perf #(
      .Cfg     (Cfg),
      .WaitBits(WaitBits)
  ) u_perf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .perf_clear_i (perf_clear_i),
      .conflict_i   (conflict),
      .alloc_i      (alloc),
      .replay_done_i(replay_done),
      .wait_i       (wait_q),
      .perf_o       (perf_o)
  );

`ifndef SYNTHESIS
  // The offset form of the overlap test agrees with the masks
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < 2; s++) begin
        for (int e = 0; e < AllEntries; e++) begin
          assert (overlap_at(new_span[s].line0 == line_q[e], new_span[s].line0 == entry_span[e].line1,
                             new_span[s].line0 == entry_before[e], new_span[s].off, new_end[s],
                             new_span[s].two, off_q[e], entry_end[e], entry_span[e].two)
                  == overlap(new_span[s], entry_span[e]) || !valid_q[e] || !mreq_i[s].valid)
          else $error("slot %0d and entry %0d: offset overlap disagrees with the masks", s, e);
        end
      end
      for (int s = 0; s < 2; s++) begin
        for (int e = 0; e < AllEntries; e++) begin
          assert (contains_at(new_span[s].line0 == line_q[e], new_span[s].line0 == entry_span[e].line1,
                              new_span[s].line0 == entry_before[e], new_span[s].line0 == line_q[e],
                              off_q[e], entry_end[e], entry_span[e].two, new_span[s].off, new_end[s],
                              new_span[s].two)
                  == contains(entry_span[e], new_span[s]) || !valid_q[e] || !mreq_i[s].valid)
          else $error("slot %0d and entry %0d: offset containment disagrees with the masks", s, e);
        end
      end
      assert (pair_hazard == (pair && overlap(new_span[0], new_span[1])
                              && (mreq_i[0].store || mreq_i[1].store)))
      else $error("same-bundle overlap disagrees with the masks");
      assert (pair_fwd == (pair_hazard && mreq_i[elder].store && !mreq_i[!elder].store
                           && contains(new_span[elder], new_span[!elder])))
      else $error("same-bundle containment disagrees with the masks");
    end
  end

  // A pick names a live entry that still has that line to do
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_live[b] |-> valid_q[pick_entry_q[b]]
        && (pick_line1_q[b] ? pend1_q[pick_entry_q[b]] : pend0_q[pick_entry_q[b]]))
    else $error("bank %0d picked entry %0d with nothing to do", b, pick_entry_q[b]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_q[b] |-> $onehot(pick_hot_q[b]) && pick_hot_q[b][pick_entry_q[b]])
    else $error("bank %0d pick is not one entry", b);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_store_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_live[b] |-> pick_store_q[b] == store_q[pick_entry_q[b]])
    else $error("bank %0d pick carries the wrong store flag", b);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_live |-> valid_q[hold_entry_q] && lane_wait_q[hold_entry_q])
  else $error("lane pick names an entry that does not wait for a lane");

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
