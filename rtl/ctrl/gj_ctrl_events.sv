// Control unit interrupt lines and events

module gj_ctrl_events
  import gj_pkg::*;
  import gj_ctrl_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic         [    NumIrqs-1:0]                  irq_i,
    output logic         [    NumIrqs-1:0]                  irq_edge_o,
    input  logic                                            write_i,
    input  logic                                            thread_hit_i,
    input  logic         [ ThreadBits-1:0]                  thread_sel_i,
    input  logic         [            9:0]                  offset_i,
    input  logic         [           31:0]                  wdata_i,
    input  gj_ctl_kind_e                                    ctl_kind_i,
    input  logic         [            4:0]                  ctl_num_i,
    input  logic         [Cfg.threads-1:0]                  ctl_commit_i,
    input  logic         [Cfg.threads-1:0]                  halt_event_i,
    input  logic         [Cfg.threads-1:0][DmaChannels-1:0] dma_evt_i,
    output logic         [Cfg.threads-1:0][           31:0] event_cause_o,
    output logic         [Cfg.threads-1:0][           31:0] event_enable_o,
    output logic         [Cfg.threads-1:0][           15:0] sys_cause_o,
    output logic         [Cfg.threads-1:0][           15:0] sys_enable_o,
    output logic         [Cfg.threads-1:0]                  event_o
);

  localparam int unsigned Threads = Cfg.threads;

  logic [NumIrqs-1:0]       irq_q;
  logic [Threads-1:0][31:0] event_cause_q;
  logic [Threads-1:0][31:0] event_enable_q;
  logic [Threads-1:0][15:0] sys_cause_q;
  logic [Threads-1:0][15:0] sys_enable_q;

  // Edge detection on the interrupt lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= irq_i;
    end
  end

  assign irq_edge_o = irq_i & ~irq_q;

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    logic        thread_write;
    logic [15:0] sys_set;
    logic [15:0] sys_clear;

    assign thread_write = write_i && thread_hit_i && thread_sel_i == ThreadBits'(t);
    assign sys_set = {DmaChannels'(dma_evt_i[t]), 7'b0, halt_event_i[t]};
    assign sys_clear = (thread_write && offset_i == OffSysCause) ? wdata_i[15:0] : '0;

    // Set causes from EVENT, halts and the DMA, and clear them by writing ones. A cause set in
    // the cycle of a write that clears it stays set, so that no event is lost.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        event_cause_q[t]  <= '0;
        event_enable_q[t] <= '0;
        sys_cause_q[t]    <= '0;
        sys_enable_q[t]   <= '0;
      end else begin
        if (thread_write && offset_i == OffEventCause) begin
          event_cause_q[t] <= event_cause_q[t] & ~wdata_i;
        end
        if (ctl_commit_i[t] && ctl_kind_i == CtlEvent) begin
          event_cause_q[t][ctl_num_i] <= 1'b1;
        end
        sys_cause_q[t] <= (sys_cause_q[t] & ~sys_clear) | sys_set;
        if (thread_write && offset_i == OffEventEnable) event_enable_q[t] <= wdata_i;
        if (thread_write && offset_i == OffSysEnable) sys_enable_q[t] <= wdata_i[15:0];
      end
    end

    assign event_o[t] = |(event_cause_q[t] & event_enable_q[t])
                     || |(sys_cause_q[t] & sys_enable_q[t]);
  end

  assign event_cause_o  = event_cause_q;
  assign event_enable_o = event_enable_q;
  assign sys_cause_o    = sys_cause_q;
  assign sys_enable_o   = sys_enable_q;

`ifndef SYNTHESIS
  // Every event sets its cause, whatever the host writes in the same cycle
  for (genvar t = 0; t < Threads; t++) begin : g_event
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_commit_i[t] && ctl_kind_i == CtlEvent |=> event_cause_q[t][$past(
        ctl_num_i
    )]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) halt_event_i[t] |=> sys_cause_q[t][0]);
  end
`endif

endmodule
