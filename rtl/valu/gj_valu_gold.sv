// Gold code generator

module gj_valu_gold
  import gj_pkg::*;
  import gj_gold_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned TidBits = (Threads > 1) ? $clog2(Threads) : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic    [    Threads-1:0]       kill_i,
    input  logic                            ex1_ggen_i,
    input  logic                            ex1_ginit_i,
    input  logic                            ex1_init_op_i,
    input  logic                            ex1_gjmp_i,
    input  logic    [ ThreadBits-1:0]       ex1_thread_i,
    input  logic    [GoldRegBits-1:0]       ex1_sa_i,
    output logic    [GoldGenBits-1:0]       ex1_bits_o,
    input  gj_crw_t                         crw_i,
    output logic    [    Threads-1:0][61:0] gold_o
);

  localparam int unsigned StageBits = 5;
  localparam int unsigned JumpStages = GoldJumpSteps / StageBits;
  localparam int unsigned CountBits = GoldJumpSteps;
  localparam int unsigned GgenStep = $clog2(GoldGenBits);
  localparam logic [GoldRegBits-1:0] InitX1 = GoldRegBits'(1);

  typedef struct packed {
    logic [GoldRegBits-1:0] x2;
    logic [GoldRegBits-1:0] x1;
  } gold_state_t;

  typedef struct packed {
    logic [ThreadBits-1:0] thread;
    logic [CountBits-1:0]  count;
    gold_state_t           state;
  } jump_stage_t;

  typedef struct packed {
    logic [ThreadBits-1:0] thread;
    gold_state_t           state;
  } gold_update_t;

  function automatic logic [GoldRegBits-1:0] apply_rows(
      input logic [GoldRegBits-1:0][GoldRegBits-1:0] rows, input logic [GoldRegBits-1:0] value);
    logic [GoldRegBits-1:0] result;
    for (int i = 0; i < GoldRegBits; i++) begin
      result[i] = ^(rows[i] & value);
    end
    return result;
  endfunction

  function automatic gold_state_t advance(input gold_state_t state, input int unsigned power);
    gold_state_t result;
    result.x1 = apply_rows(GoldJumpX1[power], state.x1);
    result.x2 = apply_rows(GoldJumpX2[power], state.x2);
    return result;
  endfunction

  gold_state_t  [   Threads-1:0] state_q;
  gold_state_t                   ex1_state;
  logic                          ggen_valid_q;
  gold_update_t                  ggen_q;
  logic         [JumpStages-1:0] jump_valid_d;
  jump_stage_t  [JumpStages-1:0] jump_d;
  logic         [  JumpStages:1] jump_valid_q;
  jump_stage_t  [  JumpStages:1] jump_q;
  gold_state_t  [JumpStages-1:0] jump_next;

  // Read the thread state with bypass
  always_comb begin
    ex1_state = state_q[TidBits'(ex1_thread_i)];
    if (ggen_valid_q && ggen_q.thread == ex1_thread_i) begin
      ex1_state = ggen_q.state;
    end
    if (jump_valid_q[JumpStages] && jump_q[JumpStages].thread == ex1_thread_i) begin
      ex1_state = jump_q[JumpStages].state;
    end
  end

  // Produce 64 sequence bits
  always_comb begin
    for (int k = 0; k < GoldGenBits; k++) begin
      ex1_bits_o[k] = ^(GoldOutX1[k] & ex1_state.x1) ^ ^(GoldOutX2[k] & ex1_state.x2);
    end
  end

  // Hold the GGEN update until commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ggen_valid_q <= 1'b0;
    end else begin
      ggen_valid_q <= ex1_ggen_i && !kill_i[TidBits'(ex1_thread_i)];
    end
  end

  always_ff @(posedge clk_i) begin
    ggen_q.thread <= ex1_thread_i;
    ggen_q.state  <= advance(ex1_state, GgenStep);
  end

  // Load the jump pipeline. The start state is chosen by the opcode alone, so that the
  // late kill and guard reach only the valid bit and not the jump chain behind the choice.
  always_comb begin
    jump_valid_d[0]  = (ex1_ginit_i || ex1_gjmp_i) && !kill_i[TidBits'(ex1_thread_i)];
    jump_d[0].thread = ex1_thread_i;
    if (ex1_init_op_i) begin
      jump_d[0].count = CountBits'(GoldNc);
      jump_d[0].state = '{x2: ex1_sa_i, x1: InitX1};
    end else begin
      jump_d[0].count = ex1_sa_i[CountBits-1:0];
      jump_d[0].state = ex1_state;
    end
  end

  // Apply five jump bits per stage
  for (genvar s = 0; s < JumpStages; s++) begin : g_jump
    if (s > 0) begin : g_later
      // Only the EX2 stage can still be killed
      assign jump_d[s] = jump_q[s];
      assign jump_valid_d[s] = jump_valid_q[s] && !(s == 1 && kill_i[TidBits'(jump_q[s].thread)]);
    end

    always_comb begin
      jump_next[s] = jump_d[s].state;
      for (int k = 0; k < StageBits; k++) begin
        if (jump_d[s].count[s*StageBits+k]) begin
          jump_next[s] = advance(jump_next[s], s * StageBits + k);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        jump_valid_q[s+1] <= 1'b0;
      end else begin
        jump_valid_q[s+1] <= jump_valid_d[s];
      end
    end

    always_ff @(posedge clk_i) begin
      jump_q[s+1].thread <= jump_d[s].thread;
      jump_q[s+1].count  <= jump_d[s].count;
      jump_q[s+1].state  <= jump_next[s];
    end
  end

  // Write the state per thread
  for (genvar t = 0; t < Threads; t++) begin : g_state
    logic cr_x1;
    logic cr_x2;
    logic ggen_write;
    logic jump_write;

    assign cr_x1 = crw_i.valid && crw_i.thread == ThreadBits'(t) && crw_i.crn == CrGoldX1;
    assign cr_x2 = crw_i.valid && crw_i.thread == ThreadBits'(t) && crw_i.crn == CrGoldX2;
    assign ggen_write = ggen_valid_q && ggen_q.thread == ThreadBits'(t) && !kill_i[t];
    assign jump_write = jump_valid_q[JumpStages] && jump_q[JumpStages].thread == ThreadBits'(t);

    // A control register write is always the youngest, so it takes precedence
    always_ff @(posedge clk_i) begin
      if (cr_x1) begin
        state_q[t].x1 <= crw_i.data[GoldRegBits-1:0];
      end else if (jump_write) begin
        state_q[t].x1 <= jump_q[JumpStages].state.x1;
      end else if (ggen_write) begin
        state_q[t].x1 <= ggen_q.state.x1;
      end
      if (cr_x2) begin
        state_q[t].x2 <= crw_i.data[GoldRegBits-1:0];
      end else if (jump_write) begin
        state_q[t].x2 <= jump_q[JumpStages].state.x2;
      end else if (ggen_write) begin
        state_q[t].x2 <= ggen_q.state.x2;
      end
    end

    // Show the state with the landing update, so that MFCR in EX1 sees it as a Gold operation does
    always_comb begin
      gold_o[t] = state_q[t];
      if (ggen_valid_q && ggen_q.thread == ThreadBits'(t)) begin
        gold_o[t] = ggen_q.state;
      end
      if (jump_write) begin
        gold_o[t] = jump_q[JumpStages].state;
      end
    end

`ifndef SYNTHESIS
    a_one_landing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(ggen_write && jump_write))
    else $error("two Gold state writes land in one cycle for thread %0d", t);
`endif
  end

`ifndef SYNTHESIS
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {ex1_ggen_i, ex1_ginit_i, ex1_gjmp_i}
  ))
  else $error("more than one Gold operation in EX1");

  a_thread_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ex1_ggen_i || ex1_ginit_i || ex1_gjmp_i) |-> int'(ex1_thread_i) < Threads)
  else $error("Gold operation of an absent thread");
`endif

endmodule
