// Cover points at issue

// One operation of one encoded slot in RD, on either physical slot
module gj_cover_op
  import gj_pkg::*;
#(
    parameter gj_slot_e   Slot   = SlotS0,
    parameter logic [5:0] Opcode = '0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input gj_op_t [NumSlots-1:0] rd_op_i
);

  logic seen;

  always_comb begin
    seen = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (rd_op_i[slot].valid && rd_op_i[slot].enc_slot == Slot && rd_op_i[slot].opc == Opcode)
        seen = 1'b1;
    end
  end

  issued: cover property (@(posedge clk_i) disable iff (!rst_ni) seen);

endmodule

// Every operation of one encoded slot, and its steering to the twin slot
module gj_cover_slot
  import gj_pkg::*;
#(
    parameter gj_slot_e Slot = SlotS0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input gj_op_t [NumSlots-1:0] rd_op_i
);

  localparam logic [5:0] ScalarOps[30] = '{
      SopAdd, SopSub, SopAnd, SopOr, SopXor, SopShl, SopShr, SopSra, SopMin, SopMax,
      SopMul, SopMulh, SopAddi, SopAndi, SopOri, SopXori, SopShli, SopShri, SopSrai, SopMovi,
      SopMovsh, SopCmpeq, SopCmpne, SopCmplt, SopCmpltu, SopCmple, SopCmpeqi, SopCmpnei,
      SopCmplti, SopCmpgti
  };
  localparam logic [5:0] ControlOps[19] = '{
      CopBr, CopBrl, CopJr, CopLoop, CopLoopi, CopRti, CopPand, CopPor, CopPxor, CopPandn,
      CopPnot, CopMfcr, CopMtcr, CopSemtake, CopSemgive, CopBarrier, CopEvent, CopWait, CopHalt
  };
  localparam logic [5:0] MacOps[14] = '{
      MacMul, MacMac, MacMsu, MacMuls, MacMacs, MacMsus, MacCmul, MacCmac, MacCmsu, MacCmacj,
      MacCmulj, MacRd, MacClr, MacMov
  };
  localparam logic [5:0] ValuOps[26] = '{
      ValAdd, ValSub, ValAdds, ValSubs, ValAnd, ValOr, ValXor, ValMin, ValMax, ValShli, ValSrai,
      ValSrli, ValCmpgt, ValCmpeq, ValSplat, ValSwap, ValConj, ValSflip, ValShuf, ValRot,
      ValRmax, ValRargmax, ValExt, ValGgen, ValGinit, ValGjmp
  };
  localparam logic [5:0] MemOps[24] = '{
      MemLdv, MemStv, MemLdvp, MemStvp, MemLdw, MemLdh, MemLdhu, MemLdb, MemLdbu, MemStw,
      MemSth, MemStb, MemLdwp, MemLdhp, MemLdhup, MemLdbp, MemLdbup, MemStwp, MemSthp, MemStbp,
      MemAmov, MemMmov, MemAaddi, MemAadd
  };

  // Mark the operations of this slot, one bit per opcode
  function automatic logic [63:0] listed_ops();
    logic [63:0] listed;
    listed = '0;
    unique case (Slot)
      SlotS0, SlotS1: foreach (ScalarOps[i]) listed[ScalarOps[i]] = 1'b1;
      SlotC:          foreach (ControlOps[i]) listed[ControlOps[i]] = 1'b1;
      SlotV0, SlotV1: foreach (MacOps[i]) listed[MacOps[i]] = 1'b1;
      SlotV2:         foreach (ValuOps[i]) listed[ValuOps[i]] = 1'b1;
      default:        foreach (MemOps[i]) listed[MemOps[i]] = 1'b1;
    endcase
    return listed;
  endfunction

  localparam logic [63:0] Listed = listed_ops();

  for (genvar opcode = 0; opcode < 64; opcode++) begin : g_op
    if (Listed[opcode]) begin : g_listed
      gj_cover_op #(
          .Slot  (Slot),
          .Opcode(6'(opcode))
      ) u_op (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .rd_op_i(rd_op_i)
      );
    end
  end

  // Twin steering of the paired slots
  if (Slot inside {SlotV0, SlotV1, SlotM0, SlotM1, SlotS0, SlotS1}) begin : g_twin
    localparam gj_slot_e Twin = Slot == SlotV0 ? SlotV1 : Slot == SlotV1 ? SlotV0 :
                                Slot == SlotM0 ? SlotM1 : Slot == SlotM1 ? SlotM0 :
                                Slot == SlotS0 ? SlotS1 : SlotS0;

    steered: cover property (@(posedge clk_i) disable iff (!rst_ni)
        rd_op_i[Twin].valid && rd_op_i[Twin].enc_slot == Slot);
  end

