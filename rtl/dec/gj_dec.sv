// Decode and scoreboard

module gj_dec
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  gj_fe_bundle_t [Cfg.threads-1:0]               bundle_i,
    output logic          [Cfg.threads-1:0]               bundle_ready_o,
    input  gj_redirect_t  [Cfg.threads-1:0]               redirect_i,
    input  logic          [Cfg.threads-1:0]               kill_i,
    output gj_op_t        [Cfg.threads-1:0][NumSlots-1:0] is_ops_o,
    output gj_binfo_t     [Cfg.threads-1:0]               is_info_o,
    output logic          [Cfg.threads-1:0]               is_ready_o,
    input  logic          [Cfg.threads-1:0]               issue_i,
    input  gj_mdest_t     [            1:0]               mloss_i,
    input  gj_mdest_t     [ReturnLanes-1:0]               mland_i
);

  localparam int unsigned Threads = Cfg.threads;

  // Flat scoreboard index space, one entry per tracked register
  localparam int unsigned PregBase = NumSregs;
  localparam int unsigned AregBase = PregBase + NumPregs;
  localparam int unsigned MregBase = AregBase + NumAregs;
  localparam int unsigned VregBase = MregBase + NumAregs;
  localparam int unsigned AccBase = VregBase + NumVregs;
  localparam int unsigned GoldIdx = AccBase + NumAccs;
  localparam int unsigned SbRegs = GoldIdx + 1;
  localparam int unsigned IdxBits = $clog2(SbRegs);

  // Killed writes never land, and their entries simply count down
  logic [Threads-1:0] unused_kill;
  assign unused_kill = kill_i;

  // Loss and landing reports per thread
  logic [Threads-1:0][SbRegs-1:0] loss;
  logic [Threads-1:0][SbRegs-1:0] land;

  always_comb begin
    loss = '0;
    land = '0;
    for (int k = 0; k < 2; k++) begin
      if (mloss_i[k].valid && 32'(mloss_i[k].thread) < Threads) begin
        if (mloss_i[k].vector) begin
          loss[mloss_i[k].thread][VregBase+32'(mloss_i[k].dest[3:0])] = 1'b1;
        end else begin
          loss[mloss_i[k].thread][IdxBits'(mloss_i[k].dest)] = 1'b1;
        end
      end
    end
    for (int k = 0; k < ReturnLanes; k++) begin
      if (mland_i[k].valid && 32'(mland_i[k].thread) < Threads) begin
        if (mland_i[k].vector) begin
          land[mland_i[k].thread][VregBase+32'(mland_i[k].dest[3:0])] = 1'b1;
        end else begin
          land[mland_i[k].thread][IdxBits'(mland_i[k].dest)] = 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    logic                                                   de_valid_q;
    gj_fe_bundle_t                                          de_q;
    logic                                                   is_valid_q;
    gj_op_t        [ NumSlots-1:0]                          is_ops_q;
    gj_binfo_t                                              is_info_q;
    logic          [   SbRegs-1:0]                          is_dst_q;
    logic          [   SbRegs-1:0][       2:0]              is_lat_q;
    logic          [   SbRegs-1:0]                          is_load_q;
    logic          [   SbRegs-1:0]                          is_src_q;
    logic          [   SbRegs-1:0]                          is_late_q;
    logic                                                   is_ok_q;

    logic                                                   accept;
    logic                                                   is_free;
    logic                                                   load_is;
    gj_fe_bundle_t                                          in;
    logic                                                   unused_in_valid;

    gj_op_t        [PacketOps-1:0]                          op;
    logic          [PacketOps-1:0]                          present;
    logic          [PacketOps-1:0]                          legal;
    logic          [PacketOps-1:0]                          ctl;
    logic          [PacketOps-1:0]                          mem;
    logic          [PacketOps-1:0][       1:0]              dst_en;
    logic          [PacketOps-1:0][       1:0][IdxBits-1:0] dst_idx;
    logic          [PacketOps-1:0][       1:0][        2:0] dst_lat;
    logic          [PacketOps-1:0][       1:0]              dst_load;
    logic          [PacketOps-1:0][SbRegs-1:0]              src;
    logic          [PacketOps-1:0][SbRegs-1:0]              src_late;
    logic          [PacketOps-1:0][SbRegs-1:0]              dst_onehot;

    logic                                                   slot_twice;
    logic                                                   write_twice;
    logic                                                   no_stop;
    logic                                                   bundle_legal;
    logic                                                   bundle_ok;
    gj_op_t        [ NumSlots-1:0]                          slot_ops;
    gj_binfo_t                                              info;
    logic          [   SbRegs-1:0]                          dst_mask;
    logic          [   SbRegs-1:0][       2:0]              lat_mask;
    logic          [   SbRegs-1:0]                          load_mask;
    logic          [   SbRegs-1:0]                          src_mask;
    logic          [   SbRegs-1:0]                          late_mask;
    logic                                                   sb_ready;

    // Hand-over between DE and IS
    assign bundle_ready_o[t] = !de_valid_q;
    assign accept            = bundle_i[t].valid && !de_valid_q && !redirect_i[t].valid;
    assign is_free           = !is_valid_q || issue_i[t];
    assign in                = de_valid_q ? de_q : bundle_i[t];
    assign load_is           = is_free && (de_valid_q || accept);
    assign unused_in_valid   = in.valid;

    // Decode every word
    for (genvar i = 0; i < PacketOps; i++) begin : g_op
      gj_dec_op #(
          .SbRegs  (SbRegs),
          .PregBase(PregBase),
          .AregBase(AregBase),
          .MregBase(MregBase),
          .VregBase(VregBase),
          .AccBase (AccBase),
          .GoldIdx (GoldIdx)
      ) u_op (
          .word_i    (in.ops[i]),
          .op_o      (op[i]),
          .legal_o   (legal[i]),
          .ctl_o     (ctl[i]),
          .mem_o     (mem[i]),
          .dst_en_o  (dst_en[i]),
          .dst_idx_o (dst_idx[i]),
          .dst_lat_o (dst_lat[i]),
          .dst_load_o(dst_load[i]),
          .src_o     (src[i]),
          .src_late_o(src_late[i])
      );

      assign present[i] = 32'(i) < 32'(in.num_ops);

      always_comb begin
        dst_onehot[i] = '0;
        for (int k = 0; k < 2; k++) begin
          if (dst_en[i][k]) dst_onehot[i][dst_idx[i][k]] = 1'b1;
        end
      end
    end

    // Check bundle legality
    always_comb begin
      slot_twice  = 1'b0;
      write_twice = 1'b0;
      for (int i = 0; i < PacketOps; i++) begin
        for (int j = i + 1; j < PacketOps; j++) begin
          if (present[i] && present[j]) begin
            slot_twice |= op[i].enc_slot == op[j].enc_slot;
            write_twice |= |(dst_onehot[i] & dst_onehot[j]);
          end
        end
      end
    end

    assign no_stop = in.num_ops == 4'(PacketOps) && !in.ops[PacketOps-1][31];
    assign bundle_legal = &(legal | ~present) && !slot_twice && !write_twice && !no_stop;

    assign bundle_ok = in.fault == FaultNone && bundle_legal;

    // Place operations on their encoded slots, legality is applied at the IS output
    always_comb begin
      slot_ops = '0;
      for (int i = 0; i < PacketOps; i++) begin
        if (present[i]) begin
          slot_ops[op[i].enc_slot]         = op[i];
          slot_ops[op[i].enc_slot].thread  = ThreadBits'(t);
          slot_ops[op[i].enc_slot].pc      = in.pc;
          slot_ops[op[i].enc_slot].next_pc = in.next_pc;
        end
      end
    end

    // Build the bundle record and scoreboard masks
    always_comb begin
      info         = '0;
      info.valid   = 1'b1;
      info.pc      = in.pc;
      info.next_pc = in.next_pc;
      info.fault   = in.fault;
      info.num_ops = in.num_ops;
      dst_mask     = '0;
      lat_mask     = '0;
      load_mask    = '0;
      src_mask     = '0;
      late_mask    = '0;
      for (int i = 0; i < PacketOps; i++) begin
        if (present[i]) begin
          info.ctl |= ctl[i];
          info.num_mem += 2'(mem[i]);
          src_mask |= src[i];
          late_mask |= src_late[i];
          for (int k = 0; k < 2; k++) begin
            if (dst_en[i][k]) begin
              dst_mask[dst_idx[i][k]]  = 1'b1;
              lat_mask[dst_idx[i][k]]  = dst_lat[i][k];
              load_mask[dst_idx[i][k]] = dst_load[i][k];
            end
          end
        end
      end

      // P0 is never pending
      dst_mask[PregBase] = 1'b0;
      src_mask[PregBase] = 1'b0;
    end

    // DE register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        de_valid_q <= 1'b0;
      end else if (redirect_i[t].valid) begin
        de_valid_q <= 1'b0;
      end else if (accept && !is_free) begin
        de_valid_q <= 1'b1;
      end else if (is_free) begin
        de_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept && !is_free) de_q <= bundle_i[t];
    end

    // IS register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        is_valid_q <= 1'b0;
      end else if (redirect_i[t].valid) begin
        is_valid_q <= 1'b0;
      end else if (load_is) begin
        is_valid_q <= 1'b1;
      end else if (issue_i[t]) begin
        is_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_is) begin
        is_ops_q  <= slot_ops;
        is_info_q <= info;
        is_dst_q  <= dst_mask;
        is_lat_q  <= lat_mask;
        is_load_q <= load_mask;
        is_src_q  <= src_mask;
        is_late_q <= late_mask;
        is_ok_q   <= bundle_ok;
      end
    end

    // Scoreboard, blind to a faulted bundle
    gj_dec_sb #(
        .SbRegs(SbRegs)
    ) u_sb (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .issue_i   (issue_i[t]),
        .dst_i     (is_dst_q & {SbRegs{is_ok_q}}),
        .dst_lat_i (is_lat_q),
        .dst_load_i(is_load_q),
        .src_i     (is_src_q & {SbRegs{is_ok_q}}),
        .src_late_i(is_late_q & {SbRegs{is_ok_q}}),
        .loss_i    (loss[t]),
        .land_i    (land[t]),
        .ready_o   (sb_ready)
    );

    // Show nothing while IS is empty, and turn a faulted bundle into a record
    always_comb begin
      is_ops_o[t] = is_ops_q;
      for (int s = 0; s < NumSlots; s++) begin
        is_ops_o[t][s].valid = is_valid_q && is_ok_q && is_ops_q[s].valid;
      end
      is_info_o[t]       = is_info_q;
      is_info_o[t].valid = is_valid_q;
      if (!is_ok_q) begin
        is_info_o[t].num_ops = '0;
        is_info_o[t].num_mem = '0;
        is_info_o[t].ctl     = 1'b0;
        if (is_info_q.fault == FaultNone) is_info_o[t].fault = FaultIllegal;
      end
    end

    assign is_ready_o[t] = is_valid_q && sb_ready;

`ifndef SYNTHESIS
    logic [NumSlots-1:0] shown_valid;

    for (genvar s = 0; s < NumSlots; s++) begin : g_shown
      assign shown_valid[s] = is_ops_o[t][s].valid;
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i[t] |-> is_ready_o[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) de_valid_q |-> is_valid_q);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_valid_q && is_info_o[t].fault != FaultNone |->
        shown_valid == '0 && is_info_o[t].num_mem == '0 && !is_info_o[t].ctl);

    // Compare with a copy from the last clock rather than $stable, because Verilator 5.052
    // keeps one $past register for every pass of this loop and compares with thread 0
    gj_fe_bundle_t de_last;

    always_ff @(posedge clk_i) de_last <= de_q;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        de_valid_q && !is_free && !redirect_i[t].valid |=> de_valid_q && de_q == de_last);
`endif
  end

endmodule
