// Random program generator

package gj_gen_pkg;
  import gj_pkg::*;
  import gj_asm_pkg::*;

  // Flat register numbering for hazard tracking
  localparam int unsigned RegR = 0;
  localparam int unsigned RegP = 32;
  localparam int unsigned RegA = 40;
  localparam int unsigned RegM = 48;
  localparam int unsigned RegV = 56;
  localparam int unsigned RegAcc = 72;
  localparam int unsigned RegGold = 80;
  localparam int unsigned NumTracked = 81;

  // Scalar registers that the body never writes
  localparam int unsigned FirstReserved = 22;

  class gj_gen;
    gj_cfg_t            cfg;
    logic        [63:0] state;
    int unsigned        thread;
    int unsigned        code_base;
    int unsigned        data_base;
    int unsigned        data_bytes;
    int unsigned        dump_base;
    int unsigned        vec_bytes;
    int unsigned        lanes;

    // Knobs
    int unsigned        body_bundles              = 150;
    int unsigned        mem_pct                   = 40;
    int unsigned        branch_pct                = 4;
    int unsigned        loop_pct                  = 3;
    bit                 dual_mem                  = 1'b1;

    // Bundles left until each register may be read or written again
    int                 remaining   [NumTracked];
    bit                 chain       [   NumAccs];
    int unsigned        linear_uses;

    gj_program          prog;

    function new(gj_cfg_t cfg, int unsigned seed, int unsigned thread);
      this.cfg    = cfg;
      this.thread = thread;
      state       = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) << 8) ^ 64'(thread);
      vec_bytes   = cfg.vec_bits / 8;
      lanes       = cfg.vec_bits / 16;
      code_base   = thread * 32'h4000;
      data_bytes  = cfg.dmem_bytes / MaxThreads / 2;
      data_base   = thread * (cfg.dmem_bytes / MaxThreads);
      dump_base   = data_base + data_bytes;
      void'(next());
    endfunction

    // xorshift64, so a seed gives the same program in every simulator
    function automatic logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0];
    endfunction

    function automatic int unsigned pick(int unsigned count);
      return next() % count;
    endfunction

    function automatic bit chance(int unsigned pct);
      return pick(100) < pct;
    endfunction

    // Hazard bookkeeping
    function automatic void clear_hazards();
      foreach (remaining[i]) remaining[i] = 0;
      foreach (chain[i]) chain[i] = 1'b0;
    endfunction

    function automatic void advance();
      foreach (remaining[i]) if (remaining[i] > 0) remaining[i]--;
    endfunction

    function automatic bit free(int unsigned reg_num);
      return remaining[reg_num] == 0;
    endfunction

    function automatic void merge(int other[NumTracked]);
      foreach (remaining[i]) if (other[i] > remaining[i]) remaining[i] = other[i];
    endfunction

    function automatic int unsigned max_remaining();
      int unsigned most = 0;
      foreach (remaining[i]) if (remaining[i] > most) most = remaining[i];
      return most;
    endfunction

    // Emit a bundle and step the hazard counters
    function automatic void emit(word_t ops[$], int unsigned writes[$], int unsigned lats[$]);
      void'(prog.bundle(ops));
      advance();
      foreach (writes[i]) remaining[writes[i]] = lats[i] - 1;
    endfunction

    function automatic void drain();
      while (max_remaining() > 0) begin
        void'(prog.bundle('{c_nop()}));
        advance();
      end
    endfunction

    // Pick a free register of a class that no operation of this bundle writes
    function automatic int pick_free(int unsigned first, int unsigned count,
                                     ref int unsigned taken[$], input int unsigned skip_from = 999);
      for (int attempt = 0; attempt < 8; attempt++) begin
        int unsigned idx = pick(count);
        int unsigned reg_num = first + idx;
        bit          used = 1'b0;
        if (idx >= skip_from) continue;
        foreach (taken[i]) if (taken[i] == reg_num) used = 1'b1;
        if (!used && free(reg_num)) return idx;
      end
      return -1;
    endfunction

    function automatic int pick_src(int unsigned first, int unsigned count);
      for (int attempt = 0; attempt < 8; attempt++) begin
        int unsigned idx = pick(count);
        if (free(first + idx)) return idx;
      end
      return -1;
    endfunction

    // Guard: mostly always, sometimes a free predicate either way
    function automatic word_t guarded(word_t w);
      int p;
      if (!chance(20)) return w;
      p = pick_src(RegP, NumPregs);
      if (p < 0) return w;
      return guard(w, p, pick(2));
    endfunction

    // Prologue: every register the body reads gets a known value
    function automatic void prologue();
      clear_hazards();
      for (int unsigned r = 0; r < NumSregs; r += 2) begin
        logic [31:0] x = next();
        logic [31:0] y = next();
        if (r == FirstReserved) begin
          x = 32'h1234_5000 | pick(32'h1000);
          y = pick(200) + 1;
        end
        if (r == 24) begin
          x = data_base + 1024;
          y = data_base + data_bytes / 2;
        end
        if (r == 26) begin
          x = dump_base;
          y = vec_bytes;
        end
        void'(prog.bundle(
            '{
                s_movi(r, int'(x[31:26]) - (x[31] ? 64 : 0), SlotS0),
                s_movi(r + 1, int'(y[31:26]) - (y[31] ? 64 : 0), SlotS1)
            }
        ));
        void'(prog.bundle('{s_movsh(r, x[25:13], SlotS0), s_movsh(r + 1, y[25:13], SlotS1)}));
        void'(prog.bundle('{s_movsh(r, x[12:0], SlotS0), s_movsh(r + 1, y[12:0], SlotS1)}));
      end

      // Address bases and modifiers
      void'(prog.bundle(
          '{
              m_amov(0, 24, SlotM0),
              m_amov(1, 25, SlotM1),
              s_alui(SopAddi, 20, 24, 64, SlotS0),
              s_movi(21, 32, SlotS1)
          }
      ));
      void'(prog.bundle(
          '{m_aadd(2, 0, 21, SlotM0), m_aadd(3, 1, 21, SlotM1), s_alu(SopAdd, 19, 25, 21, SlotS0)}
      ));
      // Circular buffer of 256 bytes, 4-byte steps of one word
      load_const(18, {16'd64, 16'd12});
      void'(prog.bundle('{m_amov(4, 20, SlotM0), m_mmov(4, 18, SlotM1)}));
      // Bit-reversed walk inside a 1 KiB block
      load_const(18, {16'd0, 16'd64});
      void'(prog.bundle('{m_amov(5, 19, SlotM0), m_mmov(5, 18, SlotM1)}));
      // Linear walk, rebased often
      load_const(18, {16'd0, 16'(vec_bytes / 2)});
      void'(prog.bundle('{m_amov(6, 24, SlotM0), m_mmov(6, 18, SlotM1)}));
      void'(prog.bundle('{m_amov(7, 26, SlotM0), m_mmov(7, 27, SlotM1)}));
      for (int unsigned k = 0; k < 4; k++) void'(prog.bundle('{m_mmov(k, 21, SlotM0)}));

      // Vectors from the thread's data, accumulators and predicates
      for (int unsigned v = 0; v < NumVregs; v += 2)
      void'(prog.bundle(
          '{
              m_mem(MemLdv, v, 0, int'(v * vec_bytes / 2 % 256), SlotM0),
              m_mem(MemLdv, v + 1, 1, int'(v * vec_bytes / 2 % 256), SlotM1)
          }
      ));
      for (int unsigned p = 1; p < NumPregs; p++)
      void'(prog.bundle('{s_cmpi(SopCmplti, p, p, int'(pick(256)) - 128)}));
      for (int unsigned a = 0; a < NumAccs; a += 2)
      void'(prog.bundle(
          '{v_mac(MacMov, a, a, 0, 0, SlotV0), v_mac(MacMov, a + 1, a + 1, 0, 0, SlotV1)}
      ));
      void'(prog.bundle('{v_alu(ValGinit, 0, FirstReserved)}));
      clear_hazards();
      remaining[RegGold] = 3;
      for (int unsigned a = 0; a < NumAccs; a++) remaining[RegAcc+a] = 2;
      for (int unsigned v = 0; v < NumVregs; v++) remaining[RegV+v] = 3;
      linear_uses = 0;
    endfunction

    function automatic void load_const(int unsigned rd, logic [31:0] value);
      prog.load_const(rd, value);
    endfunction

    // One scalar operation
    function automatic bit scalar_op(gj_slot_e slot, ref word_t ops[$], ref int unsigned writes[$],
                                     ref int unsigned lats[$]);
      int d;
      int a;
      int b;
      int unsigned kind = pick(10);
      gj_sop_e alu[] = '{
          SopAdd,
          SopSub,
          SopAnd,
          SopOr,
          SopXor,
          SopShl,
          SopShr,
          SopSra,
          SopMin,
          SopMax
      };
      gj_sop_e imm[] = '{SopAddi, SopAndi, SopOri, SopXori, SopShli, SopShri, SopSrai};
      gj_sop_e cmp[] = '{SopCmpeq, SopCmpne, SopCmplt, SopCmpltu, SopCmple};
      gj_sop_e cmpi[] = '{SopCmpeqi, SopCmpnei, SopCmplti, SopCmpgti};
      a = pick_src(RegR, NumSregs);
      b = pick_src(RegR, NumSregs);
      if (a < 0 || b < 0) return 1'b0;
      if (kind < 2) begin
        d = pick_free(RegP, NumPregs, writes);
        if (d <= 0) return 1'b0;
        if (kind == 0) ops.push_back(guarded(s_cmp(cmp[pick(cmp.size())], d, a, b, slot)));
        else
          ops.push_back(guarded(s_cmpi(cmpi[pick(cmpi.size())], d, a, int'(pick(256)) - 128, slot)
                        ));
        writes.push_back(RegP + d);
        lats.push_back(1);
        return 1'b1;
      end
      d = pick_free(RegR, NumSregs, writes, FirstReserved);
      if (d < 0) return 1'b0;
      case (kind)
        2, 3: ops.push_back(guarded(s_alu(alu[pick(alu.size())], d, a, b, slot)));
        4, 5:
        ops.push_back(guarded(s_alui(imm[pick(imm.size())], d, a, int'(pick(256)) - 128, slot)));
        6: ops.push_back(guarded(s_movi(d, int'(pick(8192)) - 4096, slot)));
        7: ops.push_back(guarded(s_movsh(d, pick(8192), slot)));
        default: ops.push_back(guarded(s_alu(pick(2) ? SopMul : SopMulh, d, a, b, slot)));
      endcase
      writes.push_back(RegR + d);
      lats.push_back(kind >= 8 ? LatMul : LatScalar);
      return 1'b1;
    endfunction

    // One vector MAC operation
    function automatic bit mac_op(gj_slot_e slot, ref word_t ops[$], ref int unsigned writes[$],
                                  ref int unsigned lats[$]);
      int          acc;
      int          va;
      int          vb;
      int          rb;
      int unsigned kind = pick(8);
      gj_macop_e   accumulate     [] = '{MacMac, MacMsu, MacCmac, MacCmsu, MacCmacj};
      gj_macop_e   fresh          [] = '{MacMul, MacCmul, MacCmulj, MacClr, MacMov};
      va = pick_src(RegV, NumVregs);
      vb = pick_src(RegV, NumVregs);
      rb = pick_src(RegR, NumSregs);
      if (va < 0 || vb < 0 || rb < 0) return 1'b0;
      if (kind == 0) begin
        int vd = pick_free(RegV, NumVregs, writes);
        acc = pick_src(RegAcc, NumAccs);
        if (vd < 0 || acc < 0) return 1'b0;
        ops.push_back(guarded(v_rd(vd, acc, pick(40), slot)));
        writes.push_back(RegV + vd);
        lats.push_back(LatMac);
        return 1'b1;
      end
      // Back-to-back accumulation into a busy accumulator is legal
      acc = pick(NumAccs);
      foreach (writes[i]) if (writes[i] == RegAcc + acc) return 1'b0;
      if (kind <= 4 && (free(RegAcc + acc) || chain[acc])) begin
        gj_macop_e opc = accumulate[pick(accumulate.size())];
        if (pick(4) == 0) opc = pick(2) ? MacMacs : MacMsus;
        ops.push_back(guarded(
                      v_mac(opc, acc, va, opc inside {MacMacs, MacMsus} ? rb : vb, pick(2), slot)));
        chain[acc] = 1'b1;
      end else if (free(RegAcc + acc)) begin
        gj_macop_e opc = fresh[pick(fresh.size())];
        if (pick(4) == 0) opc = MacMuls;
        ops.push_back(guarded(v_mac(opc, acc, va, opc == MacMuls ? rb : vb, pick(2), slot)));
        chain[acc] = 1'b0;
      end else begin
        return 1'b0;
      end
      writes.push_back(RegAcc + acc);
      lats.push_back(LatMac);
      return 1'b1;
    endfunction

    // One V2 operation
    function automatic bit valu_op(ref word_t ops[$], ref int unsigned writes[$],
                                   ref int unsigned lats[$]);
      int vd;
      int va;
      int vb;
      int rd;
      int unsigned kind = pick(12);
      gj_valop_e simple[] = '{
          ValAdd,
          ValSub,
          ValAdds,
          ValSubs,
          ValAnd,
          ValOr,
          ValXor,
          ValMin,
          ValMax,
          ValCmpgt,
          ValCmpeq,
          ValSwap,
          ValConj,
          ValSflip
      };
      gj_valop_e shifts[] = '{ValShli, ValSrai, ValSrli};
      va = pick_src(RegV, NumVregs);
      vb = pick_src(RegV, NumVregs);
      if (va < 0 || vb < 0) return 1'b0;
      if (kind == 9 || kind == 10) begin
        rd = pick_free(RegR, NumSregs, writes, FirstReserved);
        if (rd < 0) return 1'b0;
        case (pick(
            3
        ))
          0: ops.push_back(guarded(v_alu(ValRmax, rd, va)));
          1: ops.push_back(guarded(v_alu(ValRargmax, rd, va)));
          default: ops.push_back(guarded(v_alui(ValExt, rd, va, int'(pick(256)) - 128)));
        endcase
        writes.push_back(RegR + rd);
        lats.push_back(LatPermute);
        return 1'b1;
      end
      if (kind == 11) begin
        if (!free(RegGold)) return 1'b0;
        if (pick(4) == 0) begin
          ops.push_back(guarded(v_alu(ValGjmp, 0, FirstReserved + 1)));
          writes.push_back(RegGold);
          lats.push_back(LatGoldJump);
          return 1'b1;
        end
        vd = pick_free(RegV, NumVregs, writes);
        if (vd < 0) return 1'b0;
        ops.push_back(guarded(v_alu(ValGgen, vd, 0)));
        writes.push_back(RegGold);
        lats.push_back(LatScalar);
        writes.push_back(RegV + vd);
        lats.push_back(LatScalar);
        return 1'b1;
      end
      vd = pick_free(RegV, NumVregs, writes);
      if (vd < 0) return 1'b0;
      case (kind)
        0, 1, 2, 3: ops.push_back(guarded(v_alu(simple[pick(simple.size())], vd, va, vb)));
        4: ops.push_back(guarded(v_alui(shifts[pick(shifts.size())], vd, va, pick(16))));
        5: begin
          rd = pick_src(RegR, NumSregs);
          if (rd < 0) return 1'b0;
          ops.push_back(guarded(v_alu(ValSplat, vd, rd)));
        end
        6, 7: ops.push_back(guarded(v_alu(ValShuf, vd, va, vb)));
        default: ops.push_back(guarded(v_alui(ValRot, vd, va, int'(pick(256)) - 128)));
      endcase
      writes.push_back(RegV + vd);
      lats.push_back(kind >= 6 ? LatPermute : LatScalar);
      return 1'b1;
    endfunction

    // One load, store or address operation
    virtual function automatic bit mem_op(gj_slot_e slot, ref word_t ops[$],
                                          ref int unsigned writes[$], ref int unsigned lats[$]);
      int          areg;
      int          reg_num;
      int unsigned kind = pick(10);
      bit          vector = pick(2);
      bit          store = pick(2);
      bit          post = kind >= 6;
      gj_memop_e   opc;
      int unsigned size = pick(3);

      // Rebase the linear walk before it leaves its window
      if (kind == 9 || linear_uses > 6) begin
        if (!free(RegA + 6)) return 1'b0;
        foreach (writes[i]) if (writes[i] == RegA + 6) return 1'b0;
        ops.push_back(m_amov(6, 24 + pick(2), slot));
        writes.push_back(RegA + 6);
        lats.push_back(LatScalar);
        linear_uses = 0;
        return 1'b1;
      end

      areg = post ? 4 + pick(3) : pick(4);
      // The reverse carry reaches bit 0, so the bit-reversed walk only takes bytes
      if (areg == 5) begin
        vector = 1'b0;
        size   = 0;
      end
      if (!free(RegA + areg)) return 1'b0;
      foreach (writes[i]) if (writes[i] == RegA + areg) return 1'b0;
      if (vector) begin
        reg_num = store ? pick_src(RegV, NumVregs) : pick_free(RegV, NumVregs, writes);
        opc = post ? (store ? MemStvp : MemLdvp) : (store ? MemStv : MemLdv);
      end else begin
        reg_num = store ? pick_src(RegR, NumSregs) :
            pick_free(RegR, NumSregs, writes, FirstReserved);
        case (size)
          0:
          opc = post ? (store ? MemStbp : (pick(2) ? MemLdbp : MemLdbup)) :
              (store ? MemStb : (pick(2) ? MemLdb : MemLdbu));
          1:
          opc = post ? (store ? MemSthp : (pick(2) ? MemLdhp : MemLdhup)) :
              (store ? MemSth : (pick(2) ? MemLdh : MemLdhu));
          default: opc = post ? (store ? MemStwp : MemLdwp) : (store ? MemStw : MemLdw);
        endcase
      end
      if (reg_num < 0) return 1'b0;
      if (post) begin
        gj_amode_e mode = areg == 4 ? AmodCircular : areg == 5 ? AmodBitrev : AmodLinear;
        ops.push_back(guarded(m_post(opc, reg_num, areg, mode, slot)));
        writes.push_back(RegA + areg);
        lats.push_back(LatScalar);
        if (areg == 6) linear_uses++;
      end else begin
        ops.push_back(guarded(m_mem(opc, reg_num, areg, int'(pick(128)) - 64, slot)));
      end
      if (!store) begin
        writes.push_back((vector ? RegV : RegR) + reg_num);
        lats.push_back(LatLoad);
      end
      return 1'b1;
    endfunction

    // One bundle of random operations on random slots
    function automatic void random_bundle();
      word_t       ops   [$];
      int unsigned writes[$];
      int unsigned lats  [$];
      if (chance(70)) void'(scalar_op(SlotS0, ops, writes, lats));
      if (chance(40)) void'(scalar_op(SlotS1, ops, writes, lats));
      if (chance(50)) void'(mac_op(SlotV0, ops, writes, lats));
      if (chance(30)) void'(mac_op(SlotV1, ops, writes, lats));
      if (chance(50)) void'(valu_op(ops, writes, lats));
      if (chance(mem_pct)) void'(mem_op(SlotM0, ops, writes, lats));
      if (dual_mem && chance(mem_pct)) void'(mem_op(SlotM1, ops, writes, lats));
      if (chance(5)) begin
        int p = pick_free(RegP, NumPregs, writes);
        int pa = pick_src(RegP, NumPregs);
        int pb = pick_src(RegP, NumPregs);
        if (p > 0 && pa >= 0 && pb >= 0) begin
          gj_cop_e plog[] = '{CopPand, CopPor, CopPxor, CopPandn, CopPnot};
          ops.push_back(guarded(c_plog(plog[pick(plog.size())], p, pa, pb)));
          writes.push_back(RegP + p);
          lats.push_back(LatScalar);
        end
      end
      // Shuffle so that the stop bit lands on any slot
      for (int i = ops.size() - 1; i > 0; i--) begin
        int    j = pick(i + 1);
        word_t w = ops[i];
        ops[i] = ops[j];
        ops[j] = w;
      end
      emit(ops, writes, lats);
    endfunction

    // A guarded forward branch over a short block
    function automatic void branch_block();
      int          saved                        [NumTracked];
      word_t       w;
      int unsigned at;
      int unsigned skip = 1 + pick(3);
      int          p = pick_src(RegP, NumPregs);
      if (p < 0) p = 0;
      at = prog.pc();
      void'(prog.bundle('{guard(c_br(0), p, pick(2))}));
      advance();
      saved = remaining;
      repeat (skip) random_bundle();
      w = prog.words[(at-prog.base)/4];
      w[17:0] = 18'((prog.pc() - at) / 4);
      prog.patch(at, w);
      merge(saved);
      foreach (chain[i]) chain[i] = 1'b0;
    endfunction

    // A short counted loop, drained at both ends
    function automatic void loop_block();
      int unsigned at;
      int unsigned body = 1 + pick(4);
      int unsigned count = pick(4);
      drain();
      at = prog.pc();
      void'(prog.bundle('{c_loopi(0, count, 0)}));
      advance();
      repeat (body) random_bundle();
      drain();
      prog.patch(at, c_loopi(0, count, (prog.pc() - at) / 4) | 32'h8000_0000);
    endfunction

    // Store every register to the dump area, then halt
    function automatic void epilogue();
      drain();
      for (int unsigned r = 0; r < NumSregs; r += 2)
      void'(prog.bundle(
          '{m_mem(MemStw, r, 7, int'(r), SlotM0), m_mem(MemStw, r + 1, 7, int'(r + 1), SlotM1)}
      ));
      void'(prog.bundle('{m_aaddi(7, 7, 64, SlotM0)}));
      void'(prog.bundle('{m_aaddi(7, 7, 64, SlotM0)}));
      for (int unsigned v = 0; v < NumVregs; v++)
      void'(prog.bundle('{m_post(MemStvp, v, 7, AmodLinear, SlotM0)}));

      // Accumulators read out twice, low and high bits
      for (int unsigned a = 0; a < NumAccs; a++)
      void'(prog.bundle('{v_rd(a, a, 0, SlotV0), v_rd(a + 8, a, 24, SlotV1)}));
      void'(prog.bundle('{c_nop()}));
      void'(prog.bundle('{c_nop()}));
      for (int unsigned v = 0; v < NumVregs; v++)
      void'(prog.bundle('{m_post(MemStvp, v, 7, AmodLinear, SlotM0)}));
      void'(prog.bundle('{c_halt()}));
    endfunction

    // Whole program for one thread
    function automatic gj_program build();
      prog = new(code_base);
      prologue();
      for (int unsigned n = 0; n < body_bundles; n++) begin
        if (chance(branch_pct)) branch_block();
        else if (chance(loop_pct)) loop_block();
        else random_bundle();
      end
      epilogue();
      return prog;
    endfunction

    // Bytes the prologue loads vectors from
    function automatic void data_image(output byte unsigned bytes[$]);
      bytes.delete();
      for (int unsigned k = 0; k < data_bytes; k++) bytes.push_back(8'(next()));
    endfunction
  endclass

endpackage
