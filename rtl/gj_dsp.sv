// Gwangju-DSP top level

module gj_dsp
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type dma_req_t = gj_dma_req_large_t,
    parameter type dma_rsp_t = gj_dma_rsp_large_t,
    parameter type host_req_t = gj_host_req_t,
    parameter type host_rsp_t = gj_host_rsp_t,
    parameter type apb_req_t = gj_apb_req_t,
    parameter type apb_rsp_t = gj_apb_rsp_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output dma_req_t                    dma_req_o,
    input  dma_rsp_t                    dma_rsp_i,
    input  host_req_t                   host_req_i,
    output host_rsp_t                   host_rsp_o,
    input  apb_req_t                    apb_req_i,
    output apb_rsp_t                    apb_rsp_o,
    input  logic      [    NumIrqs-1:0] irq_i,
    output logic      [Cfg.threads-1:0] event_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned VecBytes = Cfg.vec_bits / 8;
  localparam int unsigned BankBits = $clog2(NumBanks);

  logic                                              rst_n;

  // Front end and issue
  gj_redirect_t   [    Threads-1:0]                  redirect;
  logic           [    Threads-1:0]                  run;
  logic           [    Threads-1:0]                  ctl_release;
  gj_fe_bundle_t  [    Threads-1:0]                  fe_bundle;
  logic           [    Threads-1:0]                  fe_ready;
  gj_op_t         [    Threads-1:0][   NumSlots-1:0] is_ops;
  gj_binfo_t      [    Threads-1:0]                  is_info;
  logic           [    Threads-1:0]                  is_ready;
  logic           [    Threads-1:0]                  take;
  gj_op_t         [   NumSlots-1:0]                  rd_op;
  gj_binfo_t      [    Threads-1:0]                  rd_info;
  logic           [    Threads-1:0][            3:0] credit_ret;
  logic           [    Threads-1:0][            7:0] share;
  logic           [    Threads-1:0][            7:0] wait_bound;
  gj_sched_perf_t                                    sched_perf;

  // Operands in EX1
  logic           [   NumSlots-1:0]                  ex1_guard;
  logic           [   NumSlots-1:0][           31:0] ex1_sa;
  logic           [   NumSlots-1:0][           31:0] ex1_sb;
  logic           [   NumSlots-1:0][    VecBits-1:0] ex1_va;
  logic           [   NumSlots-1:0][    VecBits-1:0] ex1_vb;

  // Commit
  logic           [    Threads-1:0]                  kill;
  gj_ctl_t                                           ctl;
  gj_crw_t                                           crw;
  logic           [ ThreadBits-1:0]                  cr_rd_thread;
  logic           [            7:0]                  cr_rd_num;
  logic           [           31:0]                  cr_rdata;
  gj_region_t     [    Threads-1:0][ NumRegions-1:0] regions;
  logic                                              perf_clear;

  // Debug register access
  logic           [ ThreadBits-1:0]                  dbg_thread;
  logic           [            4:0]                  dbg_index;
  logic           [            5:0]                  dbg_word;
  logic                                              dbg_pred;
  logic                                              dbg_scalar_we;
  logic                                              dbg_agu_we;
  logic                                              dbg_vector_we;
  logic                                              dbg_acc_we;
  logic           [           31:0]                  dbg_wdata;
  logic           [           31:0]                  dbg_scalar_rdata;
  logic           [           31:0]                  dbg_agu_rdata;
  logic           [           31:0]                  dbg_vector_rdata;
  logic           [           31:0]                  dbg_acc_rdata;

  // Write-back
  gj_swb_t                                           v2_swb;
  gj_lane_t                                          v2_next;
  gj_vwb_t        [            1:0]                  mac_wb;
  logic           [            1:0][    VecBits-1:0] mac_wdata;
  gj_vwb_t        [            1:0]                  alu_wb;
  gj_vwb_t        [            1:0]                  alu_bypass;
  gj_vwb_t        [            1:0]                  alu_wb_next;
  gj_vwb_t        [            1:0]                  mac_wb_next;
  logic           [            1:0][    VecBits-1:0] alu_wdata;
  gj_lane_t       [ReturnLanes-1:0]                  lane;
  gj_lane_t       [ReturnLanes-1:0]                  lane_next;
  logic           [ReturnLanes-1:0][    VecBits-1:0] lane_data;
  logic           [    Threads-1:0]                  sat_flag;
  logic           [    Threads-1:0][           61:0] gold_state;

  // Memory
  gj_mreq_t       [            1:0]                  mreq;
  logic           [            1:0][    VecBits-1:0] mreq_data;
  gj_mfault_t     [            1:0]                  mfault;
  gj_mdest_t      [            1:0]                  mloss;
  gj_mdest_t      [ReturnLanes-1:0]                  mland;
  logic           [    Threads-1:0]                  replay_empty;
  gj_lsu_perf_t                                      lsu_perf;

  // DMA and host bank ports
  gj_bank_req_t   [   NumBanks-1:0]                  dma_wr_req;
  logic           [   NumBanks-1:0][   VecBytes-1:0] dma_wr_mask;
  logic           [   NumBanks-1:0][    VecBits-1:0] dma_wr_data;
  logic           [   BankBits-1:0]                  dma_wr_oldest;
  logic           [   NumBanks-1:0]                  dma_wr_gnt;
  gj_bank_req_t   [   NumBanks-1:0]                  dma_rd_req;
  logic           [   BankBits-1:0]                  dma_rd_oldest;
  logic           [   NumBanks-1:0]                  dma_rd_gnt;
  logic                                              dma_rd_valid;
  logic           [    VecBits-1:0]                  dma_rd_data;
  gj_bank_req_t                                      host_bank_req;
  logic           [   VecBytes-1:0]                  host_bank_mask;
  logic           [    VecBits-1:0]                  host_bank_wdata;
  logic                                              host_bank_gnt;
  logic                                              host_bank_rvalid;
  logic           [    VecBits-1:0]                  host_bank_rdata;
  gj_pm_req_t                                        pm_req;
  logic           [ PacketBits-1:0]                  pm_wdata;
  logic                                              pm_gnt;
  logic           [ PacketBits-1:0]                  pm_rdata;
  gj_regbus_req_t                                    dma_reg_req;
  gj_regbus_rsp_t                                    dma_reg_rsp;
  logic           [    Threads-1:0][DmaChannels-1:0] dma_evt;
  logic           [            1:0]                  dma_beat;

  // Reset
  gj_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Fetch and align
  gj_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .redirect_i    (redirect),
      .run_i         (run),
      .regions_i     (regions),
      .bundle_o      (fe_bundle),
      .bundle_ready_i(fe_ready),
      .pm_req_i      (pm_req),
      .pm_wdata_i    (pm_wdata),
      .pm_gnt_o      (pm_gnt),
      .pm_rdata_o    (pm_rdata)
  );

  // Decode and scoreboard
  gj_dec #(
      .Cfg(Cfg)
  ) u_dec (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .bundle_i      (fe_bundle),
      .bundle_ready_o(fe_ready),
      .redirect_i    (redirect),
      .kill_i        (kill),
      .is_ops_o      (is_ops),
      .is_info_o     (is_info),
      .is_ready_o    (is_ready),
      .issue_i       (take),
      .mloss_i       (mloss),
      .mland_i       (mland)
  );

  // Thread scheduler
  gj_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .is_ops_i     (is_ops),
      .is_info_i    (is_info),
      .is_ready_i   (is_ready),
      .take_o       (take),
      .run_i        (run),
      .redirect_i   (redirect),
      .ctl_release_i(ctl_release),
      .kill_i       (kill),
      .credit_ret_i (credit_ret),
      .share_i      (share),
      .wait_bound_i (wait_bound),
      .rd_op_o      (rd_op),
      .rd_info_o    (rd_info),
      .perf_o       (sched_perf)
  );

  // Scalar unit with S0, S1 and C
  gj_scalar #(
      .Cfg(Cfg)
  ) u_scalar (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rd_op_i       (rd_op),
      .kill_i        (kill),
      .ex1_guard_o   (ex1_guard),
      .ex1_sa_o      (ex1_sa),
      .ex1_sb_o      (ex1_sb),
      .v2_swb_i      (v2_swb),
      .v2_next_i     (v2_next),
      .lane_i        (lane),
      .lane_next_i   (lane_next),
      .lane_data_i   (lane_data),
      .ctl_o         (ctl),
      .cr_rd_thread_o(cr_rd_thread),
      .cr_rd_num_o   (cr_rd_num),
      .cr_rdata_i    (cr_rdata),
      .dbg_thread_i  (dbg_thread),
      .dbg_index_i   (dbg_index),
      .dbg_pred_i    (dbg_pred),
      .dbg_we_i      (dbg_scalar_we),
      .dbg_wdata_i   (dbg_wdata),
      .dbg_rdata_o   (dbg_scalar_rdata)
  );

  // Address generation
  gj_agu #(
      .Cfg(Cfg)
  ) u_agu (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .rd_op_i     (rd_op),
      .kill_i      (kill),
      .ex1_guard_i (ex1_guard),
      .ex1_sa_i    (ex1_sa),
      .ex1_sb_i    (ex1_sb),
      .ex1_va_i    (ex1_va),
      .regions_i   (regions),
      .mreq_o      (mreq),
      .mfault_o    (mfault),
      .mreq_data_o (mreq_data),
      .dbg_thread_i(dbg_thread),
      .dbg_index_i (dbg_index),
      .dbg_we_i    (dbg_agu_we),
      .dbg_wdata_i (dbg_wdata),
      .dbg_rdata_o (dbg_agu_rdata)
  );

  // Vector register file
  gj_vrf #(
      .Cfg(Cfg)
  ) u_vrf (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .rd_op_i      (rd_op),
      .ex1_va_o     (ex1_va),
      .ex1_vb_o     (ex1_vb),
      .mac_wb_i     (mac_wb),
      .mac_wb_next_i(mac_wb_next),
      .mac_wdata_i  (mac_wdata),
      .alu_wb_i     (alu_wb),
      .alu_bypass_i (alu_bypass),
      .alu_wb_next_i(alu_wb_next),
      .alu_wdata_i  (alu_wdata),
      .lane_i       (lane),
      .lane_next_i  (lane_next),
      .lane_data_i  (lane_data),
      .dbg_thread_i (dbg_thread),
      .dbg_index_i  (dbg_index),
      .dbg_word_i   (dbg_word),
      .dbg_we_i     (dbg_vector_we),
      .dbg_wdata_i  (dbg_wdata),
      .dbg_rdata_o  (dbg_vector_rdata)
  );

  // Vector MAC slots V0 and V1
  gj_vmac #(
      .Cfg(Cfg)
  ) u_vmac (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .rd_op_i     (rd_op),
      .kill_i      (kill),
      .ex1_guard_i (ex1_guard),
      .ex1_sb_i    (ex1_sb),
      .ex1_va_i    (ex1_va),
      .ex1_vb_i    (ex1_vb),
      .wb_o        (mac_wb),
      .wb_next_o   (mac_wb_next),
      .wdata_o     (mac_wdata),
      .crw_i       (crw),
      .sat_o       (sat_flag),
      .dbg_thread_i(dbg_thread),
      .dbg_index_i (dbg_index),
      .dbg_word_i  (dbg_word),
      .dbg_we_i    (dbg_acc_we),
      .dbg_wdata_i (dbg_wdata),
      .dbg_rdata_o (dbg_acc_rdata)
  );

  // Vector ALU, permute and code generator in V2
  gj_valu #(
      .Cfg(Cfg)
  ) u_valu (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .rd_op_i    (rd_op),
      .kill_i     (kill),
      .ex1_guard_i(ex1_guard),
      .ex1_sa_i   (ex1_sa),
      .ex1_va_i   (ex1_va),
      .ex1_vb_i   (ex1_vb),
      .wb_o       (alu_wb),
      .wb_bypass_o(alu_bypass),
      .wb_next_o  (alu_wb_next),
      .wdata_o    (alu_wdata),
      .swb_o      (v2_swb),
      .swb_next_o (v2_next),
      .crw_i      (crw),
      .gold_o     (gold_state)
  );

  // Load-store unit and banks
  gj_lsu #(
      .Cfg(Cfg)
  ) u_lsu (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .mreq_i        (mreq),
      .mreq_data_i   (mreq_data),
      .kill_i        (kill),
      .mloss_o       (mloss),
      .mland_o       (mland),
      .lane_o        (lane),
      .lane_next_o   (lane_next),
      .lane_data_o   (lane_data),
      .credit_ret_o  (credit_ret),
      .replay_empty_o(replay_empty),
      .dma_wr_req_i  (dma_wr_req),
      .dma_wr_mask_i (dma_wr_mask),
      .dma_wr_data_i (dma_wr_data),
      .dma_wr_oldest_i(dma_wr_oldest),
      .dma_wr_gnt_o  (dma_wr_gnt),
      .dma_rd_req_i  (dma_rd_req),
      .dma_rd_oldest_i(dma_rd_oldest),
      .dma_rd_gnt_o  (dma_rd_gnt),
      .dma_rd_valid_o(dma_rd_valid),
      .dma_rd_data_o (dma_rd_data),
      .host_req_i    (host_bank_req),
      .host_mask_i   (host_bank_mask),
      .host_wdata_i  (host_bank_wdata),
      .host_gnt_o    (host_bank_gnt),
      .host_rvalid_o (host_bank_rvalid),
      .host_rdata_o  (host_bank_rdata),
      .perf_clear_i  (perf_clear),
      .perf_o        (lsu_perf)
  );

  // DMA
  gj_dma #(
      .Cfg      (Cfg),
      .axi_req_t(dma_req_t),
      .axi_rsp_t(dma_rsp_t)
  ) u_dma (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .axi_req_o (dma_req_o),
      .axi_rsp_i (dma_rsp_i),
      .reg_req_i (dma_reg_req),
      .reg_rsp_o (dma_reg_rsp),
      .crw_i     (crw),
      .regions_i (regions),
      .wr_req_o  (dma_wr_req),
      .wr_mask_o (dma_wr_mask),
      .wr_data_o (dma_wr_data),
      .wr_oldest_o(dma_wr_oldest),
      .wr_gnt_i  (dma_wr_gnt),
      .rd_req_o  (dma_rd_req),
      .rd_oldest_o(dma_rd_oldest),
      .rd_gnt_i  (dma_rd_gnt),
      .rd_valid_i(dma_rd_valid),
      .rd_data_i (dma_rd_data),
      .evt_o     (dma_evt),
      .beat_o    (dma_beat)
  );

  // Host port
  gj_host #(
      .Cfg      (Cfg),
      .axi_req_t(host_req_t),
      .axi_rsp_t(host_rsp_t)
  ) u_host (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .axi_req_i    (host_req_i),
      .axi_rsp_o    (host_rsp_o),
      .pm_req_o     (pm_req),
      .pm_wdata_o   (pm_wdata),
      .pm_gnt_i     (pm_gnt),
      .pm_rdata_i   (pm_rdata),
      .bank_req_o   (host_bank_req),
      .bank_mask_o  (host_bank_mask),
      .bank_wdata_o (host_bank_wdata),
      .bank_gnt_i   (host_bank_gnt),
      .bank_rvalid_i(host_bank_rvalid),
      .bank_rdata_i (host_bank_rdata)
  );

  // Control, commit, interrupts and registers
  gj_ctrl #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp_o),
      .irq_i             (irq_i),
      .event_o           (event_o),
      .rd_info_i         (rd_info),
      .ctl_i             (ctl),
      .mfault_i          (mfault),
      .replay_empty_i    (replay_empty),
      .kill_o            (kill),
      .redirect_o        (redirect),
      .run_o             (run),
      .ctl_release_o     (ctl_release),
      .crw_o             (crw),
      .cr_rd_thread_i    (cr_rd_thread),
      .cr_rd_num_i       (cr_rd_num),
      .cr_rdata_o        (cr_rdata),
      .sat_i             (sat_flag),
      .gold_i            (gold_state),
      .regions_o         (regions),
      .share_o           (share),
      .wait_bound_o      (wait_bound),
      .dma_reg_req_o     (dma_reg_req),
      .dma_reg_rsp_i     (dma_reg_rsp),
      .dma_evt_i         (dma_evt),
      .dma_beat_i        (dma_beat),
      .sched_perf_i      (sched_perf),
      .lsu_perf_i        (lsu_perf),
      .perf_clear_o      (perf_clear),
      .dbg_thread_o      (dbg_thread),
      .dbg_index_o       (dbg_index),
      .dbg_word_o        (dbg_word),
      .dbg_pred_o        (dbg_pred),
      .dbg_scalar_we_o   (dbg_scalar_we),
      .dbg_agu_we_o      (dbg_agu_we),
      .dbg_vector_we_o   (dbg_vector_we),
      .dbg_acc_we_o      (dbg_acc_we),
      .dbg_wdata_o       (dbg_wdata),
      .dbg_scalar_rdata_i(dbg_scalar_rdata),
      .dbg_agu_rdata_i   (dbg_agu_rdata),
      .dbg_vector_rdata_i(dbg_vector_rdata),
      .dbg_acc_rdata_i   (dbg_acc_rdata)
  );

`ifndef SYNTHESIS
  // A thread with no memory access between IS and EX2 and no replay entry holds every credit
  // The credits of entries freed in the last cycle come back one cycle late, so they are
  // counted with the scheduler's.
  for (genvar t = 0; t < Threads; t++) begin : g_credit_sva
    logic quiet;
    int unsigned held;

    assign quiet = u_sched.rd_mem_q[t] == '0 && u_sched.ex1_mem_q[t] == '0
        && !(mreq[0].valid && int'(mreq[0].thread) == t)
        && !(mreq[1].valid && int'(mreq[1].thread) == t) && replay_empty[t];
    assign held = int'(u_sched.credits_q[t]) + int'(u_lsu.u_entries.returned_q[t]);

    assert property (@(posedge clk_i) disable iff (!rst_n) quiet |-> held == MemCredits)
    else $error("thread %0d: no memory access in flight and no replay entry, but %0d credits", t,
                held);
  end
`endif

endmodule
