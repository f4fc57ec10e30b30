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
        gj_lsu_perf_t next;
        next = perf_o;
        next.replays = next.replays + 32'($countones(replays_q));
        next.bank_conflicts = next.bank_conflicts + 32'($countones(conflict_q));
        for (int e = 0; e < AllEntries; e++) begin
          if (finished_q[e]) begin
            logic [WaitBits-1:0] waited;
            waited = wait_q[e] + 1'b1;
            if (waited <= WaitBits'(ShortWait)) next.wait_short = next.wait_short + 1'b1;
            else if (waited <= WaitBits'(MidWait)) next.wait_mid = next.wait_mid + 1'b1;
            else next.wait_long = next.wait_long + 1'b1;
            if (waited > next.wait_max) next.wait_max = waited;
          end
        end
        perf_o <= next;
      end
    end
  end

endmodule
