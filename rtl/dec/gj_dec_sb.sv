// Per-thread scoreboard

module gj_dec_sb #(
    parameter int unsigned SbRegs = 81
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   issue_i,
    input  logic [SbRegs-1:0]      dst_i,
    input  logic [SbRegs-1:0][2:0] dst_lat_i,
    input  logic [SbRegs-1:0]      dst_load_i,
    input  logic [SbRegs-1:0]      src_i,
    input  logic [SbRegs-1:0]      src_late_i,
    input  logic [SbRegs-1:0]      loss_i,
    input  logic [SbRegs-1:0]      land_i,
    output logic                   ready_o
);

  // Cycles from an operand read back to the landing cycle it can accept
  localparam logic [2:0] ReadEx1 = 3'd2;
  localparam logic [2:0] ReadEx3 = 3'd4;
  localparam logic [2:0] LandAfterGrant = 3'd2;
  localparam logic [2:0] LoadResolved = 3'd2;

  // Cycles from now to the landing cycle of the latest pending write
  logic [SbRegs-1:0][2:0] remain_q;
  logic [SbRegs-1:0]      load_q;
  logic [SbRegs-1:0]      replay_q;

  logic [SbRegs-1:0]      held;
  logic [SbRegs-1:0]      wait_land;
  logic [SbRegs-1:0]      wait_loss;
  logic [SbRegs-1:0]      reg_ok;

  // Update entries
  // The load-store unit reports a loss and a landing one cycle after the EX2 or grant cycle
  // they describe. A report therefore counts as if it had arrived a cycle earlier: a landed
  // register is one cycle nearer its landing, and the checks below see both reports at once.
  for (genvar r = 0; r < SbRegs; r++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        remain_q[r] <= '0;
        load_q[r]   <= 1'b0;
        replay_q[r] <= 1'b0;
      end else begin
        if (issue_i && dst_i[r]) begin
          remain_q[r] <= dst_lat_i[r] + 3'd1;
          load_q[r]   <= dst_load_i[r];
        end else if (land_i[r]) begin
          remain_q[r] <= LandAfterGrant - 3'd1;
        end else if (remain_q[r] != '0) begin
          remain_q[r] <= remain_q[r] - 3'd1;
        end

        if (loss_i[r]) begin
          replay_q[r] <= 1'b1;
        end else if (land_i[r]) begin
          replay_q[r] <= 1'b0;
        end
      end
    end

    // Check operands of the IS bundle from registers first, and let the reports of this cycle
    // decide last, since they arrive later than the state. A register in replay holds back
    // every use until its landing report, which every read accepts and every write of latency
    // 1 or more follows. A register out of replay has no landing, and a loss holds back every
    // use of it. Each report then passes one gate before the AND of all registers.
    logic used;
    logic dst_due;

    assign used    = src_i[r] || src_late_i[r] || dst_i[r];
    assign dst_due = remain_q[r] <= dst_lat_i[r] + 3'd1 &&
        !(load_q[r] && remain_q[r] > LoadResolved);
    assign held[r] = replay_q[r] ? dst_i[r] && dst_lat_i[r] == '0 :
        (src_i[r] && remain_q[r] > ReadEx1) || (src_late_i[r] && remain_q[r] > ReadEx3) ||
        (dst_i[r] && !dst_due);
    assign wait_land[r] = replay_q[r] && used;
    assign wait_loss[r] = !replay_q[r] && used;

    assign reg_ok[r] = !held[r] && !(wait_land[r] && !land_i[r]) && !(wait_loss[r] && loss_i[r]);
  end

  assign ready_o = &reg_ok;

`ifndef SYNTHESIS
  for (genvar r = 0; r < SbRegs; r++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        loss_i[r] |-> load_q[r] && remain_q[r] == LoadResolved && !replay_q[r] && !land_i[r]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) land_i[r] |-> replay_q[r]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_i && dst_i[r] |-> (!replay_q[r] || land_i[r]) && !loss_i[r]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) remain_q[r] <= 3'd5);
  end
`endif

endmodule
