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
    input  gj_bank_req_t [      NumBanks-1:0]                   dma_wr_req_i,
    input  logic         [      NumBanks-1:0][Cfg.vec_bits/8-1:0] dma_wr_mask_i,
    input  logic         [      NumBanks-1:0][  Cfg.vec_bits-1:0] dma_wr_data_i,
    input  logic         [$clog2(NumBanks)-1:0]                 dma_wr_oldest_i,
    output logic         [      NumBanks-1:0]                   dma_wr_gnt_o,
    input  gj_bank_req_t [      NumBanks-1:0]                   dma_rd_req_i,
    input  logic         [$clog2(NumBanks)-1:0]                 dma_rd_oldest_i,
    output logic         [      NumBanks-1:0]                   dma_rd_gnt_o,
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

  // Replay bound over the build's entries, derived in the LSU chapter
  localparam int unsigned LaneStalls = (AllEntries + ReturnLanes - 2) / ReturnLanes;
  localparam int unsigned ReplayBound =
      (16 * AllEntries * (AllEntries + LaneStalls) + 39) / 7;
  localparam int unsigned StampBits = $clog2(ReplayBound + 1) + 2;

  typedef logic [VecBytes-1:0] mask_t;
  typedef logic [VecBits-1:0] data_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [OffBits-1:0] off_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [OffBits:0] end_t;

  // Lines, offsets and byte masks of one access, in the form the order search takes
  typedef struct packed {
    line_t line0;
    line_t line1;
    line_t prior;
    logic  two;
    off_t  off;
    end_t  last;
    mask_t mask0;
    mask_t mask1;
  } span_t;

  // One replay entry
  typedef struct packed {
    logic                           valid;
    logic                           store;
    logic                           vector;
    logic                           sign;
    logic [1:0]                     size;
    logic [4:0]                     dest;
    span_t                          span;
    logic                           pend0;
    logic                           pend1;
    logic                           lane_wait;
    logic                           drain;
    logic [Entries-1:0]             deps;
    logic [StampBits-1:0]           stamp;
    logic [WaitBits-1:0]            waited;
    data_t                          data;
  } record_t;

  // One place in a replay queue
  typedef struct packed {
    entry_t entry;
    logic   line1;
  } elem_t;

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

  // Compute the lines and masks of an access
  function automatic span_t span_of(input line_t line, input off_t off, input logic vector,
                                    input logic [1:0] size);
    span_t result;
    mask_t scalar_bytes;
    result.line0 = line;
    result.line1 = line + 1'b1;
    result.prior = line - 1'b1;
    result.off   = off;
    result.last  = end_of(off, vector, size);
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

  // Thread of an entry, from its group
  function automatic logic [ThreadBits-1:0] thread_of(input entry_t index);
    logic [ThreadBits-1:0] thread;
    thread = '0;
    for (int t = 1; t < Threads; t++) begin
      if (index >= entry_t'(t * Entries)) thread = ThreadBits'(t);
    end
    return thread;
  endfunction

  // Replay entries
  record_t [AllEntries-1:0] entry;
  logic    [AllEntries-1:0] blocked;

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

  // Order and forwarding against older accesses of the thread
  logic   [1:0][Entries-1:0] hazard;
  entry_t [1:0]              fwd_entry;
  logic                      pair;
  logic                      pair_hazard;
  logic                      pair_fwd;
  logic                      elder;
  logic                      young;
  logic   [1:0]              fwd;
  logic   [1:0]              fwd_pair;
  logic   [1:0]              behind;

  gj_lsu_order #(
      .Cfg     (Cfg),
      .span_t  (span_t),
      .record_t(record_t)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .new_span_i   (new_span),
      .mreq_i       (mreq_i),
      .entry_i      (entry),
      .new_req_i    (new_req),
      .new_thread_i (new_thread),
      .hazard_o     (hazard),
      .fwd_entry_o  (fwd_entry),
      .pair_o       (pair),
      .pair_hazard_o(pair_hazard),
      .pair_fwd_o   (pair_fwd),
      .elder_o      (elder),
      .young_o      (young),
      .fwd_o        (fwd),
      .fwd_pair_o   (fwd_pair),
      .behind_o     (behind)
  );

  // Replay queues of the banks and of the lane-only entries
  localparam int unsigned CountBits = $clog2(AllEntries + 1);

  logic   [   NumBanks-1:0]                head_valid;
  logic   [   NumBanks-1:0]                head_blocked;
  elem_t  [   NumBanks-1:0]                head;
  logic   [   NumBanks-1:0][CountBits-1:0] queue_count;
  logic                                    hold_valid;
  entry_t                                  hold_entry;
  logic                                    hold_pop;
  logic   [           1:0]                 alloc;
  logic   [           1:0]                 lane_only;
  entry_t [           1:0]                 alloc_entry;
  logic   [           1:0]                 fresh_pend0;
  logic   [           1:0]                 fresh_pend1;
  logic   [   NumBanks-1:0]                use_bank;

  gj_lsu_queues #(
      .Cfg   (Cfg),
      .span_t(span_t),
      .elem_t(elem_t)
  ) u_queues (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .new_span_i    (new_span),
      .young_i       (young),
      .alloc_i       (alloc),
      .lane_only_i   (lane_only),
      .fresh_pend0_i (fresh_pend0),
      .fresh_pend1_i (fresh_pend1),
      .alloc_entry_i (alloc_entry),
      .blocked_i     (blocked),
      .use_bank_i    (use_bank),
      .hold_pop_i    (hold_pop),
      .head_valid_o  (head_valid),
      .head_blocked_o(head_blocked),
      .head_o        (head),
      .count_o       (queue_count),
      .hold_valid_o  (hold_valid),
      .hold_entry_o  (hold_entry)
  );

  // Bank grants and lane claims of the heads and the new accesses
  logic      [   NumBanks-1:0] forced_bank;
  logic      [   NumBanks-1:0] thread_bank;
  logic      [   NumBanks-1:0] part_bank;
  logic      [   NumBanks-1:0] head_store;
  logic      [ AllEntries-1:0] use0;
  logic      [ AllEntries-1:0] use1;
  logic      [ AllEntries-1:0] replay_done;
  logic      [            1:0] new_done;
  logic      [            1:0] new_use0;
  logic      [            1:0] new_use1;
  logic      [            1:0] new_lane_ok;
  lane_ctl_t [ReturnLanes-1:0] claim;
  gj_mdest_t [ReturnLanes-1:0] land_now;

  // Pad the entries to every index a head, claim or lane can hold, so that no read passes their end
  localparam int unsigned EntrySpan = 2 ** EntryBits;

  record_t [EntrySpan-1:0] entry_pad;

  assign entry_pad = (EntrySpan * $bits(record_t))'(entry);

  gj_lsu_grant #(
      .Cfg       (Cfg),
      .span_t    (span_t),
      .record_t  (record_t),
      .elem_t    (elem_t),
      .lane_ctl_t(lane_ctl_t),
      .StampBits (StampBits)
  ) u_grant (
      .mreq_i        (mreq_i),
      .new_span_i    (new_span),
      .entry_i       (entry_pad),
      .new_req_i     (new_req),
      .killed_i      (killed),
      .new_thread_i  (new_thread),
      .fwd_i         (fwd),
      .behind_i      (behind),
      .forced_bank_i (forced_bank),
      .head_valid_i  (head_valid),
      .head_blocked_i(head_blocked),
      .head_i        (head),
      .hold_valid_i  (hold_valid),
      .hold_entry_i  (hold_entry),
      .thread_bank_o (thread_bank),
      .use_bank_o    (use_bank),
      .part_bank_o   (part_bank),
      .bank_store_o  (head_store),
      .use0_o        (use0),
      .use1_o        (use1),
      .replay_done_o (replay_done),
      .hold_pop_o    (hold_pop),
      .new_done_o    (new_done),
      .new_use0_o    (new_use0),
      .new_use1_o    (new_use1),
      .new_lane_ok_o (new_lane_ok),
      .claim_o       (claim),
      .land_o        (land_now)
  );

  // Replay and holding entries
  entry_t [NumBanks-1:0] head_entry;
  mask_t  [NumBanks-1:0] bank_mask;
  data_t  [NumBanks-1:0] ram_rdata;
  data_t  [         1:0] fwd_data;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) head_entry[b] = head[b].entry;
  end

  gj_lsu_entries #(
      .Cfg        (Cfg),
      .span_t     (span_t),
      .record_t   (record_t),
      .WaitBits   (WaitBits),
      .StampBits  (StampBits),
      .ReplayBound(ReplayBound)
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
      .elder_i        (elder),
      .young_i        (young),
      .fwd_i          (fwd),
      .fwd_pair_i     (fwd_pair),
      .fwd_entry_i    (fwd_entry),
      .new_done_i     (new_done),
      .new_lane_ok_i  (new_lane_ok),
      .new_use0_i     (new_use0),
      .new_use1_i     (new_use1),
      .use0_i         (use0),
      .use1_i         (use1),
      .replay_done_i  (replay_done),
      .part_bank_i    (part_bank),
      .bank_entry_i   (head_entry),
      .bank_mask_i    (bank_mask),
      .ram_rdata_i    (ram_rdata),
      .entry_o        (entry),
      .blocked_o      (blocked),
      .alloc_o        (alloc),
      .lane_only_o    (lane_only),
      .alloc_entry_o  (alloc_entry),
      .fresh_pend0_o  (fresh_pend0),
      .fresh_pend1_o  (fresh_pend1),
      .fwd_data_o     (fwd_data),
      .credit_ret_o   (credit_ret_o),
      .replay_empty_o (replay_empty_o)
  );

  // DMA and host take the banks the threads leave
  logic [NumBanks-1:0] wr_gnt;
  logic [NumBanks-1:0] rd_gnt;
  logic                host_gnt;

  gj_lsu_agents #(
      .Cfg(Cfg)
  ) u_agents (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dma_wr_req_i   (dma_wr_req_i),
      .dma_wr_oldest_i(dma_wr_oldest_i),
      .dma_rd_req_i   (dma_rd_req_i),
      .dma_rd_oldest_i(dma_rd_oldest_i),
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
      e = head_entry[b];
      bank_use[b] = use_bank[b];
      bank_we[b] = head_store[b];
      bank_thread[b] = thread_of(e);
      bank_line[b] = head[b].line1 ? entry_pad[e].span.line1 : entry_pad[e].span.line0;
      bank_mask[b] = head[b].line1 ? entry_pad[e].span.mask1 : entry_pad[e].span.mask0;
      bank_data[b] = entry_pad[e].data;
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
      .record_t  (record_t),
      .lane_ctl_t(lane_ctl_t)
  ) u_return (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .claim_i    (claim),
      .fwd_data_i (fwd_data),
      .entry_i    (entry_pad),
      .ram_rdata_i(ram_rdata),
      .lane_o     (lane_o),
      .lane_next_o(lane_next_o),
      .lane_data_o(lane_data_o)
  );

  // Replay counters
  gj_lsu_perf #(
      .Cfg     (Cfg),
      .span_t  (span_t),
      .record_t(record_t),
      .WaitBits(WaitBits)
  ) u_perf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .perf_clear_i (perf_clear_i),
      .new_span_i   (new_span),
      .dma_wr_req_i (dma_wr_req_i),
      .dma_rd_req_i (dma_rd_req_i),
      .host_req_i   (host_req_i),
      .head_valid_i (head_valid),
      .queue_count_i(queue_count),
      .entry_i      (entry),
      .new_req_i    (new_req),
      .alloc_i      (alloc),
      .replay_done_i(replay_done),
      .perf_o       (perf_o)
  );

`ifndef SYNTHESIS
  // A bank head names a live entry that still has that line to do and waits for no lane
  for (genvar b = 0; b < NumBanks; b++) begin : g_head_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid[b] |-> entry[head_entry[b]].valid && !entry[head_entry[b]].lane_wait
        && (head[b].line1 ? entry[head_entry[b]].pend1 : entry[head_entry[b]].pend0))
    else $error("bank %0d: head entry %0d has nothing to do there", b, head_entry[b]);
  end

  // The lane queue's head waits for a lane only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_valid |-> entry[hold_entry].valid && entry[hold_entry].lane_wait
      && !entry[hold_entry].pend0 && !entry[hold_entry].pend1)
  else $error("lane queue head %0d does not wait for a lane", hold_entry);
`endif

endmodule