endmodule

module gj_cover_sched
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input gj_op_t         [     NumSlots-1:0]  rd_op_i,
    input gj_sched_perf_t                      perf_i
);

  localparam int unsigned Threads = Cfg.threads;

  // Every operation of every slot, and twin steering
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    gj_cover_slot #(
        .Slot(gj_slot_e'(slot))
    ) u_slot (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .rd_op_i(rd_op_i)
    );
  end

  // Credit and scoreboard stalls
  credit_stall: cover property (@(posedge clk_i) disable iff (!rst_ni) |perf_i.credit_stall);
  scoreboard_stall: cover property (@(posedge clk_i) disable iff (!rst_ni) |perf_i.sb_stall);

  // Per-thread history of bundles in RD
  logic [Threads-1:0]                 in_rd;
  logic [Threads-1:0][NumPregs-1:0]   compare_pred;
  logic [Threads-1:0][NumPregs-1:0]   compare_pred_q;
  logic [Threads-1:0][NumVregs-1:0]   readout;
  logic [Threads-1:0][2:0][NumVregs-1:0] readout_q;
  logic [Threads-1:0]                 gold_step;
  logic [2:0][Threads-1:0]            gold_step_q;

  always_comb begin
    in_rd = '0;
    compare_pred = '0;
    readout = '0;
    gold_step = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (rd_op_i[slot].valid && rd_op_i[slot].thread < Threads) begin
        in_rd[rd_op_i[slot].thread] = 1'b1;
        if (rd_op_i[slot].enc_slot inside {SlotS0, SlotS1} && rd_op_i[slot].opc[5])
          compare_pred[rd_op_i[slot].thread][rd_op_i[slot].d[2:0]] = 1'b1;
        if (rd_op_i[slot].enc_slot inside {SlotV0, SlotV1} && rd_op_i[slot].opc == MacRd)
          readout[rd_op_i[slot].thread][rd_op_i[slot].d[3:0]] = 1'b1;
        if (rd_op_i[slot].enc_slot == SlotV2 && rd_op_i[slot].opc == ValGgen)
          gold_step[rd_op_i[slot].thread] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_pred_q <= '0;
      readout_q <= '0;
      gold_step_q <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        if (in_rd[t]) begin
          compare_pred_q[t] <= compare_pred[t];
          readout_q[t] <= {readout_q[t][1:0], readout[t]};
        end
      end
      gold_step_q <= {gold_step_q[1:0], gold_step};
    end
  end

  // Guard from the compare of the bundle before
  logic guard_after_compare;
  // Move to a register that a readout of 1, 2 or 3 bundles before writes
  logic [2:0] move_after_readout;
  // Gold steps of two threads within four cycles
  logic gold_interleaved;

  always_comb begin
    guard_after_compare = 1'b0;
    move_after_readout = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (rd_op_i[slot].valid && rd_op_i[slot].thread < Threads) begin
        if (rd_op_i[slot].gpred != 3'd0
            && compare_pred_q[rd_op_i[slot].thread][rd_op_i[slot].gpred])
          guard_after_compare = 1'b1;
        if (rd_op_i[slot].enc_slot == SlotV2 && rd_op_i[slot].opc == ValSplat)
          for (int distance = 0; distance < 3; distance++)
            if (readout_q[rd_op_i[slot].thread][distance][rd_op_i[slot].d[3:0]])
              move_after_readout[distance] = 1'b1;
      end
    end
    gold_interleaved = 1'b0;
    for (int t = 0; t < Threads; t++)
      for (int u = 0; u < Threads; u++)
        if (t != u && gold_step[t] && (gold_step[u] || gold_step_q[0][u] || gold_step_q[1][u]
                                       || gold_step_q[2][u]))
          gold_interleaved = 1'b1;
  end

  dr3_guard_after_compare: cover property (@(posedge clk_i) disable iff (!rst_ni) guard_after_compare);
  dr8_move_one_after_readout: cover property (@(posedge clk_i) disable iff (!rst_ni) move_after_readout[0]);
  dr8_move_two_after_readout: cover property (@(posedge clk_i) disable iff (!rst_ni) move_after_readout[1]);
  dr8_move_three_after_readout: cover property (@(posedge clk_i) disable iff (!rst_ni) move_after_readout[2]);
  sr3_gold_two_threads: cover property (@(posedge clk_i) disable iff (!rst_ni) gold_interleaved);

endmodule

bind gj_sched gj_cover_sched #(
    .Cfg(Cfg)
) u_cover_sched (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rd_op_i(rd_op_o),
    .perf_i (perf_o)
);
