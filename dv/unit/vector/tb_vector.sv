// Vector unit testbench

module tb_vector;
  import gj_pkg::*;

`ifdef GJ_SMALL
  localparam gj_cfg_t Cfg = GjSmallCfg;
`else
  localparam gj_cfg_t Cfg = GjLargeCfg;
`endif
  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned VecBits = Cfg.vec_bits;
  localparam int unsigned Lanes = VecBits / 16;
  localparam int unsigned VecPorts = 4 + ReturnLanes;
  localparam int unsigned ScalarPort = VecPorts;
  localparam int unsigned Window = 16;
  localparam int unsigned WatchdogCycles = 100000;
  localparam int unsigned MaxErrors = 20;
  localparam int NeverWritten = -1000;

  typedef logic [VecBits-1:0] vec_t;
  typedef logic [Lanes-1:0][AccBits-1:0] acc_t;

  typedef struct {
    logic [ThreadBits-1:0] thread;
    logic [4:0]            idx;
    vec_t                  data;
  } expect_t;

  typedef struct {
    int unsigned cycle;
    int unsigned thread;
    bit          value;
    bit          from_cr;
  } sat_event_t;

  // DUT connections
  logic                                    clk;
  logic                                    rst_n;
  gj_op_t   [   NumSlots-1:0]              rd_op;
  logic     [    Threads-1:0]              kill;
  logic     [   NumSlots-1:0]              ex1_guard;
  logic     [   NumSlots-1:0][       31:0] ex1_sa;
  logic     [   NumSlots-1:0][       31:0] ex1_sb;
  logic     [   NumSlots-1:0][VecBits-1:0] ex1_va;
  logic     [   NumSlots-1:0][VecBits-1:0] ex1_vb;
  gj_lane_t [ReturnLanes-1:0]              lane;
  gj_lane_t [ReturnLanes-1:0]              lane_next;
  logic     [ReturnLanes-1:0][VecBits-1:0] lane_data;
  gj_crw_t                                 crw;
  gj_vwb_t  [            1:0]              mac_wb;
  logic     [            1:0][VecBits-1:0] mac_wdata;
  gj_vwb_t  [            1:0]              alu_wb;
  logic     [            1:0][VecBits-1:0] alu_wdata;
  gj_swb_t                                 v2_swb;
  logic     [    Threads-1:0]              sat;
  logic     [    Threads-1:0][       61:0] gold;
  logic     [ ThreadBits-1:0]              dbg_thread;
  logic     [            4:0]              dbg_index;
  logic     [            5:0]              dbg_word;
  logic                                    dbg_vector_we;
  logic                                    dbg_acc_we;
  logic     [           31:0]              dbg_wdata;
  logic     [           31:0]              dbg_vector_rdata;
  logic     [           31:0]              dbg_acc_rdata;

  tb_vector_dut #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_op_i    (rd_op),
      .kill_i     (kill),
      .ex1_guard_i(ex1_guard),
      .ex1_sa_i   (ex1_sa),
      .ex1_sb_i   (ex1_sb),
      .ex1_va_o   (ex1_va),
      .ex1_vb_o   (ex1_vb),
      .lane_i     (lane),
      .lane_next_i(lane_next),
      .lane_data_i(lane_data),
      .crw_i      (crw),
      .mac_wb_o   (mac_wb),
      .mac_wdata_o(mac_wdata),
      .alu_wb_o   (alu_wb),
      .alu_wdata_o(alu_wdata),
      .v2_swb_o   (v2_swb),
      .sat_o      (sat),
      .gold_o     (gold),
      .dbg_thread_i(dbg_thread),
      .dbg_index_i(dbg_index),
      .dbg_word_i(dbg_word),
      .dbg_vector_we_i(dbg_vector_we),
      .dbg_acc_we_i(dbg_acc_we),
      .dbg_wdata_i(dbg_wdata),
      .dbg_vector_rdata_o(dbg_vector_rdata),
      .dbg_acc_rdata_o(dbg_acc_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Drives queued for future cycles, indexed by cycle modulo Window
  gj_op_t      [   NumSlots-1:0]       drv_op             [ Window];
  logic        [   NumSlots-1:0]       drv_guard          [ Window];
  logic        [   NumSlots-1:0][31:0] drv_sa             [ Window];
  logic        [   NumSlots-1:0][31:0] drv_sb             [ Window];
  logic        [    Threads-1:0]       drv_kill           [ Window];
  gj_crw_t                             drv_crw            [ Window];
  gj_lane_t    [ReturnLanes-1:0]       drv_lane           [ Window];
  vec_t        [ReturnLanes-1:0]       drv_lane_data      [ Window];

  // Expected results, keyed by cycle and port
  expect_t                             exp_write          [longint];
  vec_t                                exp_operand        [longint];
  sat_event_t                          sat_events         [      $];

  // Architectural model
  vec_t                                m_vreg             [Threads] [NumVregs];
  acc_t                                m_acc              [Threads] [ NumAccs];
  bit                                  m_sat_seen         [Threads];
  int                                  land_vreg          [Threads] [NumVregs];
  int                                  land_acc           [Threads] [ NumAccs];
  int                                  land_gold          [Threads];
  int                                  kill_from          [Threads];
  int                                  kill_to            [Threads];
  logic        [           30:0]       g_cinit            [Threads];
  int unsigned                         g_offset           [Threads];
  logic        [           61:0]       m_gold             [Threads];
  logic        [           61:0]       exp_gold           [longint];
  logic        [           63:0]       gold_table         [string];

  int unsigned                         now;
  int unsigned                         errors;
  int unsigned                         checks;
  int unsigned                         n_ex1_bypass;
  int unsigned                         n_rd_through;
  int unsigned                         n_acc_back_to_back;
  int unsigned                         n_sat_lanes;
  int unsigned                         n_argmax_ties;
  int unsigned                         n_killed;
  int unsigned                         n_guarded;
  int unsigned                         n_ops;
  int unsigned                         mac_count          [int];
  int unsigned                         v2_count           [int];
  int unsigned                         complex_count      [      4];
  string                               gold_dir;

  // Report a failure
  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", now, msg);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic longint key(input int unsigned cycle, input int unsigned port);
    return longint'(cycle) * 64 + port;
  endfunction

  function automatic logic signed [15:0] lane_of(input vec_t v, input int i);
    return v[16*i+:16];
  endfunction

  function automatic logic [15:0] clamp16(input longint value);
    if (value > 32767) return 16'h7fff;
    if (value < -32768) return 16'h8000;
    return value[15:0];
  endfunction

  // Model latency-1 V2 operations
  function automatic vec_t ref_v2_simple(input gj_valop_e opc, input vec_t va, input vec_t vb,
                                         input logic [31:0] sa, input logic [7:0] imm);
    vec_t out;
    int   sh;
    sh = imm[3:0];
    for (int i = 0; i < Lanes; i++) begin
      longint a;
      longint b;
      logic [15:0] r;
      a = lane_of(va, i);
      b = lane_of(vb, i);
      case (opc)
        ValAdd:   r = 16'(a + b);
        ValSub:   r = 16'(a - b);
        ValAdds:  r = clamp16(a + b);
        ValSubs:  r = clamp16(a - b);
        ValAnd:   r = va[16*i+:16] & vb[16*i+:16];
        ValOr:    r = va[16*i+:16] | vb[16*i+:16];
        ValXor:   r = va[16*i+:16] ^ vb[16*i+:16];
        ValMin:   r = 16'((a < b) ? a : b);
        ValMax:   r = 16'((a > b) ? a : b);
        ValShli:  r = 16'(a * (longint'(1) << sh));
        ValSrai:  r = 16'(a >>> sh);
        ValSrli:  r = va[16*i+:16] >> sh;
        ValCmpgt: r = (a > b) ? 16'hffff : 16'h0;
        ValCmpeq: r = (a == b) ? 16'hffff : 16'h0;
        ValSplat: r = sa[15:0];
        ValSwap:  r = (i % 2 == 0) ? va[16*(i+1)+:16] : va[16*(i-1)+:16];
        ValConj:  r = (i % 2 == 0) ? 16'(a) : clamp16(-a);
        ValSflip: r = vb[i] ? clamp16(-a) : 16'(a);
        default:  r = 'x;
      endcase
      out[16*i+:16] = r;
    end
    return out;
  endfunction

  // Model latency-2 vector operations
  function automatic vec_t ref_v2_permute(input gj_valop_e opc, input vec_t va, input vec_t vb,
                                          input logic [7:0] imm);
    vec_t out;
    for (int i = 0; i < Lanes; i++) begin
      int src;
      if (opc == ValShuf) begin
        src = vb[16*i+:16] % Lanes;
      end else begin
        src = (i + int'($signed(imm))) % int'(Lanes);
        if (src < 0) src += Lanes;
      end
      out[16*i+:16] = va[16*src+:16];
    end
    return out;
  endfunction

  // Model latency-2 scalar operations
  function automatic logic [31:0] ref_v2_scalar(input gj_valop_e opc, input vec_t va,
                                                input logic [7:0] imm);
    longint best;
    int best_lane;
    int ties;
    best = lane_of(va, 0);
    best_lane = 0;
    for (int i = 1; i < Lanes; i++) begin
      if (lane_of(va, i) > best) begin
        best = lane_of(va, i);
        best_lane = i;
      end
    end
    ties = 0;
    for (int i = 0; i < Lanes; i++) begin
      if (lane_of(va, i) == best) ties++;
    end
    if (opc == ValRargmax && ties > 1) n_argmax_ties++;
    case (opc)
      ValRmax:    return 32'(best);
      ValRargmax: return 32'(best_lane);
      default:    return 32'(lane_of(va, imm % Lanes));
    endcase
  endfunction

  // Model MAC operations element by element
  function automatic acc_t ref_mac(input gj_macop_e opc, input acc_t acc, input vec_t va,
                                   input vec_t vb, input logic [15:0] sb, input bit half);
    acc_t out;
    out = acc;
    case (opc)
      MacMul, MacMac, MacMsu, MacMuls, MacMacs, MacMsus, MacClr, MacMov: begin
        for (int i = 0; i < Lanes; i++) begin
          longint a;
          longint b;
          longint product;
          longint old;
          a = lane_of(va, i);
          b = (opc inside {MacMuls, MacMacs, MacMsus}) ? longint'($signed(sb)) : lane_of(vb, i);
          product = a * b;
          old = longint'($signed(acc[i]));
          case (opc)
            MacMul, MacMuls: out[i] = 40'(product);
            MacMac, MacMacs: out[i] = 40'(old + product);
            MacMsu, MacMsus: out[i] = 40'(old - product);
            MacClr:          out[i] = '0;
            default:         out[i] = 40'(a);
          endcase
        end
      end
      default: begin
        for (int k = 0; k < Lanes / 4; k++) begin
          int re;
          longint ar;
          longint ai;
          longint br;
          longint bi;
          longint pr;
          longint pi;
          re = (half ? Lanes / 2 : 0) + 2 * k;
          ar = lane_of(va, re);
          ai = lane_of(va, re + 1);
          br = lane_of(vb, re);
          bi = lane_of(vb, re + 1);
          if (opc inside {MacCmacj, MacCmulj}) begin
            pr = ar * br + ai * bi;
            pi = ai * br - ar * bi;
          end else begin
            pr = ar * br - ai * bi;
            pi = ar * bi + ai * br;
          end
          case (opc)
            MacCmul, MacCmulj: begin
              out[re]   = 40'(pr);
              out[re+1] = 40'(pi);
            end
            MacCmsu: begin
              out[re]   = 40'(longint'($signed(acc[re])) - pr);
              out[re+1] = 40'(longint'($signed(acc[re+1])) - pi);
            end
            default: begin
              out[re]   = 40'(longint'($signed(acc[re])) + pr);
              out[re+1] = 40'(longint'($signed(acc[re+1])) + pi);
            end
          endcase
        end
      end
    endcase
    return out;
  endfunction

  // Model VRD readout
  function automatic vec_t ref_vrd(input acc_t acc, input int shift, output bit saturated);
    vec_t out;
    saturated = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      longint value;
      value = longint'($signed(acc[i]));
      if (shift > 0) value = value + (longint'(1) << (shift - 1));
      value = value >>> shift;
      if (value > 32767 || value < -32768) begin
        saturated = 1'b1;
        n_sat_lanes++;
      end
      out[16*i+:16] = clamp16(value);
    end
    return out;
  endfunction

  // Build an operation as decode would deliver it
  function automatic gj_op_t make_op(input gj_slot_e slot, input int thread, input logic [5:0] opc,
                                     input logic [4:0] d, input logic [4:0] a, input logic [4:0] b,
                                     input logic [2:0] c, input bit imm_form, input bit va_en,
                                     input bit vb_en);
    gj_insn_t insn;
    gj_op_t   op;
    insn = '{
        stop: 1'b1,
        slot: slot,
        gneg: 1'b0,
        gpred: 3'd0,
        opc: opc,
        d: d,
        a: a,
        b: b,
        c: c
    };
    op = '0;
    op.valid = 1'b1;
    op.thread = ThreadBits'(thread);
    op.enc_slot = insn.slot;
    op.opc = insn.opc;
    op.d = insn.d;
    op.a = insn.a;
    op.b = insn.b;
    op.c = insn.c;
    op.imm = imm_form ? 32'($signed(insn[7:0])) : 32'($signed(insn[12:0]));
    op.va_en = va_en;
    op.va = insn.a[3:0];
    op.vb_en = vb_en;
    op.vb = insn.b[3:0];
    return op;
  endfunction

  // Queue an operation issued in cycle now
  function automatic void queue_op(input int slot, input gj_op_t op, input bit guard,
                                   input logic [31:0] sa, input logic [31:0] sb);
    drv_op[(now+1)%Window][slot]    = op;
    drv_guard[(now+2)%Window][slot] = guard;
    drv_sa[(now+2)%Window][slot]    = sa;
    drv_sb[(now+2)%Window][slot]    = sb;
    n_ops++;
  endfunction

  function automatic bit killed(input int thread);
    return int'(now) >= kill_from[thread] && int'(now) <= kill_to[thread];
  endfunction

  // Count reads served by the bypasses
  function automatic void note_read(input int thread, input int r);
    if (land_vreg[thread][r] == int'(now) + 2) n_ex1_bypass++;
    if (land_vreg[thread][r] == int'(now) + 1) n_rd_through++;
  endfunction

  function automatic bit vreg_ready(input int thread, input int r);
    return land_vreg[thread][r] <= int'(now) + 2;
  endfunction

  function automatic bit vdest_ready(input int thread, input int r, input int latency);
    return int'(now) + 2 + latency > land_vreg[thread][r];
  endfunction

  function automatic void expect_write(input int cycle, input int port, input int thread,
                                       input int idx, input vec_t data);
    expect_t e;
    if (exp_write.exists(key(cycle, port))) begin
      fail($sformatf("testbench expects two writes on port %0d in cycle %0d", port, cycle));
    end
    e.thread = ThreadBits'(thread);
    e.idx = 5'(idx);
    e.data = data;
    exp_write[key(cycle, port)] = e;
  endfunction

  function automatic bit is_permute(input gj_valop_e opc);
    return opc inside {ValShuf, ValRot};
  endfunction

  function automatic bit is_reduce(input gj_valop_e opc);
    return opc inside {ValRmax, ValRargmax, ValExt};
  endfunction

  function automatic bit v2_reads_b(input gj_valop_e opc);
    return opc inside {ValAdd, ValSub, ValAdds, ValSubs, ValAnd, ValOr, ValXor, ValMin, ValMax,
                       ValCmpgt, ValCmpeq, ValSflip, ValShuf};
  endfunction

  function automatic bit v2_reads_a(input gj_valop_e opc);
    return !(opc inside {ValSplat, ValGgen, ValGinit, ValGjmp});
  endfunction

  function automatic bit v2_imm_form(input gj_valop_e opc);
    return opc inside {ValShli, ValSrai, ValSrli, ValRot, ValExt};
  endfunction

  // Step the Gold state {x2, x1} by the recurrences, bit i holding x(n+i)
  function automatic logic [61:0] gold_advance(input logic [61:0] state, input int unsigned steps);
    logic [30:0] x1;
    logic [30:0] x2;
    x1 = state[30:0];
    x2 = state[61:31];
    for (int unsigned n = 0; n < steps; n++) begin
      x1 = {x1[3] ^ x1[0], x1[30:1]};
      x2 = {x2[3] ^ x2[2] ^ x2[1] ^ x2[0], x2[30:1]};
    end
    return {x2, x1};
  endfunction

  // Expect the new state on gold_o in the landing cycle, where MFCR reads it in EX1
  function automatic void expect_gold(input int cycle, input int thread);
    exp_gold[key(cycle, thread)] = m_gold[thread];
  endfunction

  function automatic string gold_key(input logic [30:0] c_init, input int unsigned offset);
    return $sformatf("%08x_%06x", c_init, offset);
  endfunction

  // Issue a V2 operation, or return 0 when the schedule would break a latency
  function automatic bit try_v2(input int thread, input gj_valop_e opc, input int d, input int a,
                                input int b, input logic [7:0] imm, input logic [31:0] sa,
                                input bit guard);
    gj_op_t op;
    bit drop;
    int latency;
    latency = (is_permute(opc) || is_reduce(opc)) ? 2 : 1;
    if (v2_reads_a(opc) && !vreg_ready(thread, a)) return 0;
    if (v2_reads_b(opc) && !vreg_ready(thread, b)) return 0;
    if (!is_reduce(
            opc
        ) && !(opc inside {ValGinit, ValGjmp}) && !vdest_ready(
            thread, d, latency
        )) begin
      return 0;
    end
    if (opc == ValGgen && land_gold[thread] > int'(now) + 2) return 0;
    if (opc == ValGjmp && land_gold[thread] > int'(now) + 2) return 0;
    if (opc == ValGinit && land_gold[thread] >= int'(now) + 6) return 0;

    op = make_op(
        SlotV2,
        thread,
        opc,
        5'(d),
        5'(a),
        5'(v2_imm_form(
            opc
        ) ? imm[7:3] : 5'(b)),
        v2_imm_form(
            opc
        ) ? imm[2:0] : 3'd0,
        v2_imm_form(
            opc
        ),
        v2_reads_a(
            opc
        ),
        v2_reads_b(
            opc)
    );
    queue_op(2, op, guard, sa, 32'h0);
    drop = !guard || killed(thread);
    if (!guard) n_guarded++;
    if (drop) begin
      if (killed(thread)) n_killed++;
      return 1;
    end
    if (v2_reads_a(opc)) note_read(thread, a);
    if (v2_reads_b(opc)) note_read(thread, b);
    v2_count[int'(opc)]++;

    case (opc)
      ValGgen: begin
        string k;
        vec_t  value;
        k = gold_key(g_cinit[thread], g_offset[thread]);
        value = '0;
        if (!gold_table.exists(k)) begin
          fail($sformatf("no reference word for Gold key %s", k));
        end else begin
          value[63:0] = gold_table[k];
        end
        g_offset[thread] += 64;
        land_gold[thread] = now + 3;
        m_gold[thread] = gold_advance(m_gold[thread], 64);
        expect_gold(now + 3, thread);
        expect_write(now + 3, 2, thread, d, value);
        m_vreg[thread][d] = value;
        land_vreg[thread][d] = now + 3;
      end
      ValGinit: begin
        g_cinit[thread]   = sa[30:0];
        g_offset[thread]  = 0;
        land_gold[thread] = now + 6;
        m_gold[thread]    = gold_advance({sa[30:0], 31'h1}, GoldNc);
        expect_gold(now + 6, thread);
      end
      ValGjmp: begin
        g_offset[thread] += sa[19:0];
        land_gold[thread] = now + 6;
        m_gold[thread] = gold_advance(m_gold[thread], sa[19:0]);
        expect_gold(now + 6, thread);
      end
      ValShuf, ValRot: begin
        vec_t value;
        value = ref_v2_permute(opc, m_vreg[thread][a], m_vreg[thread][b], imm);
        expect_write(now + 4, 3, thread, d, value);
        m_vreg[thread][d] = value;
        land_vreg[thread][d] = now + 4;
      end
      ValRmax, ValRargmax, ValExt: begin
        vec_t value;
        value = '0;
        value[31:0] = ref_v2_scalar(opc, m_vreg[thread][a], imm);
        expect_write(now + 4, ScalarPort, thread, d, value);
      end
      default: begin
        vec_t value;
        value = ref_v2_simple(opc, m_vreg[thread][a], m_vreg[thread][b], sa, imm);
        expect_write(now + 3, 2, thread, d, value);
        m_vreg[thread][d] = value;
        land_vreg[thread][d] = now + 3;
      end
    endcase
    return 1;
  endfunction

  // Issue a V0 or V1 operation other than VRD
  function automatic bit try_mac(input int slot, input int thread, input gj_macop_e opc,
                                 input int acc, input int a, input int b, input bit half,
                                 input logic [15:0] sb, input bit guard);
    gj_op_t op;
    bit scalar;
    bit reads_b;
    bit accumulates;
    scalar = opc inside {MacMuls, MacMacs, MacMsus};
    reads_b = !scalar && !(opc inside {MacClr, MacMov});
    accumulates = opc inside {MacMac, MacMsu, MacMacs, MacMsus, MacCmac, MacCmsu, MacCmacj}
        || (opc inside {MacCmul, MacCmulj});
    if (opc != MacClr && !vreg_ready(thread, a)) return 0;
    if (reads_b && !vreg_ready(thread, b)) return 0;
    if (accumulates && land_acc[thread][acc] > int'(now) + 3) return 0;
    if (int'(now) + 4 <= land_acc[thread][acc]) return 0;

    op = make_op(
        slot ? SlotV1 : SlotV0,
        thread,
        opc,
        5'(acc),
        5'(a),
        5'(b),
        {
          2'b00, half
        },
        1'b0,
        opc != MacClr,
        reads_b
    );
    queue_op(slot, op, guard, 32'h0, {16'h0, sb});
    if (!guard) n_guarded++;
    if (!guard || killed(thread)) begin
      if (killed(thread)) n_killed++;
      return 1;
    end
    if (opc != MacClr) note_read(thread, a);
    if (reads_b) note_read(thread, b);
    if (land_acc[thread][acc] == int'(now) + 3) n_acc_back_to_back++;
    mac_count[int'(opc)]++;
    if (opc inside {MacCmul, MacCmac, MacCmsu, MacCmacj, MacCmulj}) begin
      complex_count[{opc inside {MacCmacj, MacCmulj}, half}]++;
    end
    m_acc[thread][acc] =
        ref_mac(opc, m_acc[thread][acc], m_vreg[thread][a], m_vreg[thread][b], sb, half);
    land_acc[thread][acc] = now + 4;
    return 1;
  endfunction

  // Issue VRD on V0 or V1
  function automatic bit try_vrd(input int slot, input int thread, input int d, input int acc,
                                 input int shift, input bit guard);
    gj_op_t op;
    bit saturated;
    vec_t value;
    sat_event_t event_sat;
    if (land_acc[thread][acc] > int'(now) + 3) return 0;
    if (!vdest_ready(thread, d, 3)) return 0;

    op = make_op(
        slot ? SlotV1 : SlotV0,
        thread,
        MacRd,
        5'(d),
        5'(acc),
        5'(shift >> 3),
        3'(shift),
        1'b1,
        1'b0,
        1'b0
    );
    queue_op(slot, op, guard, 32'h0, 32'h0);
    if (!guard) n_guarded++;
    if (!guard || killed(thread)) begin
      if (killed(thread)) n_killed++;
      return 1;
    end
    if (land_acc[thread][acc] == int'(now) + 3) n_acc_back_to_back++;
    mac_count[int'(MacRd)]++;
    value = ref_vrd(m_acc[thread][acc], shift, saturated);
    expect_write(now + 5, slot, thread, d, value);
    m_vreg[thread][d] = value;
    land_vreg[thread][d] = now + 5;
    if (saturated) begin
      event_sat = '{cycle: now + 5, thread: thread, value: 1'b1, from_cr: 1'b0};
      sat_events.push_back(event_sat);
    end
    return 1;
  endfunction

  // Vector read on M0 or M1, checked at the EX1 operand
  function automatic bit try_store_read(input int slot, input int thread, input int r);
    gj_op_t op;
    if (!vreg_ready(thread, r)) return 0;
    op = make_op(slot == 3 ? SlotM0 : SlotM1, thread, MemStv, 5'(r), 5'(r), 5'd0, 3'd0, 1'b1, 1'b1,
                 1'b0);
    op.va = 4'(r);
    queue_op(slot, op, 1'b1, 32'h0, 32'h0);
    note_read(thread, r);

    // Expect no operand of a killed read, which may take a killed V2 write from the bypass
    if (killed(thread)) n_killed++;
    else exp_operand[key(now+2, slot)] = m_vreg[thread][r];
    return 1;
  endfunction

  // Load return lane writing cycle now + 6, as a load of latency 4
  function automatic bit try_lane(input int k, input int thread, input int r, input bit vector,
                                  input vec_t data);
    int cycle;
    cycle = now + 6;
    if (vector && !vdest_ready(thread, r, 4)) return 0;
    drv_lane[cycle%Window][k] = '{
        valid: 1'b1,
        thread: ThreadBits'(thread),
        vector: vector,
        idx: 5'(r)
    };
    drv_lane_data[cycle%Window][k] = data;
    if (vector) begin
      expect_write(cycle, 4 + k, thread, r, data);
      m_vreg[thread][r] = data;
      land_vreg[thread][r] = cycle;
    end
    return 1;
  endfunction

  // Kill thread in cycle now + 3, which drops its operations issued from now to now + 2
  function automatic void plan_kill(input int thread);
    drv_kill[(now+3)%Window][thread] = 1'b1;
    kill_from[thread] = now;
    kill_to[thread] = now + 2;
  endfunction

  // MTCR broadcast in cycle now + 1
  function automatic void plan_crw(input int thread, input logic [7:0] crn,
                                   input logic [31:0] data);
    sat_event_t event_sat;
    drv_crw[(now+1)%Window] = '{valid: 1'b1, thread: ThreadBits'(thread), crn: crn, data: data};
    if (crn == CrStatus) begin
      event_sat = '{cycle: now + 2, thread: thread, value: data[0], from_cr: 1'b1};
      sat_events.push_back(event_sat);
    end
  endfunction

  // Compare the outputs of the current cycle
  task automatic check_cycle();
    for (int p = 0; p <= ScalarPort; p++) begin
      bit valid;
      expect_t seen;
      longint k;
      k = key(now, p);
      if (p < VecPorts) begin
        valid = u_dut.u_vrf.trace_vwb[p].valid;
        seen.thread = u_dut.u_vrf.trace_vwb[p].thread;
        seen.idx = 5'(u_dut.u_vrf.trace_vwb[p].idx);
        seen.data = u_dut.u_vrf.trace_vdata[p];
      end else begin
        valid = v2_swb.valid;
        seen.thread = v2_swb.thread;
        seen.idx = v2_swb.idx;
        seen.data = '0;
        seen.data[31:0] = v2_swb.data;
      end
      if (valid && !exp_write.exists(k)) begin
        fail($sformatf("unexpected write on port %0d: thread %0d reg %0d", p, seen.thread, seen.idx
             ));
      end else if (!valid && exp_write.exists(k)) begin
        fail($sformatf(
             "missing write on port %0d: thread %0d reg %0d",
             p,
             exp_write[k].thread,
             exp_write[k].idx
             ));
        exp_write.delete(k);
      end else if (valid) begin
        checks++;
        if (seen.thread != exp_write[k].thread || seen.idx != exp_write[k].idx) begin
          fail($sformatf(
               "port %0d wrote thread %0d reg %0d, expected thread %0d reg %0d",
               p,
               seen.thread,
               seen.idx,
               exp_write[k].thread,
               exp_write[k].idx
               ));
        end else if (seen.data !== exp_write[k].data) begin
          fail($sformatf(
               "port %0d thread %0d reg %0d data\n  got  %h\n  want %h",
               p,
               seen.thread,
               seen.idx,
               seen.data,
               exp_write[k].data
               ));
        end
        exp_write.delete(k);
      end
    end

    for (int s = 3; s <= 4; s++) begin
      longint k;
      k = key(now, s);
      if (exp_operand.exists(k)) begin
        checks++;
        if (ex1_va[s] !== exp_operand[k]) begin
          fail($sformatf(
               "EX1 operand of slot %0d\n  got  %h\n  want %h", s, ex1_va[s], exp_operand[k]));
        end
        exp_operand.delete(k);
      end
    end

    for (int t = 0; t < Threads; t++) begin
      longint k;
      k = key(now, t);
      if (exp_gold.exists(k)) begin
        checks++;
        if (gold[t] !== exp_gold[k]) begin
          fail($sformatf(
               "Gold state of thread %0d in its landing cycle\n  got  %h\n  want %h",
               t,
               gold[t],
               exp_gold[k]
               ));
        end
        exp_gold.delete(k);
      end
    end

    // Apply sticky-flag events visible from this cycle. An MTCR event was written a cycle
    // earlier than a VRD event of the same cycle, so it goes first.
    for (int pass = 0; pass < 2; pass++) begin
      foreach (sat_events[i]) begin
        if (sat_events[i].cycle == now && sat_events[i].from_cr == (pass == 0)) begin
          m_sat_seen[sat_events[i].thread] = sat_events[i].value;
        end
      end
    end
    sat_events = sat_events.find(e) with (e.cycle > now);
    for (int t = 0; t < Threads; t++) begin
      if (sat[t] !== m_sat_seen[t]) begin
        fail($sformatf(
             "sticky saturation of thread %0d is %b, expected %b", t, sat[t], m_sat_seen[t]));
      end
    end
  endtask

  // Advance one cycle and apply the queued drives
  task automatic step();
    int w;
    @(negedge clk);
    now++;
    w = now % Window;
    rd_op = drv_op[w];
    ex1_guard = drv_guard[w];
    ex1_sa = drv_sa[w];
    ex1_sb = drv_sb[w];
    kill = drv_kill[w];
    crw = drv_crw[w];
    lane = drv_lane[w];
    lane_data = drv_lane_data[w];
    lane_next = drv_lane[(now+1)%Window];
    drv_op[w] = '0;
    drv_guard[w] = '0;
    drv_sa[w] = '0;
    drv_sb[w] = '0;
    drv_kill[w] = '0;
    drv_crw[w] = '0;
    drv_lane[w] = '0;
    drv_lane_data[w] = '0;
    #1;
    check_cycle();
  endtask

  task automatic drain();
    repeat (10) step();
    if (exp_gold.size() != 0) begin
      fail($sformatf("%0d Gold state checks never reached", exp_gold.size()));
      exp_gold.delete();
    end
    if (exp_write.size() != 0 || exp_operand.size() != 0) begin
      fail($sformatf(
           "%0d expected writes and %0d operands never seen", exp_write.size(), exp_operand.size()
           ));
      exp_write.delete();
      exp_operand.delete();
    end
  endtask

  function automatic vec_t random_vec(input int style);
    vec_t v;
    for (int i = 0; i < Lanes; i++) begin
      case (style)
        0: v[16*i+:16] = 16'($urandom);
        1: v[16*i+:16] = 16'($urandom_range(0, 6)) - 16'd3;
        2: v[16*i+:16] = ($urandom_range(0, 1) != 0) ? 16'h7fff : 16'h8000;
        default: v[16*i+:16] = 16'($urandom_range(0, 255)) - 16'd128;
      endcase
    end
    return v;
  endfunction

  // Preload every register through the load lanes
  task automatic preload();
    int k;
    k = 0;
    for (int t = 0; t < Threads; t++) begin
      for (int r = 0; r < NumVregs; r++) begin
        if (!try_lane(k, t, r, 1'b1, random_vec(r % 4))) fail("preload could not be scheduled");
        k++;
        if (k == ReturnLanes) begin
          k = 0;
          step();
        end
      end
    end
    drain();
  endtask

  task automatic require(input bit ok, input string what);
    if (!ok) fail($sformatf("directed step could not issue: %s", what));
  endtask

  // Producers followed by consumers at exact distances
  task automatic test_bypass();
    int base_ex1;
    int base_rd;
    $display("[%0d] bypass distances", now);
    for (int gap = 1; gap <= 4; gap++) begin
      // Latency 1 producer
      require(try_v2(0 % Threads, ValAdd, 1, 2, 3, 8'd0, 32'h0, 1'b1), "VADD producer");
      repeat (gap) step();
      require(try_v2(0 % Threads, ValSub, 4, 1, 1, 8'd0, 32'h0, 1'b1), "VSUB consumer");
      step();
      // Latency 2 producer
      require(try_v2(1 % Threads, ValShuf, 5, 6, 7, 8'd0, 32'h0, 1'b1), "VSHUF producer");
      repeat (gap + 1) step();
      require(try_v2(1 % Threads, ValXor, 8, 5, 6, 8'd0, 32'h0, 1'b1), "VXOR consumer");
      step();
      // Latency 3 producer on each MAC slot
      require(try_mac(gap % 2, 2 % Threads, MacMul, 1, 2, 3, 1'b0, 16'h0, 1'b1), "VMUL");
      step();
      require(try_vrd(gap % 2, 2 % Threads, 9, 1, 4, 1'b1), "VRD producer");
      repeat (gap + 2) step();
      require(try_v2(2 % Threads, ValAdd, 10, 9, 9, 8'd0, 32'h0, 1'b1), "VADD consumer");
      require(try_mac(1 - gap % 2, 2 % Threads, MacMac, 2, 9, 9, 1'b0, 16'h0, 1'b1),
              "VMAC consumer");
      step();
      // Lane write as a latency-4 load
      require(try_lane(gap % ReturnLanes, 3 % Threads, 11, 1'b1, random_vec(0)), "lane write");
      repeat (gap + 3) step();
      require(try_v2(3 % Threads, ValOr, 12, 11, 11, 8'd0, 32'h0, 1'b1), "VOR consumer");
      step();
    end
    drain();
    base_ex1 = n_ex1_bypass;
    base_rd  = n_rd_through;
    if (base_ex1 == 0 || base_rd == 0) begin
      fail($sformatf("bypass paths not exercised: EX1 %0d, RD %0d", base_ex1, base_rd));
    end
  endtask

  // Back-to-back MACs into one accumulator, then readout at many shifts
  task automatic test_mac_chain();
    int shifts[9] = '{0, 1, 2, 7, 15, 16, 20, 31, 39};
    $display("[%0d] back-to-back MACs and VRD shifts", now);
    for (int t = 0; t < Threads; t++) begin
      require(try_mac(0, t, MacMov, 3, 4, 0, 1'b0, 16'h0, 1'b1), "VAMOV");
      step();
      for (int n = 0; n < 6; n++) begin
        require(try_mac(n % 2, t, (n % 3 == 2) ? MacMsu : MacMac, 3, n, n + 1, 1'b0, 16'h0, 1'b1),
                "VMAC chain");
        step();
      end
      foreach (shifts[i]) begin
        require(try_vrd(i % 2, t, 13 + i % 3, 3, shifts[i], 1'b1), "VRD chain");
        step();
      end
    end
    drain();
  endtask

  // Sticky saturation set by VRD and cleared by MTCR
  task automatic test_sticky();
    $display("[%0d] sticky saturation", now);
    for (int t = 0; t < Threads; t++) begin
      require(try_lane(0, t, 14, 1'b1, {Lanes{16'h7fff}}), "lane");
      repeat (4) step();
      require(try_mac(0, t, MacMul, 5, 14, 14, 1'b0, 16'h0, 1'b1), "VMUL max");
      step();
      require(try_vrd(1, t, 15, 5, 0, 1'b1), "VRD saturating");
      step();
      require(try_vrd(0, t, 15, 5, 30, 1'b1), "VRD in range");
      repeat (8) step();
      plan_crw(t, CrStatus, 32'h0);
      repeat (4) step();
      require(try_vrd(0, t, 15, 5, 30, 1'b1), "VRD in range after clear");
      repeat (8) step();
    end
    drain();
  endtask

  // Argmax with ties at known lanes
  task automatic test_argmax_ties();
    vec_t v;
    $display("[%0d] VRARGMAX ties", now);
    v = '0;
    v[16*(Lanes-3)+:16] = 16'd500;
    v[16*5+:16] = 16'd500;
    v[16*(Lanes-1)+:16] = 16'd500;
    require(try_lane(0, 0, 0, 1'b1, v), "tie vector");
    require(try_lane(1, 0, 1, 1'b1, {Lanes{16'h8000}}), "all equal");
    repeat (4) step();
    require(try_v2(0, ValRargmax, 2, 0, 0, 8'd0, 32'h0, 1'b1), "argmax");
    step();
    require(try_v2(0, ValRargmax, 3, 1, 0, 8'd0, 32'h0, 1'b1), "argmax all equal");
    step();
    require(try_v2(0, ValRmax, 4, 1, 0, 8'd0, 32'h0, 1'b1), "max all equal");
    step();
    drain();
  endtask

  // Random legal traffic on V0, V1, V2, M0, M1 and the lanes
  task automatic test_random(input int cycles);
    gj_macop_e mac_ops[15] = '{
        MacMul,
        MacMac,
        MacMsu,
        MacMuls,
        MacMacs,
        MacMsus,
        MacCmul,
        MacCmac,
        MacCmsu,
        MacCmacj,
        MacCmulj,
        MacClr,
        MacMov,
        MacRd,
        MacRd
    };
    gj_valop_e v2_ops[23] = '{
        ValAdd,
        ValSub,
        ValAdds,
        ValSubs,
        ValAnd,
        ValOr,
        ValXor,
        ValMin,
        ValMax,
        ValShli,
        ValSrai,
        ValSrli,
        ValCmpgt,
        ValCmpeq,
        ValSplat,
        ValSwap,
        ValConj,
        ValSflip,
        ValShuf,
        ValRot,
        ValRmax,
        ValRargmax,
        ValExt
    };
    $display("[%0d] random traffic for %0d cycles", now, cycles);
    for (int n = 0; n < cycles; n++) begin
      if ($urandom_range(0, 59) == 0) begin
        int t;
        t = $urandom_range(0, Threads - 1);
        if (int'(now) > kill_to[t] + 3) plan_kill(t);
      end
      if ($urandom_range(0, 39) == 0) begin
        plan_crw($urandom_range(0, Threads - 1), CrStatus, {31'h0, 1'($urandom_range(0, 3) == 0)});
      end
      for (int slot = 0; slot < 2; slot++) begin
        for (int attempt = 0; attempt < 4; attempt++) begin
          int t;
          gj_macop_e opc;
          bit guard;
          bit done;
          t = $urandom_range(0, Threads - 1);
          opc = mac_ops[$urandom_range(0, 14)];
          guard = $urandom_range(0, 11) != 0;
          if (opc == MacRd) begin
            done = try_vrd(
                slot,
                t,
                $urandom_range(
                    0, 15
                ),
                $urandom_range(
                    0, 7
                ),
                ($urandom_range(
                    0, 3
                ) == 0) ? $urandom_range(
                    0, 39
                ) : $urandom_range(
                    8, 24
                ),
                guard
            );
          end else begin
            done = try_mac(
                slot,
                t,
                opc,
                $urandom_range(
                    0, 7
                ),
                $urandom_range(
                    0, 15
                ),
                $urandom_range(
                    0, 15
                ),
                1'($urandom),
                16'($urandom),
                guard
            );
          end
          if (done) break;
        end
      end
      for (int attempt = 0; attempt < 4; attempt++) begin
        gj_valop_e opc;
        opc = v2_ops[$urandom_range(0, 22)];
        if (try_v2(
                $urandom_range(
                    0, Threads - 1
                ),
                opc,
                $urandom_range(
                    0, 15
                ),
                $urandom_range(
                    0, 15
                ),
                $urandom_range(
                    0, 15
                ),
                8'($urandom),
                $urandom,
                $urandom_range(
                    0, 11) != 0
            )) begin
          break;
        end
      end
      for (int s = 3; s <= 4; s++) begin
        if ($urandom_range(0, 2) == 0) begin
          void'(try_store_read(s, $urandom_range(0, Threads - 1), $urandom_range(0, 15)));
        end
      end
      for (int k = 0; k < ReturnLanes; k++) begin
        if ($urandom_range(0, 5) == 0) begin
          bit vector;
          vector = $urandom_range(0, 3) != 0;
          void'(try_lane(
              k,
              $urandom_range(
                  0, Threads - 1
              ),
              vector ? $urandom_range(
                  0, 15
              ) : $urandom_range(
                  0, 31
              ),
              vector,
              random_vec(
                  $urandom_range(0, 3))
          ));
        end
      end
      step();
      if (n % 1000 == 999) begin
        $display("[%0d] random: %0d ops, %0d checks", now, n_ops, checks);
      end
    end
    drain();
  endtask

  // Gold scenario, planned before the run so that py3gpp can supply the words
  typedef struct {
    gj_valop_e   opc;
    logic [31:0] value;
    bit          guard;
    bit          kill;
  } gold_step_t;

  gold_step_t gold_plan[Threads][$];

  function automatic void plan_gold(output string requests[$]);
    for (int t = 0; t < Threads; t++) begin
      logic [30:0] c_init;
      int unsigned offset;
      gold_step_t s;
      case (t)
        0: c_init = 31'h0;
        1: c_init = 31'h7fffffff;
        default: c_init = 31'($urandom);
      endcase
      gold_plan[t] = {};
      // Start with GINIT and several GGEN in a row
      s = '{opc: ValGinit, value: {1'b0, c_init}, guard: 1'b1, kill: 1'b0};
      gold_plan[t].push_back(s);
      offset = 0;
      for (int n = 0; n < 4; n++) begin
        s = '{opc: ValGgen, value: 0, guard: 1'b1, kill: 1'b0};
        gold_plan[t].push_back(s);
        requests.push_back($sformatf("%08x %06x", c_init, offset));
        offset += 64;
      end
      // Guarded-off and killed steps change nothing
      s = '{opc: ValGgen, value: 0, guard: 1'b0, kill: 1'b0};
      gold_plan[t].push_back(s);
      s = '{opc: ValGjmp, value: 32'(1000 + t), guard: 1'b1, kill: 1'b1};
      gold_plan[t].push_back(s);
      s = '{opc: ValGgen, value: 0, guard: 1'b1, kill: 1'b1};
      gold_plan[t].push_back(s);
      // Jumps by random counts, each followed by GGEN
      for (int n = 0; n < 4; n++) begin
        int unsigned count;
        count = (n == 3 && t == 0) ? (32'h80000 | $urandom_range(0, 32'h7fff)) :
            ((n == 2) ? $urandom_range(0, 31) : $urandom_range(0, 20000));
        s = '{opc: ValGjmp, value: count, guard: 1'b1, kill: 1'b0};
        gold_plan[t].push_back(s);
        offset += count;
        s = '{opc: ValGgen, value: 0, guard: 1'b1, kill: 1'b0};
        gold_plan[t].push_back(s);
        requests.push_back($sformatf("%08x %06x", c_init, offset));
        offset += 64;
        if (n == 1) begin
          s = '{opc: ValGgen, value: 0, guard: 1'b1, kill: 1'b0};
          gold_plan[t].push_back(s);
          requests.push_back($sformatf("%08x %06x", c_init, offset));
          offset += 64;
        end
      end
      // Restore through the control registers, then start over by jumping 1600
      s = '{opc: ValNop, value: {1'b0, c_init}, guard: 1'b1, kill: 1'b0};
      gold_plan[t].push_back(s);
      s = '{opc: ValGjmp, value: GoldNc, guard: 1'b1, kill: 1'b0};
      gold_plan[t].push_back(s);
      s = '{opc: ValGgen, value: 0, guard: 1'b1, kill: 1'b0};
      gold_plan[t].push_back(s);
      requests.push_back($sformatf("%08x %06x", c_init, 0));
    end
  endfunction

  task automatic load_gold_reference(input string requests[$]);
    string req_file;
    string exp_file;
    int fd;
    int status;
    int count;
    logic [31:0] c_init;
    logic [31:0] offset;
    logic [63:0] word;
    req_file = {gold_dir, "/gold_requests.txt"};
    exp_file = {gold_dir, "/gold_expected.txt"};
    void'($system({"mkdir -p ", gold_dir}));
    fd = $fopen(req_file, "w");
    if (fd == 0) $fatal(1, "cannot write %s", req_file);
    foreach (requests[i]) $fdisplay(fd, "%s", requests[i]);
    $fclose(fd);
    $display("[%0d] running py3gpp reference for %0d words", now, requests.size());
    status = $system({"python3 dv/unit/vector/gold_ref.py ", req_file, " ", exp_file});
    if (status != 0) $fatal(1, "Gold reference script failed with status %0d", status);
    fd = $fopen(exp_file, "r");
    if (fd == 0) $fatal(1, "cannot read %s", exp_file);
    count = 0;
    while ($fscanf(
        fd, "%h %h %h", c_init, offset, word
    ) == 3) begin
      gold_table[gold_key(c_init[30:0], offset)] = word;
      count++;
    end
    $fclose(fd);
    if (count != requests.size()) begin
      $fatal(1, "Gold reference has %0d words for %0d requests", count, requests.size());
    end
  endtask

  task automatic test_gold();
    int pos[Threads];
    int busy_until[Threads];
    int done;
    $display("[%0d] Gold generator", now);
    foreach (pos[t]) begin
      pos[t] = 0;
      busy_until[t] = 0;
    end
    done = 0;
    while (done < Threads) begin
      done = 0;
      for (int t = 0; t < Threads; t++) begin
        gold_step_t s;
        if (pos[t] >= gold_plan[t].size()) begin
          done++;
          continue;
        end
        if (int'(now) < busy_until[t] || killed(t)) continue;
        s = gold_plan[t][pos[t]];
        if (s.opc == ValNop) begin
          // Write x1 = 1 and x2 = c_init through MTCR, one per cycle
          if (land_gold[t] >= int'(now) + 1) continue;
          plan_crw(t, CrGoldX1, 32'h1);
          step();
          plan_crw(t, CrGoldX2, s.value);
          step();
          step();
          if (gold[t] !== {s.value[30:0], 31'h1}) begin
            fail($sformatf("Gold state of thread %0d after MTCR is %h", t, gold[t]));
          end
          checks++;
          g_cinit[t]  = s.value[30:0];
          g_offset[t] = 0;
          g_offset[t] -= GoldNc;
          m_gold[t] = {s.value[30:0], 31'h1};
          pos[t]++;
          continue;
        end
        if (s.kill) plan_kill(t);
        if (try_v2(t, s.opc, 6 + t, 0, 0, 8'd0, s.value, s.guard)) begin
          pos[t]++;
          if (s.kill) busy_until[t] = now + 3;
          break;
        end
      end
      step();
    end
    drain();
  endtask

  // Read every register back through the M-slot ports
  task automatic final_scan();
    $display("[%0d] register scan", now);
    for (int t = 0; t < Threads; t++) begin
      for (int r = 0; r < NumVregs; r += 2) begin
        require(try_store_read(3, t, r), "scan M0");
        require(try_store_read(4, t, r + 1), "scan M1");
        step();
      end
    end
    drain();
  endtask

  // One debug port access with the pipeline idle, returning the value before any write
  task automatic debug_access(input int thread, input int index, input int word, input bit vector,
                              input bit write, input logic [31:0] wdata,
                              output logic [31:0] rdata);
    @(negedge clk);
    dbg_thread    = ThreadBits'(thread);
    dbg_index     = 5'(index);
    dbg_word      = 6'(word);
    dbg_wdata     = wdata;
    dbg_vector_we = write && vector;
    dbg_acc_we    = write && !vector;
    @(negedge clk);
    dbg_vector_we = 1'b0;
    dbg_acc_we    = 1'b0;
    rdata         = vector ? dbg_vector_rdata : dbg_acc_rdata;
  endtask

  function automatic logic [31:0] acc_word(input int thread, input int acc, input int word);
    logic [AccBits-1:0] lane_value;
    lane_value = m_acc[thread][acc][word/2];
    return (word % 2 == 0) ? lane_value[31:0] : 32'(lane_value[AccBits-1:32]);
  endfunction

  task automatic debug_check(input int thread, input int index, input int word, input bit vector);
    logic [31:0] value;
    logic [31:0] expected;
    debug_access(thread, index, word, vector, 1'b0, '0, value);
    expected = vector ? m_vreg[thread][index][32*word+:32] : acc_word(thread, index, word);
    checks++;
    if (value !== expected) begin
      fail($sformatf("debug read of %s%0d word %0d of thread %0d: %h, expected %h",
                     vector ? "V" : "ACC", index, word, thread, value, expected));
    end
  endtask

  // Read every register through the debug ports, write some and use them in the pipeline
  task automatic test_debug();
    logic [31:0] value;
    logic [31:0] unused;
    int          r;
    int          w;
    int          a;
    int          lane;
    $display("[%0d] debug read of every vector word and accumulator half lane", now);
    for (int t = 0; t < Threads; t++) begin
      for (int reg_index = 0; reg_index < NumVregs; reg_index++) begin
        for (int word = 0; word < VecBits / 32; word++) debug_check(t, reg_index, word, 1'b1);
      end
      for (int acc = 0; acc < NumAccs; acc++) begin
        for (int word = 0; word < 2 * Lanes; word++) debug_check(t, acc, word, 1'b0);
      end
    end

    $display("[%0d] debug writes", now);
    for (int t = 0; t < Threads; t++) begin
      r     = (5 * t + 3) % NumVregs;
      w     = (3 * t + 1) % (VecBits / 32);
      value = $urandom;
      debug_access(t, r, w, 1'b1, 1'b1, value, unused);
      m_vreg[t][r][32*w+:32] = value;
      for (int word = 0; word < VecBits / 32; word++) debug_check(t, r, word, 1'b1);

      a     = (t + 2) % NumAccs;
      lane  = (3 * t + 1) % Lanes;
      value = $urandom;
      debug_access(t, a, 2 * lane, 1'b0, 1'b1, value, unused);
      m_acc[t][a][lane][31:0] = value;
      value = $urandom;
      debug_access(t, a, 2 * lane + 1, 1'b0, 1'b1, value, unused);
      m_acc[t][a][lane][AccBits-1:32] = value[AccBits-33:0];
      for (int word = 0; word < 2 * Lanes; word++) debug_check(t, a, word, 1'b0);
    end

    // The pipeline sees the written values: store the vectors and read out the accumulators
    $display("[%0d] pipeline reads of debug-written registers", now);
    for (int t = 0; t < Threads; t++) begin
      r = (5 * t + 3) % NumVregs;
      a = (t + 2) % NumAccs;
      require(try_store_read(3, t, r), "store of a debug-written vector");
      require(try_vrd(0, t, (r + 1) % NumVregs, a, 0, 1'b1), "VRD of a debug-written accumulator");
      step();
    end
    drain();
    for (int t = 0; t < Threads; t++) begin
      r = (5 * t + 3) % NumVregs;
      require(try_store_read(3, t, (r + 1) % NumVregs), "store of the VRD result");
      step();
    end
    drain();
  endtask

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  initial begin
    string requests[$];
    int random_cycles;
    if (!$value$plusargs("gold_dir=%s", gold_dir)) gold_dir = "build/vector";
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 4000;
    $display("tb_vector: %0d threads, %0d lanes", Threads, Lanes);

    now = 0;
    errors = 0;
    foreach (complex_count[i]) complex_count[i] = 0;
    for (int w = 0; w < Window; w++) begin
      drv_op[w] = '0;
      drv_guard[w] = '0;
      drv_sa[w] = '0;
      drv_sb[w] = '0;
      drv_kill[w] = '0;
      drv_crw[w] = '0;
      drv_lane[w] = '0;
      drv_lane_data[w] = '0;
    end
    for (int t = 0; t < Threads; t++) begin
      m_sat_seen[t] = 1'b0;
      land_gold[t] = NeverWritten;
      kill_from[t] = NeverWritten;
      kill_to[t] = NeverWritten;
      g_cinit[t] = '0;
      g_offset[t] = 0;
      m_gold[t] = 'x;
      for (int r = 0; r < NumVregs; r++) land_vreg[t][r] = NeverWritten;
      for (int a = 0; a < NumAccs; a++) begin
        land_acc[t][a] = NeverWritten;
        m_acc[t][a] = '0;
      end
    end

    plan_gold(requests);
    load_gold_reference(requests);

    rd_op = '0;
    kill = '0;
    ex1_guard = '0;
    ex1_sa = '0;
    ex1_sb = '0;
    crw = '0;
    lane = '0;
    lane_next = '0;
    lane_data = '0;
    dbg_thread = '0;
    dbg_index = '0;
    dbg_word = '0;
    dbg_vector_we = 1'b0;
    dbg_acc_we = 1'b0;
    dbg_wdata = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Accumulators are not reset, so clear them first
    $display("[%0d] clear accumulators", now);
    for (int t = 0; t < Threads; t++) begin
      for (int a = 0; a < NumAccs; a += 2) begin
        require(try_mac(0, t, MacClr, a, 0, 0, 1'b0, 16'h0, 1'b1), "VACLR");
        require(try_mac(1, t, MacClr, a + 1, 0, 0, 1'b0, 16'h0, 1'b1), "VACLR");
        step();
      end
    end
    drain();

    $display("[%0d] preload registers", now);
    preload();
    test_bypass();
    test_mac_chain();
    test_sticky();
    test_argmax_ties();
    test_gold();
    test_random(random_cycles);
    final_scan();
    test_debug();

    $display(
        "tb_vector: %0d operations, %0d checks, EX1 bypass reads %0d, RD write-through reads %0d",
        n_ops, checks, n_ex1_bypass, n_rd_through);
    $display("tb_vector: back-to-back accumulator uses %0d, saturated lanes %0d, argmax ties %0d",
             n_acc_back_to_back, n_sat_lanes, n_argmax_ties);
    $display("tb_vector: killed operations %0d, guarded-off operations %0d", n_killed, n_guarded);
    if (n_acc_back_to_back == 0 || n_sat_lanes == 0 || n_argmax_ties == 0 || n_killed == 0
        || n_guarded == 0) begin
      fail("a required case was never exercised");
    end
    // Require every operation of V0, V1 and V2 and every complex form
    for (int opc = 1; opc < 64; opc++) begin
      if (gj_macop_e'(opc) inside {MacMul, MacMac, MacMsu, MacMuls, MacMacs, MacMsus, MacCmul,
                                   MacCmac, MacCmsu, MacCmacj, MacCmulj, MacRd, MacClr, MacMov}
          && !mac_count.exists(
              opc
          )) begin
        fail($sformatf("MAC operation 0x%02x never executed", opc));
      end
      if (gj_valop_e'(opc) inside {[ValAdd:ValSflip], [ValShuf:ValExt], [ValGgen:ValGjmp]}
          && !v2_count.exists(
              opc
          )) begin
        fail($sformatf("V2 operation 0x%02x never executed", opc));
      end
    end
    foreach (complex_count[i]) begin
      if (complex_count[i] == 0) begin
        fail($sformatf("complex form %0d (conjugate %0d, half %0d) never executed", i, i / 2, i % 2
             ));
      end
    end
    $display("tb_vector: complex MACs by form (plain/conjugate, half 0/1): %0d %0d %0d %0d",
             complex_count[0], complex_count[1], complex_count[2], complex_count[3]);
    if (errors != 0) $fatal(1, "tb_vector: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
