// Control slot

module gj_scalar_ctl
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
    input  logic    [     PcBits-1:0] pc_i,
    input  logic    [     PcBits-1:0] next_pc_i,
    input  logic                      guard_i,
    input  logic    [           31:0] sa_i,
    input  logic                      pa_i,
    input  logic                      pb_i,
    input  logic    [Cfg.threads-1:0] kill_i,
    output logic    [ ThreadBits-1:0] cr_rd_thread_o,
    output logic    [            7:0] cr_rd_num_o,
    input  logic    [           31:0] cr_rdata_i,
    output gj_swb_t                   swb_o,
    output logic    [            4:0] swb_next_idx_o,
    output gj_pwb_t                   pwb_o,
    output gj_ctl_t                   ctl_o
);

  localparam logic [4:0] LinkReg = 5'd31;

  logic    [MaxThreads-1:0] kill;
  logic                     go;
  gj_cop_e                  opcode;
  logic    [           7:0] imm8;
  logic    [          17:0] imm18;

  assign kill           = MaxThreads'(kill_i);
  assign go             = valid_i && !kill[thread_i];
  assign opcode         = gj_cop_e'(opc_i);
  assign imm8           = imm_i[7:0];
  assign imm18          = {d_i, imm_i};

  // Read the control register for MFCR
  assign cr_rd_thread_o = thread_i;
  assign cr_rd_num_o    = imm8;

  // Register and predicate results
  logic        writes_reg;
  logic [ 4:0] reg_idx;
  logic [31:0] reg_data;
  logic        writes_pred;
  logic        pred_data;

  always_comb begin
    writes_reg  = 1'b0;
    reg_idx     = d_i;
    reg_data    = cr_rdata_i;
    writes_pred = 1'b0;
    pred_data   = 1'b0;
    unique case (opcode)
      CopBrl: begin
        writes_reg = 1'b1;
        reg_idx    = LinkReg;
        reg_data   = 32'(next_pc_i);
      end
      CopMfcr: writes_reg = 1'b1;
      CopPand: begin
        writes_pred = 1'b1;
        pred_data   = pa_i & pb_i;
      end
      CopPor: begin
        writes_pred = 1'b1;
        pred_data   = pa_i | pb_i;
      end
      CopPxor: begin
        writes_pred = 1'b1;
        pred_data   = pa_i ^ pb_i;
      end
      CopPandn: begin
        writes_pred = 1'b1;
        pred_data   = pa_i & !pb_i;
      end
      CopPnot: begin
        writes_pred = 1'b1;
        pred_data   = !pa_i;
      end
      default: ;
    endcase
  end

  // Resolve the control outcome
  gj_ctl_kind_e              kind;
  logic         [PcBits-1:0] target;
  logic         [PcBits-1:0] loop_end;
  logic         [      15:0] loop_count;
  logic         [       7:0] num;

  always_comb begin
    kind       = CtlNone;
    target     = '0;
    loop_end   = '0;
    loop_count = '0;
    num        = '0;
    unique case (opcode)
      CopBr, CopBrl: begin
        kind   = CtlBranch;
        target = pc_i + PcBits'({imm18, 2'b00});
      end
      CopJr: begin
        kind   = CtlBranch;
        target = sa_i[PcBits-1:0];
      end
      CopLoop: begin
        kind       = CtlLoop;
        target     = next_pc_i;
        loop_end   = pc_i + PcBits'({imm_i[10:0], 2'b00});
        loop_count = sa_i[15:0];
      end
      CopLoopi: begin
        kind       = CtlLoop;
        target     = next_pc_i;
        loop_end   = pc_i + PcBits'({imm8, 2'b00});
        loop_count = 16'({d_i[2:0], imm_i[12:8]});
      end
      CopRti:  kind = CtlRti;
      CopMtcr: begin
        kind = CtlMtcr;
        num  = imm8;
      end
      CopSemtake: begin
        kind = CtlSemTake;
        num  = {4'b0, imm8[3:0]};
      end
      CopSemgive: begin
        kind = CtlSemGive;
        num  = {4'b0, imm8[3:0]};
      end
      CopBarrier: begin
        kind = CtlBarrier;
        num  = {4'b0, imm8[3:0]};
      end
      CopEvent: begin
        kind = CtlEvent;
        num  = {3'b0, imm8[4:0]};
      end
      CopWait: kind = CtlWait;
      CopHalt: kind = CtlHalt;
      default: ;
    endcase
  end

  // Hold results through EX2
  logic                          reg_valid_q;
  logic                          pred_valid_q;
  gj_ctl_kind_e                  kind_q;
  logic         [ThreadBits-1:0] thread_q;
  logic         [           4:0] reg_idx_q;
  logic         [          31:0] reg_data_q;
  logic         [           2:0] pred_idx_q;
  logic                          pred_data_q;
  logic                          taken_q;
  logic         [    PcBits-1:0] target_q;
  logic         [           1:0] loop_level_q;
  logic         [    PcBits-1:0] loop_end_q;
  logic         [          15:0] loop_count_q;
  logic         [           7:0] num_q;
  logic         [          31:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_valid_q  <= 1'b0;
      pred_valid_q <= 1'b0;
      kind_q       <= CtlNone;
    end else begin
      reg_valid_q  <= go && guard_i && writes_reg;
      pred_valid_q <= go && guard_i && writes_pred;
      kind_q       <= go ? kind : CtlNone;
    end
  end

  always_ff @(posedge clk_i) begin
    thread_q     <= thread_i;
    reg_idx_q    <= reg_idx;
    reg_data_q   <= reg_data;
    pred_idx_q   <= d_i[2:0];
    pred_data_q  <= pred_data;
    taken_q      <= guard_i;
    target_q     <= target;
    loop_level_q <= d_i[4:3];
    loop_end_q   <= loop_end;
    loop_count_q <= loop_count;
    num_q        <= num;
    data_q       <= sa_i;
  end

  assign swb_o = '{valid: reg_valid_q, thread: thread_q, idx: reg_idx_q, data: reg_data_q};
  assign swb_next_idx_o = reg_idx;
  assign pwb_o = '{valid: pred_valid_q, thread: thread_q, idx: pred_idx_q, data: pred_data_q};

  // Present the outcome in EX2
  // The kind is left ungated so that the logic producing kill_i can look at a withdrawn
  // SEMTAKE or BARRIER without a loop through valid.
  assign ctl_o = '{
          valid: kind_q != CtlNone && !kill[thread_q],
          thread: thread_q,
          kind: kind_q,
          taken: taken_q,
          target: target_q,
          loop_level: loop_level_q,
          loop_end: loop_end_q,
          loop_count: loop_count_q,
          num: num_q,
          data: data_q
      };

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(reg_valid_q && pred_valid_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kind_q != CtlNone) |-> !reg_valid_q ||
                   (reg_idx_q == LinkReg));
`endif

endmodule
