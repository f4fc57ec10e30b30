// Issue stage for unit synthesis

module gj_issue_unit
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  gj_fe_bundle_t  [Cfg.threads-1:0]      bundle_i,
    output logic           [Cfg.threads-1:0]      bundle_ready_o,
    input  gj_redirect_t   [Cfg.threads-1:0]      redirect_i,
    input  logic           [Cfg.threads-1:0]      kill_i,
    input  gj_mdest_t      [            1:0]      mloss_i,
    input  gj_mdest_t      [ReturnLanes-1:0]      mland_i,
    input  logic           [Cfg.threads-1:0]      run_i,
    input  logic           [Cfg.threads-1:0]      ctl_release_i,
    input  logic           [Cfg.threads-1:0][3:0] credit_ret_i,
    input  logic           [Cfg.threads-1:0][7:0] share_i,
    input  logic           [Cfg.threads-1:0][7:0] wait_bound_i,
    output gj_binfo_t      [Cfg.threads-1:0]      is_info_o,
    output logic           [Cfg.threads-1:0]      is_ready_o,
    output gj_op_t         [   NumSlots-1:0]      rd_op_o,
    output gj_binfo_t      [Cfg.threads-1:0]      rd_info_o,
    output gj_sched_perf_t                        perf_o
);

  gj_op_t [Cfg.threads-1:0][NumSlots-1:0] is_ops;
  logic   [Cfg.threads-1:0]               take;

  gj_dec #(
      .Cfg(Cfg)
  ) u_dec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bundle_i      (bundle_i),
      .bundle_ready_o(bundle_ready_o),
      .redirect_i    (redirect_i),
      .kill_i        (kill_i),
      .is_ops_o      (is_ops),
      .is_info_o     (is_info_o),
      .is_ready_o    (is_ready_o),
      .issue_i       (take),
      .mloss_i       (mloss_i),
      .mland_i       (mland_i)
  );

  gj_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .is_ops_i     (is_ops),
      .is_info_i    (is_info_o),
      .is_ready_i   (is_ready_o),
      .take_o       (take),
      .run_i        (run_i),
      .redirect_i   (redirect_i),
      .ctl_release_i(ctl_release_i),
      .kill_i       (kill_i),
      .credit_ret_i (credit_ret_i),
      .share_i      (share_i),
      .wait_bound_i (wait_bound_i),
      .rd_op_o      (rd_op_o),
      .rd_info_o    (rd_info_o),
      .perf_o       (perf_o)
  );

endmodule
