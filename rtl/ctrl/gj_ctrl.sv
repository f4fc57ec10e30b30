// Control unit

module gj_ctrl
  import gj_pkg::*;
  import gj_ctrl_pkg::*;
#(
    parameter gj_cfg_t Cfg       = GjLargeCfg,
    parameter type     apb_req_t = gj_apb_req_t,
    parameter type     apb_rsp_t = gj_apb_rsp_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // The protection type is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                                          apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                                          apb_rsp_o,
    input  logic           [    NumIrqs-1:0]                  irq_i,
    output logic           [Cfg.threads-1:0]                  event_o,
    input  gj_binfo_t      [Cfg.threads-1:0]                  rd_info_i,
    input  gj_ctl_t                                           ctl_i,
    input  gj_mfault_t     [            1:0]                  mfault_i,
    input  logic           [Cfg.threads-1:0]                  replay_empty_i,
    output logic           [Cfg.threads-1:0]                  kill_o,
    output gj_redirect_t   [Cfg.threads-1:0]                  redirect_o,
    output logic           [Cfg.threads-1:0]                  run_o,
    output logic           [Cfg.threads-1:0]                  ctl_release_o,
    output gj_crw_t                                           crw_o,
    input  logic           [ ThreadBits-1:0]                  cr_rd_thread_i,
    input  logic           [            7:0]                  cr_rd_num_i,
    output logic           [           31:0]                  cr_rdata_o,
    input  logic           [Cfg.threads-1:0]                  sat_i,
    input  logic           [Cfg.threads-1:0][           61:0] gold_i,
    output gj_region_t     [Cfg.threads-1:0][ NumRegions-1:0] regions_o,
    output logic           [Cfg.threads-1:0][            7:0] share_o,
    output logic           [Cfg.threads-1:0][            7:0] wait_bound_o,
    output gj_regbus_req_t                                    dma_reg_req_o,
    input  gj_regbus_rsp_t                                    dma_reg_rsp_i,
    input  logic           [Cfg.threads-1:0][DmaChannels-1:0] dma_evt_i,
    input  logic           [            1:0]                  dma_beat_i,
    input  gj_sched_perf_t                                    sched_perf_i,
    input  gj_lsu_perf_t                                      lsu_perf_i,
    output logic                                              perf_clear_o,
    output logic           [ ThreadBits-1:0]                  dbg_thread_o,
    output logic           [            4:0]                  dbg_index_o,
    output logic           [            5:0]                  dbg_word_o,
    output logic                                              dbg_pred_o,
    output logic                                              dbg_scalar_we_o,
    output logic                                              dbg_agu_we_o,
    output logic                                              dbg_vector_we_o,
    output logic                                              dbg_acc_we_o,
    output logic           [           31:0]                  dbg_wdata_o,
    input  logic           [           31:0]                  dbg_scalar_rdata_i,
    input  logic           [           31:0]                  dbg_agu_rdata_i,
    input  logic           [           31:0]                  dbg_vector_rdata_i,
    input  logic           [           31:0]                  dbg_acc_rdata_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned IndexBits = (Cfg.threads > 1) ? $clog2(Cfg.threads) : 1;

  // Decoded APB access
  logic                                                       access;
  logic                                                       is_write;
  logic                                                       partial_write;
  logic                                                       write;
  logic      [          15:0]                                 address;
  logic      [           9:0]                                 offset;
  logic                                                       thread_hit;
  logic      [ThreadBits-1:0]                                 thread_sel;
  logic      [          31:0]                                 wdata;

  // Writable registers of each thread
  logic      [   Threads-1:0][        PcBits-1:0]             start_pc;
  logic      [   Threads-1:0][        PcBits-1:0]             vector_base;
  logic      [   Threads-1:0][NumBreakpoints-1:0]             bp_enable;
  logic      [   Threads-1:0][NumBreakpoints-1:0][PcBits-1:0] bp_pc;

  // Thread outputs
  logic      [   Threads-1:0]                                 ctl_commit;
  logic      [   Threads-1:0]                                 ctl_withdraw;
  logic      [   Threads-1:0]                                 halt_event;
  logic      [   Threads-1:0]                                 sleep_exit;
  logic      [   Threads-1:0]                                 soft_reset;
  logic      [   Threads-1:0][               1:0]             state;
  logic      [   Threads-1:0][               2:0]             halt_reason;
  gj_fault_e [   Threads-1:0]                                 fault_cause;
  logic      [   Threads-1:0][        PcBits-1:0]             fault_pc;
  logic      [   Threads-1:0][        PcBits-1:0]             pc;
  logic      [   Threads-1:0]                                 ie;
  logic      [   Threads-1:0][        PcBits-1:0]             epc;
  logic      [   Threads-1:0][               4:0]             cause;
  logic      [   Threads-1:0][       NumIrqs-1:0]             imask;
  logic      [   Threads-1:0][       NumIrqs-1:0]             pending;
  gj_loop_t  [   Threads-1:0][    LoopLevels-1:0]             loops;
  // Commit trace, read by the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [   Threads-1:0]                                 trace_commit;
  logic      [   Threads-1:0][        PcBits-1:0]             trace_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Interrupts and events
  logic      [   NumIrqs-1:0]                                 irq_edge;
  logic      [   Threads-1:0][              31:0]             event_cause;
  logic      [   Threads-1:0][              31:0]             event_enable;
  logic      [   Threads-1:0][              15:0]             sys_cause;
  logic      [   Threads-1:0][              15:0]             sys_enable;

  // Semaphores and barrier
  logic                                                       sync_withdraw;
  logic      [   Threads-1:0]                                 wake;
  logic                                                       sem_hit;
  logic                                                       sem_rdata;
  logic      [   NumSems-1:0]                                 sem_flags;

  // Counters
  logic      [          63:0]                                 cycle;
  logic      [          31:0]                                 dma_beats;
  logic      [          31:0]                                 issue_stall;
  logic      [   Threads-1:0][              31:0]             perf_bundles;
  logic      [   Threads-1:0][              31:0]             perf_ops;
  logic      [   Threads-1:0][              31:0]             perf_sb_stall;
  logic      [   Threads-1:0][              31:0]             perf_credit_stall;

  // Debug access
  logic                                                       dbg_refused;
  logic                                                       pc_refused;
  logic                                                       pc_write;
  logic                                                       dbg_cr_write;
  logic      [           4:0]                                 dbg_cr_index;
  logic      [   Threads-1:0][               2:0]             dbg_class;
  logic      [   Threads-1:0][               4:0]             dbg_reg_index;
  logic      [   Threads-1:0][               5:0]             dbg_reg_word;
  logic      [   Threads-1:0][              31:0]             dbg_data;
  logic      [   Threads-1:0]                                 dbg_done;
  logic                                                       dbg_busy;

  // APB register file
  gj_ctrl_apb #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .dma_reg_req_o      (dma_reg_req_o),
      .dma_reg_rsp_i      (dma_reg_rsp_i),
      .access_o           (access),
      .is_write_o         (is_write),
      .partial_write_o    (partial_write),
      .write_o            (write),
      .address_o          (address),
      .offset_o           (offset),
      .thread_hit_o       (thread_hit),
      .thread_sel_o       (thread_sel),
      .wdata_o            (wdata),
      .start_pc_o         (start_pc),
      .vector_base_o      (vector_base),
      .share_o            (share_o),
      .wait_bound_o       (wait_bound_o),
      .regions_o          (regions_o),
      .bp_enable_o        (bp_enable),
      .bp_pc_o            (bp_pc),
      .state_i            (state),
      .halt_reason_i      (halt_reason),
      .fault_cause_i      (fault_cause),
      .fault_pc_i         (fault_pc),
      .pc_i               (pc),
      .ie_i               (ie),
      .imask_i            (imask),
      .pending_i          (pending),
      .event_cause_i      (event_cause),
      .event_enable_i     (event_enable),
      .sys_cause_i        (sys_cause),
      .sys_enable_i       (sys_enable),
      .perf_bundles_i     (perf_bundles),
      .perf_ops_i         (perf_ops),
      .perf_sb_stall_i    (perf_sb_stall),
      .perf_credit_stall_i(perf_credit_stall),
      .cycle_i            (cycle),
      .dma_beats_i        (dma_beats),
      .issue_stall_i      (issue_stall),
      .lsu_perf_i         (lsu_perf_i),
      .dbg_class_i        (dbg_class),
      .dbg_index_i        (dbg_reg_index),
      .dbg_word_i         (dbg_reg_word),
      .dbg_data_i         (dbg_data),
      .dbg_done_i         (dbg_done),
      .dbg_busy_i         (dbg_busy),
      .dbg_refused_i      (dbg_refused),
      .pc_refused_i       (pc_refused),
      .sem_hit_i          (sem_hit),
      .sem_rdata_i        (sem_rdata),
      .sem_flags_i        (sem_flags)
  );

  // Interrupt lines and events
  gj_ctrl_events #(
      .Cfg(Cfg)
  ) u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .irq_i         (irq_i),
      .irq_edge_o    (irq_edge),
      .write_i       (write),
      .thread_hit_i  (thread_hit),
      .thread_sel_i  (thread_sel),
      .offset_i      (offset),
      .wdata_i       (wdata),
      .ctl_kind_i    (ctl_i.kind),
      .ctl_num_i     (ctl_i.num[4:0]),
      .ctl_commit_i  (ctl_commit),
      .halt_event_i  (halt_event),
      .dma_evt_i     (dma_evt_i),
      .event_cause_o (event_cause),
      .event_enable_o(event_enable),
      .sys_cause_o   (sys_cause),
      .sys_enable_o  (sys_enable),
      .event_o       (event_o)
  );

  // Semaphores and barrier
  gj_ctrl_sync #(
      .Cfg(Cfg)
  ) u_sync (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctl_kind_i     (ctl_i.kind),
      .ctl_thread_i   (ctl_i.thread),
      .ctl_num_i      (ctl_i.num[3:0]),
      .replay_empty_i (replay_empty_i),
      .ctl_commit_i   (ctl_commit),
      .ctl_withdraw_i (ctl_withdraw),
      .sleep_exit_i   (sleep_exit),
      .soft_reset_i   (soft_reset),
      .sync_withdraw_o(sync_withdraw),
      .wake_o         (wake),
      .access_i       (access),
      .is_write_i     (is_write),
      .partial_write_i(partial_write),
      .address_i      (address),
      .wdata_i        (wdata[0]),
      .sem_hit_o      (sem_hit),
      .sem_rdata_o    (sem_rdata),
      .sem_flags_o    (sem_flags)
  );

  // Performance counters
  gj_ctrl_perf #(
      .Cfg(Cfg)
  ) u_perf (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .write_i            (write),
      .address_i          (address),
      .wdata_i            (wdata[0]),
      .dma_beat_i         (dma_beat_i),
      .sched_perf_i       (sched_perf_i),
      .perf_clear_o       (perf_clear_o),
      .cycle_o            (cycle),
      .dma_beats_o        (dma_beats),
      .issue_stall_o      (issue_stall),
      .perf_bundles_o     (perf_bundles),
      .perf_ops_o         (perf_ops),
      .perf_sb_stall_o    (perf_sb_stall),
      .perf_credit_stall_o(perf_credit_stall)
  );

  // Debug register access
  gj_ctrl_debug #(
      .Cfg(Cfg)
  ) u_debug (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (write),
      .thread_hit_i      (thread_hit),
      .thread_sel_i      (thread_sel),
      .offset_i          (offset),
      .wdata_i           (wdata),
      .ctl_kind_i        (ctl_i.kind),
      .replay_empty_i    (replay_empty_i),
      .state_i           (state),
      .ie_i              (ie),
      .epc_i             (epc),
      .cause_i           (cause),
      .imask_i           (imask),
      .loops_i           (loops),
      .sat_i             (sat_i),
      .gold_i            (gold_i),
      .cycle_i           (cycle[31:0]),
      .dbg_refused_o     (dbg_refused),
      .pc_refused_o      (pc_refused),
      .pc_write_o        (pc_write),
      .dbg_cr_write_o    (dbg_cr_write),
      .dbg_cr_index_o    (dbg_cr_index),
      .dbg_class_o       (dbg_class),
      .dbg_reg_index_o   (dbg_reg_index),
      .dbg_reg_word_o    (dbg_reg_word),
      .dbg_data_o        (dbg_data),
      .dbg_done_o        (dbg_done),
      .dbg_busy_o        (dbg_busy),
      .dbg_thread_o      (dbg_thread_o),
      .dbg_index_o       (dbg_index_o),
      .dbg_word_o        (dbg_word_o),
      .dbg_pred_o        (dbg_pred_o),
      .dbg_scalar_we_o   (dbg_scalar_we_o),
      .dbg_agu_we_o      (dbg_agu_we_o),
      .dbg_vector_we_o   (dbg_vector_we_o),
      .dbg_acc_we_o      (dbg_acc_we_o),
      .dbg_wdata_o       (dbg_wdata_o),
      .dbg_scalar_rdata_i(dbg_scalar_rdata_i),
      .dbg_agu_rdata_i   (dbg_agu_rdata_i),
      .dbg_vector_rdata_i(dbg_vector_rdata_i),
      .dbg_acc_rdata_i   (dbg_acc_rdata_i)
  );

  // Threads
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    logic                    mfault_hit;
    gj_fault_e               mfault_cause;
    logic                    thread_write;
    logic      [RunBits-1:0] run_bits;

    always_comb begin
      mfault_hit   = 1'b0;
      mfault_cause = FaultNone;
      for (int slot = 1; slot >= 0; slot--) begin
        if (mfault_i[slot].valid && mfault_i[slot].thread == ThreadBits'(t)) begin
          mfault_hit   = 1'b1;
          mfault_cause = mfault_i[slot].cause;
        end
      end
    end

    assign thread_write = write && thread_hit && thread_sel == ThreadBits'(t);
    assign run_bits = (thread_write && offset == OffRunCtrl) ? wdata[RunBits-1:0] : '0;

    gj_ctrl_thread #(
        .Cfg   (Cfg),
        .Thread(t)
    ) u_thread (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .rd_info_i(rd_info_i[t]),
        .mfault_i(mfault_hit),
        .mfault_cause_i(mfault_cause),
        .ctl_i(ctl_i),
        .sync_withdraw_i(sync_withdraw),
        .wake_i(wake[t]),
        .replay_empty_i(replay_empty_i[t]),
        .cmd_start_i(run_bits[RunStart]),
        .cmd_halt_i(run_bits[RunHalt]),
        .cmd_resume_i(run_bits[RunResume]),
        .cmd_step_i(run_bits[RunStep]),
        .cmd_reset_i(run_bits[RunReset]),
        .start_pc_i(start_pc[t]),
        .vector_base_i(vector_base[t]),
        .irq_edge_i(irq_edge),
        .imask_we_i(thread_write && offset == OffIrqEnable),
        .imask_wdata_i(wdata),
        .pending_clear_i((thread_write && offset == OffIrqPending) ? wdata : '0),
        .bp_enable_i(bp_enable[t]),
        .bp_pc_i(bp_pc[t]),
        .pc_we_i(pc_write && thread_sel == ThreadBits'(t)),
        .pc_wdata_i(wdata[PcBits-1:0]),
        .dbg_cr_we_i(dbg_cr_write && dbg_thread_o == ThreadBits'(t)),
        .dbg_cr_num_i(8'(dbg_cr_index)),
        .dbg_cr_data_i(dbg_wdata_o),
        .kill_o(kill_o[t]),
        .run_o(run_o[t]),
        .redirect_o(redirect_o[t]),
        .ctl_release_o(ctl_release_o[t]),
        .ctl_commit_o(ctl_commit[t]),
        .ctl_withdraw_o(ctl_withdraw[t]),
        .halt_event_o(halt_event[t]),
        .sleep_exit_o(sleep_exit[t]),
        .soft_reset_o(soft_reset[t]),
        .state_o(state[t]),
        .halt_reason_o(halt_reason[t]),
        .fault_cause_o(fault_cause[t]),
        .fault_pc_o(fault_pc[t]),
        .pc_o(pc[t]),
        .ie_o(ie[t]),
        .epc_o(epc[t]),
        .cause_o(cause[t]),
        .imask_o(imask[t]),
        .pending_o(pending[t]),
        .loops_o(loops[t]),
        .trace_commit_o(trace_commit[t]),
        .trace_pc_o(trace_pc[t])
    );
  end

  // Control register broadcast after an MTCR commits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crw_o <= '0;
    end else begin
      crw_o.valid <= |ctl_commit && ctl_i.kind == CtlMtcr || dbg_cr_write;
      if (dbg_cr_write) begin
        crw_o.thread <= dbg_thread_o;
        crw_o.crn    <= 8'(dbg_cr_index);
        crw_o.data   <= dbg_wdata_o;
      end else begin
        crw_o.thread <= ctl_i.thread;
        crw_o.crn    <= ctl_i.num;
        crw_o.data   <= ctl_i.data;
      end
    end
  end

  // Control register reads for MFCR
  logic [IndexBits-1:0] cr_index;

  // Compare at full width, because the thread count does not fit the thread field
  assign cr_index = (32'(cr_rd_thread_i) < Threads) ? IndexBits'(cr_rd_thread_i) : '0;

  always_comb begin
    cr_rdata_o = '0;
    unique case (cr_rd_num_i)
      CrStatus:   cr_rdata_o = {30'b0, ie[cr_index], sat_i[cr_index]};
      CrEpc:      cr_rdata_o = 32'(epc[cr_index]);
      CrCause:    cr_rdata_o = 32'(cause[cr_index]);
      CrImask:    cr_rdata_o = imask[cr_index];
      CrThreadId: cr_rdata_o = 32'(cr_rd_thread_i);
      CrCycle:    cr_rdata_o = cycle[31:0];
      CrGoldX1:   cr_rdata_o = {1'b0, gold_i[cr_index][30:0]};
      CrGoldX2:   cr_rdata_o = {1'b0, gold_i[cr_index][61:31]};
      default: begin
        for (int l = 0; l < LoopLevels; l++) begin
          if (cr_rd_num_i == CrLoopBase + 8'(3 * l)) cr_rdata_o = 32'(loops[cr_index][l].start);
          if (cr_rd_num_i == CrLoopBase + 8'(3 * l + 1)) begin
            cr_rdata_o = 32'(loops[cr_index][l].end_pc);
          end
          if (cr_rd_num_i == CrLoopBase + 8'(3 * l + 2)) cr_rdata_o = 32'(loops[cr_index][l].count);
        end
      end
    endcase
  end

`ifndef SYNTHESIS
  // A memory fault always names its cause, which the commit decision relies on
  for (genvar s = 0; s < 2; s++) begin : g_mfault_cause
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mfault_i[s].valid |-> mfault_i[s].cause != FaultNone);
  end

  // At most one control outcome commits a cycle, from the thread it names
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ctl_commit | ctl_withdraw));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(ctl_commit | ctl_withdraw) |-> ((ctl_commit | ctl_withdraw) >> ctl_i.thread) == 1);

  // A debug control register write never shares the broadcast with an MTCR
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_cr_write |-> !(|ctl_commit && ctl_i.kind == CtlMtcr));
`endif

endmodule
