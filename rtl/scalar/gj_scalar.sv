// Scalar unit

module gj_scalar
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Vector fields and the decoded immediate of rd_op_i are not needed here
    input  gj_op_t   [   NumSlots-1:0]                   rd_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [Cfg.threads-1:0]                   kill_i,
    output logic     [   NumSlots-1:0]                   ex1_guard_o,
    output logic     [   NumSlots-1:0][            31:0] ex1_sa_o,
    output logic     [   NumSlots-1:0][            31:0] ex1_sb_o,
    input  gj_swb_t                                      v2_swb_i,
    input  gj_lane_t                                     v2_next_i,
    input  gj_lane_t [ReturnLanes-1:0]                   lane_i,
    input  gj_lane_t [ReturnLanes-1:0]                   lane_next_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // A scalar load returns its data in the low word of a lane
    input  logic     [ReturnLanes-1:0][Cfg.vec_bits-1:0] lane_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output gj_ctl_t                                      ctl_o,
    output logic     [ ThreadBits-1:0]                   cr_rd_thread_o,
    output logic     [            7:0]                   cr_rd_num_o,
    input  logic     [           31:0]                   cr_rdata_i,
    // Debug inputs default to idle, so a unit testbench that leaves them open still sees no writes
    input  logic     [ ThreadBits-1:0]                   dbg_thread_i = '0,
    input  logic     [            4:0]                   dbg_index_i = '0,
    input  logic                                         dbg_pred_i = '0,
    input  logic                                         dbg_we_i = '0,
    input  logic     [           31:0]                   dbg_wdata_i = '0,
    output logic     [           31:0]                   dbg_rdata_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned ThreadSel = (Threads > 1) ? $clog2(Threads) : 1;

  // Scalar write ports
  localparam int unsigned SwbS0Alu = 0;
  localparam int unsigned SwbS0Mul = 1;
  localparam int unsigned SwbS1Alu = 2;
  localparam int unsigned SwbS1Mul = 3;
  localparam int unsigned SwbCtl = 4;
  localparam int unsigned SwbV2 = 5;
  localparam int unsigned SwbLane = 6;
  localparam int unsigned SwbDebug = SwbLane + ReturnLanes;
  localparam int unsigned NumSwb = SwbDebug + 1;

  // Predicate write ports
  localparam int unsigned PwbS0 = 0;
  localparam int unsigned PwbS1 = 1;
  localparam int unsigned PwbCtl = 2;
  localparam int unsigned PwbDebug = 3;
  localparam int unsigned NumPwb = 4;

  localparam int unsigned SlotScalar0 = 5;
  localparam int unsigned SlotScalar1 = 6;
  localparam int unsigned SlotControl = 7;

  logic    [MaxThreads-1:0] kill;
  gj_swb_t [    NumSwb-1:0] swb_port;
  gj_swb_t [    NumSwb-1:0] swb_write;
  gj_pwb_t [    NumPwb-1:0] pwb_port;
  gj_pwb_t [    NumPwb-1:0] pwb_write;
  gj_swb_t                  debug_swb;
  gj_pwb_t                  debug_pwb;

  // Commit-trace points
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the testbench only
  gj_swb_t [    NumSwb-1:0] trace_swb;
  gj_pwb_t [    NumPwb-1:0] trace_pwb;
  /* verilator lint_on UNUSEDSIGNAL */

  assign kill = MaxThreads'(kill_i);

  // Debug writes from the control unit
  // The bypass leaves this port out, because its thread is halted and has no reader in RD or EX1.
  assign debug_swb = '{
          valid: dbg_we_i && !dbg_pred_i,
          thread: dbg_thread_i,
          idx: dbg_index_i,
          data: dbg_wdata_i
      };
  assign debug_pwb = '{
          valid: dbg_we_i && dbg_pred_i,
          thread: dbg_thread_i,
          idx: dbg_index_i[2:0],
          data: dbg_wdata_i[0]
      };

  // Collect write ports
  gj_swb_t [1:0] alu_wb;
  gj_swb_t [1:0] mul_wb;
  gj_pwb_t [1:0] cmp_wb;
  gj_swb_t       ctl_swb;
  gj_pwb_t       ctl_pwb;

  always_comb begin
    swb_port[SwbS0Alu] = alu_wb[0];
    swb_port[SwbS0Mul] = mul_wb[0];
    swb_port[SwbS1Alu] = alu_wb[1];
    swb_port[SwbS1Mul] = mul_wb[1];
    swb_port[SwbCtl]   = ctl_swb;
    swb_port[SwbV2]    = v2_swb_i;
    for (int k = 0; k < ReturnLanes; k++) begin
      swb_port[SwbLane+k] = '{
          valid: lane_i[k].valid && !lane_i[k].vector,
          thread: lane_i[k].thread,
          idx: lane_i[k].idx,
          data: lane_data_i[k][31:0]
      };
    end
    swb_port[SwbDebug] = debug_swb;
    pwb_port[PwbS0]    = cmp_wb[0];
    pwb_port[PwbS1]    = cmp_wb[1];
    pwb_port[PwbCtl]   = ctl_pwb;
    pwb_port[PwbDebug] = debug_pwb;
  end

  // Apply the EX2 commit decision
  // Reads and bypasses use the ungated ports. A killed write only ever meets readers of its own
  // thread, and those are dropped by the same kill.
  always_comb begin
    swb_write = swb_port;
    pwb_write = pwb_port;
    swb_write[SwbS0Alu].valid = swb_port[SwbS0Alu].valid && !kill[swb_port[SwbS0Alu].thread];
    swb_write[SwbS1Alu].valid = swb_port[SwbS1Alu].valid && !kill[swb_port[SwbS1Alu].thread];
    swb_write[SwbCtl].valid = swb_port[SwbCtl].valid && !kill[swb_port[SwbCtl].thread];
    for (int p = 0; p < NumPwb; p++) begin
      pwb_write[p].valid = pwb_port[p].valid && pwb_port[p].idx != '0;
    end
    pwb_write[PwbS0].valid  = pwb_write[PwbS0].valid && !kill[pwb_port[PwbS0].thread];
    pwb_write[PwbS1].valid  = pwb_write[PwbS1].valid && !kill[pwb_port[PwbS1].thread];
    pwb_write[PwbCtl].valid = pwb_write[PwbCtl].valid && !kill[pwb_port[PwbCtl].thread];
  end

  assign trace_swb = swb_write;
  assign trace_pwb = pwb_write;

  // Register the data of the V2 port and the lanes for readers a cycle behind
  // These ports come from other units, and their data then drive only the register file and
  // the EX1 bypass of a reader at the producer's latency. A reader in RD in the write cycle
  // takes the registered copy in EX1 instead of the RD write-through.
  localparam int unsigned SwbInput = SwbV2;
  localparam int unsigned NumInput = SwbDebug - SwbV2;

  logic [NumInput-1:0][31:0] input_data_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumInput; k++) input_data_q[k] <= swb_port[SwbInput+k].data;
  end

  // Register files
  logic [ NumSwb-1:0]                       swb_we;
  logic [ NumSwb-1:0][ThreadBits-1:0]       swb_thread;
  logic [ NumSwb-1:0][           4:0]       swb_index;
  logic [ NumSwb-1:0][          31:0]       swb_data;
  logic [ NumPwb-1:0]                       pwb_we;
  logic [ NumPwb-1:0][ThreadBits-1:0]       pwb_thread;
  logic [ NumPwb-1:0][           2:0]       pwb_index;
  logic [ NumPwb-1:0]                       pwb_data;
  logic [Threads-1:0][  NumSregs-1:0][31:0] sreg_q;
  logic [Threads-1:0][  NumPregs-1:0][ 0:0] preg_q;
  logic [       31:0]                       dbg_sreg_rdata;
  logic                                     dbg_preg_rdata;

  // Hand the ports to the files before the kill, which the files apply to each killable port's
  // thread line ahead of the register decode, because the kill arrives late
  localparam logic [NumSwb-1:0] SwbKilled =
      NumSwb'((1 << SwbS0Alu) | (1 << SwbS1Alu) | (1 << SwbCtl));
  localparam logic [NumPwb-1:0] PwbKilled =
      NumPwb'((1 << PwbS0) | (1 << PwbS1) | (1 << PwbCtl));

  always_comb begin
    for (int p = 0; p < NumSwb; p++) begin
      swb_we[p]     = swb_port[p].valid;
      swb_thread[p] = swb_port[p].thread;
      swb_index[p]  = swb_port[p].idx;
      swb_data[p]   = swb_port[p].data;
    end

    for (int p = 0; p < NumPwb; p++) begin
      pwb_we[p]     = pwb_port[p].valid && pwb_port[p].idx != '0;
      pwb_thread[p] = pwb_port[p].thread;
      pwb_index[p]  = pwb_port[p].idx;
      pwb_data[p]   = pwb_port[p].data;
    end
  end

  gj_regfile #(
      .Threads   (Threads),
      .Entries   (NumSregs),
      .Width     (32),
      .Ports     (NumSwb),
      .IndexBits (5),
      .ThreadBits(ThreadBits),
      .KillPorts (SwbKilled)
  ) u_sregs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .we_i         (swb_we),
      .thread_i     (swb_thread),
      .index_i      (swb_index),
      .data_i       (swb_data),
      .kill_i       (kill_i),
      .regs_o       (sreg_q),
      .read_thread_i(dbg_thread_i),
      .read_index_i (dbg_index_i),
      .read_data_o  (dbg_sreg_rdata)
  );

  // P0 has no storage and reads as one
  gj_regfile #(
      .Threads   (Threads),
      .Entries   (NumPregs),
      .FirstEntry(1),
      .Width     (1),
      .Ports     (NumPwb),
      .IndexBits (3),
      .ThreadBits(ThreadBits),
      .KillPorts (PwbKilled)
  ) u_pregs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .we_i         (pwb_we),
      .thread_i     (pwb_thread),
      .index_i      (pwb_index),
      .data_i       (pwb_data),
      .kill_i       (kill_i),
      .regs_o       (preg_q),
      .read_thread_i(dbg_thread_i),
      .read_index_i (dbg_index_i[2:0]),
      .read_data_o  (dbg_preg_rdata)
  );

  // Debug read, registered in the register files
  logic dbg_pred_q;
  logic dbg_p0_q;

  always_ff @(posedge clk_i) begin
    dbg_pred_q <= dbg_pred_i;
    dbg_p0_q   <= dbg_index_i[2:0] == '0;
  end

  always_comb begin
    if (!dbg_pred_q) begin
      dbg_rdata_o = dbg_sreg_rdata;
    end else if (dbg_p0_q) begin
      dbg_rdata_o = 32'd1;
    end else begin
      dbg_rdata_o = 32'(dbg_preg_rdata);
    end
  end

  // Operand service for every slot
  logic   [NumSlots-1:0]       ex1_valid_q;
  gj_op_t [NumSlots-1:0]       ex1_op_q;
  logic   [NumSlots-1:0][31:0] ex1_sa_q;
  logic   [NumSlots-1:0][31:0] ex1_sb_q;
  logic   [NumSlots-1:0]       ex1_pred_q;

  // Destinations of the bypassed write ports one cycle ahead, in the port order
  localparam int unsigned NumBypass = SwbDebug;

  logic     [           1:0][ThreadBits-1:0] mul_next_thread;
  logic     [           1:0][           4:0] mul_next_idx;
  logic     [           4:0]                 ctl_next_idx;
  gj_lane_t [NumBypass-1:0]                  next_dest;

  always_comb begin
    next_dest = '0;
    next_dest[SwbS0Alu] = '{valid: 1'b1, thread: ex1_op_q[SlotScalar0].thread, vector: 1'b0,
                            idx: ex1_op_q[SlotScalar0].d};
    next_dest[SwbS1Alu] = '{valid: 1'b1, thread: ex1_op_q[SlotScalar1].thread, vector: 1'b0,
                            idx: ex1_op_q[SlotScalar1].d};
    next_dest[SwbS0Mul] = '{valid: 1'b1, thread: mul_next_thread[0], vector: 1'b0,
                            idx: mul_next_idx[0]};
    next_dest[SwbS1Mul] = '{valid: 1'b1, thread: mul_next_thread[1], vector: 1'b0,
                            idx: mul_next_idx[1]};
    next_dest[SwbCtl] = '{valid: 1'b1, thread: ex1_op_q[SlotControl].thread, vector: 1'b0,
                          idx: ctl_next_idx};
    next_dest[SwbV2] = v2_next_i;
    for (int k = 0; k < ReturnLanes; k++) begin
      next_dest[SwbLane+k] = lane_next_i[k];
    end
  end

  // Take the valid bit of the unit's own ports from the port in EX1, because only the V2 write
  // and the lanes give it a cycle ahead
  logic [NumBypass-1:0] early_valid;

  always_comb begin
    early_valid = '0;
    early_valid[SwbV2+:1+ReturnLanes] = '1;
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    gj_op_t                  op;
    logic   [ ThreadSel-1:0] thread;
    logic   [          31:0] rd_sa;
    logic   [          31:0] rd_sb;
    logic                    rd_pred;
    logic                    ex1_pred;
    logic   [ NumBypass-1:0] rd_match_sa;
    logic   [ NumBypass-1:0] rd_match_sb;
    logic   [ NumBypass-1:0] ex1_match_sa_q;
    logic   [ NumBypass-1:0] ex1_match_sb_q;
    logic   [ NumBypass-1:0] select_sa;
    logic   [ NumBypass-1:0] select_sb;
    logic   [  NumInput-1:0] rd_input_sa;
    logic   [  NumInput-1:0] rd_input_sb;
    logic   [  NumInput-1:0] ex1_input_sa_q;
    logic   [  NumInput-1:0] ex1_input_sb_q;
    logic   [          31:0] bypass_sa;
    logic   [          31:0] bypass_sb;

    assign op     = rd_op_i[s];
    assign thread = op.thread[ThreadSel-1:0];

    // Read in RD with write-through from the unit's own ports, and register the match of the
    // others
    always_comb begin
      rd_sa   = sreg_q[thread][op.sa];
      rd_sb   = sreg_q[thread][op.sb];
      rd_pred = (op.gpred == '0) ? 1'b1 : preg_q[thread][op.gpred];
      for (int p = 0; p < SwbInput; p++) begin
        if (swb_port[p].valid && swb_port[p].thread == op.thread) begin
          if (swb_port[p].idx == op.sa) rd_sa = swb_port[p].data;
          if (swb_port[p].idx == op.sb) rd_sb = swb_port[p].data;
        end
      end
      for (int k = 0; k < NumInput; k++) begin
        rd_input_sa[k] = swb_port[SwbInput+k].valid && swb_port[SwbInput+k].thread == op.thread &&
                         swb_port[SwbInput+k].idx == op.sa;
        rd_input_sb[k] = swb_port[SwbInput+k].valid && swb_port[SwbInput+k].thread == op.thread &&
                         swb_port[SwbInput+k].idx == op.sb;
      end
      for (int p = 0; p < PwbDebug; p++) begin
        if (pwb_port[p].valid && pwb_port[p].thread == op.thread && pwb_port[p].idx == op.gpred &&
            op.gpred != '0) begin
          rd_pred = pwb_port[p].data;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ex1_valid_q[s] <= 1'b0;
      end else begin
        ex1_valid_q[s] <= op.valid && !kill[op.thread];
      end
    end

    // Match every bypassed port of the next cycle in RD, so that EX1 only selects data. A V2
    // write that a kill drops still matches, which is harmless because the same kill drops
    // this reader.
    always_comb begin
      for (int p = 0; p < NumBypass; p++) begin
        rd_match_sa[p] = next_dest[p].valid && !next_dest[p].vector
                      && next_dest[p].thread == op.thread && next_dest[p].idx == op.sa;
        rd_match_sb[p] = next_dest[p].valid && !next_dest[p].vector
                      && next_dest[p].thread == op.thread && next_dest[p].idx == op.sb;
      end
    end

    always_ff @(posedge clk_i) begin
      ex1_op_q[s]    <= op;
      ex1_sa_q[s]    <= rd_sa;
      ex1_sb_q[s]    <= rd_sb;
      ex1_pred_q[s]  <= rd_pred;
      ex1_match_sa_q <= rd_match_sa;
      ex1_match_sb_q <= rd_match_sb;
      ex1_input_sa_q <= rd_input_sa;
      ex1_input_sb_q <= rd_input_sb;
    end

    // Select the bypass as an AND-OR of the ports. Two ports meet on one register only when
    // one of them is killed, and the kill then drops this reader as well.
    always_comb begin
      for (int p = 0; p < NumBypass; p++) begin
        select_sa[p] = ex1_match_sa_q[p] && (early_valid[p] || swb_port[p].valid);
        select_sb[p] = ex1_match_sb_q[p] && (early_valid[p] || swb_port[p].valid);
      end
      bypass_sa = '0;
      bypass_sb = '0;
      for (int p = 0; p < NumBypass; p++) begin
        if (select_sa[p]) bypass_sa = bypass_sa | swb_port[p].data;
        if (select_sb[p]) bypass_sb = bypass_sb | swb_port[p].data;
      end
    end

    // Complete in EX1 from the registered inputs and then the write ports
    always_comb begin
      ex1_sa_o[s] = ex1_sa_q[s];
      ex1_sb_o[s] = ex1_sb_q[s];
      ex1_pred    = ex1_pred_q[s];
      for (int k = 0; k < NumInput; k++) begin
        if (ex1_input_sa_q[k]) ex1_sa_o[s] = input_data_q[k];
        if (ex1_input_sb_q[k]) ex1_sb_o[s] = input_data_q[k];
      end
      if (|select_sa) ex1_sa_o[s] = bypass_sa;
      if (|select_sb) ex1_sb_o[s] = bypass_sb;
      for (int p = 0; p < PwbDebug; p++) begin
        if (pwb_port[p].valid && pwb_port[p].thread == ex1_op_q[s].thread &&
            pwb_port[p].idx == ex1_op_q[s].gpred && ex1_op_q[s].gpred != '0) begin
          ex1_pred = pwb_port[p].data;
        end
      end
    end

    assign ex1_guard_o[s] = ex1_valid_q[s] && (ex1_pred ^ ex1_op_q[s].gneg);
  end

  // Predicate sources of the C slot
  logic [ThreadBits-1:0] ctl_thread;
  logic [           2:0] ctl_pa_idx;
  logic [           2:0] ctl_pb_idx;
  logic                  rd_pa;
  logic                  rd_pb;
  logic                  ctl_pa_q;
  logic                  ctl_pb_q;
  logic                  ex1_pa;
  logic                  ex1_pb;

  assign ctl_thread = rd_op_i[SlotControl].thread;
  assign ctl_pa_idx = rd_op_i[SlotControl].a[2:0];
  assign ctl_pb_idx = rd_op_i[SlotControl].b[2:0];

  always_comb begin
    rd_pa = (ctl_pa_idx == '0) ? 1'b1 : preg_q[ctl_thread[ThreadSel-1:0]][ctl_pa_idx];
    rd_pb = (ctl_pb_idx == '0) ? 1'b1 : preg_q[ctl_thread[ThreadSel-1:0]][ctl_pb_idx];
    for (int p = 0; p < PwbDebug; p++) begin
      if (pwb_port[p].valid && pwb_port[p].thread == ctl_thread) begin
        if (pwb_port[p].idx == ctl_pa_idx && ctl_pa_idx != '0) rd_pa = pwb_port[p].data;
        if (pwb_port[p].idx == ctl_pb_idx && ctl_pb_idx != '0) rd_pb = pwb_port[p].data;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ctl_pa_q <= rd_pa;
    ctl_pb_q <= rd_pb;
  end

  always_comb begin
    ex1_pa = ctl_pa_q;
    ex1_pb = ctl_pb_q;
    for (int p = 0; p < PwbDebug; p++) begin
      if (pwb_port[p].valid && pwb_port[p].thread == ex1_op_q[SlotControl].thread) begin
        if (pwb_port[p].idx == ex1_op_q[SlotControl].a[2:0] && ex1_op_q[SlotControl].a[2:0] != '0)
          ex1_pa = pwb_port[p].data;
        if (pwb_port[p].idx == ex1_op_q[SlotControl].b[2:0] && ex1_op_q[SlotControl].b[2:0] != '0)
          ex1_pb = pwb_port[p].data;
      end
    end
  end

  // S0 and S1
  for (genvar k = 0; k < 2; k++) begin : g_alu
    localparam int unsigned Slot = (k == 0) ? SlotScalar0 : SlotScalar1;

    gj_scalar_alu #(
        .Cfg(Cfg)
    ) u_alu (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (ex1_valid_q[Slot]),
        .thread_i(ex1_op_q[Slot].thread),
        .opc_i   (ex1_op_q[Slot].opc),
        .d_i     (ex1_op_q[Slot].d),
        .imm_i   ({ex1_op_q[Slot].a, ex1_op_q[Slot].b, ex1_op_q[Slot].c}),
        .guard_i (ex1_guard_o[Slot]),
        .sa_i    (ex1_sa_o[Slot]),
        .sb_i    (ex1_sb_o[Slot]),
        .kill_i  (kill_i),
        .alu_wb_o(alu_wb[k]),
        .pwb_o   (cmp_wb[k]),
        .mul_wb_o(mul_wb[k]),
        .mul_next_thread_o(mul_next_thread[k]),
        .mul_next_idx_o(mul_next_idx[k])
    );
  end

  // C slot
  gj_scalar_ctl #(
      .Cfg(Cfg)
  ) u_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (ex1_valid_q[SlotControl]),
      .thread_i      (ex1_op_q[SlotControl].thread),
      .opc_i         (ex1_op_q[SlotControl].opc),
      .d_i           (ex1_op_q[SlotControl].d),
      .imm_i         ({ex1_op_q[SlotControl].a, ex1_op_q[SlotControl].b, ex1_op_q[SlotControl].c}),
      .pc_i          (ex1_op_q[SlotControl].pc),
      .next_pc_i     (ex1_op_q[SlotControl].next_pc),
      .guard_i       (ex1_guard_o[SlotControl]),
      .sa_i          (ex1_sa_o[SlotControl]),
      .pa_i          (ex1_pa),
      .pb_i          (ex1_pb),
      .kill_i        (kill_i),
      .cr_rd_thread_o(cr_rd_thread_o),
      .cr_rd_num_o   (cr_rd_num_o),
      .cr_rdata_i    (cr_rdata_i),
      .swb_o         (ctl_swb),
      .swb_next_idx_o(ctl_next_idx),
      .pwb_o         (ctl_pwb),
      .ctl_o         (ctl_o)
  );

`ifndef SYNTHESIS
  // Two writes to one register never land in one cycle
  for (genvar p = 0; p < NumSwb; p++) begin : g_swb_pair
    for (genvar q = p + 1; q < NumSwb; q++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(swb_write[p].valid &&
                       swb_write[q].valid && swb_write[p].thread == swb_write[q].thread &&
                       swb_write[p].idx == swb_write[q].idx));
    end
  end

  for (genvar p = 0; p < NumPwb; p++) begin : g_pwb_pair
    for (genvar q = p + 1; q < NumPwb; q++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(pwb_write[p].valid &&
                       pwb_write[q].valid && pwb_write[p].thread == pwb_write[q].thread &&
                       pwb_write[p].idx == pwb_write[q].idx));
    end
  end

  // A reader takes at most one registered input in EX1
  for (genvar s = 0; s < NumSlots; s++) begin : g_input_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(g_slot[s].ex1_input_sa_q) &&
                     $onehot0(g_slot[s].ex1_input_sb_q));
  end

  // Writes only name threads of the build
  for (genvar p = 0; p < NumSwb; p++) begin : g_swb_thread
    assert property (@(posedge clk_i) disable iff (!rst_ni) swb_write[p].valid |->
                     32'(swb_write[p].thread) < Threads);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_o.valid |->
                   32'(ctl_o.thread) < Threads);

  // The destinations given a cycle ahead match the V2 write and the lanes. The V2 write is
  // dropped only by a kill of its thread.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   v2_swb_i.valid |-> $past(v2_next_i.valid) && v2_swb_i.thread == $past(v2_next_i.thread)
                                      && v2_swb_i.idx == $past(v2_next_i.idx));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   v2_next_i.valid && !kill[v2_next_i.thread] |=> v2_swb_i.valid);
  for (genvar k = 0; k < ReturnLanes; k++) begin : g_lane_next
    assert property (@(posedge clk_i) disable iff (!rst_ni) lane_i[k] == $past(lane_next_i[k]));
  end

  // The matches of the unit's own ports made in RD equal the full compare in EX1
  for (genvar s = 0; s < NumSlots; s++) begin : g_match_sva
    for (genvar p = 0; p < SwbV2; p++) begin : g_port
      assert property (@(posedge clk_i) disable iff (!rst_ni) swb_port[p].valid |->
                       g_slot[s].ex1_match_sa_q[p] == (swb_port[p].thread == ex1_op_q[s].thread
                       && swb_port[p].idx == ex1_op_q[s].sa));
      assert property (@(posedge clk_i) disable iff (!rst_ni) swb_port[p].valid |->
                       g_slot[s].ex1_match_sb_q[p] == (swb_port[p].thread == ex1_op_q[s].thread
                       && swb_port[p].idx == ex1_op_q[s].sb));
    end
  end

  // A debug write meets no pipeline write or read of its thread, which is halted
  for (genvar p = 0; p < SwbDebug; p++) begin : g_swb_debug
    assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_we_i && swb_port[p].valid |->
                     swb_port[p].thread != dbg_thread_i);
  end

  for (genvar p = 0; p < PwbDebug; p++) begin : g_pwb_debug
    assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_we_i && pwb_port[p].valid |->
                     pwb_port[p].thread != dbg_thread_i);
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_debug
    assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_we_i && rd_op_i[s].valid |->
                     rd_op_i[s].thread != dbg_thread_i);
    assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_we_i && ex1_valid_q[s] |->
                     ex1_op_q[s].thread != dbg_thread_i);
  end
`endif

endmodule
