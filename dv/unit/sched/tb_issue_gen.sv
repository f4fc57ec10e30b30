// Bundle generator and reference tables for the issue testbench

package tb_issue_gen_pkg;
  import gj_pkg::*;

  // The larger functions are marked no_inline_task, because Verilator otherwise copies each
  // one into every place it is called and the generated C++ grows past a gigabyte

  // Register files of the reference scoreboard
  localparam int FileS = 0;
  localparam int FileP = 1;
  localparam int FileA = 2;
  localparam int FileM = 3;
  localparam int FileV = 4;
  localparam int FileAcc = 5;
  localparam int FileGold = 6;
  localparam int NumKeys = 7 * 64;

  localparam int MaxSrc = 8;
  localparam int MaxDst = 2;

  // Largest VRD shift of the ISA
  localparam int VrdShiftMax = 39;

  // Generation styles
  typedef enum int {
    StyleRandom,
    StyleHonor,
    StyleFull
  } style_e;

  // Kinds of illegal bundle
  typedef enum int {
    BadSlotTwice,
    BadWriteTwice,
    BadPostUpdate,
    BadGoldTwice,
    BadUndefined,
    BadVregRange,
    BadAccRange,
    BadAregRange,
    BadPredRange,
    BadNoStop,
    BadLoopLevel,
    BadMode,
    BadVrdShift,
    BadKinds
  } bad_e;

  typedef struct {
    logic [31:0] word;
    gj_op_t      expect_op;
    int          num_src;
    int          src[MaxSrc];
    bit          late[MaxSrc];
    int          num_dst;
    int          dst[MaxDst];
    int          lat[MaxDst];
    bit          load[MaxDst];
    int          conflict[MaxDst];
    int          num_conflict;
    bit          mem;
    bit          is_load;
    bit          load_vector;
    int          load_dest;
    bit          ctl;
  } tb_op_t;

  typedef struct {
    int            seq;
    int            thread;
    logic [15:0]   pc;
    int            num_ops;
    tb_op_t        ops[8];
    bit            illegal;
    gj_fault_e     fe_fault;
    gj_fe_bundle_t fe;
  } tb_bundle_t;

  function automatic int key(int file, int idx);
    return file * 64 + idx;
  endfunction

  function automatic int pick(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [31:0] sext8(logic [7:0] value);
    return {{24{value[7]}}, value};
  endfunction

  // Encode one operation word
  function automatic logic [31:0] encode(int slot, int opc, int d, int a, int b, int c);
    logic [31:0] word;
    word        = '0;
    word[30:28] = 3'(slot);
    word[23:18] = 6'(opc);
    word[17:13] = 5'(d);
    word[12:8]  = 5'(a);
    word[7:3]   = 5'(b);
    word[2:0]   = 3'(c);
    return word;
  endfunction

  // Fill the expected decode from the word's raw fields
  function automatic void start_op(ref tb_op_t op, input logic [31:0] word);
    /*verilator no_inline_task*/
    op                    = '{default: 0};
    op.word               = word;
    op.expect_op          = '0;
    op.expect_op.valid    = 1'b1;
    op.expect_op.enc_slot = gj_slot_e'(word[30:28]);
    op.expect_op.gneg     = word[27];
    op.expect_op.gpred    = word[26:24];
    op.expect_op.opc      = word[23:18];
    op.expect_op.d        = word[17:13];
    op.expect_op.a        = word[12:8];
    op.expect_op.b        = word[7:3];
    op.expect_op.c        = word[2:0];
  endfunction

  function automatic void add_src(ref tb_op_t op, input int file, input int idx, input bit late);
    if (file == FileP && idx == 0) return;
    op.src[op.num_src]  = key(file, idx);
    op.late[op.num_src] = late;
    op.num_src++;
  endfunction

  function automatic void add_dst(ref tb_op_t op, input int file, input int idx, input int lat,
                                  input bit load);
    op.conflict[op.num_conflict] = key(file, idx);
    op.num_conflict++;
    if (file == FileP && idx == 0) return;
    op.dst[op.num_dst]  = key(file, idx);
    op.lat[op.num_dst]  = lat;
    op.load[op.num_dst] = load;
    op.num_dst++;
  endfunction

  function automatic void use_sa(ref tb_op_t op, input int idx);
    op.expect_op.sa_en = 1'b1;
    op.expect_op.sa    = 5'(idx);
    add_src(op, FileS, idx, 0);
  endfunction

  function automatic void use_sb(ref tb_op_t op, input int idx);
    op.expect_op.sb_en = 1'b1;
    op.expect_op.sb    = 5'(idx);
    add_src(op, FileS, idx, 0);
  endfunction

  function automatic void use_va(ref tb_op_t op, input int idx);
    op.expect_op.va_en = 1'b1;
    op.expect_op.va    = 4'(idx);
    add_src(op, FileV, idx, 0);
  endfunction

  function automatic void use_vb(ref tb_op_t op, input int idx);
    op.expect_op.vb_en = 1'b1;
    op.expect_op.vb    = 4'(idx);
    add_src(op, FileV, idx, 0);
  endfunction

  // Register pools, narrow enough to make hazards common
  int sreg_top = 7;
  int vreg_top = 5;
  int small_top = 3;

  // Percent of bundles that fill both M slots with accesses
  int mem_bias = 0;

  function automatic int rs();
    return pick(0, sreg_top);
  endfunction

  function automatic int rv();
    return pick(0, vreg_top);
  endfunction

  function automatic int r8();
    return pick(0, small_top);
  endfunction

  // Make one legal operation for a slot
  function automatic tb_op_t make_op(int slot, bit allow_ctl, bit allow_gold);
    /*verilator no_inline_task*/
    tb_op_t op;
    int     kind;
    int     d;
    int     a;
    int     b;
    int     c;
    int     opc;
    int     imm;
    c = pick(0, 7);
    unique case (slot)
      SlotS0, SlotS1: begin
        kind = pick(0, 7);
        d    = rs();
        a    = rs();
        b    = rs();
        unique case (kind)
          0: begin
            opc = pick(1, 10);
            start_op(op, encode(slot, opc, d, a, b, c));
            use_sa(op, a);
            use_sb(op, b);
            add_dst(op, FileS, d, 1, 0);
          end
          1: begin
            opc = chance(50) ? SopMul : SopMulh;
            start_op(op, encode(slot, opc, d, a, b, c));
            use_sa(op, a);
            use_sb(op, b);
            add_dst(op, FileS, d, 2, 0);
          end
          2: begin
            opc = pick(SopAddi, SopSrai);
            imm = pick(0, 255);
            start_op(op, encode(slot, opc, d, a, imm >> 3, imm));
            use_sa(op, a);
            op.expect_op.imm = sext8(8'(imm));
            add_dst(op, FileS, d, 1, 0);
          end
          3: begin
            imm = pick(0, 8191);
            start_op(op, encode(slot, SopMovi, d, imm >> 8, imm >> 3, imm));
            op.expect_op.imm = {{19{imm[12]}}, 13'(imm)};
            add_dst(op, FileS, d, 1, 0);
          end
          4: begin
            imm = pick(0, 8191);
            start_op(op, encode(slot, SopMovsh, d, imm >> 8, imm >> 3, imm));
            op.expect_op.imm = {19'd0, 13'(imm)};
            use_sa(op, d);
            add_dst(op, FileS, d, 1, 0);
          end
          5: begin
            opc = pick(SopCmpeq, SopCmple);
            d   = pick(0, 7);
            start_op(op, encode(slot, opc, d, a, b, c));
            use_sa(op, a);
            use_sb(op, b);
            add_dst(op, FileP, d, 1, 0);
          end
          6: begin
            opc = pick(SopCmpeqi, SopCmpgti);
            d   = pick(0, 7);
            imm = pick(0, 255);
            start_op(op, encode(slot, opc, d, a, imm >> 3, imm));
            use_sa(op, a);
            op.expect_op.imm = sext8(8'(imm));
            add_dst(op, FileP, d, 1, 0);
          end
          default: start_op(op, encode(slot, SopNop, d, a, b, c));
        endcase
      end

      SlotC: begin
        kind = allow_ctl ? pick(0, 14) : pick(0, 4);
        d    = rs();
        a    = rs();
        b    = rs();
        unique case (kind)
          0: begin
            opc = pick(CopPand, CopPandn);
            d   = pick(0, 7);
            a   = pick(0, 7);
            b   = pick(0, 7);
            start_op(op, encode(slot, opc, d, a, b, c));
            add_src(op, FileP, a, 0);
            add_src(op, FileP, b, 0);
            add_dst(op, FileP, d, 1, 0);
          end
          1: begin
            d = pick(0, 7);
            a = pick(0, 7);
            start_op(op, encode(slot, CopPnot, d, a, b, c));
            add_src(op, FileP, a, 0);
            add_dst(op, FileP, d, 1, 0);
          end
          2: begin
            imm = (allow_gold && chance(30)) ? pick(CrGoldX1, CrGoldX2) : pick(0, 255);
            start_op(op, encode(slot, CopMfcr, d, a, imm >> 3, imm));
            op.expect_op.imm = 32'(imm);
            if (imm == CrGoldX1 || imm == CrGoldX2) add_src(op, FileGold, 0, 0);
            add_dst(op, FileS, d, 1, 0);
          end
          3, 4: start_op(op, encode(slot, CopNop, d, a, b, c));
          5: begin
            imm = pick(0, 262143);
            opc = chance(50) ? CopBr : CopBrl;
            start_op(op, encode(slot, opc, imm >> 13, imm >> 8, imm >> 3, imm));
            op.expect_op.imm = {{14{imm[17]}}, 18'(imm)};
            op.ctl = 1'b1;
            if (opc == CopBrl) add_dst(op, FileS, 31, 1, 0);
          end
          6: begin
            start_op(op, encode(slot, CopJr, d, a, b, c));
            use_sa(op, a);
            op.ctl = 1'b1;
          end
          7: begin
            imm = pick(0, 2047);
            d   = (pick(0, 2) << 3) | (rs() & 7);
            a   = ((rs() & 3) << 3) | ((imm >> 8) & 7);
            start_op(op, encode(slot, CopLoop, d, a, imm >> 3, imm));
            op.expect_op.imm = 32'(imm);
            use_sa(op, ((d & 7) << 2) | (a >> 3));
            op.ctl = 1'b1;
          end
          8: begin
            imm = pick(0, 65535);
            d   = (pick(0, 2) << 3) | ((imm >> 13) & 7);
            start_op(op, encode(slot, CopLoopi, d, imm >> 8, imm >> 3, imm));
            op.expect_op.imm = {16'd0, op.word[15:0]};
            op.ctl = 1'b1;
          end
          9: begin
            imm = (allow_gold && chance(30)) ? pick(CrGoldX1, CrGoldX2) : pick(0, 255);
            start_op(op, encode(slot, CopMtcr, d, a, imm >> 3, imm));
            op.expect_op.imm = 32'(imm);
            use_sa(op, a);
            op.ctl = 1'b1;
            if (imm == CrGoldX1 || imm == CrGoldX2) add_dst(op, FileGold, 0, 1, 0);
          end
          10, 11: begin
            opc = pick(CopSemtake, CopEvent);
            imm = pick(0, 255);
            start_op(op, encode(slot, opc, d, a, imm >> 3, imm));
            op.expect_op.imm = 32'(imm);
            op.ctl = 1'b1;
          end
          default: begin
            opc = chance(34) ? CopRti : (chance(50) ? CopWait : CopHalt);
            start_op(op, encode(slot, opc, d, a, b, c));
            op.ctl = 1'b1;
          end
        endcase
      end

      SlotV0, SlotV1: begin
        kind = pick(0, 7);
        d    = r8();
        a    = rv();
        b    = rv();
        unique case (kind)
          0, 1: begin
            opc = chance(40) ? pick(MacMul, MacMsu) : pick(MacCmul, MacCmulj);
            start_op(op, encode(slot, opc, d, a, b, c));
            use_va(op, a);
            use_vb(op, b);
            if (opc inside {MacMac, MacMsu, MacCmac, MacCmsu, MacCmacj}) add_src(op, FileAcc, d, 1);
            add_dst(op, FileAcc, d, 3, 0);
          end
          2: begin
            opc = pick(MacMuls, MacMsus);
            b   = rs();
            start_op(op, encode(slot, opc, d, a, b, c));
            use_va(op, a);
            use_sb(op, b);
            if (opc != MacMuls) add_src(op, FileAcc, d, 1);
            add_dst(op, FileAcc, d, 3, 0);
          end
          3, 4: begin
            d   = rv();
            a   = r8();
            imm = pick(0, VrdShiftMax);
            start_op(op, encode(slot, MacRd, d, a, imm >> 3, imm));
            op.expect_op.imm = 32'(imm);
            add_src(op, FileAcc, a, 1);
            add_dst(op, FileV, d, 3, 0);
          end
          5: begin
            start_op(op, encode(slot, MacClr, d, a, b, c));
            add_dst(op, FileAcc, d, 3, 0);
          end
          6: begin
            start_op(op, encode(slot, MacMov, d, a, b, c));
            use_va(op, a);
            add_dst(op, FileAcc, d, 3, 0);
          end
          default: start_op(op, encode(slot, MacNop, d, a, b, c));
        endcase
      end

      SlotV2: begin
        kind = allow_gold ? pick(0, 10) : pick(0, 7);
        d    = rv();
        a    = rv();
        b    = rv();
        unique case (kind)
          0: begin
            opc = chance(80) ? pick(ValAdd, ValMax) : (chance(50) ? ValCmpgt : ValSflip);
            start_op(op, encode(slot, opc, d, a, b, c));
            use_va(op, a);
            use_vb(op, b);
            add_dst(op, FileV, d, 1, 0);
          end
          1: begin
            opc = pick(ValShli, ValSrli);
            imm = pick(0, 255);
            start_op(op, encode(slot, opc, d, a, imm >> 3, imm));
            op.expect_op.imm = sext8(8'(imm));
            use_va(op, a);
            add_dst(op, FileV, d, 1, 0);
          end
          2: begin
            a = rs();
            start_op(op, encode(slot, ValSplat, d, a, b, c));
            use_sa(op, a);
            add_dst(op, FileV, d, 1, 0);
          end
          3: begin
            start_op(op, encode(slot, chance(50) ? ValSwap : ValConj, d, a, b, c));
            use_va(op, a);
            add_dst(op, FileV, d, 1, 0);
          end
          4: begin
            start_op(op, encode(slot, ValShuf, d, a, b, c));
            use_va(op, a);
            use_vb(op, b);
            add_dst(op, FileV, d, 2, 0);
          end
          5: begin
            imm = pick(0, 255);
            start_op(op, encode(slot, ValRot, d, a, imm >> 3, imm));
            op.expect_op.imm = sext8(8'(imm));
            use_va(op, a);
            add_dst(op, FileV, d, 2, 0);
          end
          6: begin
            d   = rs();
            opc = pick(ValRmax, ValExt);
            imm = pick(0, 255);
            if (opc == ValExt) begin
              start_op(op, encode(slot, opc, d, a, imm >> 3, imm));
              op.expect_op.imm = sext8(8'(imm));
            end else begin
              start_op(op, encode(slot, opc, d, a, b, c));
            end
            use_va(op, a);
            add_dst(op, FileS, d, 2, 0);
          end
          8: begin
            start_op(op, encode(slot, ValGgen, d, a, b, c));
            add_src(op, FileGold, 0, 0);
            add_dst(op, FileV, d, 1, 0);
            add_dst(op, FileGold, 0, 1, 0);
          end
          9, 10: begin
            a   = rs();
            opc = chance(50) ? ValGinit : ValGjmp;
            start_op(op, encode(slot, opc, d, a, b, c));
            use_sa(op, a);
            if (opc == ValGjmp) add_src(op, FileGold, 0, 0);
            add_dst(op, FileGold, 0, 4, 0);
          end
          default: start_op(op, encode(slot, ValNop, d, a, b, c));
        endcase
      end

      default: begin
        kind = chance(mem_bias) ? pick(0, 5) : pick(0, 10);
        a    = r8();
        c    = pick(0, 2) | (pick(0, 1) << 2);
        unique case (kind)
          0: begin
            d   = rv();
            imm = pick(0, 255);
            start_op(op, encode(slot, MemLdv, d, a, imm >> 3, imm));
            op.expect_op.imm = sext8(8'(imm));
            add_src(op, FileA, a, 0);
            add_dst(op, FileV, d, 4, 1);
            op.load_vector = 1'b1;
          end
          1: begin
            d = rv();
            start_op(op, encode(slot, MemLdvp, d, a, rs(), c));
            add_src(op, FileA, a, 0);
            add_src(op, FileM, a, 0);
            add_dst(op, FileV, d, 4, 1);
            add_dst(op, FileA, a, 1, 0);
            op.load_vector = 1'b1;
          end
          2: begin
            d   = rv();
            imm = pick(0, 255);
            opc = chance(50) ? MemStv : MemStvp;
            if (opc == MemStv) begin
              start_op(op, encode(slot, opc, d, a, imm >> 3, imm));
              op.expect_op.imm = sext8(8'(imm));
            end else begin
              start_op(op, encode(slot, opc, d, a, rs(), c));
              add_src(op, FileM, a, 0);
              add_dst(op, FileA, a, 1, 0);
            end
            use_va(op, d);
            add_src(op, FileA, a, 0);
          end
          3: begin
            d   = rs();
            opc = pick(MemLdw, MemLdbu);
            imm = pick(0, 255);
            start_op(op, encode(slot, opc, d, a, imm >> 3, imm));
            op.expect_op.imm = sext8(8'(imm));
            add_src(op, FileA, a, 0);
            add_dst(op, FileS, d, 4, 1);
          end
          4: begin
            d   = rs();
            opc = pick(MemLdwp, MemLdbup);
            start_op(op, encode(slot, opc, d, a, rs(), c));
            add_src(op, FileA, a, 0);
            add_src(op, FileM, a, 0);
            add_dst(op, FileS, d, 4, 1);
            add_dst(op, FileA, a, 1, 0);
          end
          5: begin
            d   = rs();
            imm = pick(0, 255);
            opc = chance(50) ? pick(MemStw, MemStb) : pick(MemStwp, MemStbp);
            if (opc <= MemStb) begin
              start_op(op, encode(slot, opc, d, a, imm >> 3, imm));
              op.expect_op.imm = sext8(8'(imm));
            end else begin
              start_op(op, encode(slot, opc, d, a, rs(), c));
              add_src(op, FileM, a, 0);
              add_dst(op, FileA, a, 1, 0);
            end
            use_sb(op, d);
            add_src(op, FileA, a, 0);
          end
          6: begin
            d = r8();
            a = rs();
            start_op(op, encode(slot, chance(50) ? MemAmov : MemMmov, d, a, rs(), c));
            use_sa(op, a);
            add_dst(op, (op.word[23:18] == MemAmov) ? FileA : FileM, d, 1, 0);
          end
          7: begin
            d   = r8();
            imm = pick(0, 255);
            start_op(op, encode(slot, MemAaddi, d, a, imm >> 3, imm));
            op.expect_op.imm = sext8(8'(imm));
            add_src(op, FileA, a, 0);
            add_dst(op, FileA, d, 1, 0);
          end
          8: begin
            d = r8();
            b = rs();
            start_op(op, encode(slot, MemAadd, d, a, b, c));
            add_src(op, FileA, a, 0);
            use_sb(op, b);
            add_dst(op, FileA, d, 1, 0);
          end
          default: start_op(op, encode(slot, MemNop, rs(), a, rs(), c));
        endcase
        if (kind <= 5) op.mem = 1'b1;
        if (kind inside {0, 1, 3, 4}) begin
          op.is_load   = 1'b1;
          op.load_dest = op.word[17:13];
        end
      end
    endcase

    // Add a guard now and then
    if (chance(25)) begin
      op.word[26:24]     = 3'(pick(1, 7));
      op.word[27]        = 1'(pick(0, 1));
      op.expect_op.gpred = op.word[26:24];
      op.expect_op.gneg  = op.word[27];
      add_src(op, FileP, op.word[26:24], 0);
    end
    return op;
  endfunction

  // Check that a new operation writes nothing an earlier one writes
  function automatic bit clashes(const ref tb_bundle_t bundle, input tb_op_t op);
    /*verilator no_inline_task*/
    for (int i = 0; i < bundle.num_ops; i++) begin
      for (int j = 0; j < bundle.ops[i].num_conflict; j++) begin
        for (int k = 0; k < op.num_conflict; k++) begin
          if (bundle.ops[i].conflict[j] == op.conflict[k]) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Pack the words into the front-end record
  function automatic void finish(ref tb_bundle_t bundle, input bit set_stop);
    /*verilator no_inline_task*/
    bundle.fe         = '0;
    bundle.fe.valid   = 1'b1;
    bundle.fe.pc      = bundle.pc;
    bundle.fe.next_pc = bundle.pc + 16'(4 * bundle.num_ops);
    bundle.fe.num_ops = 4'(bundle.num_ops);
    bundle.fe.fault   = bundle.fe_fault;
    for (int i = 0; i < bundle.num_ops; i++) begin
      bundle.ops[i].word[31] = set_stop && (i == bundle.num_ops - 1);
      bundle.fe.ops[i]       = bundle.ops[i].word;
    end
  endfunction

  // Shuffle the encoded order of the operations
  function automatic void shuffle_ops(ref tb_bundle_t bundle);
    /*verilator no_inline_task*/
    for (int i = bundle.num_ops - 1; i > 0; i--) begin
      int     j;
      tb_op_t keep;
      j             = pick(0, i);
      keep          = bundle.ops[i];
      bundle.ops[i] = bundle.ops[j];
      bundle.ops[j] = keep;
    end
  endfunction

  // Make a legal bundle on a random set of slots
  function automatic tb_bundle_t make_bundle(int thread, logic [15:0] pc, int slots_wanted,
                                             bit allow_ctl, bit allow_gold);
    /*verilator no_inline_task*/
    tb_bundle_t bundle;
    int         order  [8];
    bundle = '{default: 0};
    bundle.thread = thread;
    bundle.pc = pc;
    bundle.fe_fault = FaultNone;
    for (int s = 0; s < 8; s++) order[s] = s;
    order.shuffle();
    if (chance(mem_bias)) begin
      for (int k = 0; k < 8; k++) begin
        if (order[k] == SlotM0) begin
          order[k] = order[0];
          order[0] = SlotM0;
        end
      end
      for (int k = 0; k < 8; k++) begin
        if (order[k] == SlotM1) begin
          order[k] = order[1];
          order[1] = SlotM1;
        end
      end
      if (slots_wanted < 2) slots_wanted = 2;
    end
    for (int k = 0; k < slots_wanted; k++) begin
      tb_op_t op;
      int     tries;
      tries = 0;
      do begin
        op = make_op(order[k], allow_ctl && chance(30), allow_gold);
        tries++;
      end while (clashes(
          bundle, op
      ) && tries < 20);
      if (clashes(bundle, op)) continue;
      bundle.ops[bundle.num_ops] = op;
      bundle.num_ops++;
    end
    shuffle_ops(bundle);
    finish(bundle, 1'b1);
    return bundle;
  endfunction

  // Make a VRD V1, ACC1 with the given shift beside a MOVI R5, 99
  function automatic tb_bundle_t make_vrd(int thread, logic [15:0] pc, int slot, int shift);
    /*verilator no_inline_task*/
    tb_bundle_t bundle;
    tb_op_t     op;
    bundle = '{default: 0};
    bundle.thread = thread;
    bundle.pc = pc;
    bundle.fe_fault = FaultNone;
    bundle.illegal = shift > VrdShiftMax;
    start_op(op, encode(slot, MacRd, 1, 1, shift >> 3, shift));
    op.expect_op.imm = 32'(shift);
    add_src(op, FileAcc, 1, 1);
    add_dst(op, FileV, 1, 3, 0);
    bundle.ops[0] = op;
    start_op(op, encode(SlotS0, SopMovi, 5, 0, 99 >> 3, 99));
    op.expect_op.imm = 32'd99;
    add_dst(op, FileS, 5, 1, 0);
    bundle.ops[1]  = op;
    bundle.num_ops = 2;
    finish(bundle, 1'b1);
    return bundle;
  endfunction

  // Make an illegal bundle of one kind
  function automatic tb_bundle_t make_bad(int thread, logic [15:0] pc, bad_e kind);
    /*verilator no_inline_task*/
    tb_bundle_t bundle;
    tb_op_t     op;
    bit         set_stop;
    bundle = make_bundle(thread, pc, pick(1, 4), 1'b0, 1'b0);
    bundle.illegal = 1'b1;
    set_stop = 1'b1;
    if (bundle.num_ops > 6) bundle.num_ops = 6;
    unique case (kind)
      BadSlotTwice: begin
        bundle.ops[bundle.num_ops] = make_op(bundle.ops[0].word[30:28], 1'b0, 1'b0);
        bundle.num_ops++;
      end
      BadWriteTwice: begin
        unique case (pick(
            0, 4
        ))
          0: begin
            start_op(op, encode(SlotS0, SopAdd, 9, 1, 2, 0));
            bundle.ops[0] = op;
            start_op(op, encode(SlotS1, SopMovi, 9, 0, 0, 0));
            bundle.ops[1] = op;
          end
          1: begin
            start_op(op, encode(SlotV2, ValAdd, 3, 1, 2, 0));
            bundle.ops[0] = op;
            start_op(op, encode(SlotM0, MemLdv, 3, 0, 0, 0));
            bundle.ops[1] = op;
          end
          2: begin
            start_op(op, encode(SlotV0, MacMul, 2, 1, 2, 0));
            bundle.ops[0] = op;
            start_op(op, encode(SlotV1, MacClr, 2, 0, 0, 0));
            bundle.ops[1] = op;
          end
          3: begin
            start_op(op, encode(SlotS0, SopCmpeq, 2, 1, 2, 0));
            bundle.ops[0] = op;
            start_op(op, encode(SlotC, CopPand, 2, 1, 3, 0));
            bundle.ops[1] = op;
          end
          default: begin
            start_op(op, encode(SlotS0, SopCmpeq, 0, 1, 2, 0));
            bundle.ops[0] = op;
            start_op(op, encode(SlotS1, SopCmpne, 0, 3, 4, 0));
            bundle.ops[1] = op;
          end
        endcase
        bundle.num_ops = 2;
      end
      BadPostUpdate: begin
        start_op(op, encode(SlotM0, MemLdwp, 4, 2, 0, 0));
        bundle.ops[0] = op;
        start_op(op, encode(SlotM1, MemAmov, 2, 5, 0, 0));
        bundle.ops[1]  = op;
        bundle.num_ops = 2;
      end
      BadGoldTwice: begin
        start_op(op, encode(SlotV2, ValGinit, 0, 3, 0, 0));
        bundle.ops[0] = op;
        start_op(op, encode(SlotC, CopMtcr, 0, 4, CrGoldX2 >> 3, CrGoldX2));
        bundle.ops[1]  = op;
        bundle.num_ops = 2;
      end
      BadUndefined: begin
        int slot;
        int opc;
        slot = pick(0, 7);
        unique case (slot)
          SlotS0, SlotS1: opc = chance(50) ? 6'h0b : pick(6'h2c, 6'h3f);
          SlotC: opc = pick(6'h14, 6'h3f);
          SlotV0, SlotV1: opc = chance(50) ? 6'h07 : pick(6'h13, 6'h3f);
          SlotV2: opc = chance(50) ? pick(6'h13, 6'h17) : pick(6'h23, 6'h3f);
          default: opc = chance(50) ? pick(6'h05, 6'h07) : pick(6'h1c, 6'h3f);
        endcase
        start_op(op, encode(slot, opc, 0, 0, 0, 0));
        bundle.ops[0]  = op;
        bundle.num_ops = 1;
      end
      BadVregRange: begin
        start_op(op, encode(SlotV2, ValAdd, pick(16, 31), 1, 2, 0));
        bundle.ops[0]  = op;
        bundle.num_ops = 1;
      end
      BadAccRange: begin
        start_op(op, encode(SlotV0, MacMac, pick(8, 31), 1, 2, 0));
        bundle.ops[0]  = op;
        bundle.num_ops = 1;
      end
      BadAregRange: begin
        start_op(op, encode(SlotM1, MemLdw, 3, pick(8, 31), 0, 0));
        bundle.ops[0]  = op;
        bundle.num_ops = 1;
      end
      BadPredRange: begin
        start_op(op, encode(SlotS1, SopCmpeq, pick(8, 31), 1, 2, 0));
        bundle.ops[0]  = op;
        bundle.num_ops = 1;
      end
      BadNoStop: begin
        bundle = make_bundle(thread, pc, 8, 1'b0, 1'b0);
        bundle.illegal = 1'b1;
        while (bundle.num_ops < 8) begin
          start_op(op, encode(SlotC, CopNop, 0, 0, 0, 0));
          bundle.ops[bundle.num_ops] = op;
          bundle.num_ops++;
        end
        set_stop = 1'b0;
      end
      BadLoopLevel: begin
        if (chance(50)) begin
          start_op(op, encode(SlotC, CopLoop, 5'b11000, 0, 0, 4));
        end else begin
          start_op(op, encode(SlotC, CopLoopi, 5'b11001, 0, 0, 4));
        end
        bundle.ops[0]  = op;
        bundle.num_ops = 1;
      end
      BadVrdShift: begin
        bundle = make_vrd(thread, pc, chance(50) ? SlotV0 : SlotV1,
                          chance(50) ? VrdShiftMax + 1 : pick(VrdShiftMax + 1, 255));
      end
      default: begin
        start_op(op, encode(SlotM0, chance(50) ? MemLdwp : MemStvp, 3, 1, 0, 3));
        bundle.ops[0]  = op;
        bundle.num_ops = 1;
      end
    endcase
    shuffle_ops(bundle);
    finish(bundle, set_stop);
    return bundle;
  endfunction

  // Make a bundle with a front-end fault and no words
  function automatic tb_bundle_t make_fe_fault(int thread, logic [15:0] pc);
    /*verilator no_inline_task*/
    tb_bundle_t bundle;
    bundle = '{default: 0};
    bundle.thread = thread;
    bundle.pc = pc;
    bundle.fe_fault = chance(50) ? FaultFetch : FaultExec;
    finish(bundle, 1'b1);
    return bundle;
  endfunction

  // Full eight-slot bundle that honors every latency when repeated
  function automatic tb_bundle_t make_full(int thread, logic [15:0] pc);
    /*verilator no_inline_task*/
    tb_bundle_t bundle;
    tb_op_t     op;
    bundle = '{default: 0};
    bundle.thread = thread;
    bundle.pc = pc;
    bundle.fe_fault = FaultNone;
    start_op(op, encode(SlotV0, MacMul, 0, 1, 2, 0));
    use_va(op, 1);
    use_vb(op, 2);
    add_dst(op, FileAcc, 0, 3, 0);
    bundle.ops[0] = op;
    start_op(op, encode(SlotV1, MacMac, 1, 3, 4, 0));
    use_va(op, 3);
    use_vb(op, 4);
    add_src(op, FileAcc, 1, 1);
    add_dst(op, FileAcc, 1, 3, 0);
    bundle.ops[1] = op;
    start_op(op, encode(SlotV2, ValAdd, 5, 6, 7, 0));
    use_va(op, 6);
    use_vb(op, 7);
    add_dst(op, FileV, 5, 1, 0);
    bundle.ops[2] = op;
    start_op(op, encode(SlotM0, MemAmov, 0, 1, 0, 0));
    use_sa(op, 1);
    add_dst(op, FileA, 0, 1, 0);
    bundle.ops[3] = op;
    start_op(op, encode(SlotM1, MemAmov, 1, 2, 0, 0));
    use_sa(op, 2);
    add_dst(op, FileA, 1, 1, 0);
    bundle.ops[4] = op;
    start_op(op, encode(SlotS0, SopAdd, 3, 3, 4, 0));
    use_sa(op, 3);
    use_sb(op, 4);
    add_dst(op, FileS, 3, 1, 0);
    bundle.ops[5] = op;
    start_op(op, encode(SlotS1, SopAdd, 5, 5, 3, 0));
    use_sa(op, 5);
    use_sb(op, 3);
    add_dst(op, FileS, 5, 1, 0);
    bundle.ops[6] = op;
    start_op(op, encode(SlotC, CopPand, 1, 1, 2, 0));
    add_src(op, FileP, 1, 0);
    add_src(op, FileP, 2, 0);
    add_dst(op, FileP, 1, 1, 0);
    bundle.ops[7]  = op;
    bundle.num_ops = 8;
    finish(bundle, 1'b1);
    return bundle;
  endfunction

endpackage
