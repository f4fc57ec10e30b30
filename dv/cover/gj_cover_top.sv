// Cover points across units at the top level

module gj_cover_top
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input gj_op_t       [     NumSlots-1:0]               rd_op_i,
    input gj_ctl_t                                        ctl_i,
    input gj_redirect_t [  Cfg.threads-1:0]               redirect_i,
    input gj_mfault_t   [              1:0]               mfault_i,
    input gj_mdest_t    [              1:0]               mloss_i,
    input logic         [  Cfg.threads-1:0]               replay_empty_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned History = 5;

  // Threads with a MAC operation in RD, kept for five cycles
  logic [Threads-1:0]              mac_in_rd;
  logic [History-1:0][Threads-1:0] mac_in_rd_q;

  always_comb begin
    mac_in_rd = '0;
    for (int slot = 0; slot < NumSlots; slot++)
      if (rd_op_i[slot].valid && rd_op_i[slot].thread < Threads
          && rd_op_i[slot].enc_slot inside {SlotV0, SlotV1})
        mac_in_rd[rd_op_i[slot].thread] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mac_in_rd_q <= '0;
    else mac_in_rd_q <= {mac_in_rd_q[History-2:0], mac_in_rd};
  end

  // A data fault with older MACs of its thread in flight and other threads' entries waiting
  logic fault_with_macs;

  always_comb begin
    fault_with_macs = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      if (mfault_i[slot].valid && mfault_i[slot].cause == FaultData
          && mfault_i[slot].thread < Threads) begin
        for (int t = 0; t < Threads; t++)
          if (t != int'(mfault_i[slot].thread) && !replay_empty_i[t]
              && (mac_in_rd_q[2][mfault_i[slot].thread] || mac_in_rd_q[3][mfault_i[slot].thread]
                  || mac_in_rd_q[4][mfault_i[slot].thread]))
            fault_with_macs = 1'b1;
      end
    end
  end

  cc_fault_with_macs_and_replays: cover property (@(posedge clk_i) disable iff (!rst_ni)
    fault_with_macs);

  // The consumer of a lost load reaches RD within twelve cycles
  gj_mdest_t [Threads-1:0]      lost_q;
  logic      [Threads-1:0][3:0] lost_age_q;
  logic                         consumer_of_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q     <= '0;
      lost_age_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        if (lost_age_q[t] != '0) lost_age_q[t] <= lost_age_q[t] - 4'd1;
        else lost_q[t].valid <= 1'b0;
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (mloss_i[slot].valid && mloss_i[slot].thread < Threads) begin
          lost_q[mloss_i[slot].thread]     <= mloss_i[slot];
          lost_age_q[mloss_i[slot].thread] <= 4'd12;
        end
      end
    end
  end

  function automatic logic reads_dest(input gj_op_t op, input gj_mdest_t dest);
    if (dest.vector)
      return op.va_en && op.va == dest.dest[3:0] || op.vb_en && op.vb == dest.dest[3:0];
    return op.sa_en && op.sa == dest.dest || op.sb_en && op.sb == dest.dest;
  endfunction

  always_comb begin
    consumer_of_lost = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++)
      if (rd_op_i[slot].valid && rd_op_i[slot].thread < Threads
          && lost_q[rd_op_i[slot].thread].valid
          && reads_dest(rd_op_i[slot], lost_q[rd_op_i[slot].thread]))
        consumer_of_lost = 1'b1;
  end

  dr2_consumer_of_lost_load: cover property (@(posedge clk_i) disable iff (!rst_ni)
    consumer_of_lost);

  // A taken branch redirects a thread with a loop active
  logic [Threads-1:0] branch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) branch_q <= '0;
    else begin
      branch_q <= '0;
      if (ctl_i.valid && ctl_i.kind == CtlBranch && ctl_i.taken && ctl_i.thread < Threads)
        branch_q[ctl_i.thread] <= 1'b1;
    end
  end

  logic branch_in_loop;

  always_comb begin
    branch_in_loop = 1'b0;
    for (int t = 0; t < Threads; t++)
      if (branch_q[t] && redirect_i[t].valid
          && (redirect_i[t].loops[0].active || redirect_i[t].loops[1].active
              || redirect_i[t].loops[2].active))
        branch_in_loop = 1'b1;
  end

  sr2_branch_in_loop: cover property (@(posedge clk_i) disable iff (!rst_ni) branch_in_loop);

endmodule

bind gj_dsp gj_cover_top #(
    .Cfg(Cfg)
) u_cover_top (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .rd_op_i       (rd_op),
    .ctl_i         (ctl),
    .redirect_i    (redirect),
    .mfault_i      (mfault),
    .mloss_i       (u_lsu.loss_now),
    .replay_empty_i(replay_empty)
);
