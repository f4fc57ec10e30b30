// Control unit debug register access

module gj_ctrl_debug
  import gj_pkg::*;
  import gj_ctrl_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           write_i,
    input  logic                                           thread_hit_i,
    input  logic         [ ThreadBits-1:0]                 thread_sel_i,
    input  logic         [            9:0]                 offset_i,
    input  logic         [           31:0]                 wdata_i,
    input  gj_ctl_kind_e                                   ctl_kind_i,
    input  logic         [Cfg.threads-1:0]                 replay_empty_i,
    input  logic         [Cfg.threads-1:0][           1:0] state_i,
    input  logic         [Cfg.threads-1:0]                 ie_i,
    input  logic         [Cfg.threads-1:0][    PcBits-1:0] epc_i,
    input  logic         [Cfg.threads-1:0][           4:0] cause_i,
    input  logic         [Cfg.threads-1:0][   NumIrqs-1:0] imask_i,
    input  gj_loop_t     [Cfg.threads-1:0][LoopLevels-1:0] loops_i,
    input  logic         [Cfg.threads-1:0]                 sat_i,
    input  logic         [Cfg.threads-1:0][          61:0] gold_i,
    input  logic         [           31:0]                 cycle_i,
    output logic                                           dbg_refused_o,
    output logic                                           pc_refused_o,
    output logic                                           pc_write_o,
    output logic                                           dbg_cr_write_o,
    output logic         [            4:0]                 dbg_cr_index_o,
    output logic         [Cfg.threads-1:0][           2:0] dbg_class_o,
    output logic         [Cfg.threads-1:0][           4:0] dbg_reg_index_o,
    output logic         [Cfg.threads-1:0][           5:0] dbg_reg_word_o,
    output logic         [Cfg.threads-1:0][          31:0] dbg_data_o,
    output logic         [Cfg.threads-1:0]                 dbg_done_o,
    output logic                                           dbg_busy_o,
    output logic         [ ThreadBits-1:0]                 dbg_thread_o,
    output logic         [            4:0]                 dbg_index_o,
    output logic         [            5:0]                 dbg_word_o,
    output logic                                           dbg_pred_o,
    output logic                                           dbg_scalar_we_o,
    output logic                                           dbg_agu_we_o,
    output logic                                           dbg_vector_we_o,
    output logic                                           dbg_acc_we_o,
    output logic         [           31:0]                 dbg_wdata_o,
    input  logic         [           31:0]                 dbg_scalar_rdata_i,
    input  logic         [           31:0]                 dbg_agu_rdata_i,
    input  logic         [           31:0]                 dbg_vector_rdata_i,
    input  logic         [           31:0]                 dbg_acc_rdata_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned IndexBits = (Cfg.threads > 1) ? $clog2(Cfg.threads) : 1;

  // Words of a vector register and half lanes of an accumulator
  localparam int unsigned VectorWords = Cfg.vec_bits / 32;
  localparam int unsigned AccWords = 2 * (Cfg.vec_bits / 16);

  // Cycles a thread stays halted before a debug access, covering the latest result after commit
  localparam logic [2:0] HaltSettle = 3'd4;

  logic [   Threads-1:0][ 2:0] dbg_class_q;
  logic [   Threads-1:0][ 4:0] dbg_index_q;
  logic [   Threads-1:0][ 5:0] dbg_word_q;
  logic [   Threads-1:0][31:0] dbg_data_q;
  logic [   Threads-1:0]       dbg_done_q;
  logic [   Threads-1:0][ 2:0] halt_age_q;

  logic [ IndexBits-1:0]       sel_index;
  logic                        dbg_start_read;
  logic                        dbg_start_write;
  logic                        dbg_index_ok;
  logic                        dbg_refused;
  logic                        dbg_accept;
  logic                        dbg_pend_q;
  logic                        dbg_pend_write_q;
  logic [ThreadBits-1:0]       dbg_pend_thread_q;
  logic [           2:0]       dbg_pend_class_q;
  logic [           4:0]       dbg_pend_index_q;
  logic [           5:0]       dbg_pend_word_q;
  logic [          31:0]       dbg_pend_wdata_q;
  logic                        dbg_pend_halted;
  logic                        dbg_pend_settled;
  logic                        dbg_pend_cr_free;
  logic                        dbg_pend_run_cmd;
  logic                        dbg_fire;
  logic                        dbg_capture_q;
  logic                        dbg_capture_read_q;
  logic [ThreadBits-1:0]       dbg_capture_thread_q;
  logic [           2:0]       dbg_capture_class_q;
  logic [          31:0]       dbg_cr_rdata;
  logic [          31:0]       dbg_cr_rdata_q;
  logic [          31:0]       dbg_rdata;

  assign sel_index       = IndexBits'(thread_sel_i);
  assign dbg_start_read  = write_i && thread_hit_i && offset_i == OffDbgCtrl && wdata_i[0];
  assign dbg_start_write = write_i && thread_hit_i && offset_i == OffDbgCtrl && wdata_i[1];

  // Check the index and word against the class
  always_comb begin
    logic [4:0] index;
    logic [5:0] word;
    index = dbg_index_q[sel_index];
    word  = dbg_word_q[sel_index];
    unique case (dbg_class_q[sel_index])
      DbgScalar: dbg_index_ok = 1'b1;
      DbgPred: dbg_index_ok = index < 5'(NumPregs);
      DbgAddr, DbgMod: dbg_index_ok = index < 5'(NumAregs);
      DbgVector: dbg_index_ok = index < 5'(NumVregs) && 7'(word) < 7'(VectorWords);
      DbgAcc: dbg_index_ok = index < 5'(NumAccs) && 7'(word) < 7'(AccWords);
      DbgCtrl:
      dbg_index_ok = index <= CrCycle[4:0]
          || (index >= CrLoopBase[4:0] && index < CrLoopBase[4:0] + 5'(3 * LoopLevels))
          || index == CrGoldX1[4:0] || index == CrGoldX2[4:0];
      default: dbg_index_ok = 1'b0;
    endcase
  end

  // Refuse a start for a thread that is not halted, a bad index, both starts at once or a busy port
  assign dbg_refused = (dbg_start_read || dbg_start_write)
                    && (state_i[sel_index] != StateHalted || !dbg_index_ok
                        || (dbg_start_read && dbg_start_write) || dbg_pend_q || dbg_capture_q);
  assign dbg_accept = (dbg_start_read || dbg_start_write) && !dbg_refused;

  // The PC is written directly, and only while halted
  assign pc_write_o = write_i && thread_hit_i && offset_i == OffPc
                   && state_i[sel_index] == StateHalted;
  assign pc_refused_o = write_i && thread_hit_i && offset_i == OffPc
                     && state_i[sel_index] != StateHalted;
  assign dbg_refused_o = dbg_refused;

  // Count the cycles since each thread halted
  for (genvar t = 0; t < Threads; t++) begin : g_halt_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        halt_age_q[t] <= '0;
      end else if (state_i[t] != StateHalted) begin
        halt_age_q[t] <= '0;
      end else if (halt_age_q[t] != HaltSettle) begin
        halt_age_q[t] <= halt_age_q[t] + 3'd1;
      end
    end
  end

  // Hold the access until the thread's replay buffer is empty, because a load accepted before
  // the halt can still write back after it, and until the thread has been halted long enough
  // for MAC and Gold results of its last bundles to land.
  // A control register write also waits out an MTCR in EX2, which owns the broadcast next cycle.
  // An access whose thread leaves Halted before then is dropped.
  assign dbg_pend_halted = state_i[IndexBits'(dbg_pend_thread_q)] == StateHalted;
  assign dbg_pend_settled = halt_age_q[IndexBits'(dbg_pend_thread_q)] == HaltSettle;
  assign dbg_pend_cr_free = dbg_pend_class_q != DbgCtrl || ctl_kind_i != CtlMtcr;

  // A run command in the same cycle would restart the thread with the old loop copy, so the
  // access waits, and is dropped when the thread leaves Halted
  assign dbg_pend_run_cmd = write_i && thread_hit_i && offset_i == OffRunCtrl
                         && thread_sel_i == dbg_pend_thread_q && |wdata_i[RunBits-1:0];
  assign dbg_fire = dbg_pend_q && dbg_pend_halted && dbg_pend_settled && dbg_pend_cr_free
                 && !dbg_pend_run_cmd && replay_empty_i[IndexBits'(dbg_pend_thread_q)];
  assign dbg_cr_write_o = dbg_fire && dbg_pend_write_q && dbg_pend_class_q == DbgCtrl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_pend_q           <= 1'b0;
      dbg_pend_write_q     <= 1'b0;
      dbg_pend_thread_q    <= '0;
      dbg_capture_q        <= 1'b0;
      dbg_capture_read_q   <= 1'b0;
      dbg_capture_class_q  <= '0;
      dbg_capture_thread_q <= '0;
    end else begin
      if (dbg_accept) begin
        dbg_pend_q        <= 1'b1;
        dbg_pend_write_q  <= dbg_start_write;
        dbg_pend_thread_q <= thread_sel_i;
      end else if (dbg_fire || !dbg_pend_halted) begin
        dbg_pend_q <= 1'b0;
      end
      dbg_capture_q        <= dbg_fire;
      dbg_capture_read_q   <= !dbg_pend_write_q;
      dbg_capture_class_q  <= dbg_pend_class_q;
      dbg_capture_thread_q <= dbg_pend_thread_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dbg_accept) begin
      dbg_pend_class_q <= dbg_class_q[sel_index];
      dbg_pend_index_q <= dbg_index_q[sel_index];
      dbg_pend_word_q  <= dbg_word_q[sel_index];
      dbg_pend_wdata_q <= dbg_data_q[sel_index];
    end
    dbg_cr_rdata_q <= dbg_cr_rdata;
  end

  always_comb begin
    unique case (dbg_capture_class_q)
      DbgScalar, DbgPred: dbg_rdata = dbg_scalar_rdata_i;
      DbgAddr, DbgMod: dbg_rdata = dbg_agu_rdata_i;
      DbgVector: dbg_rdata = dbg_vector_rdata_i;
      DbgAcc: dbg_rdata = dbg_acc_rdata_i;
      default: dbg_rdata = dbg_cr_rdata_q;
    endcase
  end

  for (genvar t = 0; t < Threads; t++) begin : g_dbg
    logic dbg_write_here;

    assign dbg_write_here = write_i && thread_hit_i && thread_sel_i == ThreadBits'(t);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dbg_class_q[t] <= '0;
        dbg_index_q[t] <= '0;
        dbg_word_q[t]  <= '0;
        dbg_data_q[t]  <= '0;
        dbg_done_q[t]  <= 1'b0;
      end else begin
        if (dbg_write_here && offset_i == OffDbgAddr) begin
          dbg_index_q[t] <= wdata_i[4:0];
          dbg_class_q[t] <= wdata_i[10:8];
          dbg_word_q[t]  <= wdata_i[21:16];
        end
        if (dbg_write_here && offset_i == OffDbgData) begin
          dbg_data_q[t] <= wdata_i;
        end
        if (dbg_accept && thread_sel_i == ThreadBits'(t)) begin
          dbg_done_q[t] <= 1'b0;
        end else if (dbg_capture_q && dbg_capture_thread_q == ThreadBits'(t)) begin
          dbg_done_q[t] <= 1'b1;
          if (dbg_capture_read_q) begin
            dbg_data_q[t] <= dbg_rdata;
          end
        end
      end
    end
  end

  // Drive the register reads of DBG_ADDR, DBG_DATA and DBG_CTRL
  assign dbg_class_o = dbg_class_q;
  assign dbg_reg_index_o = dbg_index_q;
  assign dbg_reg_word_o = dbg_word_q;
  assign dbg_data_o = dbg_data_q;
  assign dbg_done_o = dbg_done_q;
  assign dbg_busy_o      = (dbg_pend_q && dbg_pend_thread_q == thread_sel_i)
                        || (dbg_capture_q && dbg_capture_thread_q == thread_sel_i);

  // Drive the register file ports
  assign dbg_thread_o = dbg_pend_thread_q;
  assign dbg_word_o = dbg_pend_word_q;
  assign dbg_pred_o = dbg_pend_class_q == DbgPred;
  assign dbg_wdata_o = dbg_pend_wdata_q;
  assign dbg_cr_index_o = dbg_pend_index_q;

  // Register the write enables, because they fan out to every register file entry and the
  // start condition includes the replay state and the APB request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_scalar_we_o <= 1'b0;
      dbg_agu_we_o    <= 1'b0;
      dbg_vector_we_o <= 1'b0;
      dbg_acc_we_o    <= 1'b0;
    end else begin
      dbg_scalar_we_o <= dbg_fire && dbg_pend_write_q
          && (dbg_pend_class_q == DbgScalar || dbg_pend_class_q == DbgPred);
      dbg_agu_we_o <= dbg_fire && dbg_pend_write_q
          && (dbg_pend_class_q == DbgAddr || dbg_pend_class_q == DbgMod);
      dbg_vector_we_o <= dbg_fire && dbg_pend_write_q && dbg_pend_class_q == DbgVector;
      dbg_acc_we_o <= dbg_fire && dbg_pend_write_q && dbg_pend_class_q == DbgAcc;
    end
  end

  always_comb begin
    unique case (dbg_pend_class_q)
      DbgAddr: dbg_index_o = {2'b00, dbg_pend_index_q[2:0]};
      DbgMod:  dbg_index_o = {2'b01, dbg_pend_index_q[2:0]};
      default: dbg_index_o = dbg_pend_index_q;
    endcase
  end

  // Read control registers for debug, from the sources that MFCR reads
  logic [IndexBits-1:0] dbg_cr_index;
  logic [          7:0] dbg_cr_num;

  assign dbg_cr_index = IndexBits'(dbg_pend_thread_q);
  assign dbg_cr_num   = 8'(dbg_pend_index_q);

  always_comb begin
    dbg_cr_rdata = '0;
    unique case (dbg_cr_num)
      CrStatus:   dbg_cr_rdata = {30'b0, ie_i[dbg_cr_index], sat_i[dbg_cr_index]};
      CrEpc:      dbg_cr_rdata = 32'(epc_i[dbg_cr_index]);
      CrCause:    dbg_cr_rdata = 32'(cause_i[dbg_cr_index]);
      CrImask:    dbg_cr_rdata = imask_i[dbg_cr_index];
      CrThreadId: dbg_cr_rdata = 32'(dbg_pend_thread_q);
      CrCycle:    dbg_cr_rdata = cycle_i;
      CrGoldX1:   dbg_cr_rdata = {1'b0, gold_i[dbg_cr_index][30:0]};
      CrGoldX2:   dbg_cr_rdata = {1'b0, gold_i[dbg_cr_index][61:31]};
      default: begin
        for (int l = 0; l < LoopLevels; l++) begin
          if (dbg_cr_num == CrLoopBase + 8'(3 * l))
            dbg_cr_rdata = 32'(loops_i[dbg_cr_index][l].start);
          if (dbg_cr_num == CrLoopBase + 8'(3 * l + 1)) begin
            dbg_cr_rdata = 32'(loops_i[dbg_cr_index][l].end_pc);
          end
          if (dbg_cr_num == CrLoopBase + 8'(3 * l + 2)) begin
            dbg_cr_rdata = 32'(loops_i[dbg_cr_index][l].count);
          end
        end
      end
    endcase
  end

`ifndef SYNTHESIS
  // A debug access runs only on a halted thread, and one at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_fire |-> state_i[IndexBits'(dbg_pend_thread_q)] == StateHalted);
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_accept |-> !dbg_pend_q && !dbg_capture_q);
`endif

endmodule
