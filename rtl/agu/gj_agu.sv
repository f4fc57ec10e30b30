// Address generation unit

module gj_agu
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the M slots are used, and of them not the vector or scalar source fields
    input  gj_op_t     [   NumSlots-1:0]                   rd_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [Cfg.threads-1:0]                   kill_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Operands of the other slots pass by this unit
    input  logic       [   NumSlots-1:0]                   ex1_guard_i,
    input  logic       [   NumSlots-1:0][            31:0] ex1_sa_i,
    input  logic       [   NumSlots-1:0][            31:0] ex1_sb_i,
    input  logic       [   NumSlots-1:0][Cfg.vec_bits-1:0] ex1_va_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gj_region_t [Cfg.threads-1:0][  NumRegions-1:0] regions_i,
    output gj_mreq_t   [            1:0]                   mreq_o,
    output gj_mfault_t [            1:0]                   mfault_o,
    output logic       [            1:0][Cfg.vec_bits-1:0] mreq_data_o,
    // Debug inputs default to idle, so a unit testbench that leaves them open still sees no writes
    input  logic       [ ThreadBits-1:0]                   dbg_thread_i = '0,
    input  logic       [            4:0]                   dbg_index_i = '0,
    input  logic                                           dbg_we_i = '0,
    input  logic       [           31:0]                   dbg_wdata_i = '0,
    output logic       [           31:0]                   dbg_rdata_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned ThreadSel = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned NumAwb = 3;
  localparam int unsigned AwbDebug = 2;
  localparam int unsigned RevBits = 18;

  logic    [MaxThreads-1:0]                 kill;
  gj_swb_t [    NumAwb-1:0]                 awb_port;
  logic    [           1:0][           4:0] awb_next_idx;
  logic    [           1:0][ThreadBits-1:0] awb_next_thread;
  gj_swb_t [    NumAwb-1:0]                 awb_write;
  gj_swb_t                                  debug_awb;
  logic    [           1:0][   RevBits-1:0] awb_window;

  // Commit-trace point
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the testbench only
  gj_swb_t [    NumAwb-1:0]                 trace_awb;
  /* verilator lint_on UNUSEDSIGNAL */

  assign kill = MaxThreads'(kill_i);

  // Debug writes from the control unit, index 0-7 address and 8-15 modifier
  // The bypass leaves this port out, because its thread is halted and has no reader in RD or EX1.
  assign debug_awb = '{
          valid: dbg_we_i,
          thread: dbg_thread_i,
          idx: dbg_index_i,
          data: dbg_wdata_i
      };
  assign awb_port[AwbDebug] = debug_awb;

  // Apply the EX2 commit decision
  always_comb begin
    awb_write = awb_port;
    for (int m = 0; m < 2; m++) begin
      awb_write[m].valid = awb_port[m].valid && !kill[awb_port[m].thread];
    end
  end

  assign trace_awb = awb_write;

  // Address and modifier registers, index 0-7 address and 8-15 modifier
  logic [ NumAwb-1:0]                       awb_we;
  logic [ NumAwb-1:0][ThreadBits-1:0]       awb_thread;
  logic [ NumAwb-1:0][           4:0]       awb_index;
  logic [ NumAwb-1:0][          31:0]       awb_data;
  logic [Threads-1:0][2*NumAregs-1:0][31:0] areg_q;

  always_comb begin
    for (int p = 0; p < NumAwb; p++) begin
      awb_we[p]     = awb_write[p].valid;
      awb_thread[p] = awb_write[p].thread;
      awb_index[p]  = awb_write[p].idx;
      awb_data[p]   = awb_write[p].data;
    end
  end

  gj_regfile #(
      .Threads   (Threads),
      .Entries   (2 * NumAregs),
      .Width     (32),
      .Ports     (NumAwb),
      .IndexBits (5),
      .ThreadBits(ThreadBits)
  ) u_aregs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .we_i         (awb_we),
      .thread_i     (awb_thread),
      .index_i      (awb_index),
      .data_i       (awb_data),
      .regs_o       (areg_q),
      .read_thread_i(dbg_thread_i),
      .read_index_i ({1'b0, dbg_index_i[3:0]}),
      .read_data_o  (dbg_rdata_o)
  );

  // M0 and M1
  for (genvar m = 0; m < 2; m++) begin : g_slot
    localparam int unsigned Slot = 32'(SlotM0) + m;

    /* verilator lint_off UNUSEDSIGNAL */
    // The address stage takes the ISA fields, not the decoded sources
    gj_op_t                              op;
    gj_op_t                              ex1_op_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic   [ThreadSel-1:0]              thread;
    logic   [          4:0]              a_idx;
    logic   [          4:0]              m_idx;
    logic   [         31:0]              rd_areg;
    logic   [         31:0]              rd_mreg;
    logic                                ex1_valid_q;
    logic   [         31:0]              ex1_areg_q;
    logic   [         31:0]              ex1_mreg_q;
    logic   [          4:0]              ex1_a_idx;
    logic   [          4:0]              ex1_m_idx;
    logic   [         31:0]              ex1_areg;
    logic   [         31:0]              ex1_mreg;
    logic   [ AwbDebug-1:0]              ex1_a_hit_q;
    logic   [ AwbDebug-1:0]              ex1_m_hit_q;
    logic   [   AwbDebug:0]              a_pick;
    logic   [   AwbDebug:0][       31:0] a_source;
    logic   [   AwbDebug:0]              m_pick;
    logic   [   AwbDebug:0][       31:0] m_source;
    logic   [  RevBits-1:0]              rd_window;
    logic   [  RevBits-1:0]              ex1_window_q;
    logic   [   AwbDebug:0][RevBits-1:0] m_window;

    assign op     = rd_op_i[Slot];
    assign thread = op.thread[ThreadSel-1:0];
    assign a_idx  = {2'b00, op.a[2:0]};
    assign m_idx  = {2'b01, op.a[2:0]};

    // Read in RD with write-through
    always_comb begin
      rd_areg = areg_q[thread][a_idx[3:0]];
      rd_mreg = areg_q[thread][m_idx[3:0]];
      for (int p = 0; p < AwbDebug; p++) begin
        if (awb_port[p].valid && awb_port[p].thread == op.thread) begin
          if (awb_port[p].idx == a_idx) rd_areg = awb_port[p].data;
          if (awb_port[p].idx == m_idx) rd_mreg = awb_port[p].data;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ex1_valid_q <= 1'b0;
      end else begin
        ex1_valid_q <= op.valid && !kill[op.thread];
      end
    end

    // Form the circular window of the modifier in RD, so that EX1 starts from registers
    gj_agu_window #(
        .RevBits(RevBits)
    ) u_read_window (
        .length_i(rd_mreg[31:16]),
        .window_o(rd_window)
    );

    always_ff @(posedge clk_i) begin
      ex1_op_q     <= op;
      ex1_areg_q   <= rd_areg;
      ex1_mreg_q   <= rd_mreg;
      ex1_window_q <= rd_window;
    end

    // Match the writes now in EX1 against this operation's registers a cycle ahead
    // Only the write's valid bit, which carries the late kill, is left for the EX1 select.
    always_ff @(posedge clk_i) begin
      for (int p = 0; p < AwbDebug; p++) begin
        ex1_a_hit_q[p] <= awb_next_thread[p] == op.thread && awb_next_idx[p] == a_idx;
        ex1_m_hit_q[p] <= awb_next_thread[p] == op.thread && awb_next_idx[p] == m_idx;
      end
    end

    // Complete in EX1 from the write ports
    assign ex1_a_idx = {2'b00, ex1_op_q.a[2:0]};
    assign ex1_m_idx = {2'b01, ex1_op_q.a[2:0]};

    always_comb begin
      ex1_areg = ex1_areg_q;
      ex1_mreg = ex1_mreg_q;
      for (int p = 0; p < AwbDebug; p++) begin
        if (awb_port[p].valid && ex1_a_hit_q[p]) ex1_areg = awb_port[p].data;
        if (awb_port[p].valid && ex1_m_hit_q[p]) ex1_mreg = awb_port[p].data;
      end
    end

    // List the sources of both registers with a one-hot pick, the later port first as in the
    // select above
    always_comb begin
      a_source[0] = ex1_areg_q;
      m_source[0] = ex1_mreg_q;
      m_window[0] = ex1_window_q;
      a_pick[0]   = 1'b1;
      m_pick[0]   = 1'b1;
      for (int p = 0; p < AwbDebug; p++) begin
        a_source[p+1] = awb_port[p].data;
        m_source[p+1] = awb_port[p].data;
        m_window[p+1] = awb_window[p];
        a_pick[p+1]   = awb_port[p].valid && ex1_a_hit_q[p];
        m_pick[p+1]   = awb_port[p].valid && ex1_m_hit_q[p];
        for (int q = 0; q < p + 1; q++) begin
          if (a_pick[p+1]) a_pick[q] = 1'b0;
          if (m_pick[p+1]) m_pick[q] = 1'b0;
        end
      end
    end

    assign awb_next_thread[m] = ex1_op_q.thread;

    gj_agu_addr #(
        .Cfg(Cfg)
    ) u_addr (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (ex1_valid_q),
        .thread_i    (ex1_op_q.thread),
        .enc_slot_i  (ex1_op_q.enc_slot),
        .opc_i       (ex1_op_q.opc),
        .d_i         (ex1_op_q.d),
        .a_i         (ex1_op_q.a[2:0]),
        .imm_i       ({ex1_op_q.b, ex1_op_q.c}),
        .pc_i        (ex1_op_q.pc),
        .rd_opc_i    (op.opc),
        .rd_imm_i    ({op.b, op.c}),
        .guard_i     (ex1_guard_i[Slot]),
        .areg_i      (ex1_areg),
        .a_source_i  (a_source),
        .a_pick_i    (a_pick),
        .m_source_i  (m_source),
        .m_pick_i    (m_pick),
        .m_window_i  (m_window),
        .mreg_i      (ex1_mreg),
        .sa_i        (ex1_sa_i[Slot]),
        .sb_i        (ex1_sb_i[Slot]),
        .va_i        (ex1_va_i[Slot]),
        .kill_i      (kill_i),
        .regions_i   (regions_i),
        .awb_idx_o   (awb_next_idx[m]),
        .awb_o       (awb_port[m]),
        .awb_window_o(awb_window[m]),
        .mreq_o      (mreq_o[m]),
        .mfault_o    (mfault_o[m]),
        .mreq_data_o (mreq_data_o[m])
    );
  end

`ifndef SYNTHESIS
  // Two writes to one register never land in one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(awb_write[0].valid &&
                   awb_write[1].valid && awb_write[0].thread == awb_write[1].thread &&
                   awb_write[0].idx == awb_write[1].idx));

  for (genvar p = 0; p < NumAwb; p++) begin : g_awb_thread
    assert property (@(posedge clk_i) disable iff (!rst_ni) awb_write[p].valid |->
                     32'(awb_write[p].thread) < Threads);
  end

  // A debug write meets no pipeline write or read of its thread, which is halted
  for (genvar p = 0; p < AwbDebug; p++) begin : g_awb_debug
    assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_we_i && awb_port[p].valid |->
                     awb_port[p].thread != dbg_thread_i);
  end

  for (genvar m = 0; m < 2; m++) begin : g_slot_debug
    assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_we_i && rd_op_i[SlotM0+m].valid |->
                     rd_op_i[SlotM0+m].thread != dbg_thread_i);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_we_i |-> dbg_index_i < 5'(2 * NumAregs));

  // The EX1 select matches the full compare of the write ports
  for (genvar m = 0; m < 2; m++) begin : g_hit_sva
    for (genvar p = 0; p < AwbDebug; p++) begin : g_port
      assert property (@(posedge clk_i) disable iff (!rst_ni) awb_port[p].valid |->
                       g_slot[m].ex1_a_hit_q[p] == (awb_port[p].thread == g_slot[m].ex1_op_q.thread
                       && awb_port[p].idx == g_slot[m].ex1_a_idx));
      assert property (@(posedge clk_i) disable iff (!rst_ni) awb_port[p].valid |->
                       g_slot[m].ex1_m_hit_q[p] == (awb_port[p].thread == g_slot[m].ex1_op_q.thread
                       && awb_port[p].idx == g_slot[m].ex1_m_idx));
    end
  end

  // A request keeps the encoded slot of its twin pair
  assert property (@(posedge clk_i) disable iff (!rst_ni) mreq_o[0].valid && mreq_o[1].valid &&
                   mreq_o[0].thread == mreq_o[1].thread |-> mreq_o[0].enc_m1 != mreq_o[1].enc_m1);
`endif

endmodule
