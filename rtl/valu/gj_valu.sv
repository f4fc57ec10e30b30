// Vector ALU and permute slot V2

module gj_valu
  import gj_pkg::*;
  import gj_gold_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned VecBits = Cfg.vec_bits
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the V2 slot and the fields it needs are used
    input  gj_op_t  [NumSlots-1:0]              rd_op_i,
    input  logic    [ Threads-1:0]              kill_i,
    input  logic    [NumSlots-1:0]              ex1_guard_i,
    input  logic    [NumSlots-1:0][       31:0] ex1_sa_i,
    input  logic    [NumSlots-1:0][VecBits-1:0] ex1_va_i,
    input  logic    [NumSlots-1:0][VecBits-1:0] ex1_vb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output gj_vwb_t [         1:0]              wb_o,
    output gj_vwb_t [         1:0]              wb_bypass_o,
    output gj_vwb_t [         1:0]              wb_next_o,
    output logic    [         1:0][VecBits-1:0] wdata_o,
    output gj_swb_t                             swb_o,
    output gj_lane_t                            swb_next_o,
    input  gj_crw_t                             crw_i,
    output logic    [ Threads-1:0][       61:0] gold_o
);

  localparam int unsigned Slot = 32'(SlotV2);
  localparam int unsigned Lanes = VecBits / 16;
  localparam int unsigned IdxBits = $clog2(Lanes);
  localparam int unsigned TidBits = (Threads > 1) ? $clog2(Threads) : 1;
  // Take one comparator level of the maximum in EX1, because the operands leave the register
  // file's bypass select late in the cycle
  localparam int unsigned Ex1Levels = 1;
  localparam int unsigned Leaves = Lanes >> Ex1Levels;

  typedef logic signed [15:0] lane_t;

  typedef enum logic [1:0] {
    Lat2Permute,
    Lat2Extract,
    Lat2Max,
    Lat2ArgMax
  } lat2_kind_e;

  typedef struct packed {
    logic [ThreadBits-1:0] thread;
    gj_valop_e             opc;
    logic [4:0]            d;
    logic [7:0]            imm;
  } ex1_op_t;

  typedef struct packed {
    logic [ThreadBits-1:0] thread;
    logic [4:0]            d;
    lat2_kind_e            kind;
  } ex2_op_t;

  function automatic lane_t sat16(input logic signed [16:0] value);
    if (value > 17'sd32767) begin
      return 16'sh7fff;
    end else if (value < -17'sd32768) begin
      return 16'sh8000;
    end
    return value[15:0];
  endfunction

  function automatic logic is_lat1(input gj_valop_e opc);
    case (opc)
      ValAdd, ValSub, ValAdds, ValSubs, ValAnd, ValOr, ValXor, ValMin, ValMax, ValShli, ValSrai,
      ValSrli, ValCmpgt, ValCmpeq, ValSplat, ValSwap, ValConj, ValSflip, ValGgen:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_lat2(input gj_valop_e opc);
    case (opc)
      ValShuf, ValRot, ValRmax, ValRargmax, ValExt: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  logic                                                   ex1_valid_q;
  ex1_op_t                                                ex1_q;
  logic                                                   ex1_fire;
  lane_t      [      Lanes-1:0]                           va;
  lane_t      [      Lanes-1:0]                           vb;
  lane_t      [      Lanes-1:0]                           lat1_lanes;
  logic                                                   ex1_subtract;
  lane_t      [      Lanes-1:0]                           lane_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  // Signed results need no carry out
  logic       [      Lanes-1:0]                           lane_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [GoldGenBits-1:0]                           gold_bits;

  logic       [      Lanes-1:0][IdxBits-1:0]              perm_index;
  lane_t      [     Leaves-1:0]                           leaf_value;
  logic       [     Leaves-1:0][IdxBits-1:0]              leaf_index;
  lat2_kind_e                                             ex1_kind;
  lane_t      [    Ex1Levels:0][  Lanes-1:0]              ex1_tree_value;
  logic       [    Ex1Levels:0][  Lanes-1:0][IdxBits-1:0] ex1_tree_index;

  logic                                                   wb0_valid_q;
  logic       [ ThreadBits-1:0]                           wb0_thread_q;
  logic       [            3:0]                           wb0_idx_q;
  logic       [    VecBits-1:0]                           wb0_data_q;

  logic                                                   ex2_valid_q;
  ex2_op_t                                                ex2_q;
  lane_t      [      Lanes-1:0]                           ex2_source_q;
  logic       [      Lanes-1:0][IdxBits-1:0]              ex2_index_q;
  lane_t      [     Leaves-1:0]                           ex2_leaf_value_q;
  logic       [     Leaves-1:0][IdxBits-1:0]              ex2_leaf_index_q;
  logic                                                   ex2_live;
  lane_t      [      Lanes-1:0]                           perm_lanes;
  logic       [     Leaves-1:0]                           leaf_wins;
  lane_t                                                  max_value;
  logic       [    IdxBits-1:0]                           max_index;
  logic       [           31:0]                           scalar_result;

  logic                                                   lat2_vector_q;
  logic                                                   lat2_scalar_q;
  logic       [ ThreadBits-1:0]                           lat2_thread_q;
  logic       [            4:0]                           lat2_d_q;
  logic       [    VecBits-1:0]                           wb1_data_q;
  logic       [           31:0]                           swb_data_q;

  // Capture the RD operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_valid_q <= 1'b0;
    end else begin
      ex1_valid_q <= rd_op_i[Slot].valid && !kill_i[TidBits'(rd_op_i[Slot].thread)];
    end
  end

  always_ff @(posedge clk_i) begin
    ex1_q.thread <= rd_op_i[Slot].thread;
    ex1_q.opc    <= gj_valop_e'(rd_op_i[Slot].opc);
    ex1_q.d      <= rd_op_i[Slot].d;
    ex1_q.imm    <= rd_op_i[Slot].imm[7:0];
  end

  assign ex1_fire = ex1_valid_q && ex1_guard_i[Slot] && !kill_i[TidBits'(ex1_q.thread)];
  assign va = ex1_va_i[Slot];
  assign vb = ex1_vb_i[Slot];

  // Gold generator
  gj_valu_gold #(
      .Cfg(Cfg)
  ) u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .kill_i       (kill_i),
      .ex1_ggen_i   (ex1_fire && ex1_q.opc == ValGgen),
      .ex1_ginit_i  (ex1_fire && ex1_q.opc == ValGinit),
      .ex1_init_op_i(ex1_q.opc == ValGinit),
      .ex1_gjmp_i   (ex1_fire && ex1_q.opc == ValGjmp),
      .ex1_thread_i (ex1_q.thread),
      .ex1_sa_i     (ex1_sa_i[Slot][GoldRegBits-1:0]),
      .ex1_bits_o   (gold_bits),
      .crw_i        (crw_i),
      .gold_o       (gold_o)
  );

  // Subtract for the differences and the compares, add otherwise
  assign ex1_subtract = ex1_q.opc inside {ValSub, ValSubs, ValMin, ValMax, ValCmpgt};

  // Add each lane through a kept prefix tree, because synthesis built a ripple chain here
  for (genvar i = 0; i < Lanes; i++) begin : g_adder
    gj_prefix_add #(
        .Width(16)
    ) u_add (
        .a_i    (va[i]),
        .b_i    (vb[i] ^ {16{ex1_subtract}}),
        .carry_i(ex1_subtract),
        .sum_o  (lane_sum[i]),
        .carry_o(lane_carry[i])
    );
  end

  // Compute latency-1 lanes
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      lane_t a;
      lane_t b;
      lane_t pair;
      lane_t saturated;
      logic  overflow;
      logic  less;
      a = va[i];
      b = vb[i];
      pair = va[i^1];

      // Find overflow and order from the one sum
      overflow = (a[15] == (b[15] ^ ex1_subtract)) && (lane_sum[i][15] != a[15]);
      saturated = overflow ? (a[15] ? 16'sh8000 : 16'sh7fff) : lane_sum[i];
      less = lane_sum[i][15] ^ overflow;

      case (ex1_q.opc)
        ValAdd, ValSub:   lat1_lanes[i] = lane_sum[i];
        ValAdds, ValSubs: lat1_lanes[i] = saturated;
        ValAnd:           lat1_lanes[i] = a & b;
        ValOr:            lat1_lanes[i] = a | b;
        ValXor:           lat1_lanes[i] = a ^ b;
        ValMin:           lat1_lanes[i] = less ? a : b;
        ValMax:           lat1_lanes[i] = less ? b : a;
        ValShli:          lat1_lanes[i] = a << ex1_q.imm[3:0];
        ValSrai:          lat1_lanes[i] = a >>> ex1_q.imm[3:0];
        ValSrli:          lat1_lanes[i] = lane_t'($unsigned(a) >> ex1_q.imm[3:0]);
        ValCmpgt:         lat1_lanes[i] = (!less && a != b) ? 16'hffff : 16'h0000;
        ValCmpeq:         lat1_lanes[i] = (a == b) ? 16'hffff : 16'h0000;
        ValSplat:         lat1_lanes[i] = ex1_sa_i[Slot][15:0];
        ValSwap:          lat1_lanes[i] = pair;
        ValConj:          lat1_lanes[i] = i[0] ? sat16(-17'(a)) : a;
        ValSflip:         lat1_lanes[i] = vb[i/16][i%16] ? sat16(-17'(a)) : a;
        ValGgen: begin
          lat1_lanes[i] = '0;
          if (i < GoldGenBits / 16) begin
            lat1_lanes[i] = gold_bits[(i%(GoldGenBits/16))*16+:16];
          end
        end
        default:          lat1_lanes[i] = '0;
      endcase
    end
  end

  // Hold the latency-1 result until commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb0_valid_q <= 1'b0;
    end else begin
      wb0_valid_q <= ex1_fire && is_lat1(ex1_q.opc);
    end
  end

  always_ff @(posedge clk_i) begin
    wb0_thread_q <= ex1_q.thread;
    wb0_idx_q    <= ex1_q.d[3:0];
    wb0_data_q   <= lat1_lanes;
  end

  assign wb_o[0] = '{
          valid: wb0_valid_q && !kill_i[TidBits'(wb0_thread_q)],
          thread: wb0_thread_q,
          idx: wb0_idx_q
      };
  assign wdata_o[0] = wb0_data_q;

  // Select permute indices
  always_comb begin
    ex1_kind = Lat2Permute;
    case (ex1_q.opc)
      ValExt:     ex1_kind = Lat2Extract;
      ValRmax:    ex1_kind = Lat2Max;
      ValRargmax: ex1_kind = Lat2ArgMax;
      default:    ex1_kind = Lat2Permute;
    endcase
    for (int i = 0; i < Lanes; i++) begin
      case (ex1_q.opc)
        ValShuf: perm_index[i] = vb[i][IdxBits-1:0];
        ValExt:  perm_index[i] = ex1_q.imm[IdxBits-1:0];
        default: perm_index[i] = IdxBits'(i) + ex1_q.imm[IdxBits-1:0];
      endcase
    end
  end

  // Reduce pairs over the first levels, keeping the lower lane on a tie
  always_comb begin
    ex1_tree_value = '0;
    ex1_tree_index = '0;
    for (int i = 0; i < Lanes; i++) begin
      ex1_tree_value[0][i] = va[i];
      ex1_tree_index[0][i] = IdxBits'(i);
    end
    for (int level = 0; level < Ex1Levels; level++) begin
      for (int node = 0; node < (Lanes >> (level + 1)); node++) begin
        if (ex1_tree_value[level][2*node+1] > ex1_tree_value[level][2*node]) begin
          ex1_tree_value[level+1][node] = ex1_tree_value[level][2*node+1];
          ex1_tree_index[level+1][node] = ex1_tree_index[level][2*node+1];
        end else begin
          ex1_tree_value[level+1][node] = ex1_tree_value[level][2*node];
          ex1_tree_index[level+1][node] = ex1_tree_index[level][2*node];
        end
      end
    end
    for (int leaf = 0; leaf < Leaves; leaf++) begin
      leaf_value[leaf] = ex1_tree_value[Ex1Levels][leaf];
      leaf_index[leaf] = ex1_tree_index[Ex1Levels][leaf];
    end
  end

  // Register the latency-2 operands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex2_valid_q <= 1'b0;
    end else begin
      ex2_valid_q <= ex1_fire && is_lat2(ex1_q.opc);
    end
  end

  always_ff @(posedge clk_i) begin
    ex2_q.thread     <= ex1_q.thread;
    ex2_q.d          <= ex1_q.d;
    ex2_q.kind       <= ex1_kind;
    ex2_source_q     <= va;
    ex2_index_q      <= perm_index;
    ex2_leaf_value_q <= leaf_value;
    ex2_leaf_index_q <= leaf_index;
  end

  assign ex2_live = ex2_valid_q && !kill_i[TidBits'(ex2_q.thread)];

  // Select lanes through the shuffle network
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      perm_lanes[i] = ex2_source_q[ex2_index_q[i]];
    end
  end

  // Finish the maximum with one level of comparators. The lowest leaf holding it wins.
  always_comb begin
    for (int i = 0; i < Leaves; i++) begin
      leaf_wins[i] = 1'b1;
      for (int j = 0; j < Leaves; j++) begin
        if (j < i && !(ex2_leaf_value_q[i] > ex2_leaf_value_q[j])) begin
          leaf_wins[i] = 1'b0;
        end
        if (j > i && ex2_leaf_value_q[j] > ex2_leaf_value_q[i]) begin
          leaf_wins[i] = 1'b0;
        end
      end
    end
    max_value = '0;
    max_index = '0;
    for (int i = 0; i < Leaves; i++) begin
      max_value |= leaf_wins[i] ? ex2_leaf_value_q[i] : '0;
      max_index |= leaf_wins[i] ? ex2_leaf_index_q[i] : '0;
    end
  end

  always_comb begin
    case (ex2_q.kind)
      Lat2Extract: scalar_result = 32'(perm_lanes[0]);
      Lat2Max:     scalar_result = 32'(max_value);
      default:     scalar_result = 32'(max_index);
    endcase
  end

  // Register the latency-2 results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat2_vector_q <= 1'b0;
      lat2_scalar_q <= 1'b0;
    end else begin
      lat2_vector_q <= ex2_live && ex2_q.kind == Lat2Permute;
      lat2_scalar_q <= ex2_live && ex2_q.kind != Lat2Permute;
    end
  end

  always_ff @(posedge clk_i) begin
    lat2_thread_q <= ex2_q.thread;
    lat2_d_q      <= ex2_q.d;
    wb1_data_q    <= perm_lanes;
    swb_data_q    <= scalar_result;
  end

  assign wb_o[1] = '{valid: lat2_vector_q, thread: lat2_thread_q, idx: lat2_d_q[3:0]};
  assign wdata_o[1] = wb1_data_q;

  // Offer both writes to the bypasses before the commit decision
  // A kill of the thread also drops its readers in RD and EX1, so the bypasses can take the
  // latency-1 write from its register and leave the late kill to the register write alone.
  assign wb_bypass_o[0] = '{valid: wb0_valid_q, thread: wb0_thread_q, idx: wb0_idx_q};
  assign wb_bypass_o[1] = wb_o[1];

  // Give both vector writes of the next cycle to the register file's bypass select, before the
  // kill. The latency-1 write carries the guard, so that its valid bit is late.
  assign wb_next_o[0] = '{
          valid: ex1_valid_q && ex1_guard_i[Slot] && is_lat1(ex1_q.opc),
          thread: ex1_q.thread,
          idx: ex1_q.d[3:0]
      };
  assign wb_next_o[1] = '{
          valid: ex2_valid_q && ex2_q.kind == Lat2Permute,
          thread: ex2_q.thread,
          idx: ex2_q.d[3:0]
      };

  assign swb_o = '{
          valid: lat2_scalar_q,
          thread: lat2_thread_q,
          idx: lat2_d_q,
          data: swb_data_q
      };

  // Destination of the scalar write of the next cycle, before the kill, for the scalar unit's
  // bypass select
  assign swb_next_o = '{
          valid: ex2_valid_q && ex2_q.kind != Lat2Permute,
          thread: ex2_q.thread,
          vector: 1'b0,
          idx: ex2_q.d
      };

`ifndef SYNTHESIS
  a_thread_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex1_valid_q |-> int'(ex1_q.thread) < Threads)
  else $error("V2 operation of an absent thread");

  a_slot_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_op_i[Slot].valid |-> rd_op_i[Slot].enc_slot == SlotV2)
  else $error("non-V2 operation on the V2 slot");

  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lat2_vector_q && lat2_scalar_q))
  else $error("vector and scalar latency-2 results in one cycle");
`endif

endmodule
