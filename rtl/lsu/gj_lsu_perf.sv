// LSU replay counters

module gj_lsu_perf
  import gj_pkg::*;
#(
    parameter gj_cfg_t     Cfg      = GjLargeCfg,
    parameter int unsigned WaitBits = 16
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    perf_clear_i,
    input  logic         [              NumBanks-1:0]               conflict_i,
    input  logic         [                       1:0]               alloc_i,
    input  logic         [Cfg.threads*MemCredits-1:0]               replay_done_i,
    input  logic         [Cfg.threads*MemCredits-1:0][WaitBits-1:0] wait_i,
    output gj_lsu_perf_t                                            perf_o
);

  localparam int unsigned AllEntries = Cfg.threads * MemCredits;
  localparam int unsigned ShortWait = 3;
  localparam int unsigned MidWait = 12;

  logic [AllEntries-1:0]               finished_q;
  logic [           1:0]               replays_q;
  logic [  NumBanks-1:0]               conflict_q;
  logic [AllEntries-1:0]               replay_done;
  logic [           1:0]               alloc;
  logic [  NumBanks-1:0]               conflict;
  logic [AllEntries-1:0][WaitBits-1:0] wait_q;

  assign replay_done = replay_done_i;
  assign alloc = alloc_i;
  assign conflict = conflict_i;
  assign wait_q = wait_i;

  // Sort the finished entries into the wait bins and find the longest wait
  // The bins are popcounts and the maximum is a tree, because a per-entry running update
  // chains 64 compares and increments into one path.
  logic [AllEntries-1:0]               short_hit;
  logic [AllEntries-1:0]               mid_hit;
  logic [AllEntries-1:0]               long_hit;
  logic [AllEntries-1:0][WaitBits-1:0] longest;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      logic [WaitBits-1:0] waited;
      waited = wait_q[e] + 1'b1;
      short_hit[e] = finished_q[e] && waited <= WaitBits'(ShortWait);
      mid_hit[e] = finished_q[e] && waited > WaitBits'(ShortWait) && waited <= WaitBits'(MidWait);
      long_hit[e] = finished_q[e] && waited > WaitBits'(MidWait);
      longest[e] = finished_q[e] ? waited : '0;
    end
    for (int span = AllEntries >> 1; span > 0; span = span >> 1) begin
      for (int i = 0; i < span; i++) begin
        longest[i] = longest[2*i] > longest[2*i+1] ? longest[2*i] : longest[2*i+1];
      end
    end
  end

  // Count one cycle behind the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= '0;
      replays_q <= '0;
      conflict_q <= '0;
      perf_o <= '0;
    end else begin
      finished_q <= replay_done;
      replays_q  <= alloc;
      conflict_q <= conflict;
      if (perf_clear_i) begin
        perf_o <= '0;
      end else begin
        perf_o.replays <= perf_o.replays + 32'($countones(replays_q));
        perf_o.bank_conflicts <= perf_o.bank_conflicts + 32'($countones(conflict_q));
        perf_o.wait_short <= perf_o.wait_short + 32'($countones(short_hit));
        perf_o.wait_mid <= perf_o.wait_mid + 32'($countones(mid_hit));
        perf_o.wait_long <= perf_o.wait_long + 32'($countones(long_hit));
        if (longest[0] > perf_o.wait_max) perf_o.wait_max <= longest[0];
      end
    end
  end

endmodule
