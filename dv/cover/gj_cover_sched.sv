// Cover points at issue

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

  // Operations by encoded slot
  covergroup cg_scalar_ops with function sample (gj_slot_e slot, logic [5:0] opc);
    slot_cp: coverpoint slot {bins s0 = {SlotS0}; bins s1 = {SlotS1};}
    op_cp: coverpoint opc {
      bins add = {SopAdd};
      bins sub = {SopSub};
      bins and_op = {SopAnd};
      bins or_op = {SopOr};
      bins xor_op = {SopXor};
      bins shl = {SopShl};
      bins shr = {SopShr};
      bins sra = {SopSra};
      bins min = {SopMin};
      bins max = {SopMax};
      bins mul = {SopMul};
      bins mulh = {SopMulh};
      bins addi = {SopAddi};
      bins andi = {SopAndi};
      bins ori = {SopOri};
      bins xori = {SopXori};
      bins shli = {SopShli};
      bins shri = {SopShri};
      bins srai = {SopSrai};
      bins movi = {SopMovi};
      bins movsh = {SopMovsh};
      bins cmpeq = {SopCmpeq};
      bins cmpne = {SopCmpne};
      bins cmplt = {SopCmplt};
      bins cmpltu = {SopCmpltu};
      bins cmple = {SopCmple};
      bins cmpeqi = {SopCmpeqi};
      bins cmpnei = {SopCmpnei};
      bins cmplti = {SopCmplti};
      bins cmpgti = {SopCmpgti};
    }
    slot_op: cross slot_cp, op_cp;
  endgroup

  covergroup cg_control_ops with function sample (logic [5:0] opc);
    op_cp: coverpoint opc {
      bins br = {CopBr};
      bins brl = {CopBrl};
      bins jr = {CopJr};
      bins loop = {CopLoop};
      bins loopi = {CopLoopi};
      bins rti = {CopRti};
      bins pand = {CopPand};
      bins por = {CopPor};
      bins pxor = {CopPxor};
      bins pandn = {CopPandn};
      bins pnot = {CopPnot};
      bins mfcr = {CopMfcr};
      bins mtcr = {CopMtcr};
      bins semtake = {CopSemtake};
      bins semgive = {CopSemgive};
      bins barrier = {CopBarrier};
      bins event_op = {CopEvent};
      bins wait_op = {CopWait};
      bins halt = {CopHalt};
    }
  endgroup

  covergroup cg_mac_ops with function sample (gj_slot_e slot, logic [5:0] opc);
    slot_cp: coverpoint slot {bins v0 = {SlotV0}; bins v1 = {SlotV1};}
    op_cp: coverpoint opc {
      bins mul = {MacMul};
      bins mac = {MacMac};
      bins msu = {MacMsu};
      bins muls = {MacMuls};
      bins macs = {MacMacs};
      bins msus = {MacMsus};
      bins cmul = {MacCmul};
      bins cmac = {MacCmac};
      bins cmsu = {MacCmsu};
      bins cmacj = {MacCmacj};
      bins cmulj = {MacCmulj};
      bins rd = {MacRd};
      bins clr = {MacClr};
      bins mov = {MacMov};
    }
    slot_op: cross slot_cp, op_cp;
  endgroup

  covergroup cg_valu_ops with function sample (logic [5:0] opc);
    op_cp: coverpoint opc {
      bins add = {ValAdd};
      bins sub = {ValSub};
      bins adds = {ValAdds};
      bins subs = {ValSubs};
      bins and_op = {ValAnd};
      bins or_op = {ValOr};
      bins xor_op = {ValXor};
      bins min = {ValMin};
      bins max = {ValMax};
      bins shli = {ValShli};
      bins srai = {ValSrai};
      bins srli = {ValSrli};
      bins cmpgt = {ValCmpgt};
      bins cmpeq = {ValCmpeq};
      bins splat = {ValSplat};
      bins swap = {ValSwap};
      bins conj = {ValConj};
      bins sflip = {ValSflip};
      bins shuf = {ValShuf};
      bins rot = {ValRot};
      bins rmax = {ValRmax};
      bins rargmax = {ValRargmax};
      bins ext = {ValExt};
      bins ggen = {ValGgen};
      bins ginit = {ValGinit};
      bins gjmp = {ValGjmp};
    }
  endgroup

  covergroup cg_mem_ops with function sample (gj_slot_e slot, logic [5:0] opc);
    slot_cp: coverpoint slot {bins m0 = {SlotM0}; bins m1 = {SlotM1};}
    op_cp: coverpoint opc {
      bins ldv = {MemLdv};
      bins stv = {MemStv};
      bins ldvp = {MemLdvp};
      bins stvp = {MemStvp};
      bins ldw = {MemLdw};
      bins ldh = {MemLdh};
      bins ldhu = {MemLdhu};
      bins ldb = {MemLdb};
      bins ldbu = {MemLdbu};
      bins stw = {MemStw};
      bins sth = {MemSth};
      bins stb = {MemStb};
      bins ldwp = {MemLdwp};
      bins ldhp = {MemLdhp};
      bins ldhup = {MemLdhup};
      bins ldbp = {MemLdbp};
      bins ldbup = {MemLdbup};
      bins stwp = {MemStwp};
      bins sthp = {MemSthp};
      bins stbp = {MemStbp};
      bins amov = {MemAmov};
      bins mmov = {MemMmov};
      bins aaddi = {MemAaddi};
      bins aadd = {MemAadd};
    }
    slot_op: cross slot_cp, op_cp;
  endgroup

  cg_scalar_ops scalar_ops = new();
  cg_control_ops control_ops = new();
  cg_mac_ops mac_ops = new();
  cg_valu_ops valu_ops = new();
  cg_mem_ops mem_ops = new();

  // Sample every operation in RD
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (rd_op_i[slot].valid) begin
          unique case (rd_op_i[slot].enc_slot)
            SlotS0, SlotS1: scalar_ops.sample(rd_op_i[slot].enc_slot, rd_op_i[slot].opc);
            SlotC:          control_ops.sample(rd_op_i[slot].opc);
            SlotV0, SlotV1: mac_ops.sample(rd_op_i[slot].enc_slot, rd_op_i[slot].opc);
            SlotV2:         valu_ops.sample(rd_op_i[slot].opc);
            default:        mem_ops.sample(rd_op_i[slot].enc_slot, rd_op_i[slot].opc);
          endcase
        end
      end
    end
  end

  // Twin steering
  function automatic logic steered(input gj_slot_e from, input gj_slot_e to);
    return rd_op_i[to].valid && rd_op_i[to].enc_slot == from;
  endfunction

  steer_v0_to_v1: cover property (@(posedge clk_i) disable iff (!rst_ni) steered(SlotV0, SlotV1));
  steer_v1_to_v0: cover property (@(posedge clk_i) disable iff (!rst_ni) steered(SlotV1, SlotV0));
  steer_m0_to_m1: cover property (@(posedge clk_i) disable iff (!rst_ni) steered(SlotM0, SlotM1));
  steer_m1_to_m0: cover property (@(posedge clk_i) disable iff (!rst_ni) steered(SlotM1, SlotM0));
  steer_s0_to_s1: cover property (@(posedge clk_i) disable iff (!rst_ni) steered(SlotS0, SlotS1));
  steer_s1_to_s0: cover property (@(posedge clk_i) disable iff (!rst_ni) steered(SlotS1, SlotS0));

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
