// Operation decoder

module gj_dec_op
  import gj_pkg::*;
#(
    parameter  int unsigned SbRegs   = 81,
    parameter  int unsigned PregBase = 32,
    parameter  int unsigned AregBase = 40,
    parameter  int unsigned MregBase = 48,
    parameter  int unsigned VregBase = 56,
    parameter  int unsigned AccBase  = 72,
    parameter  int unsigned GoldIdx  = 80,
    localparam int unsigned IdxBits  = $clog2(SbRegs)
) (
    input  logic   [      31:0]              word_i,
    output gj_op_t                           op_o,
    output logic                             legal_o,
    output logic                             ctl_o,
    output logic                             mem_o,
    output logic   [       1:0]              dst_en_o,
    output logic   [       1:0][IdxBits-1:0] dst_idx_o,
    output logic   [       1:0][        2:0] dst_lat_o,
    output logic   [       1:0]              dst_load_o,
    output logic   [SbRegs-1:0]              src_o,
    output logic   [SbRegs-1:0]              src_late_o
);

  localparam logic [2:0] Lat1 = 3'(LatScalar);
  localparam logic [2:0] Lat2 = 3'(LatMul);
  localparam logic [2:0] Lat3 = 3'(LatMac);
  localparam logic [2:0] Lat4 = 3'(LatLoad);

  gj_insn_t insn;
  logic unused_stop;
  logic [31:0] imm8_sext;
  logic [31:0] imm8_zext;
  logic [31:0] imm13_sext;
  logic [31:0] imm13_zext;
  logic [31:0] imm18_sext;
  logic a_is_small;
  logic b_is_small;
  logic a_is_vreg;
  logic b_is_vreg;
  logic d_is_vreg;
  logic d_is_small;
  logic mode_ok;
  logic shift_ok;
  logic gold_crn;

  assign insn        = gj_insn_t'(word_i);
  assign unused_stop = insn.stop;
  assign imm8_sext   = {{24{word_i[7]}}, word_i[7:0]};
  assign imm8_zext   = {24'd0, word_i[7:0]};
  assign imm13_sext  = {{19{word_i[12]}}, word_i[12:0]};
  assign imm13_zext  = {19'd0, word_i[12:0]};
  assign imm18_sext  = {{14{word_i[17]}}, word_i[17:0]};

  // Field range checks
  assign d_is_small  = insn.d[4:3] == 2'd0;
  assign a_is_small  = insn.a[4:3] == 2'd0;
  assign b_is_small  = insn.b[4:3] == 2'd0;
  assign a_is_vreg   = !insn.a[4];
  assign b_is_vreg   = !insn.b[4];
  assign d_is_vreg   = !insn.d[4];
  assign mode_ok     = insn.c[1:0] != 2'd3;
  assign shift_ok    = word_i[7:0] <= 8'd39;
  assign gold_crn    = word_i[7:0] == CrGoldX1 || word_i[7:0] == CrGoldX2;

  always_comb begin
    op_o          = '0;
    op_o.valid    = 1'b1;
    op_o.enc_slot = insn.slot;
    op_o.opc      = insn.opc;
    op_o.gneg     = insn.gneg;
    op_o.gpred    = insn.gpred;
    op_o.d        = insn.d;
    op_o.a        = insn.a;
    op_o.b        = insn.b;
    op_o.c        = insn.c;
    legal_o       = 1'b1;
    ctl_o         = 1'b0;
    mem_o         = 1'b0;
    dst_en_o      = '0;
    dst_idx_o     = '0;
    dst_lat_o     = '0;
    dst_load_o    = '0;
    src_o         = '0;
    src_late_o    = '0;

    unique case (insn.slot)
      SlotS0, SlotS1: begin
        unique case (insn.opc)
          SopNop:  ;
          SopAdd, SopSub, SopAnd, SopOr, SopXor, SopShl, SopShr, SopSra, SopMin, SopMax: begin
            op_o.sa_en   = 1'b1;
            op_o.sa      = insn.a;
            op_o.sb_en   = 1'b1;
            op_o.sb      = insn.b;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(insn.d);
            dst_lat_o[0] = Lat1;
          end
          SopMul, SopMulh: begin
            op_o.sa_en   = 1'b1;
            op_o.sa      = insn.a;
            op_o.sb_en   = 1'b1;
            op_o.sb      = insn.b;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(insn.d);
            dst_lat_o[0] = Lat2;
          end
          SopAddi, SopAndi, SopOri, SopXori, SopShli, SopShri, SopSrai: begin
            op_o.sa_en   = 1'b1;
            op_o.sa      = insn.a;
            op_o.imm     = imm8_sext;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(insn.d);
            dst_lat_o[0] = Lat1;
          end
          SopMovi: begin
            op_o.imm     = imm13_sext;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(insn.d);
            dst_lat_o[0] = Lat1;
          end
          SopMovsh: begin
            op_o.sa_en   = 1'b1;
            op_o.sa      = insn.d;
            op_o.imm     = imm13_zext;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(insn.d);
            dst_lat_o[0] = Lat1;
          end
          SopCmpeq, SopCmpne, SopCmplt, SopCmpltu, SopCmple: begin
            op_o.sa_en   = 1'b1;
            op_o.sa      = insn.a;
            op_o.sb_en   = 1'b1;
            op_o.sb      = insn.b;
            legal_o      = d_is_small;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(PregBase + 32'(insn.d[2:0]));
            dst_lat_o[0] = Lat1;
          end
          SopCmpeqi, SopCmpnei, SopCmplti, SopCmpgti: begin
            op_o.sa_en   = 1'b1;
            op_o.sa      = insn.a;
            op_o.imm     = imm8_sext;
            legal_o      = d_is_small;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(PregBase + 32'(insn.d[2:0]));
            dst_lat_o[0] = Lat1;
          end
          default: legal_o = 1'b0;
        endcase
      end

      SlotC: begin
        unique case (insn.opc)
          CopNop:                   ;
          CopBr: begin
            op_o.imm = imm18_sext;
            ctl_o    = 1'b1;
          end
          // BRL carries a latency but branches, so it blocks issue like BR
          CopBrl: begin
            op_o.imm     = imm18_sext;
            ctl_o        = 1'b1;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(31);
            dst_lat_o[0] = Lat1;
          end
          CopJr: begin
            op_o.sa_en = 1'b1;
            op_o.sa    = insn.a;
            ctl_o      = 1'b1;
          end
          CopLoop: begin
            op_o.sa_en = 1'b1;
            op_o.sa    = {insn.d[2:0], insn.a[4:3]};
            op_o.imm   = {21'd0, word_i[10:0]};
            legal_o    = insn.d[4:3] != 2'd3;
            ctl_o      = 1'b1;
          end
          CopLoopi: begin
            op_o.imm = {16'd0, word_i[15:0]};
            legal_o  = insn.d[4:3] != 2'd3;
            ctl_o    = 1'b1;
          end
          CopRti, CopWait, CopHalt: ctl_o = 1'b1;
          CopPand, CopPor, CopPxor, CopPandn: begin
            legal_o                          = d_is_small && a_is_small && b_is_small;
            src_o[PregBase+32'(insn.a[2:0])] = 1'b1;
            src_o[PregBase+32'(insn.b[2:0])] = 1'b1;
            dst_en_o[0]                      = 1'b1;
            dst_idx_o[0]                     = IdxBits'(PregBase + 32'(insn.d[2:0]));
            dst_lat_o[0]                     = Lat1;
          end
          CopPnot: begin
            legal_o                          = d_is_small && a_is_small;
            src_o[PregBase+32'(insn.a[2:0])] = 1'b1;
            dst_en_o[0]                      = 1'b1;
            dst_idx_o[0]                     = IdxBits'(PregBase + 32'(insn.d[2:0]));
            dst_lat_o[0]                     = Lat1;
          end
          CopMfcr: begin
            op_o.imm       = imm8_zext;
            src_o[GoldIdx] = gold_crn;
            dst_en_o[0]    = 1'b1;
            dst_idx_o[0]   = IdxBits'(insn.d);
            dst_lat_o[0]   = Lat1;
          end
          // A move to the Gold registers is ordered behind a pending GINIT or GJMP
          CopMtcr: begin
            op_o.sa_en   = 1'b1;
            op_o.sa      = insn.a;
            op_o.imm     = imm8_zext;
            ctl_o        = 1'b1;
            dst_en_o[0]  = gold_crn;
            dst_idx_o[0] = IdxBits'(GoldIdx);
            dst_lat_o[0] = Lat1;
          end
          CopSemtake, CopSemgive, CopBarrier, CopEvent: begin
            op_o.imm = imm8_zext;
            ctl_o    = 1'b1;
          end
          default:                  legal_o = 1'b0;
        endcase
      end

      SlotV0, SlotV1: begin
        unique case (insn.opc)
          MacNop:  ;
          MacMul, MacCmul, MacCmulj, MacMac, MacMsu, MacCmac, MacCmsu, MacCmacj: begin
            op_o.va_en = 1'b1;
            op_o.va = insn.a[3:0];
            op_o.vb_en = 1'b1;
            op_o.vb = insn.b[3:0];
            legal_o = d_is_small && a_is_vreg && b_is_vreg;
            dst_en_o[0] = 1'b1;
            dst_idx_o[0] = IdxBits'(AccBase + 32'(insn.d[2:0]));
            dst_lat_o[0] = Lat3;
            src_late_o[AccBase+32'(insn.d[2:0])] =
                insn.opc inside {MacMac, MacMsu, MacCmac, MacCmsu, MacCmacj};
          end
          MacMuls, MacMacs, MacMsus: begin
            op_o.va_en                           = 1'b1;
            op_o.va                              = insn.a[3:0];
            op_o.sb_en                           = 1'b1;
            op_o.sb                              = insn.b;
            legal_o                              = d_is_small && a_is_vreg;
            dst_en_o[0]                          = 1'b1;
            dst_idx_o[0]                         = IdxBits'(AccBase + 32'(insn.d[2:0]));
            dst_lat_o[0]                         = Lat3;
            src_late_o[AccBase+32'(insn.d[2:0])] = insn.opc inside {MacMacs, MacMsus};
          end
          MacRd: begin
            op_o.imm                             = imm8_zext;
            legal_o                              = d_is_vreg && a_is_small && shift_ok;
            src_late_o[AccBase+32'(insn.a[2:0])] = 1'b1;
            dst_en_o[0]                          = 1'b1;
            dst_idx_o[0]                         = IdxBits'(VregBase + 32'(insn.d[3:0]));
            dst_lat_o[0]                         = Lat3;
          end
          MacClr: begin
            legal_o      = d_is_small;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(AccBase + 32'(insn.d[2:0]));
            dst_lat_o[0] = Lat3;
          end
          MacMov: begin
            op_o.va_en   = 1'b1;
            op_o.va      = insn.a[3:0];
            legal_o      = d_is_small && a_is_vreg;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(AccBase + 32'(insn.d[2:0]));
            dst_lat_o[0] = Lat3;
          end
          default: legal_o = 1'b0;
        endcase
      end

      SlotV2: begin
        unique case (insn.opc)
          ValNop:  ;
          ValAdd, ValSub, ValAdds, ValSubs, ValAnd, ValOr, ValXor, ValMin, ValMax, ValCmpgt,
              ValCmpeq, ValSflip, ValShuf: begin
            op_o.va_en   = 1'b1;
            op_o.va      = insn.a[3:0];
            op_o.vb_en   = 1'b1;
            op_o.vb      = insn.b[3:0];
            legal_o      = d_is_vreg && a_is_vreg && b_is_vreg;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(VregBase + 32'(insn.d[3:0]));
            dst_lat_o[0] = (insn.opc == ValShuf) ? Lat2 : Lat1;
          end
          ValShli, ValSrai, ValSrli, ValRot: begin
            op_o.va_en   = 1'b1;
            op_o.va      = insn.a[3:0];
            op_o.imm     = imm8_sext;
            legal_o      = d_is_vreg && a_is_vreg;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(VregBase + 32'(insn.d[3:0]));
            dst_lat_o[0] = (insn.opc == ValRot) ? Lat2 : Lat1;
          end
          ValSwap, ValConj: begin
            op_o.va_en   = 1'b1;
            op_o.va      = insn.a[3:0];
            legal_o      = d_is_vreg && a_is_vreg;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(VregBase + 32'(insn.d[3:0]));
            dst_lat_o[0] = Lat1;
          end
          ValSplat: begin
            op_o.sa_en   = 1'b1;
            op_o.sa      = insn.a;
            legal_o      = d_is_vreg;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(VregBase + 32'(insn.d[3:0]));
            dst_lat_o[0] = Lat1;
          end
          ValRmax, ValRargmax, ValExt: begin
            op_o.va_en   = 1'b1;
            op_o.va      = insn.a[3:0];
            op_o.imm     = (insn.opc == ValExt) ? imm8_sext : '0;
            legal_o      = a_is_vreg;
            dst_en_o[0]  = 1'b1;
            dst_idx_o[0] = IdxBits'(insn.d);
            dst_lat_o[0] = Lat2;
          end
          ValGgen: begin
            legal_o        = d_is_vreg;
            src_o[GoldIdx] = 1'b1;
            dst_en_o       = 2'b11;
            dst_idx_o[0]   = IdxBits'(VregBase + 32'(insn.d[3:0]));
            dst_lat_o[0]   = Lat1;
            dst_idx_o[1]   = IdxBits'(GoldIdx);
            dst_lat_o[1]   = Lat1;
          end
          ValGinit, ValGjmp: begin
            op_o.sa_en     = 1'b1;
            op_o.sa        = insn.a;
            src_o[GoldIdx] = insn.opc == ValGjmp;
            dst_en_o[0]    = 1'b1;
            dst_idx_o[0]   = IdxBits'(GoldIdx);
            dst_lat_o[0]   = 3'(LatGoldJump);
          end
          default: legal_o = 1'b0;
        endcase
      end

      SlotM0, SlotM1: begin
        unique case (insn.opc)
          MemNop:  ;
          MemLdv, MemLdvp: begin
            mem_o = 1'b1;
            op_o.imm = (insn.opc == MemLdv) ? imm8_sext : '0;
            legal_o = d_is_vreg && a_is_small && (insn.opc == MemLdv || mode_ok);
            src_o[AregBase+32'(insn.a[2:0])] = 1'b1;
            src_o[MregBase+32'(insn.a[2:0])] = insn.opc == MemLdvp;
            dst_en_o[0] = 1'b1;
            dst_idx_o[0] = IdxBits'(VregBase + 32'(insn.d[3:0]));
            dst_lat_o[0] = Lat4;
            dst_load_o[0] = 1'b1;
            dst_en_o[1] = insn.opc == MemLdvp;
            dst_idx_o[1] = IdxBits'(AregBase + 32'(insn.a[2:0]));
            dst_lat_o[1] = Lat1;
          end
          MemStv, MemStvp: begin
            mem_o = 1'b1;
            op_o.va_en = 1'b1;
            op_o.va = insn.d[3:0];
            op_o.imm = (insn.opc == MemStv) ? imm8_sext : '0;
            legal_o = d_is_vreg && a_is_small && (insn.opc == MemStv || mode_ok);
            src_o[AregBase+32'(insn.a[2:0])] = 1'b1;
            src_o[MregBase+32'(insn.a[2:0])] = insn.opc == MemStvp;
            dst_en_o[0] = insn.opc == MemStvp;
            dst_idx_o[0] = IdxBits'(AregBase + 32'(insn.a[2:0]));
            dst_lat_o[0] = Lat1;
          end
          MemLdw, MemLdh, MemLdhu, MemLdb, MemLdbu: begin
            mem_o                            = 1'b1;
            op_o.imm                         = imm8_sext;
            legal_o                          = a_is_small;
            src_o[AregBase+32'(insn.a[2:0])] = 1'b1;
            dst_en_o[0]                      = 1'b1;
            dst_idx_o[0]                     = IdxBits'(insn.d);
            dst_lat_o[0]                     = Lat4;
            dst_load_o[0]                    = 1'b1;
          end
          MemLdwp, MemLdhp, MemLdhup, MemLdbp, MemLdbup: begin
            mem_o                            = 1'b1;
            legal_o                          = a_is_small && mode_ok;
            src_o[AregBase+32'(insn.a[2:0])] = 1'b1;
            src_o[MregBase+32'(insn.a[2:0])] = 1'b1;
            dst_en_o                         = 2'b11;
            dst_idx_o[0]                     = IdxBits'(insn.d);
            dst_lat_o[0]                     = Lat4;
            dst_load_o[0]                    = 1'b1;
            dst_idx_o[1]                     = IdxBits'(AregBase + 32'(insn.a[2:0]));
            dst_lat_o[1]                     = Lat1;
          end
          MemStw, MemSth, MemStb: begin
            mem_o                            = 1'b1;
            op_o.sb_en                       = 1'b1;
            op_o.sb                          = insn.d;
            op_o.imm                         = imm8_sext;
            legal_o                          = a_is_small;
            src_o[AregBase+32'(insn.a[2:0])] = 1'b1;
          end
          MemStwp, MemSthp, MemStbp: begin
            mem_o                            = 1'b1;
            op_o.sb_en                       = 1'b1;
            op_o.sb                          = insn.d;
            legal_o                          = a_is_small && mode_ok;
            src_o[AregBase+32'(insn.a[2:0])] = 1'b1;
            src_o[MregBase+32'(insn.a[2:0])] = 1'b1;
            dst_en_o[0]                      = 1'b1;
            dst_idx_o[0]                     = IdxBits'(AregBase + 32'(insn.a[2:0]));
            dst_lat_o[0]                     = Lat1;
          end
          MemAmov, MemMmov: begin
            op_o.sa_en = 1'b1;
            op_o.sa = insn.a;
            legal_o = d_is_small;
            dst_en_o[0] = 1'b1;
            dst_idx_o[0] = IdxBits'(((insn.opc == MemAmov) ? AregBase : MregBase) +
                                    32'(insn.d[2:0]));
            dst_lat_o[0] = Lat1;
          end
          MemAaddi, MemAadd: begin
            op_o.sb_en                       = insn.opc == MemAadd;
            op_o.sb                          = (insn.opc == MemAadd) ? insn.b : '0;
            op_o.imm                         = (insn.opc == MemAaddi) ? imm8_sext : '0;
            legal_o                          = d_is_small && a_is_small;
            src_o[AregBase+32'(insn.a[2:0])] = 1'b1;
            dst_en_o[0]                      = 1'b1;
            dst_idx_o[0]                     = IdxBits'(AregBase + 32'(insn.d[2:0]));
            dst_lat_o[0]                     = Lat1;
          end
          default: legal_o = 1'b0;
        endcase
      end

      default: legal_o = 1'b0;
    endcase

    // Add guard and register-file sources
    if (insn.gpred != 3'd0) src_o[PregBase+32'(insn.gpred)] = 1'b1;
    if (op_o.sa_en) src_o[IdxBits'(op_o.sa)] = 1'b1;
    if (op_o.sb_en) src_o[IdxBits'(op_o.sb)] = 1'b1;
    if (op_o.va_en) src_o[VregBase+32'(op_o.va)] = 1'b1;
    if (op_o.vb_en) src_o[VregBase+32'(op_o.vb)] = 1'b1;
  end

endmodule
