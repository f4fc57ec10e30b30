// Vector MAC slot pipeline

module gj_vmac_slot
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter int unsigned Slot = 0,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned VecBits = Cfg.vec_bits,
    localparam int unsigned Lanes = VecBits / 16
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Decode fields that only other units read
    input  gj_op_t                                rd_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [   Threads-1:0]              kill_i,
    input  logic                                  ex1_guard_i,
    input  logic    [          15:0]              ex1_sb_i,
    input  logic    [   VecBits-1:0]              ex1_va_i,
    input  logic    [   VecBits-1:0]              ex1_vb_i,
    output logic    [ThreadBits-1:0]              ex2_thread_o,
    output logic    [           2:0]              ex2_acc_o,
    input  logic    [     Lanes-1:0][AccBits-1:0] ex2_acc_i,
    output logic    [ThreadBits-1:0]              ex3_thread_o,
    output logic    [           2:0]              ex3_acc_o,
    output logic                                  acc_we_o,
    output logic    [     Lanes-1:0]              acc_lane_we_o,
    output logic    [     Lanes-1:0][AccBits-1:0] acc_wdata_o,
    output logic                                  sat_o,
    output gj_vwb_t                               wb_o,
    output gj_vwb_t                               wb_next_o,
    output logic    [   VecBits-1:0]              wdata_o
);

  localparam int unsigned TidBits = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam int unsigned ProdBits = 32;
  localparam int unsigned PartBits = 16;
  localparam int unsigned ShiftBits = 6;
  localparam int unsigned WideBits = 1 << ShiftBits;

  typedef logic signed [15:0] lane_t;
  typedef logic signed [ProdBits:0] sum_t;
  typedef logic signed [7:0] high_byte_t;
  typedef logic signed [8:0] low_byte_t;
  typedef logic [PartBits-1:0] part_t;

  // Byte products of one lane, each exact in 16 bits
  typedef struct packed {
    part_t high_high;
    part_t high_low;
    part_t low_high;
    part_t low_low;
  } parts_t;
  typedef logic signed [AccBits-1:0] acc_t;

  typedef enum logic [1:0] {
    KindReal,
    KindComplex,
    KindRead
  } kind_e;

  typedef enum logic [2:0] {
    RouteVector,
    RouteScalar,
    RouteZero,
    RouteOne,
    RouteComplex
  } route_e;

  // Product signs per lane, set to subtract
  typedef struct packed {
    logic even_first;
    logic even_second;
    logic odd_first;
    logic odd_second;
  } signs_t;

  typedef struct packed {
    logic [ThreadBits-1:0] thread;
    gj_macop_e             opc;
    logic [4:0]            d;
    logic [2:0]            a;
    logic                  half;
    logic [ShiftBits-1:0]  shift;
  } ex1_op_t;

  typedef struct packed {
    logic [ThreadBits-1:0] thread;
    kind_e                 kind;
    logic                  accumulate;
    signs_t                signs;
    logic                  half;
    logic [2:0]            acc;
    logic [3:0]            vd;
    logic [ShiftBits-1:0]  shift;
  } ctl_t;

  logic                     ex1_valid_q;
  ex1_op_t                  ex1_q;
  route_e                   ex1_route_q;
  logic                     ex1_fire;
  logic                     ex1_known;
  ctl_t                     ex1_ctl;
  lane_t   [     Lanes-1:0] va;
  lane_t   [     Lanes-1:0] vb;
  lane_t   [     Lanes-1:0] mul_a;
  lane_t   [     Lanes-1:0] mul_b;
  lane_t   [     Lanes-1:0] complex_a;
  lane_t   [     Lanes-1:0] complex_b;
  parts_t  [     Lanes-1:0] ex1_parts;

  logic                     ex2_valid_q;
  ctl_t                     ex2_q;
  parts_t  [     Lanes-1:0] ex2_parts_q;

  sum_t    [     Lanes-1:0] ex2_sum;

  logic                     ex3_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The product signs are applied in EX2, and synthesis drops their EX3 copy
  ctl_t                     ex3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_t    [     Lanes-1:0] ex3_sum_q;
  acc_t    [     Lanes-1:0] ex3_acc_q;
  logic    [     Lanes-1:0] lane_sat;
  lane_t   [     Lanes-1:0] read_lanes;

  logic                     ex4_valid_q;
  logic    [ThreadBits-1:0] ex4_thread_q;
  logic    [           3:0] ex4_vd_q;
  logic    [   VecBits-1:0] ex4_data_q;
  logic    [     Lanes-1:0] ex4_sat_q;

  // Choose the multiplier operands in RD, which keeps the opcode decode off the EX1 multiply
  function automatic route_e operand_route(input gj_macop_e opc);
    case (opc)
      MacMuls, MacMacs, MacMsus: return RouteScalar;
      MacClr: return RouteZero;
      MacMov: return RouteOne;
      MacCmul, MacCmac, MacCmsu, MacCmacj, MacCmulj: return RouteComplex;
      default: return RouteVector;
    endcase
  endfunction

  // Capture the RD operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_valid_q <= 1'b0;
    end else begin
      ex1_valid_q <= rd_op_i.valid && !kill_i[TidBits'(rd_op_i.thread)];
    end
  end

  always_ff @(posedge clk_i) begin
    ex1_q.thread <= rd_op_i.thread;
    ex1_q.opc    <= gj_macop_e'(rd_op_i.opc);
    ex1_q.d      <= rd_op_i.d;
    ex1_q.a      <= rd_op_i.a[2:0];
    ex1_q.half   <= rd_op_i.c[0];
    ex1_q.shift  <= rd_op_i.imm[ShiftBits-1:0];
    ex1_route_q  <= operand_route(gj_macop_e'(rd_op_i.opc));
  end

  assign va = ex1_va_i;
  assign vb = ex1_vb_i;

  // Decode the operation
  always_comb begin
    ex1_known          = 1'b1;
    ex1_ctl.thread     = ex1_q.thread;
    ex1_ctl.kind       = KindReal;
    ex1_ctl.accumulate = 1'b0;
    ex1_ctl.signs      = '0;
    ex1_ctl.half       = ex1_q.half;
    ex1_ctl.acc        = ex1_q.d[2:0];
    ex1_ctl.vd         = ex1_q.d[3:0];
    ex1_ctl.shift      = ex1_q.shift;
    case (ex1_q.opc)
      MacMul, MacMuls, MacClr, MacMov: ;
      MacMac, MacMacs:                 ex1_ctl.accumulate = 1'b1;
      MacMsu, MacMsus: begin
        ex1_ctl.accumulate = 1'b1;
        ex1_ctl.signs = '{
            even_first: 1'b1,
            even_second: 1'b0,
            odd_first: 1'b1,
            odd_second: 1'b0
        };
      end
      MacCmul, MacCmac: begin
        ex1_ctl.kind = KindComplex;
        ex1_ctl.accumulate = ex1_q.opc == MacCmac;
        ex1_ctl.signs = '{
            even_first: 1'b0,
            even_second: 1'b1,
            odd_first: 1'b0,
            odd_second: 1'b0
        };
      end
      MacCmsu: begin
        ex1_ctl.kind = KindComplex;
        ex1_ctl.accumulate = 1'b1;
        ex1_ctl.signs = '{
            even_first: 1'b1,
            even_second: 1'b0,
            odd_first: 1'b1,
            odd_second: 1'b1
        };
      end
      MacCmacj, MacCmulj: begin
        ex1_ctl.kind = KindComplex;
        ex1_ctl.accumulate = ex1_q.opc == MacCmacj;
        ex1_ctl.signs = '{
            even_first: 1'b0,
            even_second: 1'b0,
            odd_first: 1'b1,
            odd_second: 1'b0
        };
      end
      MacRd: begin
        ex1_ctl.kind = KindRead;
        ex1_ctl.acc  = ex1_q.a;
      end
      default:                         ex1_known = 1'b0;
    endcase
  end

  assign ex1_fire = ex1_valid_q && ex1_guard_i && ex1_known && !kill_i[TidBits'(ex1_q.thread)];

  // Pair complex operands so that output lane m of the half uses multipliers 2m and 2m+1
  always_comb begin
    for (int m = 0; m < HalfLanes; m++) begin
      lane_t real_b;
      lane_t imag_b;
      complex_a[2*m] = ex1_q.half ? va[HalfLanes+(m&~1)] : va[m&~1];
      complex_a[2*m+1] = ex1_q.half ? va[HalfLanes+(m|1)] : va[m|1];
      real_b = ex1_q.half ? vb[HalfLanes+(m&~1)] : vb[m&~1];
      imag_b = ex1_q.half ? vb[HalfLanes+(m|1)] : vb[m|1];
      complex_b[2*m] = (m % 2 == 0) ? real_b : imag_b;
      complex_b[2*m+1] = (m % 2 == 0) ? imag_b : real_b;
    end
  end

  // Route operands to the multipliers
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      mul_a[j] = va[j];
      mul_b[j] = vb[j];
    end
    case (ex1_route_q)
      RouteScalar: begin
        for (int j = 0; j < Lanes; j++) begin
          mul_b[j] = ex1_sb_i;
        end
      end
      // Zero both inputs so that VACLR never depends on the register it does not read
      RouteZero: begin
        mul_a = '0;
        mul_b = '0;
      end
      RouteOne: begin
        for (int j = 0; j < Lanes; j++) begin
          mul_b[j] = 16'sd1;
        end
      end
      RouteComplex: begin
        mul_a = complex_a;
        mul_b = complex_b;
      end
      default: ;
    endcase
  end

  // Multiply the byte pairs in EX1 and add them in EX2. EX1 has the time because its operands
  // come from registers through the bypass, while a whole 16x16 product misses the cycle in EX2.
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      high_byte_t a_high;
      high_byte_t b_high;
      low_byte_t  a_low;
      low_byte_t  b_low;
      a_high = mul_a[j][15:8];
      b_high = mul_b[j][15:8];
      a_low = {1'b0, mul_a[j][7:0]};
      b_low = {1'b0, mul_b[j][7:0]};
      ex1_parts[j].high_high = part_t'(a_high * b_high);
      ex1_parts[j].high_low = part_t'(a_high * b_low);
      ex1_parts[j].low_high = part_t'(a_low * b_high);
      ex1_parts[j].low_low = part_t'(a_low * b_low);
    end
  end

  // Register the partial products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_valid_q <= 1'b0;
    end else begin
      ex2_valid_q <= ex1_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    ex2_q       <= ex1_ctl;
    ex2_parts_q <= ex1_parts;
  end

  // Read the accumulator in EX2
  assign ex2_thread_o = ex2_q.thread;
  assign ex2_acc_o = ex2_q.acc;

  // Advance to EX3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex3_valid_q <= 1'b0;
    end else begin
      ex3_valid_q <= ex2_valid_q && !kill_i[TidBits'(ex2_q.thread)];
    end
  end

  // Pair, sign and add the byte products of each output lane in one sum, so that EX2 holds a
  // single carry chain. A negated product is the complement of its four parts plus four.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      parts_t first;
      parts_t second;
      logic   negate_first;
      logic   negate_second;
      sum_t   first_mask;
      sum_t   second_mask;
      int unsigned m;
      m = lane % HalfLanes;
      if (ex2_q.kind == KindComplex) begin
        first  = ex2_parts_q[2*m];
        second = ex2_parts_q[2*m+1];
      end else begin
        first  = ex2_parts_q[lane];
        second = '0;
      end
      negate_first  = (lane % 2 == 1) ? ex2_q.signs.odd_first : ex2_q.signs.even_first;
      negate_second = (lane % 2 == 1) ? ex2_q.signs.odd_second : ex2_q.signs.even_second;
      first_mask = {(ProdBits + 1) {negate_first}};
      second_mask = {(ProdBits + 1) {negate_second}};
      ex2_sum[lane] = ((sum_t'($signed(first.high_high)) <<< 16) ^ first_mask)
          + ((sum_t'($signed(first.high_low)) <<< 8) ^ first_mask)
          + ((sum_t'($signed(first.low_high)) <<< 8) ^ first_mask)
          + (sum_t'(first.low_low) ^ first_mask)
          + ((sum_t'($signed(second.high_high)) <<< 16) ^ second_mask)
          + ((sum_t'($signed(second.high_low)) <<< 8) ^ second_mask)
          + ((sum_t'($signed(second.low_high)) <<< 8) ^ second_mask)
          + (sum_t'(second.low_low) ^ second_mask)
          + sum_t'({negate_first, 2'b00}) + sum_t'({negate_second, 2'b00});
    end
  end

  always_ff @(posedge clk_i) begin
    ex3_q     <= ex2_q;
    ex3_acc_q <= ex2_acc_i;
    ex3_sum_q <= ex2_sum;
  end

  assign ex3_thread_o = ex3_q.thread;
  assign ex3_acc_o = ex3_q.acc;

  // Accumulate
  always_comb begin
    acc_we_o = ex3_valid_q && ex3_q.kind != KindRead;
    for (int lane = 0; lane < Lanes; lane++) begin
      acc_t base;
      base = ex3_q.accumulate ? ex3_acc_q[lane] : '0;
      if (ex3_q.kind == KindComplex) begin
        acc_lane_we_o[lane] = (lane >= HalfLanes) == ex3_q.half;
      end else begin
        acc_lane_we_o[lane] = 1'b1;
      end
      acc_wdata_o[lane] = base + acc_t'(ex3_sum_q[lane]);
    end
  end

  // Shift, round and saturate for VRD
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [WideBits-1:0] wide;
      logic signed [   AccBits:0] shifted;
      logic                       round_bit;
      wide = WideBits'(ex3_acc_q[lane]);
      round_bit = (ex3_q.shift == '0) ? 1'b0 : wide[ShiftBits'(ex3_q.shift-1)];
      shifted = (AccBits + 1)'(wide >>> ex3_q.shift) + (AccBits + 1)'(round_bit);
      lane_sat[lane] = 1'b0;
      read_lanes[lane] = shifted[15:0];
      if (shifted > (AccBits + 1)'(32767)) begin
        lane_sat[lane]   = 1'b1;
        read_lanes[lane] = 16'sh7fff;
      end else if (shifted < -(AccBits + 1)'(32768)) begin
        lane_sat[lane]   = 1'b1;
        read_lanes[lane] = 16'sh8000;
      end
    end
  end

  // Drive the VRD write port in EX4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex4_valid_q <= 1'b0;
    end else begin
      ex4_valid_q <= ex3_valid_q && ex3_q.kind == KindRead;
    end
  end

  always_ff @(posedge clk_i) begin
    ex4_thread_q <= ex3_q.thread;
    ex4_vd_q     <= ex3_q.vd;
    ex4_data_q   <= read_lanes;
    ex4_sat_q    <= lane_sat;
  end

  assign sat_o = ex4_valid_q && |ex4_sat_q;
  assign wb_o = '{valid: ex4_valid_q, thread: ex4_thread_q, idx: ex4_vd_q};
  assign wdata_o = ex4_data_q;

  // Give the VRD write of the next cycle to the register file's bypass select
  assign wb_next_o = '{
          valid: ex3_valid_q && ex3_q.kind == KindRead,
          thread: ex3_q.thread,
          idx: ex3_q.vd
      };

`ifndef SYNTHESIS
  a_thread_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex1_valid_q |-> int'(ex1_q.thread) < Threads)
  else $error("MAC operation of an absent thread on slot %0d", Slot);

  a_mac_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_op_i.valid |-> rd_op_i.enc_slot inside {SlotV0, SlotV1})
  else $error("non-MAC operation on MAC slot %0d", Slot);
`endif

endmodule
