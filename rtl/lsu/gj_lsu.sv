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

  // Entry registers and their decode
  logic  [AllEntries-1:0]                 entry_valid;
  logic  [AllEntries-1:0]                 entry_store;
  logic  [AllEntries-1:0]                 entry_vector;
  logic  [AllEntries-1:0]                 entry_sign;
  logic  [AllEntries-1:0][           1:0] entry_size;
  logic  [AllEntries-1:0][           4:0] entry_dest;
  line_t [AllEntries-1:0]                 entry_line;
  off_t  [AllEntries-1:0]                 entry_off;
  logic  [AllEntries-1:0]                 entry_pend0;
  logic  [AllEntries-1:0]                 entry_pend1;
  logic  [AllEntries-1:0]                 entry_lane_wait;
  logic  [AllEntries-1:0][   Entries-1:0] entry_deps;
  logic  [AllEntries-1:0][AllEntries-1:0] entry_older;
  logic  [AllEntries-1:0][  WaitBits-1:0] entry_wait;
  data_t [AllEntries-1:0]                 entry_data;

  span_t [AllEntries-1:0]                 entry_span;
  end_t  [AllEntries-1:0]                 entry_end;
  line_t [AllEntries-1:0]                 entry_before;
  logic  [AllEntries-1:0]                 active;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      entry_span[e] = span_of(entry_line[e], entry_off[e], entry_vector[e], entry_size[e]);
      entry_end[e] = end_of(entry_off[e], entry_vector[e], entry_size[e]);
      entry_before[e] = entry_line[e] - 1'b1;
      active[e] = entry_valid[e] && (entry_pend0[e] || entry_pend1[e]);
    end
  end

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

  // Order and forwarding against older accesses of the thread
  logic   [1:0][Entries-1:0] hazard;
  entry_t [1:0]              fwd_entry;
  logic                      pair;
  logic                      pair_hazard;
  logic                      pair_fwd;
  logic                      young;
  logic   [1:0]              fwd;
  logic   [1:0]              fwd_pair;
  logic   [1:0]              behind;

  gj_lsu_order #(
      .Cfg   (Cfg),
      .span_t(span_t)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .new_span_i    (new_span),
      .new_end_i     (new_end),
      .mreq_i        (mreq_i),
      .new_req_i     (new_req),
      .new_thread_i  (new_thread),
      .entry_valid_i (entry_valid),
      .entry_active_i(active),
      .entry_store_i (entry_store),
      .entry_span_i  (entry_span),
      .entry_end_i   (entry_end),
      .entry_before_i(entry_before),
      .older_i       (entry_older),
      .hazard_o      (hazard),
      .fwd_entry_o   (fwd_entry),
      .pair_o        (pair),
      .pair_hazard_o (pair_hazard),
      .pair_fwd_o    (pair_fwd),
      .young_o       (young),
      .fwd_o         (fwd),
      .fwd_pair_o    (fwd_pair),
      .behind_o      (behind)
  );

  // Bank grants and lane claims of the picks and the new accesses
  logic      [   NumBanks-1:0]                 forced_bank;
  logic      [   NumBanks-1:0]                 pick_live;
  logic      [   NumBanks-1:0][AllEntries-1:0] pick_hot;
  entry_t    [   NumBanks-1:0]                 pick_entry;
  logic      [   NumBanks-1:0]                 pick_line1;
  logic      [   NumBanks-1:0]                 pick_both;
  logic      [   NumBanks-1:0]                 pick_store;
  logic                                        hold_live;
  logic      [ AllEntries-1:0]                 hold_hot;
  entry_t                                      hold_entry;
  logic      [   NumBanks-1:0]                 thread_bank;
  logic      [   NumBanks-1:0]                 use_bank;
  logic      [   NumBanks-1:0]                 part_bank;
  logic      [ AllEntries-1:0]                 use0;
  logic      [ AllEntries-1:0]                 use1;
  logic      [ AllEntries-1:0]                 replay_done;
  logic      [            1:0]                 new_done;
  logic      [            1:0]                 new_use0;
  logic      [            1:0]                 new_use1;
  logic      [            1:0]                 new_lane_ok;
  lane_ctl_t [ReturnLanes-1:0]                 claim;
  gj_mdest_t [ReturnLanes-1:0]                 land_now;

  gj_lsu_grant #(
      .Cfg       (Cfg),
      .span_t    (span_t),
      .lane_ctl_t(lane_ctl_t)
  ) u_grant (
      .mreq_i        (mreq_i),
      .new_span_i    (new_span),
      .new_req_i     (new_req),
      .killed_i      (killed),
      .new_thread_i  (new_thread),
      .fwd_i         (fwd),
      .behind_i      (behind),
      .forced_bank_i (forced_bank),
      .pick_live_i   (pick_live),
      .pick_hot_i    (pick_hot),
      .pick_entry_i  (pick_entry),
      .pick_line1_i  (pick_line1),
      .pick_both_i   (pick_both),
      .pick_store_i  (pick_store),
      .hold_live_i   (hold_live),
      .hold_hot_i    (hold_hot),
      .hold_entry_i  (hold_entry),
      .older_i       (entry_older),
      .entry_vector_i(entry_vector),
      .entry_dest_i  (entry_dest),
      .entry_size_i  (entry_size),
      .entry_sign_i  (entry_sign),
      .entry_span_i  (entry_span),
      .thread_bank_o (thread_bank),
      .use_bank_o    (use_bank),
      .part_bank_o   (part_bank),
      .use0_o        (use0),
      .use1_o        (use1),
      .replay_done_o (replay_done),
      .new_done_o    (new_done),
      .new_use0_o    (new_use0),
      .new_use1_o    (new_use1),
      .new_lane_ok_o (new_lane_ok),
      .claim_o       (claim),
      .land_o        (land_now)
  );

  // Bank picks for the next cycle
  logic   [           1:0] fresh_pend0;
  logic   [           1:0] fresh_pend1;
  logic   [           1:0] fresh_active;
  logic   [           1:0] settle;
  logic   [           1:0] alloc;
  logic   [           1:0] lane_only;
  entry_t [           1:0] alloc_entry;
  logic   [AllEntries-1:0] pend0_next;
  logic   [AllEntries-1:0] pend1_next;
  logic   [AllEntries-1:0] active_next;
  logic   [AllEntries-1:0] blocked_next;

  gj_lsu_pick #(
      .Cfg   (Cfg),
      .span_t(span_t)
  ) u_pick (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mreq_i        (mreq_i),
      .new_span_i    (new_span),
      .entry_span_i  (entry_span),
      .killed_i      (killed),
      .hazard_i      (hazard),
      .pair_i        (pair),
      .pair_hazard_i (pair_hazard),
      .pair_fwd_i    (pair_fwd),
      .young_i       (young),
      .new_use0_i    (new_use0),
      .new_use1_i    (new_use1),
      .settle_i      (settle),
      .lane_only_i   (lane_only),
      .alloc_entry_i (alloc_entry),
      .valid_i       (entry_valid),
      .store_i       (entry_store),
      .pend0_i       (entry_pend0),
      .pend1_i       (entry_pend1),
      .lane_wait_i   (entry_lane_wait),
      .older_i       (entry_older),
      .pend0_next_i  (pend0_next),
      .pend1_next_i  (pend1_next),
      .active_next_i (active_next),
      .blocked_next_i(blocked_next),
      .replay_done_i (replay_done),
      .fresh_pend0_o (fresh_pend0),
      .fresh_pend1_o (fresh_pend1),
      .fresh_active_o(fresh_active),
      .pick_live_o   (pick_live),
      .pick_hot_o    (pick_hot),
      .pick_entry_o  (pick_entry),
      .pick_line1_o  (pick_line1),
      .pick_both_o   (pick_both),
      .pick_store_o  (pick_store),
      .hold_live_o   (hold_live),
      .hold_hot_o    (hold_hot),
      .hold_entry_o  (hold_entry)
  );

  // Replay and holding entries
  mask_t [NumBanks-1:0] bank_mask;
  data_t [NumBanks-1:0] ram_rdata;
  data_t [         1:0] fwd_data;

  gj_lsu_entries #(
      .Cfg     (Cfg),
      .span_t  (span_t),
      .WaitBits(WaitBits)
  ) u_entries (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mreq_i         (mreq_i),
      .kill_i         (kill_i),
      .new_span_i     (new_span),
      .new_req_i      (new_req),
      .killed_i       (killed),
      .new_thread_i   (new_thread),
      .new_line_data_i(new_line_data),
      .hazard_i       (hazard),
      .pair_i         (pair),
      .pair_hazard_i  (pair_hazard),
      .pair_fwd_i     (pair_fwd),
      .young_i        (young),
      .fwd_i          (fwd),
      .fwd_pair_i     (fwd_pair),
      .fwd_entry_i    (fwd_entry),
      .new_done_i     (new_done),
      .new_lane_ok_i  (new_lane_ok),
      .new_use0_i     (new_use0),
      .new_use1_i     (new_use1),
      .fresh_pend0_i  (fresh_pend0),
      .fresh_pend1_i  (fresh_pend1),
      .fresh_active_i (fresh_active),
      .use0_i         (use0),
      .use1_i         (use1),
      .replay_done_i  (replay_done),
      .part_bank_i    (part_bank),
      .pick_entry_i   (pick_entry),
      .bank_mask_i    (bank_mask),
      .ram_rdata_i    (ram_rdata),
      .valid_o        (entry_valid),
      .store_o        (entry_store),
      .vector_o       (entry_vector),
      .sign_o         (entry_sign),
      .size_o         (entry_size),
      .dest_o         (entry_dest),
      .line_o         (entry_line),
      .off_o          (entry_off),
      .pend0_o        (entry_pend0),
      .pend1_o        (entry_pend1),
      .lane_wait_o    (entry_lane_wait),
      .deps_o         (entry_deps),
      .older_o        (entry_older),
      .wait_o         (entry_wait),
      .data_o         (entry_data),
      .pend0_next_o   (pend0_next),
      .pend1_next_o   (pend1_next),
      .active_next_o  (active_next),
      .blocked_next_o (blocked_next),
      .settle_o       (settle),
      .alloc_o        (alloc),
      .lane_only_o    (lane_only),
      .alloc_entry_o  (alloc_entry),
      .fwd_data_o     (fwd_data),
      .credit_ret_o   (credit_ret_o),
      .replay_empty_o (replay_empty_o)
  );

  // DMA and host take the banks the threads leave
  logic wr_gnt;
  logic rd_gnt;
  logic host_gnt;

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
  data_t [NumBanks-1:0]                 bank_data;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      entry_t e;
      e = pick_entry[b];
      bank_use[b] = use_bank[b];
      bank_we[b] = pick_store[b];
      bank_thread[b] = ThreadBits'(e / Entries);
      bank_line[b] = pick_line1[b] ? entry_span[e].line1 : entry_span[e].line0;
      bank_mask[b] = pick_line1[b] ? entry_span[e].mask1 : entry_span[e].mask0;
      bank_data[b] = entry_data[pick_entry[b]];
      for (int s = 0; s < 2; s++) begin
        if (new_use0[s] && bank_of_line(new_span[s].line0) == bank_t'(b)) begin
          bank_use[b] = 1'b1;
          bank_we[b] = mreq_i[s].store && !killed[s];
          bank_thread[b] = new_thread[s];
          bank_line[b] = new_span[s].line0;
          bank_mask[b] = new_span[s].mask0;
          bank_data[b] = new_line_data[s];
        end
        if (new_use1[s] && bank_of_line(new_span[s].line1) == bank_t'(b)) begin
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

  // EX3 and EX4 to the lane write ports
  gj_lsu_return #(
      .Cfg       (Cfg),
      .lane_ctl_t(lane_ctl_t)
  ) u_return (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .claim_i     (claim),
      .fwd_data_i  (fwd_data),
      .entry_data_i(entry_data),
      .ram_rdata_i (ram_rdata),
      .lane_o      (lane_o),
      .lane_next_o (lane_next_o),
      .lane_data_o (lane_data_o)
  );

  // Replay counters
  gj_lsu_perf #(
      .Cfg     (Cfg),
      .span_t  (span_t),
      .WaitBits(WaitBits)
  ) u_perf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .perf_clear_i  (perf_clear_i),
      .entry_span_i  (entry_span),
      .new_span_i    (new_span),
      .dma_wr_req_i  (dma_wr_req_i),
      .dma_rd_req_i  (dma_rd_req_i),
      .host_req_i    (host_req_i),
      .entry_valid_i (entry_valid),
      .entry_active_i(active),
      .entry_pend0_i (entry_pend0),
      .entry_pend1_i (entry_pend1),
      .entry_deps_i  (entry_deps),
      .new_req_i     (new_req),
      .alloc_i       (alloc),
      .replay_done_i (replay_done),
      .wait_i        (entry_wait),
      .perf_o        (perf_o)
  );

endmodule
