// LSU replay counters

module gj_lsu_perf
  import gj_pkg::*;
#(
    parameter gj_cfg_t     Cfg      = GjLargeCfg,
    parameter type         span_t   = logic,
    parameter type         record_t = logic,
    parameter int unsigned WaitBits = 16
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              perf_clear_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The conflict flags read the lines of a span and the bank of a request, and the counters
    // an entry's wait only
    input  span_t        [                       1:0]                         new_span_i,
    input  gj_bank_req_t [              NumBanks-1:0]                         dma_wr_req_i,
    input  gj_bank_req_t [              NumBanks-1:0]                         dma_rd_req_i,
    input  gj_bank_req_t                                                      host_req_i,
    input  record_t      [Cfg.threads*MemCredits-1:0]                         entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [              NumBanks-1:0]                         head_valid_i,
    input  logic         [              NumBanks-1:0][$clog2(Cfg.threads*MemCredits+1)-1:0] queue_count_i,
    input  logic         [                       1:0]                         new_req_i,
    input  logic         [                       1:0]                         alloc_i,
    input  logic         [Cfg.threads*MemCredits-1:0]                         replay_done_i,
    output gj_lsu_perf_t                                                      perf_o
);

  localparam int unsigned Entries = MemCredits;
  localparam int unsigned AllEntries = Cfg.threads * Entries;
  localparam int unsigned EntryBits = $clog2(AllEntries);
  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned ShortWait = 3;
  localparam int unsigned MidWait = 12;

  logic [AllEntries-1:0]               finished_q;
  logic [           1:0]               replays_q;
  logic [  NumBanks-1:0]               conflict_q;
  logic [AllEntries-1:0]               replay_done;
  logic [           1:0]               alloc;
  logic [AllEntries-1:0][WaitBits-1:0] wait_q;

  assign replay_done = replay_done_i;
  assign alloc = alloc_i;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) wait_q[e] = entry_i[e].waited;
  end

  typedef logic [BankBits-1:0] bank_t;

  // Bank conflicts, from the queues' registered state
  // Every entry in a bank's queue counts as a requester of the bank, whether or not it waits
  // for an older entry of its thread.
  logic [NumBanks-1:0] conflict;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      logic [4:0] wants;
      wants[0] = head_valid_i[b];
      for (int s = 0; s < 2; s++) begin
        wants[1+s] = new_req_i[s] &&
            (bank_of_line(new_span_i[s].line0) == bank_t'(b) ||
             (new_span_i[s].two && bank_of_line(new_span_i[s].line1) == bank_t'(b)));
      end
      wants[3] = dma_wr_req_i[b].valid || dma_rd_req_i[b].valid;
      wants[4] = host_req_i.valid && bank_of_line(host_req_i.line) == bank_t'(b);
      conflict[b] = queue_count_i[b] != '0 || $countones(wants) > 1
          || (dma_wr_req_i[b].valid && dma_rd_req_i[b].valid);
    end
  end

  // Sort the finished entries into the wait bins and find each group's longest wait
  // The maximum is split over two cycles, because a 72-entry tree of 16-bit compares is longer
  // than one clock. The bins compare the wait before its increment for the same reason.
  // Groups are padded to a power of two, because 72 and 36 entries do not split evenly
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupSize = 2 ** $clog2((AllEntries + Groups - 1) / Groups);
  localparam int unsigned Padded = Groups * GroupSize;

  logic [AllEntries-1:0]             short_hit;
  logic [AllEntries-1:0]             mid_hit;
  logic [AllEntries-1:0]             long_hit;
  logic [Padded-1:0][WaitBits-1:0]   longest;
  logic [Padded-1:0]                 finished;
  logic [    Groups-1:0][WaitBits-1:0] group_longest;
  logic [    Groups-1:0]               group_any;

  always_comb begin
    longest  = '0;
    finished = '0;
    for (int e = 0; e < AllEntries; e++) begin
      finished[e] = finished_q[e];
      short_hit[e] = finished_q[e] && wait_q[e] < WaitBits'(ShortWait);
      mid_hit[e] = finished_q[e] && wait_q[e] >= WaitBits'(ShortWait)
                   && wait_q[e] < WaitBits'(MidWait);
      long_hit[e] = finished_q[e] && wait_q[e] >= WaitBits'(MidWait);
      longest[e] = finished_q[e] ? wait_q[e] : '0;
    end
    for (int g = 0; g < Groups; g++) begin
      logic [GroupSize-1:0][WaitBits-1:0] level;
      level = longest[g*GroupSize+:GroupSize];
      for (int span = GroupSize >> 1; span > 0; span = span >> 1) begin
        for (int i = 0; i < span; i++) begin
          level[i] = level[2*i] > level[2*i+1] ? level[2*i] : level[2*i+1];
        end
      end
      group_longest[g] = level[0];
      group_any[g] = |finished[g*GroupSize+:GroupSize];
    end
  end

  // Group results and bin counts, registered
  logic [  Groups-1:0][WaitBits-1:0] group_longest_q;
  logic [  Groups-1:0]               group_any_q;
  logic [ EntryBits:0]               short_count_q;
  logic [ EntryBits:0]               mid_count_q;
  logic [ EntryBits:0]               long_count_q;
  logic [WaitBits-1:0]               longest_waited;

  always_comb begin
    logic [Groups-1:0][WaitBits-1:0] level;
    level = group_longest_q;
    for (int span = Groups >> 1; span > 0; span = span >> 1) begin
      for (int i = 0; i < span; i++) begin
        level[i] = level[2*i] > level[2*i+1] ? level[2*i] : level[2*i+1];
      end
    end
    longest_waited = level[0] + 1'b1;
  end

  // Count two cycles behind the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= '0;
      replays_q <= '0;
      conflict_q <= '0;
      group_any_q <= '0;
      short_count_q <= '0;
      mid_count_q <= '0;
      long_count_q <= '0;
      perf_o <= '0;
    end else begin
      finished_q <= replay_done;
      replays_q <= alloc;
      conflict_q <= conflict;
      group_any_q <= group_any;
      short_count_q <= (EntryBits + 1)'($countones(short_hit));
      mid_count_q <= (EntryBits + 1)'($countones(mid_hit));
      long_count_q <= (EntryBits + 1)'($countones(long_hit));
      if (perf_clear_i) begin
        perf_o <= '0;
      end else begin
        perf_o.replays <= perf_o.replays + 32'($countones(replays_q));
        perf_o.bank_conflicts <= perf_o.bank_conflicts + 32'($countones(conflict_q));
        perf_o.wait_short <= perf_o.wait_short + 32'(short_count_q);
        perf_o.wait_mid <= perf_o.wait_mid + 32'(mid_count_q);
        perf_o.wait_long <= perf_o.wait_long + 32'(long_count_q);
        if (|group_any_q && longest_waited > perf_o.wait_max) perf_o.wait_max <= longest_waited;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_longest_q <= group_longest;
  end

endmodule
