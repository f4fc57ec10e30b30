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
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Decode fields that only other units read
    input  gj_op_t                                             rd_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [   Threads-1:0]                           kill_i,
    input  logic                                               ex1_guard_i,
    input  logic    [          15:0]                           ex1_sb_i,
    input  logic    [   VecBits-1:0]                           ex1_va_i,
    input  logic    [   VecBits-1:0]                           ex1_vb_i,
    output logic    [ThreadBits-1:0]                           ex2_thread_o,
    output logic    [           2:0]                           ex2_acc_o,
    input  logic    [     Lanes-1:0][AccBits-1:0]              ex2_acc_i,
    input  logic    [           1:0][  Lanes-1:0]              ex2_forward_i,
    input  logic    [           1:0][  Lanes-1:0][AccBits-1:0] ex3_last_i,
    output logic    [ThreadBits-1:0]                           ex3_thread_o,
    output logic    [           2:0]                           ex3_acc_o,
    output logic                                               acc_we_o,
    output logic    [     Lanes-1:0]                           acc_lane_we_o,
    output logic    [     Lanes-1:0][AccBits-1:0]              acc_wdata_o,
    output logic                                               sat_o,
    output gj_vwb_t                                            wb_o,
    output gj_vwb_t                                            wb_next_o,
    output logic    [   VecBits-1:0]                           wdata_o
);

  localparam int unsigned TidBits = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam int unsigned LaneBits = 16;
  localparam int unsigned ProdBits = 2 * LaneBits;
  localparam int unsigned ShiftBits = 6;

  // Carry-save trees, each three-to-two step adding two rows to the end of the list
  localparam int unsigned ProdRows = LaneBits;
  localparam int unsigned ProdSteps = ProdRows - 2;
  localparam int unsigned PairRows = 5;
  localparam int unsigned PairSteps = PairRows - 2;
  localparam int unsigned AccRows = 3;
  localparam int unsigned ExtendBits = AccBits - ProdBits;

  typedef logic signed [LaneBits-1:0] lane_t;
  typedef logic [ProdBits-1:0] prod_row_t;
  typedef logic signed [AccBits-1:0] acc_t;

  // One product as two rows whose sum is the product plus ProdOffset, never negative
  typedef struct packed {
    prod_row_t sum;
    prod_row_t carry;
  } prod_rows_t;

  // One lane's signed pair of products as two rows whose sum modulo 2^40 is the value
  typedef struct packed {
    acc_t sum;
    acc_t carry;
  } acc_rows_t;

  // Baugh-Wooley offset: the complemented sign rows add 2^31 - 2^16 to every product
  localparam acc_t ProdOffset = acc_t'((64'd1 << (ProdBits - 1)) - (64'd1 << LaneBits));
  localparam acc_t AddTerm = -ProdOffset;
  localparam acc_t SubtractTerm = ProdOffset + acc_t'(2) - acc_t'(64'd1 << (ProdBits + 1));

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

  logic                        ex1_valid_q;
  ex1_op_t                     ex1_q;
  route_e                      ex1_route_q;
  logic                        ex1_fire;
  logic                        ex1_known;
  ctl_t                        ex1_ctl;
  lane_t      [     Lanes-1:0] va;
  lane_t      [     Lanes-1:0] vb;
  lane_t      [     Lanes-1:0] mul_a;
  lane_t      [     Lanes-1:0] mul_b;
  lane_t      [     Lanes-1:0] complex_a;
  lane_t      [     Lanes-1:0] complex_b;

  logic                        ex2_valid_q;
  ctl_t                        ex2_q;
  lane_t      [     Lanes-1:0] ex2_mul_a_q;
  lane_t      [     Lanes-1:0] ex2_mul_b_q;
  prod_rows_t [     Lanes-1:0] ex2_rows;
  acc_rows_t  [     Lanes-1:0] ex2_pair;

  logic                        ex3_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The product signs are applied in EX2, and synthesis drops their EX3 copy
  ctl_t                        ex3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  acc_rows_t  [     Lanes-1:0] ex3_pair_q;
  acc_t       [     Lanes-1:0] ex3_acc_q;
  logic       [     Lanes-1:0] ex3_take_read_q;
  logic       [     Lanes-1:0] ex3_take_first_q;
  logic       [     Lanes-1:0] ex3_take_second_q;
  logic                        ex3_reads;
  acc_t       [     Lanes-1:0] ex3_acc;
  logic       [     Lanes-1:0] lane_sat;
  lane_t      [     Lanes-1:0] read_lanes;

  logic                        ex4_valid_q;
  logic       [ThreadBits-1:0] ex4_thread_q;
  logic       [           3:0] ex4_vd_q;
  logic       [   VecBits-1:0] ex4_data_q;
  logic       [     Lanes-1:0] ex4_sat_q;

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

  // Register the routed operands. The scalar operand arrives late in EX1, so its broadcast to
  // every lane ends in a register and the multipliers run in EX2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_valid_q <= 1'b0;
    end else begin
      ex2_valid_q <= ex1_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    ex2_q       <= ex1_ctl;
    ex2_mul_a_q <= mul_a;
    ex2_mul_b_q <= mul_b;
  end

  // Reduce the partial products of each lane to two rows. The complemented sign terms keep
  // every row non-negative, so the rows never need more than 32 bits.
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      prod_row_t rows[ProdRows + 2*ProdSteps];

      // Form one row per multiplier bit
      for (int row = 0; row < ProdRows; row++) begin
        logic [LaneBits-1:0] bits;
        bits = ex2_mul_a_q[j] & {LaneBits{ex2_mul_b_q[j][row]}};
        if (row == ProdRows - 1) begin
          bits[LaneBits-2:0] = ~bits[LaneBits-2:0];
        end else begin
          bits[LaneBits-1] = ~bits[LaneBits-1];
        end
        rows[row] = prod_row_t'(bits) << row;
      end

      // Compress three rows into two, oldest first
      for (int step = 0; step < ProdSteps; step++) begin
        prod_row_t x;
        prod_row_t y;
        prod_row_t z;
        x = rows[3*step];
        y = rows[3*step+1];
        z = rows[3*step+2];
        rows[ProdRows+2*step] = x ^ y ^ z;
        rows[ProdRows+2*step+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      ex2_rows[j].sum   = rows[3*ProdSteps];
      ex2_rows[j].carry = rows[3*ProdSteps+1];
    end
  end

  // Read the accumulator in EX2
  assign ex2_thread_o = ex2_q.thread;
  assign ex2_acc_o = ex2_q.acc;

  // Pass the pair rows to EX3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex3_valid_q <= 1'b0;
    end else begin
      ex3_valid_q <= ex2_valid_q && !kill_i[TidBits'(ex2_q.thread)];
    end
  end

  // Give the constant row of a lane from its signs alone
  function automatic acc_t pair_term(input logic negate_first, input logic negate_second,
                                     input logic paired);
    case ({
      paired, negate_first, negate_second
    })
      3'b000, 3'b001: return AddTerm;
      3'b010, 3'b011: return SubtractTerm;
      3'b100: return AddTerm + AddTerm;
      3'b101, 3'b110: return AddTerm + SubtractTerm;
      default: return SubtractTerm + SubtractTerm;
    endcase
  endfunction

  // Pair and sign the products in carry-save form. A subtracted product enters as its
  // complemented rows, and the lane's constant row takes out the offsets and adds the twos.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      acc_t        rows          [PairRows + 2*PairSteps];
      prod_rows_t  first;
      prod_rows_t  second;
      logic        negate_first;
      logic        negate_second;
      prod_row_t   first_mask;
      prod_row_t   second_mask;
      logic        paired;
      logic        odd;
      int unsigned m;
      odd = lane % 2 == 1;
      m = lane % HalfLanes;
      paired = ex2_q.kind == KindComplex;
      first = paired ? ex2_rows[2*m] : ex2_rows[lane];
      second = ex2_rows[2*m+1];
      negate_first = odd ? ex2_q.signs.odd_first : ex2_q.signs.even_first;
      negate_second = odd ? ex2_q.signs.odd_second : ex2_q.signs.even_second;

      first_mask = {ProdBits{negate_first}};
      second_mask = paired ? {ProdBits{negate_second}} : '0;
      if (!paired) begin
        second = '0;
      end
      rows[0] = {ExtendBits'(0), first.sum ^ first_mask};
      rows[1] = {ExtendBits'(0), first.carry ^ first_mask};
      rows[2] = {ExtendBits'(0), second.sum ^ second_mask};
      rows[3] = {ExtendBits'(0), second.carry ^ second_mask};
      rows[4] = pair_term(negate_first, negate_second, paired);

      for (int step = 0; step < PairSteps; step++) begin
        acc_t x;
        acc_t y;
        acc_t z;
        x = rows[3*step];
        y = rows[3*step+1];
        z = rows[3*step+2];
        rows[PairRows+2*step] = x ^ y ^ z;
        rows[PairRows+2*step+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      ex2_pair[lane].sum   = rows[3*PairSteps];
      ex2_pair[lane].carry = rows[3*PairSteps+1];
    end
  end

  // Choose the accumulator source of every lane in EX2, where a lane that the EX3 write of this
  // cycle covers comes from that write's register in EX3. A MAC that does not accumulate takes
  // none, so its zero costs no gate after the registers.
  logic ex2_reads;

  assign ex2_reads = ex2_q.accumulate || ex2_q.kind == KindRead;

  always_ff @(posedge clk_i) begin
    ex3_q             <= ex2_q;
    ex3_acc_q         <= ex2_acc_i;
    ex3_pair_q        <= ex2_pair;
    ex3_take_read_q   <= {Lanes{ex2_reads}} & ~(ex2_forward_i[0] | ex2_forward_i[1]);
    ex3_take_first_q  <= {Lanes{ex2_reads}} & ex2_forward_i[0];
    ex3_take_second_q <= {Lanes{ex2_reads}} & ex2_forward_i[1];
  end

  assign ex3_reads = ex3_q.accumulate || ex3_q.kind == KindRead;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      ex3_acc[lane] = ({AccBits{ex3_take_read_q[lane]}} & ex3_acc_q[lane])
          | ({AccBits{ex3_take_first_q[lane]}} & ex3_last_i[0][lane])
          | ({AccBits{ex3_take_second_q[lane]}} & ex3_last_i[1][lane]);
    end
  end

  assign ex3_thread_o = ex3_q.thread;
  assign ex3_acc_o = ex3_q.acc;

  // Accumulate with one carry-propagate add
  always_comb begin
    acc_we_o = ex3_valid_q && ex3_q.kind != KindRead;
    for (int lane = 0; lane < Lanes; lane++) begin
      acc_t rows  [AccRows];
      acc_t sum;
      acc_t carry;
      rows[0] = ex3_acc[lane];
      rows[1] = ex3_pair_q[lane].sum;
      rows[2] = ex3_pair_q[lane].carry;
      if (ex3_q.kind == KindComplex) begin
        acc_lane_we_o[lane] = (lane >= HalfLanes) == ex3_q.half;
      end else begin
        acc_lane_we_o[lane] = 1'b1;
      end
      sum = rows[0] ^ rows[1] ^ rows[2];
      carry = ((rows[0] & rows[1]) | (rows[0] & rows[2]) | (rows[1] & rows[2])) << 1;
      acc_wdata_o[lane] = sum + carry;
    end
  end

  // Shift, round and saturate for VRD. The round bit is shifted in below the value, so one
  // shifter serves both, and saturation is read from the bits above the result before the
  // rounding add, so that only the 16-bit result waits for the carry.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [  AccBits:0] wide;
      logic        [AccBits-1:0] shifted;
      logic                      round_bit;
      logic                      sign;
      logic                      high_zero;
      logic                      high_ones;
      logic                      low_ones;
      logic                      below_min;
      wide = $signed({ex3_acc[lane], 1'b0}) >>> ex3_q.shift;
      round_bit = wide[0];
      shifted = wide[AccBits:1];
      sign = shifted[AccBits-1];
      high_zero = shifted[AccBits-1:LaneBits-1] == '0;
      high_ones = &shifted[AccBits-1:LaneBits-1];
      low_ones = &shifted[LaneBits-2:0];

      // Just below the minimum, rounding brings the value back into range
      below_min = &shifted[AccBits-1:LaneBits] && !shifted[LaneBits-1] && low_ones;

      lane_sat[lane] = 1'b0;
      read_lanes[lane] = shifted[LaneBits-1:0] + LaneBits'(round_bit);
      if (!sign && (!high_zero || (low_ones && round_bit))) begin
        lane_sat[lane]   = 1'b1;
        read_lanes[lane] = 16'sh7fff;
      end else if (sign && !high_ones && !(below_min && round_bit)) begin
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

  a_take_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex3_valid_q |-> ((ex3_take_read_q & ex3_take_first_q) | (ex3_take_read_q & ex3_take_second_q)
      | (ex3_take_first_q & ex3_take_second_q)) == '0)
  else $error("two accumulator sources in EX3 of MAC slot %0d", Slot);

  a_take_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex3_valid_q && !ex3_reads |-> (ex3_take_read_q | ex3_take_first_q | ex3_take_second_q) == '0)
  else $error("EX3 of MAC slot %0d takes an accumulator it does not read", Slot);

  a_mac_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_op_i.valid |-> rd_op_i.enc_slot inside {SlotV0, SlotV1})
  else $error("non-MAC operation on MAC slot %0d", Slot);
`endif

endmodule
