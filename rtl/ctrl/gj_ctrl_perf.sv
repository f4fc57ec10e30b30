// Control unit performance counters

module gj_ctrl_perf
  import gj_pkg::*;
  import gj_ctrl_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   write_i,
    input  logic           [           15:0]       address_i,
    input  logic                                   wdata_i,
    input  logic           [            1:0]       dma_beat_i,
    input  gj_sched_perf_t                         sched_perf_i,
    output logic                                   perf_clear_o,
    output logic           [           63:0]       cycle_o,
    output logic           [           31:0]       dma_beats_o,
    output logic           [           31:0]       issue_stall_o,
    output logic           [Cfg.threads-1:0][31:0] perf_bundles_o,
    output logic           [Cfg.threads-1:0][31:0] perf_ops_o,
    output logic           [Cfg.threads-1:0][31:0] perf_sb_stall_o,
    output logic           [Cfg.threads-1:0][31:0] perf_credit_stall_o
);

  localparam int unsigned Threads = Cfg.threads;

  logic [Threads-1:0][31:0] perf_bundles_q;
  logic [Threads-1:0][31:0] perf_ops_q;
  logic [Threads-1:0][31:0] perf_sb_stall_q;
  logic [Threads-1:0][31:0] perf_credit_stall_q;
  logic [       63:0]       cycle_q;
  logic                     cycle_carry_q;
  logic [       31:0]       dma_beats_q;
  logic [        1:0]       dma_beat_q;
  logic [       31:0]       issue_stall_q;
  logic                     perf_clear_q;

  // Per-thread counters
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        perf_bundles_q[t]      <= '0;
        perf_ops_q[t]          <= '0;
        perf_sb_stall_q[t]     <= '0;
        perf_credit_stall_q[t] <= '0;
      end else if (perf_clear_q) begin
        perf_bundles_q[t]      <= '0;
        perf_ops_q[t]          <= '0;
        perf_sb_stall_q[t]     <= '0;
        perf_credit_stall_q[t] <= '0;
      end else begin
        perf_bundles_q[t]      <= perf_bundles_q[t] + 32'(sched_perf_i.bundle[t]);
        perf_ops_q[t]          <= perf_ops_q[t] + 32'(sched_perf_i.ops[t]);
        perf_sb_stall_q[t]     <= perf_sb_stall_q[t] + 32'(sched_perf_i.sb_stall[t]);
        perf_credit_stall_q[t] <= perf_credit_stall_q[t] + 32'(sched_perf_i.credit_stall[t]);
      end
    end
  end

  // Global counters. An issue-stall cycle is one in which a thread's ready
  // bundle was held back for lack of replay credits, the only way memory can
  // stop issue. The scheduler's events arrive one cycle late, which a count
  // does not mind.
  logic any_credit_stall;

  assign any_credit_stall = |sched_perf_i.credit_stall;

  // Register the beat strobes before counting them. They follow the bus handshake at the
  // block's inputs, too late for a 32-bit add, so a beat is counted one cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dma_beat_q <= '0;
    else dma_beat_q <= dma_beat_i;
  end

  // Count cycles in two halves. The carry into the upper half is set in the cycle in which
  // the lower half is all ones, so the 64-bit value stays exact without a 64-bit carry chain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= '0;
      cycle_carry_q <= 1'b0;
      dma_beats_q   <= '0;
      issue_stall_q <= '0;
      perf_clear_q  <= 1'b0;
    end else begin
      perf_clear_q  <= write_i && address_i == AddrPerfCtrl && wdata_i;
      cycle_carry_q <= !perf_clear_q && cycle_q[31:0] == 32'hffff_fffe;
      if (perf_clear_q) begin
        cycle_q       <= '0;
        dma_beats_q   <= '0;
        issue_stall_q <= '0;
      end else begin
        cycle_q[31:0] <= cycle_q[31:0] + 32'd1;
        cycle_q[63:32] <= cycle_q[63:32] + 32'(cycle_carry_q);
        dma_beats_q <= dma_beats_q + 32'(dma_beat_q[0]) + 32'(dma_beat_q[1]);
        issue_stall_q <= issue_stall_q + 32'(any_credit_stall);
      end
    end
  end

  assign perf_clear_o        = perf_clear_q;
  assign cycle_o             = cycle_q;
  assign dma_beats_o         = dma_beats_q;
  assign issue_stall_o       = issue_stall_q;
  assign perf_bundles_o      = perf_bundles_q;
  assign perf_ops_o          = perf_ops_q;
  assign perf_sb_stall_o     = perf_sb_stall_q;
  assign perf_credit_stall_o = perf_credit_stall_q;

`ifndef SYNTHESIS
  // Cycle counter carry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cycle_carry_q == (cycle_q[31:0] == 32'hffff_ffff));
`endif

endmodule
