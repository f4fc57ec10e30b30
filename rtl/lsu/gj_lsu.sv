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
    input  gj_region_t   [   Cfg.threads-1:0][  NumRegions-1:0] regions_i,
    output gj_mfault_t   [               1:0]                   mfault_o,
    output gj_mdest_t    [               1:0]                   mloss_o,
    output gj_mdest_t    [   ReturnLanes-1:0]                   mland_o,
    output gj_lane_t     [   ReturnLanes-1:0]                   lane_o,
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
  localparam int unsigned RowBits = $clog2(BankLines);
  localparam int unsigned Entries = MemCredits;
  localparam int unsigned AllEntries = Threads * Entries;
  localparam int unsigned EntryBits = $clog2(AllEntries);
  localparam int unsigned LocalBits = $clog2(Entries);
  localparam int unsigned LaneBits = $clog2(ReturnLanes);
  localparam int unsigned WaitBits = 16;

  typedef logic [VecBytes-1:0] mask_t;
  typedef logic [VecBits-1:0] data_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [OffBits-1:0] off_t;
  typedef logic [BankBits-1:0] bank_t;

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
    logic [EntryBits-1:0]  entry;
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

  function automatic bank_t bank_of(input line_t line);
    return line[BankBits-1:0];
  endfunction

  function automatic logic [RowBits-1:0] row_of(input line_t line);
    return line[BankBits+:RowBits];
  endfunction

  // Count set bits, saturating at the number of lanes
  // A full popcount is taken and then clamped, because a running count that stops at the
  // limit builds a 64-stage carry chain into the lane ranks.
  function automatic logic [LaneBits:0] count_lanes(input logic [AllEntries-1:0] bits);
    logic [EntryBits:0] total;
    total = (EntryBits + 1)'($countones(bits));
    return total > (EntryBits + 1)'(ReturnLanes) ? (LaneBits + 1)'(ReturnLanes) : total[LaneBits:0];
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
  logic  [AllEntries-1:0]                 active;
  logic  [AllEntries-1:0]                 blocked;

  // Entry shape and readiness
  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      entry_span[e] = span_of(line_q[e], off_q[e], vector_q[e], size_q[e]);
      active[e] = valid_q[e] && (pend0_q[e] || pend1_q[e]);
    end
    for (int e = 0; e < AllEntries; e++) begin
      blocked[e] = |(deps_q[e] & active[(e/Entries)*Entries+:Entries]);
    end
  end

  // Decode the new accesses
  span_t [1:0]                 new_span;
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
      new_req[s] = mreq_i[s].valid && mreq_i[s].exec;
      new_thread[s] = mreq_i[s].thread;
      killed[s] = |(kill_i & (Threads'(1) << mreq_i[s].thread));
      new_line_data[s] = data_t'({mreq_data_i[s], mreq_data_i[s]} << (8 * int'(mreq_i[s].addr[OffBits-1:0])) >> VecBits);
    end
  end

  // Protection and alignment
  for (genvar s = 0; s < 2; s++) begin : g_prot
    gj_lsu_prot #(
        .Cfg(Cfg)
    ) u_prot (
        .mreq_i   (mreq_i[s]),
        .regions_i(regions_i),
        .mfault_o (mfault_o[s])
    );
  end

  // DMA and host take the banks the threads leave
  logic  [NumBanks-1:0] forced_bank;
  logic  [NumBanks-1:0] thread_bank;
  bank_t                wr_bank;
  bank_t                rd_bank;
  bank_t                host_bank;
  logic                 wr_gnt;
  logic                 rd_gnt;
  logic                 host_gnt;
  data_t [NumBanks-1:0] ram_rdata;

  assign wr_bank   = bank_of(dma_wr_req_i.line);
  assign rd_bank   = bank_of(dma_rd_req_i.line);
  assign host_bank = bank_of(host_req_i.line);

  // Replays, oldest first per bank
  logic [  NumBanks-1:0][AllEntries-1:0] replay_req;
  logic [  NumBanks-1:0][AllEntries-1:0] replay_gnt;
  logic [  NumBanks-1:0]                 replay_bank;
  logic [AllEntries-1:0]                 grant0;
  logic [AllEntries-1:0]                 grant1;
  logic [AllEntries-1:0]                 finishing;
  logic [AllEntries-1:0]                 lane_req;
  logic [AllEntries-1:0]                 lane_ok;
  logic [AllEntries-1:0][    LaneBits:0] lane_rank;
  logic [    LaneBits:0]                 replay_lanes;

  always_comb begin
    replay_req = '0;
    for (int e = 0; e < AllEntries; e++) begin
      if (valid_q[e] && !blocked[e] && !drain_q[e]) begin
        if (pend0_q[e]) replay_req[bank_of(entry_span[e].line0)][e] = 1'b1;
        if (pend1_q[e]) replay_req[bank_of(entry_span[e].line1)][e] = 1'b1;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int e = 0; e < AllEntries; e++) begin
        replay_gnt[b][e] = replay_req[b][e] && !(|(replay_req[b] & older_q[e])) && !forced_bank[b];
      end
      replay_bank[b] = |replay_gnt[b];
    end
    for (int e = 0; e < AllEntries; e++) begin
      grant0[e] = pend0_q[e] && replay_gnt[bank_of(entry_span[e].line0)][e];
      grant1[e] = pend1_q[e] && replay_gnt[bank_of(entry_span[e].line1)][e];
      finishing[e] = active[e] && !blocked[e] && (!pend0_q[e] || grant0[e])
                     && (!pend1_q[e] || grant1[e]);
      lane_req[e] = !store_q[e] && (finishing[e] || (valid_q[e] && lane_wait_q[e]));
    end
  end

  // Lanes go to replayed loads first, oldest first
  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      lane_rank[e] = count_lanes(lane_req & older_q[e]);
      lane_ok[e]   = lane_req[e] && lane_rank[e] != (LaneBits + 1)'(ReturnLanes);
    end
    replay_lanes = count_lanes(lane_req);
  end

  logic [AllEntries-1:0] replay_done;
  logic [AllEntries-1:0] use0;
  logic [AllEntries-1:0] use1;

  // A load that gets no lane drops its grants for this cycle
  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      use0[e] = grant0[e] && (store_q[e] || !finishing[e] || lane_ok[e]);
      use1[e] = grant1[e] && (store_q[e] || !finishing[e] || lane_ok[e]);
      replay_done[e] = (finishing[e] && (store_q[e] || lane_ok[e]))
                       || (valid_q[e] && lane_wait_q[e] && lane_ok[e]);
    end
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

  // Order against older entries of the same thread
  logic  [1:0][AllEntries-1:0] hazard;
  logic  [1:0][AllEntries-1:0] store_hit;
  logic  [1:0][AllEntries-1:0] youngest;
  logic  [1:0]                 entry_fwd;
  logic  [1:0]                 entry_behind;
  data_t [1:0]                 entry_fwd_data;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < AllEntries; e++) begin
        logic hit;
        hit = active[e] && (e / Entries) == int'(new_thread[s]) &&
            overlap(new_span[s], entry_span[e]);
        hazard[s][e] = hit && (store_q[e] || mreq_i[s].store);
        store_hit[s][e] = hit && store_q[e];
      end
    end
    for (int s = 0; s < 2; s++) begin
      entry_fwd[s] = 1'b0;
      entry_fwd_data[s] = '0;
      for (int e = 0; e < AllEntries; e++) begin
        logic younger_hit;
        younger_hit = 1'b0;
        for (int o = 0; o < AllEntries; o++) begin
          if (store_hit[s][o] && older_q[o][e]) younger_hit = 1'b1;
        end
        youngest[s][e] = store_hit[s][e] && !younger_hit;
        if (youngest[s][e] && !mreq_i[s].store && contains(entry_span[e], new_span[s])) begin
          entry_fwd[s] = 1'b1;
          entry_fwd_data[s] = entry_fwd_data[s] | data_q[e];
        end
      end
      entry_behind[s] = |hazard[s] && !entry_fwd[s];
    end
  end

  // Same-bundle order by encoded slot
  logic        pair;
  logic        pair_hazard;
  logic        pair_fwd;
  logic        elder;
  logic  [1:0] fwd;
  logic  [1:0] behind;
  data_t [1:0] fwd_data;

  logic        young;

  assign pair = new_req[0] && new_req[1] && new_thread[0] == new_thread[1];
  assign elder = mreq_i[0].enc_m1;
  assign young = pair ? !elder : 1'b1;
  assign pair_hazard = pair && overlap(
      new_span[0], new_span[1]
  ) && (mreq_i[0].store || mreq_i[1].store);
  assign pair_fwd = pair_hazard && mreq_i[elder].store && !mreq_i[!elder].store && contains(
      new_span[elder], new_span[!elder]
  );

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (pair_hazard && s != int'(elder)) begin
        fwd[s] = pair_fwd;
        fwd_data[s] = new_line_data[elder];
        behind[s] = !pair_fwd;
      end else begin
        fwd[s] = entry_fwd[s];
        fwd_data[s] = entry_fwd_data[s];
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
      alloc[s] = new_req[s] && !killed[s] && !new_done[s];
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
      skip = pair && s != int'(elder) && alloc[elder];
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

  // Bank ports
  logic     [AllEntries-1:0][LineBits-1:0] entry_line0;
  logic     [AllEntries-1:0][LineBits-1:0] entry_line1;
  mask_t    [AllEntries-1:0]               entry_mask0;
  mask_t    [AllEntries-1:0]               entry_mask1;
  logic     [           1:0]               new_use0_live;
  logic     [           1:0]               new_use1_live;
  logic     [           1:0]               new_store;
  logic     [           1:0][LineBits-1:0] new_line0;
  logic     [           1:0][LineBits-1:0] new_line1;
  mask_t    [           1:0]               new_mask0;
  mask_t    [           1:0]               new_mask1;
  mask_t    [  NumBanks-1:0]               ram_be;
  data_t    [  NumBanks-1:0]               ram_wdata;
  gj_memw_t [  NumBanks-1:0]               bank_write;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      entry_line0[e] = entry_span[e].line0;
      entry_line1[e] = entry_span[e].line1;
      entry_mask0[e] = entry_span[e].mask0;
      entry_mask1[e] = entry_span[e].mask1;
    end
    for (int s = 0; s < 2; s++) begin
      new_use0_live[s] = new_use0[s] && !killed[s];
      new_use1_live[s] = new_use1[s] && !killed[s];
      new_store[s] = mreq_i[s].store;
      new_line0[s] = new_span[s].line0;
      new_line1[s] = new_span[s].line1;
      new_mask0[s] = new_span[s].mask0;
      new_mask1[s] = new_span[s].mask1;
    end
  end

  gj_lsu_banks #(
      .Cfg(Cfg)
  ) u_banks (
      .clk_i        (clk_i),
      .entry_use0_i (use0),
      .entry_use1_i (use1),
      .entry_store_i(store_q),
      .entry_line0_i(entry_line0),
      .entry_line1_i(entry_line1),
      .entry_mask0_i(entry_mask0),
      .entry_mask1_i(entry_mask1),
      .entry_data_i (data_q),
      .new_use0_i   (new_use0_live),
      .new_use1_i   (new_use1_live),
      .new_store_i  (new_store),
      .new_thread_i (new_thread),
      .new_line0_i  (new_line0),
      .new_line1_i  (new_line1),
      .new_mask0_i  (new_mask0),
      .new_mask1_i  (new_mask1),
      .new_data_i   (new_line_data),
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

  // Commit trace of bank writes
  gj_memw_t [NumBanks-1:0]               trace_memw;
  logic     [NumBanks-1:0][VecBytes-1:0] trace_mask;
  logic     [NumBanks-1:0][ VecBits-1:0] trace_wdata;

  assign trace_memw  = bank_write;
  assign trace_mask  = ram_be;
  assign trace_wdata = ram_wdata;

  // Lanes claimed this cycle
  lane_ctl_t [ReturnLanes-1:0] claim;

  always_comb begin
    claim   = '0;
    mland_o = '0;
    for (int l = 0; l < ReturnLanes; l++) begin
      for (int e = 0; e < AllEntries; e++) begin
        if (lane_ok[e] && lane_rank[e][LaneBits-1:0] == LaneBits'(l)) begin
          claim[l].valid = 1'b1;
          claim[l].thread = ThreadBits'(e / Entries);
          claim[l].vector = vector_q[e];
          claim[l].dest = dest_q[e];
          claim[l].size = size_q[e];
          claim[l].sign = sign_q[e];
          claim[l].off = off_q[e];
          claim[l].use0 = use0[e];
          claim[l].use1 = use1[e];
          claim[l].bank0 = bank_of(entry_span[e].line0);
          claim[l].bank1 = bank_of(entry_span[e].line1);
          claim[l].mask0 = entry_span[e].mask0;
          claim[l].mask1 = entry_span[e].mask1;
          claim[l].from_entry = 1'b1;
          claim[l].entry = EntryBits'(e);
          mland_o[l].valid = 1'b1;
          mland_o[l].thread = ThreadBits'(e / Entries);
          mland_o[l].vector = vector_q[e];
          mland_o[l].dest = dest_q[e];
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
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      mloss_o[s].valid  = new_req[s] && !mreq_i[s].store && !killed[s] && !new_lane_ok[s];
      mloss_o[s].thread = new_thread[s];
      mloss_o[s].vector = mreq_i[s].vector;
      mloss_o[s].dest   = mreq_i[s].dest;
    end
  end

  // Entry updates
  logic [AllEntries-1:0] active_next;
  logic [AllEntries-1:0] free_now;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      active_next[e] = valid_q[e] && ((pend0_q[e] && !use0[e]) || (pend1_q[e] && !use1[e]));
      free_now[e] = drain_q[e] || (replay_done[e] && store_q[e]);
    end
    for (int s = 0; s < 2; s++) begin
      if (alloc[s] && !lane_only[s] && !(new_use0[s] && (!new_span[s].two || new_use1[s]))) begin
        active_next[alloc_entry[s]] = 1'b1;
      end
    end
  end

  // Part-line load data lands in its entry in EX3
  logic  [NumBanks-1:0]                part_valid_q;
  logic  [NumBanks-1:0][EntryBits-1:0] part_entry_q;
  mask_t [NumBanks-1:0]                part_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= '0;
    end else begin
      part_valid_q <= '0;
      for (int e = 0; e < AllEntries; e++) begin
        if (!store_q[e] && !finishing[e]) begin
          if (use0[e]) part_valid_q[bank_of(entry_span[e].line0)] <= 1'b1;
          if (use1[e]) part_valid_q[bank_of(entry_span[e].line1)] <= 1'b1;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (alloc[s] && !mreq_i[s].store) begin
          if (new_use0[s]) part_valid_q[bank_of(new_span[s].line0)] <= 1'b1;
          if (new_use1[s]) part_valid_q[bank_of(new_span[s].line1)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < AllEntries; e++) begin
      if (!store_q[e] && !finishing[e]) begin
        if (use0[e]) begin
          part_entry_q[bank_of(entry_span[e].line0)] <= EntryBits'(e);
          part_mask_q[bank_of(entry_span[e].line0)]  <= entry_span[e].mask0;
        end
        if (use1[e]) begin
          part_entry_q[bank_of(entry_span[e].line1)] <= EntryBits'(e);
          part_mask_q[bank_of(entry_span[e].line1)]  <= entry_span[e].mask1;
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (alloc[s] && !mreq_i[s].store) begin
        if (new_use0[s]) begin
          part_entry_q[bank_of(new_span[s].line0)] <= alloc_entry[s];
          part_mask_q[bank_of(new_span[s].line0)]  <= new_span[s].mask0;
        end
        if (new_use1[s]) begin
          part_entry_q[bank_of(new_span[s].line1)] <= alloc_entry[s];
          part_mask_q[bank_of(new_span[s].line1)]  <= new_span[s].mask1;
        end
      end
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
          pend0_q[e] <= pend0_q[e] && !use0[e];
          pend1_q[e] <= pend1_q[e] && !use1[e];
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
          pend0_q[alloc_entry[s]] <= !lane_only[s] && !new_use0[s];
          pend1_q[alloc_entry[s]] <= !lane_only[s] && new_span[s].two && !new_use1[s];
          lane_wait_q[alloc_entry[s]] <= lane_only[s];
          drain_q[alloc_entry[s]] <= 1'b0;
          wait_q[alloc_entry[s]] <= '0;
          for (int o = 0; o < Entries; o++) begin
            deps_q[alloc_entry[s]][o] <= !lane_only[s]
                && hazard[s][int'(new_thread[s])*Entries+o]
                && active_next[int'(new_thread[s])*Entries+o];
          end
          if (pair && s != int'(elder) && pair_hazard && !pair_fwd && alloc[elder]
              && active_next[alloc_entry[elder]]) begin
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
        if (part_valid_q[b] && part_entry_q[b] == EntryBits'(e)) begin
          for (int k = 0; k < VecBytes; k++) begin
            if (part_mask_q[b][k]) data_q[e][8*k+:8] <= ram_rdata[b][8*k+:8];
          end
        end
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
        end else if (lane_only[s]) begin
          data_q[alloc_entry[s]] <= fwd_data[s];
        end
      end
    end
  end

  // EX3 to the lane write ports
  gj_lsu_return #(
      .Cfg       (Cfg),
      .lane_ctl_t(lane_ctl_t)
  ) u_return (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .claim_i     (claim),
      .fwd_i       (fwd),
      .fwd_data_i  (fwd_data),
      .entry_data_i(data_q),
      .ram_rdata_i (ram_rdata),
      .lane_o      (lane_o),
      .lane_data_o (lane_data_o)
  );

  // Credits back to the scheduler
  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      logic [3:0] count;
      count = '0;
      for (int s = 0; s < 2; s++) begin
        if (mreq_i[s].valid && new_thread[s] == ThreadBits'(t)
            && (!mreq_i[s].exec || killed[s] || new_done[s])) begin
          count = count + 1'b1;
        end
      end
      for (int i = 0; i < Entries; i++) begin
        if (valid_q[t*Entries+i] && free_now[t*Entries+i]) count = count + 1'b1;
      end
      credit_ret_o[t] = count;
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

  // Bank conflicts for the counters
  logic [NumBanks-1:0] conflict;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      int requesters;
      requesters = $countones(replay_req[b]);
      for (int s = 0; s < 2; s++) begin
        if (new_req[s] && (bank_of(
                new_span[s].line0
            ) == bank_t'(b) || (new_span[s].two && bank_of(
                new_span[s].line1
            ) == bank_t'(b)))) begin
          requesters++;
        end
      end
      if (dma_wr_req_i.valid && wr_bank == bank_t'(b)) requesters++;
      if (dma_rd_req_i.valid && rd_bank == bank_t'(b)) requesters++;
      if (host_req_i.valid && host_bank == bank_t'(b)) requesters++;
      conflict[b] = requesters > 1;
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
  // One grant per bank
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(replay_gnt[b]))
    else $error("two replay entries granted bank %0d", b);
  end

  // Credits cover the entries, so a losing access always finds one
  for (genvar s = 0; s < 2; s++) begin : g_alloc_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc[s] |-> alloc_found[s])
    else $error("slot %0d lost an access: replay buffer full", s);
  end

  // Replay bound: an entry finishes within this many cycles of its EX2
  localparam int unsigned ReplayBound = 64;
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
