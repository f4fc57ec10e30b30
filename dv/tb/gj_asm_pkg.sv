// Testbench assembler

package gj_asm_pkg;
  import gj_pkg::*;

  typedef logic [31:0] word_t;
  typedef logic [PacketBits-1:0] packet_t;

  // Raw formats
  function automatic word_t op_r(gj_slot_e slot, logic [5:0] opc, int unsigned d, int unsigned a,
                                 int unsigned b, int unsigned c = 0);
    gj_insn_t insn;
    insn      = '0;
    insn.slot = slot;
    insn.opc  = opc;
    insn.d    = 5'(d);
    insn.a    = 5'(a);
    insn.b    = 5'(b);
    insn.c    = 3'(c);
    return word_t'(insn);
  endfunction

  function automatic word_t op_i(gj_slot_e slot, logic [5:0] opc, int unsigned d, int unsigned a,
                                 int imm8);
    word_t w;
    w      = op_r(slot, opc, d, a, 0, 0);
    w[7:0] = 8'(imm8);
    return w;
  endfunction

  function automatic word_t op_l(gj_slot_e slot, logic [5:0] opc, int unsigned d, int imm13);
    word_t w;
    w       = op_r(slot, opc, d, 0, 0, 0);
    w[12:0] = 13'(imm13);
    return w;
  endfunction

  function automatic word_t op_b(gj_slot_e slot, logic [5:0] opc, int imm18);
    word_t w;
    w       = op_r(slot, opc, 0, 0, 0, 0);
    w[17:0] = 18'(imm18);
    return w;
  endfunction

  // Set the guard of an operation
  function automatic word_t guard(word_t w, int unsigned pred, bit negate = 1'b0);
    w[26:24] = 3'(pred);
    w[27]    = negate;
    return w;
  endfunction

  function automatic word_t on_slot(word_t w, gj_slot_e slot);
    w[30:28] = slot;
    return w;
  endfunction

  // Scalar slots
  function automatic word_t s_alu(gj_sop_e opc, int unsigned rd, int unsigned ra, int unsigned rb,
                                  gj_slot_e slot = SlotS0);
    return op_r(slot, opc, rd, ra, rb);
  endfunction

  function automatic word_t s_alui(gj_sop_e opc, int unsigned rd, int unsigned ra, int imm8,
                                   gj_slot_e slot = SlotS0);
    return op_i(slot, opc, rd, ra, imm8);
  endfunction

  function automatic word_t s_movi(int unsigned rd, int imm13, gj_slot_e slot = SlotS0);
    return op_l(slot, SopMovi, rd, imm13);
  endfunction

  function automatic word_t s_movsh(int unsigned rd, int imm13, gj_slot_e slot = SlotS0);
    return op_l(slot, SopMovsh, rd, imm13);
  endfunction

  function automatic word_t s_cmp(gj_sop_e opc, int unsigned pd, int unsigned ra, int unsigned rb,
                                  gj_slot_e slot = SlotS0);
    return op_r(slot, opc, pd, ra, rb);
  endfunction

  function automatic word_t s_cmpi(gj_sop_e opc, int unsigned pd, int unsigned ra, int imm8,
                                   gj_slot_e slot = SlotS0);
    return op_i(slot, opc, pd, ra, imm8);
  endfunction

  // Control slot
  function automatic word_t c_nop();
    return op_r(SlotC, CopNop, 0, 0, 0);
  endfunction

  function automatic word_t c_br(int words);
    return op_b(SlotC, CopBr, words);
  endfunction

  function automatic word_t c_brl(int words);
    return op_b(SlotC, CopBrl, words);
  endfunction

  function automatic word_t c_jr(int unsigned ra);
    return op_r(SlotC, CopJr, 0, ra, 0);
  endfunction

  function automatic word_t c_loop(int unsigned level, int unsigned ra, int unsigned end_words);
    word_t w;
    w        = op_r(SlotC, CopLoop, 0, 0, 0);
    w[17:16] = 2'(level);
    w[15:11] = 5'(ra);
    w[10:0]  = 11'(end_words);
    return w;
  endfunction

  function automatic word_t c_loopi(int unsigned level, int unsigned count, int unsigned end_words);
    word_t w;
    w        = op_r(SlotC, CopLoopi, 0, 0, 0);
    w[17:16] = 2'(level);
    w[15:8]  = 8'(count);
    w[7:0]   = 8'(end_words);
    return w;
  endfunction

  function automatic word_t c_plog(gj_cop_e opc, int unsigned pd, int unsigned pa,
                                   int unsigned pb = 0);
    return op_r(SlotC, opc, pd, pa, pb);
  endfunction

  function automatic word_t c_mfcr(int unsigned rd, int unsigned crn);
    return op_i(SlotC, CopMfcr, rd, 0, crn);
  endfunction

  function automatic word_t c_mtcr(int unsigned ra, int unsigned crn);
    return op_i(SlotC, CopMtcr, 0, ra, crn);
  endfunction

  function automatic word_t c_imm(gj_cop_e opc, int unsigned value);
    return op_i(SlotC, opc, 0, 0, value);
  endfunction

  function automatic word_t c_halt();
    return op_r(SlotC, CopHalt, 0, 0, 0);
  endfunction

  // Vector MAC slots
  function automatic word_t v_mac(gj_macop_e opc, int unsigned acc, int unsigned va,
                                  int unsigned vb, int unsigned half = 0, gj_slot_e slot = SlotV0);
    return op_r(slot, opc, acc, va, vb, half);
  endfunction

  function automatic word_t v_rd(int unsigned vd, int unsigned acc, int unsigned shift,
                                 gj_slot_e slot = SlotV0);
    return op_i(slot, MacRd, vd, acc, shift);
  endfunction

  // Vector ALU slot
  function automatic word_t v_alu(gj_valop_e opc, int unsigned vd, int unsigned va,
                                  int unsigned vb = 0);
    return op_r(SlotV2, opc, vd, va, vb);
  endfunction

  function automatic word_t v_alui(gj_valop_e opc, int unsigned vd, int unsigned va, int imm8);
    return op_i(SlotV2, opc, vd, va, imm8);
  endfunction

  // Load-store slots
  function automatic word_t m_mem(gj_memop_e opc, int unsigned reg_num, int unsigned areg, int imm8,
                                  gj_slot_e slot = SlotM0);
    return op_i(slot, opc, reg_num, areg, imm8);
  endfunction

  function automatic word_t m_post(gj_memop_e opc, int unsigned reg_num, int unsigned areg,
                                   gj_amode_e mode, gj_slot_e slot = SlotM0);
    return op_r(slot, opc, reg_num, areg, 0, mode);
  endfunction

  function automatic word_t m_amov(int unsigned ad, int unsigned ra, gj_slot_e slot = SlotM0);
    return op_r(slot, MemAmov, ad, ra, 0);
  endfunction

  function automatic word_t m_mmov(int unsigned md, int unsigned ra, gj_slot_e slot = SlotM0);
    return op_r(slot, MemMmov, md, ra, 0);
  endfunction

  function automatic word_t m_aaddi(int unsigned ad, int unsigned aa, int imm8,
                                    gj_slot_e slot = SlotM0);
    return op_i(slot, MemAaddi, ad, aa, imm8);
  endfunction

  function automatic word_t m_aadd(int unsigned ad, int unsigned aa, int unsigned rb,
                                   gj_slot_e slot = SlotM0);
    return op_r(slot, MemAadd, ad, aa, rb);
  endfunction

  // Program under construction, one word per entry from byte address base
  class gj_program;
    word_t       words[$];
    int unsigned base;

    function new(int unsigned base = 0);
      this.base = base;
    endfunction

    function int unsigned pc();
      return base + 4 * words.size();
    endfunction

    // Append one bundle and return its PC. The stop bit goes on the last operation.
    function int unsigned bundle(word_t ops[$]);
      int unsigned at;
      at = pc();
      if (ops.size() == 0) ops.push_back(c_nop());
      foreach (ops[i]) begin
        word_t w = ops[i];
        w[31] = (i == ops.size() - 1);
        words.push_back(w);
      end
      return at;
    endfunction

    // Overwrite one word, to patch a branch or loop offset
    function void patch(int unsigned at, word_t w);
      words[(at-base)/4] = w;
    endfunction

    // Set 32-bit scalar register rd in three bundles
    function void load_const(int unsigned rd, logic [31:0] value, gj_slot_e slot = SlotS0);
      void'(bundle('{s_movi(rd, int'({{7{value[31]}}, value[31:26]}), slot)}));
      void'(bundle('{s_movsh(rd, int'(value[25:13]), slot)}));
      void'(bundle('{s_movsh(rd, int'(value[12:0]), slot)}));
    endfunction

    // Pack into fetch packets starting at the packet that holds base
    function void pack(output packet_t packets[$]);
      int unsigned first;
      int unsigned count;
      packets.delete();
      first = base % 32 / 4;
      count = (first + words.size() + PacketOps - 1) / PacketOps;
      for (int unsigned p = 0; p < count; p++) begin
        packet_t pk = '0;
        for (int unsigned k = 0; k < PacketOps; k++) begin
          int idx = int'(p * PacketOps + k) - int'(first);
          if (idx >= 0 && idx < words.size()) pk[32*k+:32] = words[idx];
        end
        packets.push_back(pk);
      end
    endfunction
  endclass

endpackage
