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

  // Loss and landing reports per thread. A report names a scalar or a vector register, and
  // its destination is decoded in two halves, the group of eight registers per thread and
  // the register within the group, so that no decoded line drives every entry.
  localparam int unsigned Groups = (NumSregs + NumVregs) / 8;

  logic [Threads-1:0][SbRegs-1:0] loss;
  logic [Threads-1:0][SbRegs-1:0] land;

  function automatic logic [Threads-1:0][SbRegs-1:0] decode_reports(input gj_mdest_t report);
    logic [Threads-1:0][Groups-1:0] group;
    logic [7:0]                     member;
    decode_reports = '0;
    for (int t = 0; t < Threads; t++) begin
      for (int g = 0; g < Groups; g++) begin
        if (g < NumSregs / 8) begin
          group[t][g] = report.valid && 32'(report.thread) == t && !report.vector &&
              32'(report.dest[4:3]) == g;
        end else begin
          group[t][g] = report.valid && 32'(report.thread) == t && report.vector &&
              32'(report.dest[3]) == g - NumSregs / 8;
        end
      end
    end
    for (int m = 0; m < 8; m++) member[m] = 32'(report.dest[2:0]) == m;
    for (int t = 0; t < Threads; t++) begin
      for (int g = 0; g < Groups; g++) begin
        for (int m = 0; m < 8; m++) begin
          if (g < NumSregs / 8) begin
            decode_reports[t][8*g+m] = group[t][g] && member[m];
          end else begin
            decode_reports[t][VregBase+8*(g-NumSregs/8)+m] = group[t][g] && member[m];
          end
        end
      end
    end
  endfunction

  logic [1:0][Threads-1:0][SbRegs-1:0]           loss_lane;
  logic [ReturnLanes-1:0][Threads-1:0][SbRegs-1:0] land_lane;

  always_comb begin
    for (int k = 0; k < 2; k++) loss_lane[k] = decode_reports(mloss_i[k]);
    for (int k = 0; k < ReturnLanes; k++) land_lane[k] = decode_reports(mland_i[k]);
    for (int t = 0; t < Threads; t++) begin
      for (int r = 0; r < SbRegs; r++) begin
        logic [1:0]             lost;
        logic [ReturnLanes-1:0] landed;
        for (int k = 0; k < 2; k++) lost[k] = loss_lane[k][t][r];
        for (int k = 0; k < ReturnLanes; k++) landed[k] = land_lane[k][t][r];
        loss[t][r] = |lost;
        land[t][r] = |landed;
      end
    end
  end

  // Sizes of the reductions in decode
  localparam int unsigned Pairs = PacketOps * (PacketOps - 1) / 2;
  localparam int unsigned Writes = 2 * PacketOps;
  localparam int unsigned OpBits = $bits(gj_op_t);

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

    // Check bundle legality. Wide ORs are written as reductions, which synthesis builds as
    // trees, where a running OR over a loop stays a chain.
    logic [Pairs-1:0] pair_slot;
    logic [Pairs-1:0] pair_write;

    always_comb begin
      int unsigned pair;
      pair = 0;
      for (int i = 0; i < PacketOps; i++) begin
        for (int j = i + 1; j < PacketOps; j++) begin
          pair_slot[pair]  = present[i] && present[j] && op[i].enc_slot == op[j].enc_slot;
          pair_write[pair] = present[i] && present[j] && |(dst_onehot[i] & dst_onehot[j]);
          pair++;
        end
      end
    end

    assign slot_twice  = |pair_slot;
    assign write_twice = |pair_write;

    assign no_stop = in.num_ops == 4'(PacketOps) && !in.ops[PacketOps-1][31];
    assign bundle_legal = &(legal | ~present) && !slot_twice && !write_twice && !no_stop;

    assign bundle_ok = in.fault == FaultNone && bundle_legal;

    // Place operations on their encoded slots, legality is applied at the IS output. A legal
    // bundle names each slot once, so the operations of a slot are merged with an OR.
    logic [NumSlots-1:0][OpBits-1:0][PacketOps-1:0] slot_bits;

    always_comb begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int i = 0; i < PacketOps; i++) begin
          logic [OpBits-1:0] bits;
          bits = (present[i] && 32'(op[i].enc_slot) == s) ? op[i] : '0;
          for (int b = 0; b < OpBits; b++) slot_bits[s][b][i] = bits[b];
        end
        for (int b = 0; b < OpBits; b++) slot_ops[s][b] = |slot_bits[s][b];
        if (slot_ops[s].valid) begin
          slot_ops[s].thread  = ThreadBits'(t);
          slot_ops[s].pc      = in.pc;
          slot_ops[s].next_pc = in.next_pc;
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
      for (int i = 0; i < PacketOps; i++) begin
        if (present[i]) begin
          info.ctl |= ctl[i];
          info.num_mem += 2'(mem[i]);
        end
      end

      // Merge the writes and reads of each register. A legal bundle writes a register once.
      for (int r = 0; r < SbRegs; r++) begin
        logic [Writes-1:0]      hit;
        logic [2:0][Writes-1:0] lat;
        logic [Writes-1:0]      load;
        logic [PacketOps-1:0]   reads;
        logic [PacketOps-1:0]   late_reads;
        for (int i = 0; i < PacketOps; i++) begin
          for (int k = 0; k < 2; k++) begin
            hit[2*i+k]  = present[i] && dst_en[i][k] && dst_idx[i][k] == IdxBits'(r);
            load[2*i+k] = dst_load[i][k];
            for (int b = 0; b < 3; b++) lat[b][2*i+k] = dst_lat[i][k][b];
          end
          reads[i]      = present[i] && src[i][r];
          late_reads[i] = present[i] && src_late[i][r];
        end
        dst_mask[r]  = |hit;
        load_mask[r] = |(hit & load);
        for (int b = 0; b < 3; b++) lat_mask[r][b] = |(hit & lat[b]);
        src_mask[r]  = |reads;
        late_mask[r] = |late_reads;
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
