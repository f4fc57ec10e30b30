// Scalar slot datapath

module gj_scalar_alu
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic    [ ThreadBits-1:0] thread_i,
    input  logic    [            5:0] opc_i,
    input  logic    [            4:0] d_i,
    input  logic    [           12:0] imm_i,
    input  logic                      guard_i,
    input  logic    [           31:0] sa_i,
    input  logic    [           31:0] sb_i,
    input  logic    [Cfg.threads-1:0] kill_i,
    output gj_swb_t                   alu_wb_o,
    output gj_pwb_t                   pwb_o,
    output gj_swb_t                   mul_wb_o,
    output logic    [ ThreadBits-1:0] mul_next_thread_o,
    output logic    [            4:0] mul_next_idx_o
);

  logic    [MaxThreads-1:0] kill;
  logic                     go;
  gj_sop_e                  opcode;
  logic    [          31:0] imm8;
  logic    [          31:0] imm13;
  logic                     use_imm;
  logic    [          31:0] operand_b;
  logic    [           4:0] shift;
  logic                     equal;
  logic                     less;
  logic                     less_unsigned;
  logic    [          31:0] result;
  logic                     writes_reg;
  logic                     writes_pred;
  logic                     pred_data;
  logic                     is_mul;

  assign kill = MaxThreads'(kill_i);
  assign go = valid_i && guard_i && !kill[thread_i];

  // Decode immediates
  assign opcode = gj_sop_e'(opc_i);
  assign imm8 = {{24{imm_i[7]}}, imm_i[7:0]};
  assign imm13 = {{19{imm_i[12]}}, imm_i};

  always_comb begin
    unique case (opcode)
      SopAddi, SopAndi, SopOri, SopXori, SopShli, SopShri, SopSrai: use_imm = 1'b1;
      SopCmpeqi, SopCmpnei, SopCmplti, SopCmpgti: use_imm = 1'b1;
      default: use_imm = 1'b0;
    endcase
  end

  assign operand_b = use_imm ? imm8 : sb_i;
  assign shift = operand_b[4:0];

  // Share one adder between add, subtract and the compares
  logic        subtract;
  logic [31:0] addend;
  logic        carry;
  logic [31:0] total;

  assign subtract = !(opcode inside {SopAdd, SopAddi});
  assign addend = subtract ? ~operand_b : operand_b;

  gj_prefix_add #(
      .Width(32)
  ) u_add (
      .a_i    (sa_i),
      .b_i    (addend),
      .carry_i(subtract),
      .sum_o  (total),
      .carry_o(carry)
  );

  // Derive the compares from the difference
  assign equal = sa_i == operand_b;
  assign less = (sa_i[31] != operand_b[31]) ? sa_i[31] : total[31];
  assign less_unsigned = !carry;

  // Select the result
  always_comb begin
    result = '0;
    writes_reg = 1'b1;
    writes_pred = 1'b0;
    pred_data = 1'b0;
    is_mul = 1'b0;
    unique case (opcode)
      SopAdd, SopAddi, SopSub: result = total;
      SopAnd, SopAndi: result = sa_i & operand_b;
      SopOr, SopOri: result = sa_i | operand_b;
      SopXor, SopXori: result = sa_i ^ operand_b;
      SopShl, SopShli: result = sa_i << shift;
      SopShr, SopShri: result = sa_i >> shift;
      SopSra, SopSrai: result = $signed(sa_i) >>> shift;
      SopMin: result = less ? sa_i : operand_b;
      SopMax: result = less ? operand_b : sa_i;
      SopMovi: result = imm13;
      SopMovsh: result = {sa_i[18:0], imm_i};
      SopMul, SopMulh: begin
        writes_reg = 1'b0;
        is_mul = 1'b1;
      end
      SopCmpeq, SopCmpeqi: begin
        writes_reg  = 1'b0;
        writes_pred = 1'b1;
        pred_data   = equal;
      end
      SopCmpne, SopCmpnei: begin
        writes_reg  = 1'b0;
        writes_pred = 1'b1;
        pred_data   = !equal;
      end
      SopCmplt, SopCmplti: begin
        writes_reg  = 1'b0;
        writes_pred = 1'b1;
        pred_data   = less;
      end
      SopCmpltu: begin
        writes_reg  = 1'b0;
        writes_pred = 1'b1;
        pred_data   = less_unsigned;
      end
      SopCmple: begin
        writes_reg  = 1'b0;
        writes_pred = 1'b1;
        pred_data   = less || equal;
      end
      SopCmpgti: begin
        writes_reg  = 1'b0;
        writes_pred = 1'b1;
        pred_data   = !(less || equal);
      end
      default: writes_reg = 1'b0;
    endcase
  end

  // Hold ALU and compare results through EX2
  logic                  alu_valid_q;
  logic                  pred_valid_q;
  logic [ThreadBits-1:0] thread_q;
  logic [           4:0] dest_q;
  logic [          31:0] result_q;
  logic                  pred_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_valid_q  <= 1'b0;
      pred_valid_q <= 1'b0;
    end else begin
      alu_valid_q  <= go && writes_reg;
      pred_valid_q <= go && writes_pred;
    end
  end

  always_ff @(posedge clk_i) begin
    thread_q    <= thread_i;
    dest_q      <= d_i;
    result_q    <= result;
    pred_data_q <= pred_data;
  end

  assign alu_wb_o = '{valid: alu_valid_q, thread: thread_q, idx: dest_q, data: result_q};
  assign pwb_o = '{valid: pred_valid_q, thread: thread_q, idx: dest_q[2:0], data: pred_data_q};

  // Hold the multiply's operands into EX2, which forms the whole product
  logic                  mul_valid_q;
  logic                  mul_high_q;
  logic [ThreadBits-1:0] mul_thread_q;
  logic [           4:0] mul_dest_q;
  logic [          31:0] mul_a_q;
  logic [          31:0] mul_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= go && is_mul;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go && is_mul) begin
      mul_high_q   <= opcode == SopMulh;
      mul_thread_q <= thread_i;
      mul_dest_q   <= d_i;
      mul_a_q      <= sa_i;
      mul_b_q      <= sb_i;
    end
  end

  // Lay out the signed product as rows of bit products in the Baugh-Wooley form. A bit product
  // with exactly one sign bit enters inverted, and one constant row adds 2^32 + 2^63 to make up
  // for the inversions.
  localparam int unsigned Rows = 33;

  logic [Rows-1:0][63:0] product_rows;
  logic [     1:0][63:0] product_pair;
  logic [          63:0] product;

  always_comb begin
    product_rows = '0;
    for (int j = 0; j < 32; j++) begin
      for (int i = 0; i < 32; i++) begin
        product_rows[j][i+j] = (mul_a_q[i] & mul_b_q[j]) ^ ((i == 31) != (j == 31));
      end
    end
    product_rows[Rows-1] = (64'd1 << 32) | (64'd1 << 63);
  end

  // Reduce three rows to two at a time
  always_comb begin
    logic [Rows-1:0][63:0] rows;
    logic [Rows-1:0][63:0] next_rows;
    int count;
    int next_count;
    rows = product_rows;
    count = Rows;
    for (int level = 0; level < 10; level++) begin
      next_rows = '0;
      next_count = 0;
      for (int r = 0; r < Rows; r += 3) begin
        if (r + 2 < count) begin
          next_rows[next_count] = rows[r] ^ rows[r+1] ^ rows[r+2];
          next_rows[next_count+1] = ((rows[r] & rows[r+1]) | (rows[r] & rows[r+2])
                                     | (rows[r+1] & rows[r+2])) << 1;
          next_count = next_count + 2;
        end else if (r < count) begin
          next_rows[next_count] = rows[r];
          if (r + 1 < count) next_rows[next_count+1] = rows[r+1];
          next_count = next_count + count - r;
        end
      end
      if (count > 2) begin
        rows = next_rows;
        count = next_count;
      end
    end
    product_pair = {rows[1], rows[0]};
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The product has no carry out
  gj_prefix_add #(
      .Width(64)
  ) u_product_add (
      .a_i    (product_pair[0]),
      .b_i    (product_pair[1]),
      .carry_i(1'b0),
      .sum_o  (product),
      .carry_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Drop a multiply killed in EX2
  logic                  mul_wb_valid_q;
  logic [ThreadBits-1:0] mul_wb_thread_q;
  logic [           4:0] mul_wb_dest_q;
  logic [          31:0] mul_wb_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_wb_valid_q <= 1'b0;
    end else begin
      mul_wb_valid_q <= mul_valid_q && !kill[mul_thread_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid_q) begin
      mul_wb_thread_q <= mul_thread_q;
      mul_wb_dest_q   <= mul_dest_q;
      mul_wb_data_q   <= mul_high_q ? product[63:32] : product[31:0];
    end
  end

  assign mul_next_thread_o = mul_thread_q;
  assign mul_next_idx_o = mul_dest_q;

  assign mul_wb_o = '{
          valid: mul_wb_valid_q,
          thread: mul_wb_thread_q,
          idx: mul_wb_dest_q,
          data: mul_wb_data_q
      };

`ifndef SYNTHESIS
  // The carry-save product equals the plain product
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid_q |->
                   product == 64'($signed(mul_a_q) * $signed(mul_b_q)));

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alu_valid_q && pred_valid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_wb_valid_q |-> $past(mul_valid_q));
`endif

endmodule
