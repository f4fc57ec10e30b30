// Scalar unit testbench

module tb_scalar;
  import gj_pkg::*;

  localparam gj_cfg_t Cfg = GjLargeCfg;
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned LatLane = 4;
  localparam int unsigned LatV2 = 2;

  logic                                       clk;
  logic                                       rst_n;

  gj_op_t      [   NumSlots-1:0]              rd_op;
  logic        [    Threads-1:0]              kill;
  logic        [   NumSlots-1:0]              ex1_guard;
  logic        [   NumSlots-1:0][       31:0] ex1_sa;
  logic        [   NumSlots-1:0][       31:0] ex1_sb;
  gj_swb_t                                    v2_swb;
  gj_lane_t                                   v2_next;
  gj_lane_t    [ReturnLanes-1:0]              lane;
  gj_lane_t    [ReturnLanes-1:0]              lane_next;
  logic        [ReturnLanes-1:0][VecBits-1:0] lane_data;
  gj_ctl_t                                    ctl;
  logic        [ ThreadBits-1:0]              cr_rd_thread;
  logic        [            7:0]              cr_rd_num;
  logic        [           31:0]              cr_rdata;

  int unsigned                                errors = 0;
  int unsigned                                checked_writes = 0;
  int unsigned                                checked_operands = 0;
  int unsigned                                checked_ctl = 0;
  int                                         cycle = 0;

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  gj_scalar #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rd_op_i       (rd_op),
      .kill_i        (kill),
      .ex1_guard_o   (ex1_guard),
      .ex1_sa_o      (ex1_sa),
      .ex1_sb_o      (ex1_sb),
      .v2_swb_i      (v2_swb),
      .v2_next_i     (v2_next),
      .lane_i        (lane),
      .lane_next_i   (lane_next),
      .lane_data_i   (lane_data),
      .ctl_o         (ctl),
      .cr_rd_thread_o(cr_rd_thread),
      .cr_rd_num_o   (cr_rd_num),
      .cr_rdata_i    (cr_rdata)
  );

  // Control register stub
  function automatic logic [31:0] cr_stub(int thread, int num);
    return 32'h5a00_0000 ^ (thread << 20) ^ (num * 32'h0001_0203);
  endfunction

  assign cr_rdata = cr_stub(int'(cr_rd_thread), int'(cr_rd_num));

  // Operation encoders
  function automatic logic [31:0] op_r(int slot, int opc, int d, int a, int b, int c = 0,
                                       int gpred = 0, bit gneg = 0);
    return {1'b0, 3'(slot), gneg, 3'(gpred), 6'(opc), 5'(d), 5'(a), 5'(b), 3'(c)};
  endfunction

  function automatic logic [31:0] op_i(int slot, int opc, int d, int a, int imm8, int gpred = 0,
                                       bit gneg = 0);
    return {1'b0, 3'(slot), gneg, 3'(gpred), 6'(opc), 5'(d), 5'(a), 8'(imm8)};
  endfunction

  function automatic logic [31:0] op_l(int slot, int opc, int d, int imm13, int gpred = 0,
                                       bit gneg = 0);
    return {1'b0, 3'(slot), gneg, 3'(gpred), 6'(opc), 5'(d), 13'(imm13)};
  endfunction

  function automatic logic [31:0] op_b(int opc, int imm18, int gpred = 0, bit gneg = 0);
    return {1'b0, 3'(SlotC), gneg, 3'(gpred), 6'(opc), 18'(imm18)};
  endfunction

  // Decoder written from the operand ownership table
  function automatic gj_op_t decode(logic [31:0] word, int thread, logic [15:0] pc,
                                    logic [15:0] next_pc);
    gj_op_t op;
    int opc;
    op = '0;
    op.valid = 1'b1;
    op.thread = ThreadBits'(thread);
    op.enc_slot = gj_slot_e'(word[30:28]);
    op.gneg = word[27];
    op.gpred = word[26:24];
    op.opc = word[23:18];
    op.d = word[17:13];
    op.a = word[12:8];
    op.b = word[7:3];
    op.c = word[2:0];
    op.pc = pc;
    op.next_pc = next_pc;
    op.imm = {{24{word[7]}}, word[7:0]};
    opc = int'(word[23:18]);
    case (word[30:28])
      SlotS0, SlotS1: begin
        if (opc == SopMovi) op.imm = {{19{word[12]}}, word[12:0]};
        if ((opc >= 'h01 && opc <= 'h0d) || (opc >= 'h20 && opc <= 'h24)) begin
          op.sa_en = 1'b1;
          op.sb_en = 1'b1;
        end
        if ((opc >= 'h10 && opc <= 'h16) || (opc >= 'h28 && opc <= 'h2b)) op.sa_en = 1'b1;
        if (opc == SopMovsh) begin
          op.sa_en = 1'b1;
          op.sa = word[17:13];
        end
        op.sa = op.sa_en && opc != SopMovsh ? word[12:8] : op.sa;
        op.sb = op.sb_en ? word[7:3] : 5'd0;
      end
      SlotC: begin
        if (opc == CopJr || opc == CopMtcr) begin
          op.sa_en = 1'b1;
          op.sa = word[12:8];
        end
        if (opc == CopLoop) begin
          op.sa_en = 1'b1;
          op.sa = word[15:11];
        end
        op.sb = '0;
        if (!op.sa_en) op.sa = '0;
      end
      SlotM0, SlotM1: begin
        if ((opc >= 'h0d && opc <= 'h0f) || (opc >= 'h15 && opc <= 'h17)) begin
          op.sb_en = 1'b1;
          op.sb = word[17:13];
        end
        if (opc == MemAmov || opc == MemMmov) begin
          op.sa_en = 1'b1;
          op.sa = word[12:8];
        end
        if (opc == MemAadd) begin
          op.sb_en = 1'b1;
          op.sb = word[7:3];
        end
        if (!op.sa_en) op.sa = '0;
        if (!op.sb_en) op.sb = '0;
      end
      SlotV2: begin
        if (opc == ValSplat || opc == ValGinit || opc == ValGjmp) begin
          op.sa_en = 1'b1;
          op.sa = word[12:8];
        end
        if (!op.sa_en) op.sa = '0;
        op.sb = '0;
      end
      default: begin
        if (opc >= MacMuls && opc <= MacMsus) begin
          op.sb_en = 1'b1;
          op.sb = word[7:3];
        end
        op.sa = '0;
        if (!op.sb_en) op.sb = '0;
      end
    endcase
    return op;
  endfunction

  // Reference state
  logic [31:0] ref_reg[MaxThreads][NumSregs];
  bit ref_pred[MaxThreads][NumPregs];

  // Expected events by cycle
  typedef struct {
    int thread;
    int idx;
    logic [31:0] data;
  } write_t;

  typedef struct {
    int slot;
    bit check_sa;
    bit check_sb;
    logic [31:0] sa;
    logic [31:0] sb;
    bit guard;
  } operand_t;

  write_t exp_swb[int][$];
  write_t exp_pwb[int][$];
  operand_t exp_operand[int][$];
  gj_ctl_t exp_ctl[int];
  bit [NumSlots-1:0] slot_used[int];
  bit [Threads-1:0] kill_plan[int];
  gj_swb_t v2_plan[int];
  gj_lane_t lane_plan[int][ReturnLanes];
  logic [31:0] lane_plan_data[int][ReturnLanes];
  int lanes_taken[int];

  // Bundle under construction
  typedef struct {
    int thread;
    logic [15:0] pc;
    int count;
    logic [31:0] words[8];
    int phys[8];
  } bundle_t;

  bundle_t cycle_bundles[$];
  logic [15:0] thread_pc[MaxThreads];

  function automatic void add_op(ref bundle_t b, input logic [31:0] word, input int phys = -1);
    b.words[b.count] = word;
    b.phys[b.count]  = phys < 0 ? int'(word[30:28]) : phys;
    b.count++;
  endfunction

  function automatic bundle_t new_bundle(int thread);
    bundle_t b;
    b.thread = thread;
    b.pc = thread_pc[thread];
    b.count = 0;
    return b;
  endfunction

  function automatic bit killed_at(int thread, int from, int to);
    for (int c = from; c <= to; c++) begin
      if (kill_plan.exists(c) && kill_plan[c][thread]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void plan_kill(int thread, int at);
    if (!kill_plan.exists(at)) kill_plan[at] = '0;
    kill_plan[at][thread] = 1'b1;
  endfunction

  function automatic int free_lane(int at);
    if (!lanes_taken.exists(at)) lanes_taken[at] = 0;
    return lanes_taken[at] < ReturnLanes ? lanes_taken[at] : -1;
  endfunction

  function automatic void plan_lane(int at, int thread, bit vector, int idx, logic [31:0] data);
    int k;
    k = free_lane(at);
    lane_plan[at][k] = '{
        valid: 1'b1,
        thread: ThreadBits'(thread),
        vector: vector,
        idx: 5'(idx)
    };
    lane_plan_data[at][k] = data;
    lanes_taken[at]++;
  endfunction

  function automatic void expect_swb(int at, int thread, int idx, logic [31:0] data);
    exp_swb[at].push_back('{thread, idx, data});
  endfunction

  function automatic void expect_pwb(int at, int thread, int idx, bit data);
    if (idx != 0) exp_pwb[at].push_back('{thread, idx, 32'(data)});
  endfunction

  // Reference S-slot operation
  function automatic void ref_scalar(int thread, gj_op_t op, logic [31:0] ra, logic [31:0] rb,
                                     output int kind, output logic [31:0] value);
    logic signed [31:0] sa;
    logic signed [31:0] sb;
    logic signed [31:0] simm;
    logic [7:0] imm8;
    longint product;
    sa = ra;
    sb = rb;
    imm8 = {op.b, op.c};
    simm = $signed(imm8);
    kind = 1;
    value = 'x;
    case (op.opc)
      SopAdd: value = ra + rb;
      SopSub: value = ra - rb;
      SopAnd: value = ra & rb;
      SopOr: value = ra | rb;
      SopXor: value = ra ^ rb;
      SopShl: value = ra << rb[4:0];
      SopShr: value = ra >> rb[4:0];
      SopSra: value = sa >>> rb[4:0];
      SopMin: value = sa < sb ? ra : rb;
      SopMax: value = sa > sb ? ra : rb;
      SopMul: begin
        product = longint'(sa) * longint'(sb);
        value = product[31:0];
        kind = 2;
      end
      SopMulh: begin
        product = longint'(sa) * longint'(sb);
        value = product[63:32];
        kind = 2;
      end
      SopAddi: value = ra + simm;
      SopAndi: value = ra & simm;
      SopOri: value = ra | simm;
      SopXori: value = ra ^ simm;
      SopShli: value = ra << imm8[4:0];
      SopShri: value = ra >> imm8[4:0];
      SopSrai: value = sa >>> imm8[4:0];
      SopMovi: value = 32'($signed({op.a, op.b, op.c}));
      SopMovsh: value = (ra << 13) | {op.a, op.b, op.c};
      SopCmpeq: value = ra == rb;
      SopCmpne: value = ra != rb;
      SopCmplt: value = sa < sb;
      SopCmpltu: value = ra < rb;
      SopCmple: value = sa <= sb;
      SopCmpeqi: value = sa == simm;
      SopCmpnei: value = sa != simm;
      SopCmplti: value = sa < simm;
      SopCmpgti: value = sa > simm;
      default: kind = 0;
    endcase
    if (op.opc >= 'h20) kind = 3;
  endfunction

  // Run one bundle through the reference model
  function automatic void ref_bundle(bundle_t b, int at);
    int t;
    bit killed;
    bit killed_rd;
    write_t reg_writes[$];
    int reg_lat[$];
    write_t pred_writes[$];
    t = b.thread;
    killed_rd = killed_at(t, at, at);
    killed = killed_at(t, at, at + 2);
    for (int i = 0; i < b.count; i++) begin
      gj_op_t op;
      bit guard;
      logic [31:0] ra;
      logic [31:0] rb;
      int slot;
      logic [15:0] next_pc;
      next_pc = b.pc + 16'(4 * b.count);
      op = decode(b.words[i], t, b.pc, next_pc);
      slot = b.phys[i];
      if (!slot_used.exists(at + 1)) slot_used[at+1] = '0;
      slot_used[at+1][slot] = 1'b1;
      guard = (op.gpred == 0 ? 1'b1 : ref_pred[t][op.gpred]) ^ op.gneg;
      ra = ref_reg[t][op.sa];
      rb = ref_reg[t][op.sb];
      // An operation killed in RD shows a low guard. One killed in EX1 may see a killed
      // producer through the bypass, and its operands are not used.
      if (killed_rd) begin
        exp_operand[at+1].push_back('{slot, 1'b0, 1'b0, '0, '0, 1'b0});
        continue;
      end
      if (killed_at(t, at + 1, at + 1)) continue;
      exp_operand[at+1].push_back('{slot, op.sa_en, op.sb_en, ra, rb, guard});
      if (killed) continue;
      if (slot == SlotS0 || slot == SlotS1) begin
        int kind;
        logic [31:0] value;
        ref_scalar(t, op, ra, rb, kind, value);
        if (guard && (kind == 1 || kind == 2)) begin
          reg_writes.push_back('{t, op.d, value});
          reg_lat.push_back(kind);
        end
        if (guard && kind == 3) pred_writes.push_back('{t, op.d[2:0], value});
      end else if (slot == SlotC) begin
        gj_ctl_t expect_ctl;
        bit pa;
        bit pb;
        logic [7:0] imm8;
        pa = op.a[2:0] == 0 ? 1'b1 : ref_pred[t][op.a[2:0]];
        pb = op.b[2:0] == 0 ? 1'b1 : ref_pred[t][op.b[2:0]];
        imm8 = b.words[i][7:0];
        expect_ctl = '0;
        expect_ctl.valid = 1'b1;
        expect_ctl.thread = ThreadBits'(t);
        expect_ctl.taken = guard;
        case (op.opc)
          CopBr, CopBrl: begin
            expect_ctl.kind   = CtlBranch;
            expect_ctl.target = b.pc + 16'(4 * $signed(b.words[i][17:0]));
            if (op.opc == CopBrl && guard) begin
              reg_writes.push_back('{t, 31, 32'(next_pc)});
              reg_lat.push_back(1);
            end
          end
          CopJr: begin
            expect_ctl.kind   = CtlBranch;
            expect_ctl.target = ra[15:0];
          end
          CopLoop, CopLoopi: begin
            expect_ctl.kind = CtlLoop;
            expect_ctl.target = next_pc;
            expect_ctl.loop_level = b.words[i][17:16];
            if (op.opc == CopLoop) begin
              expect_ctl.loop_count = ra[15:0];
              expect_ctl.loop_end   = b.pc + 16'(4 * b.words[i][10:0]);
            end else begin
              expect_ctl.loop_count = 16'(b.words[i][15:8]);
              expect_ctl.loop_end   = b.pc + 16'(4 * b.words[i][7:0]);
            end
          end
          CopRti:   expect_ctl.kind = CtlRti;
          CopMtcr: begin
            expect_ctl.kind = CtlMtcr;
            expect_ctl.num  = imm8;
            expect_ctl.data = ra;
          end
          CopSemtake: begin
            expect_ctl.kind = CtlSemTake;
            expect_ctl.num  = imm8 & 8'h0f;
          end
          CopSemgive: begin
            expect_ctl.kind = CtlSemGive;
            expect_ctl.num  = imm8 & 8'h0f;
          end
          CopBarrier: begin
            expect_ctl.kind = CtlBarrier;
            expect_ctl.num  = imm8 & 8'h0f;
          end
          CopEvent: begin
            expect_ctl.kind = CtlEvent;
            expect_ctl.num  = imm8 & 8'h1f;
          end
          CopWait:  expect_ctl.kind = CtlWait;
          CopHalt:  expect_ctl.kind = CtlHalt;
          CopPand:  if (guard) pred_writes.push_back('{t, op.d[2:0], 32'(pa & pb)});
          CopPor:   if (guard) pred_writes.push_back('{t, op.d[2:0], 32'(pa | pb)});
          CopPxor:  if (guard) pred_writes.push_back('{t, op.d[2:0], 32'(pa ^ pb)});
          CopPandn: if (guard) pred_writes.push_back('{t, op.d[2:0], 32'(pa & !pb)});
          CopPnot:  if (guard) pred_writes.push_back('{t, op.d[2:0], 32'(!pa)});
          CopMfcr:
          if (guard) begin
            reg_writes.push_back('{t, op.d, cr_stub(t, imm8)});
            reg_lat.push_back(1);
          end
          default:  ;
        endcase
        if (expect_ctl.kind != CtlNone) exp_ctl[at+2] = expect_ctl;
      end else if ((slot == SlotM0 || slot == SlotM1) && op.opc >= MemLdw && op.opc <= MemLdbu &&
                   guard) begin
        // Scalar load returning on a lane
        logic [31:0] value;
        value = $urandom();
        reg_writes.push_back('{t, op.d, value});
        reg_lat.push_back(LatLane);
        plan_lane(at + 1 + LatLane, t, 1'b0, op.d, value);
      end else if (slot == SlotV2 && (op.opc == ValRmax || op.opc == ValExt) && guard) begin
        logic [31:0] value;
        value = $urandom();
        reg_writes.push_back('{t, op.d, value});
        reg_lat.push_back(LatV2);
        v2_plan[at+1+LatV2] = '{valid: 1'b1, thread: ThreadBits'(t), idx: op.d, data: value};
      end
    end
    foreach (reg_writes[k]) begin
      ref_reg[t][reg_writes[k].idx] = reg_writes[k].data;
      expect_swb(at + 1 + reg_lat[k], t, reg_writes[k].idx, reg_writes[k].data);
    end
    foreach (pred_writes[k]) begin
      if (pred_writes[k].idx != 0) ref_pred[t][pred_writes[k].idx] = pred_writes[k].data[0];
      expect_pwb(at + 2, t, pred_writes[k].idx, pred_writes[k].data[0]);
    end
  endfunction

  // Drive one cycle
  task automatic run_cycle();
    gj_op_t [NumSlots-1:0] ops;
    ops = '0;
    foreach (cycle_bundles[k]) begin
      bundle_t b;
      b = cycle_bundles[k];
      b.words[b.count-1][31] = 1'b1;
      for (int i = 0; i < b.count; i++) begin
        ops[b.phys[i]] = decode(b.words[i], b.thread, b.pc, b.pc + 16'(4 * b.count));
      end
      ref_bundle(b, cycle);
      thread_pc[b.thread] = b.pc + 16'(4 * b.count);
    end
    cycle_bundles.delete();
    rd_op  = ops;
    kill   = kill_plan.exists(cycle) ? kill_plan[cycle] : '0;
    v2_swb = v2_plan.exists(cycle) ? v2_plan[cycle] : '0;
    for (int k = 0; k < ReturnLanes; k++) begin
      lane[k] = '0;
      lane_data[k] = {VecBits{1'bx}};
      if (lane_plan.exists(cycle) && lane_plan[cycle][k].valid) begin
        lane[k] = lane_plan[cycle][k];
        lane_data[k] = {{(VecBits - 32) {1'b1}}, lane_plan_data[cycle][k]};
      end
    end

    // Give the destinations of the next cycle's V2 and lane writes a cycle ahead
    v2_next = '0;
    if (v2_plan.exists(cycle + 1) && v2_plan[cycle+1].valid) begin
      v2_next = '{valid: 1'b1, thread: v2_plan[cycle+1].thread, vector: 1'b0, idx: v2_plan[cycle+1].idx};
    end
    for (int k = 0; k < ReturnLanes; k++) begin
      lane_next[k] = '0;
      if (lane_plan.exists(cycle + 1) && lane_plan[cycle+1][k].valid) lane_next[k] = lane_plan[cycle+1][k];
    end
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    #100ps;
    cycle++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) run_cycle();
  endtask

  // Compare the unit against the expected events of this cycle
  function automatic string show_write(write_t w);
    return $sformatf("T%0d[%0d]=%08h", w.thread, w.idx, w.data);
  endfunction

  function automatic void compare_writes(string what, write_t expected[$], write_t actual[$]);
    expected.sort() with (item.thread * 64 + item.idx);
    actual.sort() with (item.thread * 64 + item.idx);
    if (expected.size() != actual.size()) begin
      errors++;
      $error("cycle %0d: %s writes %0d, expected %0d", cycle, what, actual.size(), expected.size());
      foreach (expected[k]) $display("  expected %s", show_write(expected[k]));
      foreach (actual[k]) $display("  actual   %s", show_write(actual[k]));
      return;
    end
    checked_writes += expected.size();
    foreach (expected[k]) begin
      if (expected[k].thread != actual[k].thread || expected[k].idx != actual[k].idx ||
          expected[k].data !== actual[k].data) begin
        errors++;
        $error("cycle %0d: %s write %s, expected %s", cycle, what, show_write(actual[k]),
               show_write(expected[k]));
      end
    end
  endfunction

  task automatic check_cycle();
    write_t actual  [$];
    write_t expected[$];
    actual = {};
    foreach (u_dut.trace_swb[p]) begin
      if (u_dut.trace_swb[p].valid)
        actual.push_back('{u_dut.trace_swb[p].thread, u_dut.trace_swb[p].idx,
                         u_dut.trace_swb[p].data});
    end
    expected = {};
    if (exp_swb.exists(cycle)) expected = exp_swb[cycle];
    compare_writes("scalar", expected, actual);
    actual = {};
    foreach (u_dut.trace_pwb[p]) begin
      if (u_dut.trace_pwb[p].valid)
        actual.push_back('{u_dut.trace_pwb[p].thread, u_dut.trace_pwb[p].idx,
                         32'(u_dut.trace_pwb[p].data)});
    end
    expected = {};
    if (exp_pwb.exists(cycle)) expected = exp_pwb[cycle];
    compare_writes("predicate", expected, actual);

    // Operands and guards in EX1
    for (int s = 0; s < NumSlots; s++) begin
      if (!(slot_used.exists(cycle) && slot_used[cycle][s]) && ex1_guard[s] !== 1'b0) begin
        errors++;
        $error("cycle %0d: guard of empty slot %0d is %b", cycle, s, ex1_guard[s]);
      end
    end
    if (exp_operand.exists(cycle)) begin
      operand_t checks[$];
      checks = exp_operand[cycle];
      foreach (checks[k]) begin
        operand_t e;
        e = checks[k];
        checked_operands++;
        if (ex1_guard[e.slot] !== e.guard) begin
          errors++;
          $error("cycle %0d: slot %0d guard %b, expected %b", cycle, e.slot, ex1_guard[e.slot],
                 e.guard);
        end
        if (e.check_sa && ex1_sa[e.slot] !== e.sa) begin
          errors++;
          $error("cycle %0d: slot %0d sa %08h, expected %08h", cycle, e.slot, ex1_sa[e.slot], e.sa);
        end
        if (e.check_sb && ex1_sb[e.slot] !== e.sb) begin
          errors++;
          $error("cycle %0d: slot %0d sb %08h, expected %08h", cycle, e.slot, ex1_sb[e.slot], e.sb);
        end
      end
    end

    // Control outcome in EX2
    if (exp_ctl.exists(cycle)) begin
      gj_ctl_t e;
      bit bad;
      e = exp_ctl[cycle];
      checked_ctl++;
      bad = ctl.valid !== 1'b1 || ctl.kind != e.kind || ctl.thread != e.thread ||
          ctl.taken != e.taken;
      if (e.kind == CtlBranch || e.kind == CtlLoop) bad |= ctl.target != e.target;
      if (e.kind == CtlLoop) begin
        bad |= ctl.loop_level != e.loop_level || ctl.loop_end != e.loop_end ||
            ctl.loop_count != e.loop_count;
      end
      if (e.kind inside {CtlMtcr, CtlSemTake, CtlSemGive, CtlBarrier, CtlEvent})
        bad |= ctl.num != e.num;
      if (e.kind == CtlMtcr) bad |= ctl.data !== e.data;
      if (bad) begin
        errors++;
        $error("cycle %0d: ctl %p, expected %p", cycle, ctl, e);
      end
    end else if (ctl.valid !== 1'b0) begin
      errors++;
      $error("cycle %0d: unexpected ctl %p", cycle, ctl);
    end
  endtask

  // Load every register and predicate of every thread with known values
  task automatic init_registers();
    for (int r = 0; r < NumSregs; r += 2) begin
      for (int t = 0; t < Threads; t++) begin
        load_constant(t, r, $urandom(), r + 1, $urandom());
      end
    end
    for (int p = 1; p < NumPregs; p += 2) begin
      for (int t = 0; t < Threads; t++) begin
        bundle_t b;
        b = new_bundle(t);
        add_op(b, op_i(SlotS0, SopCmpeqi, p, 0, $urandom_range(1)));
        if (p + 1 < NumPregs) add_op(b, op_i(SlotS1, SopCmplti, p + 1, 1, $urandom_range(1)));
        cycle_bundles.push_back(b);
        run_cycle();
      end
    end
    idle(4);
  endtask

  // Issue a single-operation bundle for a thread
  task automatic issue1(int thread, logic [31:0] word, int phys = -1);
    bundle_t b;
    b = new_bundle(thread);
    add_op(b, word, phys);
    cycle_bundles.push_back(b);
    run_cycle();
  endtask

  task automatic issue2(int thread, logic [31:0] w0, logic [31:0] w1);
    bundle_t b;
    b = new_bundle(thread);
    add_op(b, w0);
    add_op(b, w1);
    cycle_bundles.push_back(b);
    run_cycle();
  endtask

  // Build two full 32-bit constants with MOVI and two MOVSH
  task automatic load_constant(int thread, int r0, logic [31:0] v0, int r1, logic [31:0] v1);
    issue2(thread, op_l(SlotS0, SopMovi, r0, 13'(v0[31:26])), op_l(
           SlotS1, SopMovi, r1, 13'(v1[31:26])));
    issue2(thread, op_l(SlotS0, SopMovsh, r0, v0[25:13]), op_l(SlotS1, SopMovsh, r1, v1[25:13]));
    issue2(thread, op_l(SlotS0, SopMovsh, r0, v0[12:0]), op_l(SlotS1, SopMovsh, r1, v1[12:0]));
  endtask

  // Every S operation with edge values, run on both slots
  task automatic test_ops();
    int s_ops[$] = '{
        SopNop,
        SopAdd,
        SopSub,
        SopAnd,
        SopOr,
        SopXor,
        SopShl,
        SopShr,
        SopSra,
        SopMin,
        SopMax,
        SopMul,
        SopMulh,
        SopCmpeq,
        SopCmpne,
        SopCmplt,
        SopCmpltu,
        SopCmple
    };
    int i_ops[$] = '{
        SopAddi,
        SopAndi,
        SopOri,
        SopXori,
        SopShli,
        SopShri,
        SopSrai,
        SopCmpeqi,
        SopCmpnei,
        SopCmplti,
        SopCmpgti
    };
    logic [31:0] edges[$] = '{
        32'h0,
        32'h1,
        32'hffff_ffff,
        32'h8000_0000,
        32'h7fff_ffff,
        32'h0000_ffff,
        32'hffff_0000,
        32'h1234_5678,
        32'hfedc_ba98,
        32'h0000_001f,
        32'h0000_0020
    };
    $display("test ops: every S operation on S0 and S1");
    for (int t = 0; t < Threads; t++) begin
      foreach (edges[k]) begin
        load_constant(t, 10, edges[k], 11, edges[(k+3)%edges.size()]);
        foreach (s_ops[j]) begin
          bit compare;
          compare = s_ops[j] >= SopCmpeq;
          issue2(t, op_r(SlotS0, s_ops[j], compare ? 1 + j % 7 : 12 + j % 8, 10, 11), op_r(
                 SlotS1, s_ops[j], compare ? 1 + (j + 3) % 7 : 20 + j % 8, 11, 10));
        end
        foreach (i_ops[j]) begin
          bit compare;
          compare = i_ops[j] >= SopCmpeqi;
          issue2(t, op_i(SlotS0, i_ops[j], compare ? 1 + j % 7 : 12 + j % 8, 10, $urandom()), op_i(
                 SlotS1, i_ops[j], compare ? 1 + (j + 3) % 7 : 20 + j % 8, 11, edges[k][7:0]));
        end
        idle(2);
      end
    end
    repeat (200) begin
      int t;
      t = $urandom_range(Threads - 1);
      issue2(t, op_l(SlotS0, SopMovi, 3, $urandom()), op_l(SlotS1, SopMovi, 4, $urandom()));
      issue2(t, op_l(SlotS0, SopMovsh, 3, $urandom()), op_l(SlotS1, SopMovsh, 4, $urandom()));
      issue2(t, op_r(SlotS0, s_ops[$urandom_range(s_ops.size()-1)], 5, 3, 4), op_i(
             SlotS1, i_ops[$urandom_range(i_ops.size()-1)], 6, 4, $urandom()));
      idle(1);
    end
    idle(4);
  endtask

  // Consumers at one and two bundles after latency-1 producers, two after a multiply,
  // four and five after a lane load and two and three after a V2 scalar result
  task automatic test_bypass();
    $display("test bypass: distances 1 and 2 after ALU, 2 after MUL, lanes and V2");
    for (int t = 0; t < Threads; t++) begin
      repeat (20) begin
        int r;
        r = $urandom_range(1, 28);
        issue1(t, op_i(SlotS0, SopAddi, r, r, $urandom()));
        issue1(t, op_r(SlotS1, SopAdd, r + 1, r, r));
        issue1(t, op_r(SlotS0, SopXor, r + 2, r, r + 1));
        issue1(t, op_r(SlotS1, SopMul, r + 3, r + 2, r + 1));
        idle(1);
        issue2(t, op_r(SlotS0, SopMulh, r, r + 3, r + 2), op_i(SlotM0, MemStw, r + 3, 0, 0));
        issue1(t, op_r(SlotV0, MacMuls, 0, 0, r + 3));
        issue2(t, op_r(SlotS1, SopSub, r + 1, r, r + 3), op_r(SlotV2, ValSplat, 0, r, 0));
        issue1(t, op_i(SlotC, CopMtcr, 0, r + 1, 8'h22));
        idle(2);
        // Load result at exactly latency 4 and 5
        issue1(t, op_i(SlotM1, MemLdw, r, 0, 0));
        idle(3);
        issue1(t, op_r(SlotS0, SopAdd, r + 1, r, r));
        issue1(t, op_r(SlotS1, SopSub, r + 2, r, r + 1));
        // V2 scalar result at exactly latency 2 and 3
        issue1(t, op_r(SlotV2, ValRmax, r + 3, 0, 0));
        idle(1);
        issue1(t, op_r(SlotS0, SopOr, r + 2, r + 3, r + 3));
        issue1(t, op_r(SlotS1, SopAnd, r + 1, r + 3, r));
        idle(2);
      end
    end
    // Vector lanes must not touch scalar registers
    repeat (20) begin
      plan_lane(cycle + 2, $urandom_range(Threads - 1), 1'b1, $urandom_range(15), $urandom());
      issue1(0, op_r(SlotS0, SopAdd, 1, 2, 3));
    end
    idle(6);
  endtask

  // Compare guarding the very next bundle of the thread
  task automatic test_guard();
    $display("test guard: compare guards the next bundle, both polarities, all slots");
    for (int t = 0; t < Threads; t++) begin
      repeat (40) begin
        int p;
        bit gn;
        p  = $urandom_range(1, 7);
        gn = $urandom_range(1);
        issue1(t, op_r(SlotS0, SopCmplt, p, $urandom_range(31), $urandom_range(31)));
        begin
          bundle_t b;
          b = new_bundle(t);
          add_op(b, op_r(SlotS1, SopAdd, 9, 9, 8, 0, p, gn));
          add_op(b, op_r(SlotV2, ValSplat, 0, 9, 0, 0, p, gn));
          add_op(b, op_i(SlotM0, MemStw, 8, 0, 0, p, gn));
          add_op(b, op_r(SlotC, CopPnot, p == 7 ? 6 : 7, p, 0, 0, p, gn));
          cycle_bundles.push_back(b);
          run_cycle();
        end
        issue1(t, op_r(SlotS0, SopAdd, 10, 9, 9, 0, p == 7 ? 6 : 7, 1'b0));
      end
      idle(2);
    end
    // Predicate logic feeding a guard one bundle later
    repeat (40) begin
      int t;
      t = $urandom_range(Threads - 1);
      issue1(t, op_r(
             SlotC, $urandom_range(CopPand, CopPnot), 5, $urandom_range(7), $urandom_range(7)));
      issue1(t, op_r(SlotS0, SopAddi, 11, 11, 1, 0, 5, $urandom_range(1)));
    end
    idle(4);
  endtask

  // Kill in RD, EX1 and EX2, and a multiply whose EX2 passed before the kill
  task automatic test_kill();
    $display("test kill: kill in each stage");
    for (int t = 0; t < Threads; t++) begin
      for (int stage = 0; stage < 4; stage++) begin
        int other;
        other = (t + 1) % Threads;
        plan_kill(t, cycle + stage);
        begin
          bundle_t b;
          bundle_t c;
          b = new_bundle(t);
          add_op(b, op_i(SlotS0, SopAddi, 4, 4, 3));
          add_op(b, op_r(SlotS1, SopMul, 5, 4, 6));
          add_op(b, op_r(SlotC, CopBrl, 0, 1, 0));
          c = new_bundle(other);
          add_op(c, op_i(SlotM0, MemStw, 4, 0, 0));
          add_op(c, op_r(SlotV2, ValSplat, 0, 4, 0));
          cycle_bundles.push_back(b);
          cycle_bundles.push_back(c);
          run_cycle();
        end
        issue1(t, op_r(SlotS0, SopCmpeq, 3, 4, 6));
        issue1(t, op_i(SlotC, CopMfcr, 6, 0, 8'h04));
        idle(3);
        issue1(t, op_r(SlotS0, SopAdd, 7, 4, 5));
        idle(3);
      end
    end
    idle(4);
  endtask

  int ctl_ops[$] = '{
      CopRti,
      CopMtcr,
      CopSemtake,
      CopSemgive,
      CopBarrier,
      CopEvent,
      CopWait,
      CopHalt
  };

  // Control outcomes on ctl and MFCR through the stub
  task automatic test_ctl();
    $display("test ctl: BR, BRL, JR, LOOP, LOOPI and the other control operations");
    for (int t = 0; t < Threads; t++) begin
      thread_pc[t] = 16'h1000 + 16'(t * 16'h0100);
      issue1(t, op_b(CopBr, 18'h00010));
      idle(2);
      issue1(t, op_b(CopBr, -5));
      idle(2);
      issue1(t, op_b(CopBrl, 18'h1fff0));
      idle(1);
      issue1(t, op_r(SlotS0, SopAdd, 12, 31, 31));
      idle(2);
      issue1(t, op_l(SlotS0, SopMovi, 13, 13'h0abc));
      issue1(t, op_r(SlotC, CopJr, 0, 13, 0));
      idle(2);
      issue1(t, op_i(SlotS1, SopCmpeqi, 2, 13, 0));
      issue1(t, op_b(CopBr, 40, 2));
      idle(2);
      issue1(t, op_b(CopBrl, 40, 2, 1'b0));
      idle(2);
      issue1(t, op_l(SlotS0, SopMovi, 14, 13'd3));
      issue1(t, op_r(SlotC, CopLoop, {2'd1, 3'b010}, {2'b0, 3'b011}, 5'd17, 3'd5));
      idle(2);
      issue1(t, op_r(SlotC, CopLoopi, {2'd2, 3'b101}, 5'b10011, 5'd9, 3'd1));
      idle(2);
      issue1(t, op_r(SlotC, CopLoopi, {2'd0, 3'b000}, 5'b00000, 5'd0, 3'd4));
      idle(2);
      foreach (ctl_ops[k]) begin
        issue1(t, op_i(SlotC, ctl_ops[k], 0, 14, $urandom()));
        idle(2);
      end
      for (int n = 0; n < 8; n++) begin
        issue1(t, op_i(SlotC, CopMfcr, 20 + n, 0, $urandom()));
      end
      issue1(t, op_r(SlotS0, SopAdd, 1, 20, 21));
      issue1(t, op_r(SlotS1, SopAdd, 2, 27, 26));
      idle(4);
    end
  endtask

  // Random compiler-legal streams from every thread with random kills
  int ready_at[MaxThreads][NumSregs];
  int pred_ready_at[MaxThreads][NumPregs];

  function automatic int pick_ready(int t, int now);
    int r;
    repeat (20) begin
      r = $urandom_range(NumSregs - 1);
      if (ready_at[t][r] <= now) return r;
    end
    return -1;
  endfunction

  task automatic test_random(int cycles);
    $display("test random: %0d cycles of mixed threads", cycles);
    foreach (ready_at[t, r]) ready_at[t][r] = 0;
    foreach (pred_ready_at[t, p]) pred_ready_at[t][p] = 0;
    repeat (cycles) begin
      bit [NumSlots-1:0] taken;
      int order[$];
      taken = '0;
      for (int t = 0; t < Threads; t++) order.push_back(t);
      order.shuffle();
      if ($urandom_range(40) == 0) plan_kill($urandom_range(Threads - 1), cycle + 2);
      if ($urandom_range(5) == 0 && free_lane(cycle + 1) >= 0)
        plan_lane(cycle + 1, $urandom_range(Threads - 1), 1'b1, $urandom_range(15), $urandom());
      foreach (order[k]) begin
        bundle_t b;
        int t;
        bit [NumSregs-1:0] dest_used;
        bit [NumPregs-1:0] pdest_used;
        t = order[k];
        if ($urandom_range(3) == 0) continue;
        b = new_bundle(t);
        dest_used = '0;
        pdest_used = '0;
        for (int s = 0; s < NumSlots; s++) begin
          int ra;
          int rb;
          int rd;
          int p;
          int gp;
          bit gn;
          int phys;
          if (taken[s] || $urandom_range(2) == 0) continue;
          ra = pick_ready(t, cycle);
          rb = pick_ready(t, cycle);
          rd = pick_ready(t, cycle);
          if (ra < 0 || rb < 0 || rd < 0 || dest_used[rd]) continue;
          gp = $urandom_range(3) == 0 ? $urandom_range(7) : 0;
          if (pred_ready_at[t][gp] > cycle) gp = 0;
          gn = gp != 0 && $urandom_range(1);
          p = $urandom_range(1, 7);
          phys = s;
          case (s)
            SlotS0, SlotS1: begin
              int kind;
              kind = $urandom_range(9);
              if (kind < 5) begin
                int opc;
                opc = $urandom_range(SopAdd, SopMax);
                b.words[b.count] = op_r(s, opc, rd, ra, rb, 0, gp, gn);
                ready_at[t][rd] = cycle + 1;
                dest_used[rd] = 1'b1;
              end else if (kind < 6) begin
                b.words[b.count] = op_r(s, $urandom_range(SopMul, SopMulh), rd, ra, rb, 0, gp, gn);
                ready_at[t][rd] = cycle + 2;
                dest_used[rd] = 1'b1;
              end else if (kind < 7) begin
                b.words[b.count] =
                    op_i(s, $urandom_range(SopAddi, SopSrai), rd, ra, $urandom(), gp, gn);
                ready_at[t][rd] = cycle + 1;
                dest_used[rd] = 1'b1;
              end else if (kind < 8) begin
                b.words[b.count] =
                    op_l(s, $urandom_range(SopMovi, SopMovsh), rd, $urandom(), gp, gn);
                ready_at[t][rd] = cycle + 1;
                dest_used[rd] = 1'b1;
              end else begin
                if (pred_ready_at[t][p] > cycle || pdest_used[p]) continue;
                b.words[b.count] = kind == 8 ?
                    op_r(s, $urandom_range(SopCmpeq, SopCmple), p, ra, rb, 0, gp, gn) :
                    op_i(s, $urandom_range(SopCmpeqi, SopCmpgti), p, ra, $urandom(), gp, gn);
                pred_ready_at[t][p] = cycle + 1;
                pdest_used[p] = 1'b1;
              end
              // Steer some operations onto the twin slot
              if ($urandom_range(3) == 0) begin
                if (s == SlotS0 && !taken[SlotS1]) phys = SlotS1;
                if (s == SlotS1 && !taken[SlotS0]) phys = SlotS0;
              end
            end
            SlotC: begin
              int kind;
              int pa;
              int pb;
              kind = $urandom_range(3);
              pa   = $urandom_range(7);
              pb   = $urandom_range(7);
              if (kind == 0) begin
                if (pred_ready_at[t][p] > cycle || pdest_used[p] || pred_ready_at[t][pa] > cycle ||
                    pred_ready_at[t][pb] > cycle)
                  continue;
                b.words[b.count] = op_r(s, $urandom_range(CopPand, CopPnot), p, pa, pb, 0, gp, gn);
                pred_ready_at[t][p] = cycle + 1;
                pdest_used[p] = 1'b1;
              end else if (kind == 1) begin
                b.words[b.count] = op_i(s, CopMfcr, rd, 0, $urandom(), gp, gn);
                ready_at[t][rd] = cycle + 1;
                dest_used[rd] = 1'b1;
              end else if (kind == 2) begin
                if (dest_used[31] || ready_at[t][31] > cycle) continue;
                b.words[b.count] = op_b($urandom_range(CopBr, CopBrl), $urandom(), gp, gn);
                if (b.words[b.count][23:18] == CopBrl) begin
                  ready_at[t][31] = cycle + 1;
                  dest_used[31]   = 1'b1;
                end
              end else begin
                b.words[b.count] = op_r(
                    s,
                    $urandom_range(
                        CopJr, CopLoopi
                    ),
                    $urandom(),
                    ra,
                    $urandom(),
                    $urandom(),
                    gp,
                    gn
                );
                if (b.words[b.count][23:18] == CopLoop) begin
                  if (ready_at[t][b.words[b.count][15:11]] > cycle) continue;
                end
              end
            end
            SlotM0, SlotM1: begin
              if ($urandom_range(1) == 0 && free_lane(cycle + 1 + LatLane) >= 0) begin
                b.words[b.count] = op_i(s, $urandom_range(MemLdw, MemLdbu), rd, 0, 0, gp, gn);
                ready_at[t][rd] = cycle + LatLane;
                dest_used[rd] = 1'b1;
              end else begin
                b.words[b.count] = op_i(s, $urandom_range(MemStw, MemStb), ra, 0, 0, gp, gn);
              end
            end
            SlotV2: begin
              if ($urandom_range(1) == 0 && !v2_plan.exists(cycle + 1 + LatV2)) begin
                b.words[b.count] = op_r(s, ValRmax, rd, 0, 0, gp, gn);
                ready_at[t][rd] = cycle + LatV2;
                dest_used[rd] = 1'b1;
              end else begin
                b.words[b.count] = op_r(s, ValSplat, 0, ra, 0, gp, gn);
              end
            end
            default: begin
              b.words[b.count] = op_r(s, MacMuls, 0, 0, rb, 0, gp, gn);
            end
          endcase
          b.phys[b.count] = phys;
          b.count++;
          taken[phys] = 1'b1;
          if (phys != s) taken[s] = 1'b1;
        end
        if (b.count > 0) cycle_bundles.push_back(b);
      end
      run_cycle();
    end
    idle(8);
  endtask

  // Flag every planned event that was left unchecked
  task automatic check_drained();
    foreach (exp_swb[c]) begin
      if (c >= cycle && exp_swb[c].size() > 0) begin
        errors++;
        $error("expected scalar writes at cycle %0d never checked", c);
      end
    end
    foreach (exp_ctl[c]) begin
      if (c >= cycle) begin
        errors++;
        $error("expected ctl at cycle %0d never checked", c);
      end
    end
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    $display("tb_scalar: running %s", test_name);
    rd_op = '0;
    kill = '0;
    v2_swb = '0;
    v2_next = '0;
    lane = '0;
    lane_next = '0;
    lane_data = '0;
    foreach (thread_pc[t]) thread_pc[t] = 16'(t * 16'h0400);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #100ps;
    rst_n = 1'b1;
    init_registers();
    if (test_name == "ops" || test_name == "all") test_ops();
    if (test_name == "bypass" || test_name == "all") test_bypass();
    if (test_name == "guard" || test_name == "all") test_guard();
    if (test_name == "kill" || test_name == "all") test_kill();
    if (test_name == "ctl" || test_name == "all") test_ctl();
    if (test_name == "random" || test_name == "all") test_random(4000);
    check_drained();
    $display("tb_scalar: %0d cycles, %0d writes, %0d operand sets and %0d control outcomes checked",
             cycle, checked_writes, checked_operands, checked_ctl);
    if (checked_writes == 0 || checked_operands == 0) begin
      errors++;
      $error("nothing was checked");
    end
    if (errors != 0) begin
      $error("%0d mismatches", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
