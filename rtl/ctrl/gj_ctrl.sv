// Control unit

module gj_ctrl
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg       = GjLargeCfg,
    parameter type     apb_req_t = gj_apb_req_t,
    parameter type     apb_rsp_t = gj_apb_rsp_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // The protection type is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                                          apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                                          apb_rsp_o,
    input  logic           [    NumIrqs-1:0]                  irq_i,
    output logic           [Cfg.threads-1:0]                  event_o,
    input  gj_binfo_t      [Cfg.threads-1:0]                  rd_info_i,
    input  gj_ctl_t                                           ctl_i,
    input  gj_mfault_t     [            1:0]                  mfault_i,
    input  logic           [Cfg.threads-1:0]                  replay_empty_i,
    output logic           [Cfg.threads-1:0]                  kill_o,
    output gj_redirect_t   [Cfg.threads-1:0]                  redirect_o,
    output logic           [Cfg.threads-1:0]                  run_o,
    output logic           [Cfg.threads-1:0]                  ctl_release_o,
    output gj_crw_t                                           crw_o,
    input  logic           [ ThreadBits-1:0]                  cr_rd_thread_i,
    input  logic           [            7:0]                  cr_rd_num_i,
    output logic           [           31:0]                  cr_rdata_o,
    input  logic           [Cfg.threads-1:0]                  sat_i,
    input  logic           [Cfg.threads-1:0][           61:0] gold_i,
    output gj_region_t     [Cfg.threads-1:0][ NumRegions-1:0] regions_o,
    output logic           [Cfg.threads-1:0][            7:0] share_o,
    output logic           [Cfg.threads-1:0][            7:0] wait_bound_o,
    output gj_regbus_req_t                                    dma_reg_req_o,
    input  gj_regbus_rsp_t                                    dma_reg_rsp_i,
    input  logic           [Cfg.threads-1:0][DmaChannels-1:0] dma_evt_i,
    input  logic           [            1:0]                  dma_beat_i,
    input  gj_sched_perf_t                                    sched_perf_i,
    input  gj_lsu_perf_t                                      lsu_perf_i,
    output logic                                              perf_clear_o,
    output logic           [ ThreadBits-1:0]                  dbg_thread_o,
    output logic           [            4:0]                  dbg_index_o,
    output logic           [            5:0]                  dbg_word_o,
    output logic                                              dbg_pred_o,
    output logic                                              dbg_scalar_we_o,
    output logic                                              dbg_agu_we_o,
    output logic                                              dbg_vector_we_o,
    output logic                                              dbg_acc_we_o,
    output logic           [           31:0]                  dbg_wdata_o,
    input  logic           [           31:0]                  dbg_scalar_rdata_i,
    input  logic           [           31:0]                  dbg_agu_rdata_i,
    input  logic           [           31:0]                  dbg_vector_rdata_i,
    input  logic           [           31:0]                  dbg_acc_rdata_i
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned IndexBits = (Cfg.threads > 1) ? $clog2(Cfg.threads) : 1;

  // Address map
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrSemFlags = 16'h0004;
  localparam logic [15:0] AddrPerfCtrl = 16'h0010;
  localparam logic [15:0] AddrCycleLo = 16'h0014;
  localparam logic [15:0] AddrCycleHi = 16'h0018;
  localparam logic [15:0] AddrDmaBeats = 16'h001c;
  localparam logic [15:0] AddrIssueStall = 16'h0020;
  localparam logic [15:0] AddrReplays = 16'h0024;
  localparam logic [15:0] AddrWaitShort = 16'h0028;
  localparam logic [15:0] AddrWaitMid = 16'h002c;
  localparam logic [15:0] AddrWaitLong = 16'h0030;
  localparam logic [15:0] AddrWaitMax = 16'h0034;
  localparam logic [15:0] AddrConflicts = 16'h0038;
  localparam logic [15:0] AddrSemBase = 16'h0100;
  localparam logic [15:0] AddrThreadBase = 16'h1000;
  localparam int unsigned ThreadStride = 'h400;
  localparam logic [15:0] AddrDmaBase = 16'h8000;

  // Offsets in a thread block
  localparam logic [9:0] OffStartPc = 10'h000;
  localparam logic [9:0] OffRunCtrl = 10'h004;
  localparam logic [9:0] OffStatus = 10'h008;
  localparam logic [9:0] OffFaultPc = 10'h00c;
  localparam logic [9:0] OffPc = 10'h010;
  localparam logic [9:0] OffIrqEnable = 10'h014;
  localparam logic [9:0] OffIrqPending = 10'h018;
  localparam logic [9:0] OffVectorBase = 10'h01c;
  localparam logic [9:0] OffEventCause = 10'h020;
  localparam logic [9:0] OffEventEnable = 10'h024;
  localparam logic [9:0] OffSysCause = 10'h028;
  localparam logic [9:0] OffSysEnable = 10'h02c;
  localparam logic [9:0] OffShare = 10'h030;
  localparam logic [9:0] OffWaitBound = 10'h034;
  localparam logic [9:0] OffPerfBundles = 10'h040;
  localparam logic [9:0] OffPerfOps = 10'h044;
  localparam logic [9:0] OffPerfSbStall = 10'h048;
  localparam logic [9:0] OffPerfCreditStall = 10'h04c;
  localparam logic [9:0] OffDbgAddr = 10'h060;
  localparam logic [9:0] OffDbgData = 10'h064;
  localparam logic [9:0] OffDbgCtrl = 10'h068;
  localparam logic [9:0] OffRegionBase = 10'h080;
  localparam logic [9:0] OffBreakBase = 10'h100;

  // Regions are kept in whole lines, so the low bits of a base read as zero and of a limit as one
  localparam logic [31:0] LineMask = 32'(vec_bytes(Cfg) - 1);

  localparam logic [7:0] ShareReset = 8'd0;
  localparam logic [7:0] WaitBoundReset = 8'd16;

  // Register classes of DBG_ADDR
  localparam logic [2:0] DbgScalar = 3'd0;
  localparam logic [2:0] DbgPred = 3'd1;
  localparam logic [2:0] DbgAddr = 3'd2;
  localparam logic [2:0] DbgMod = 3'd3;
  localparam logic [2:0] DbgVector = 3'd4;
  localparam logic [2:0] DbgAcc = 3'd5;
  localparam logic [2:0] DbgCtrl = 3'd6;

  // Words of a vector register and half lanes of an accumulator
  localparam int unsigned VectorWords = Cfg.vec_bits / 32;
  localparam int unsigned AccWords = 2 * (Cfg.vec_bits / 16);

  // Cycles a thread stays halted before a debug access, covering the latest result after commit
  localparam logic [2:0] HaltSettle = 3'd4;

  localparam logic [1:0] StateHalted = 2'd0;

  // Run control bits
  localparam int unsigned RunStart = 0;
  localparam int unsigned RunHalt = 1;
  localparam int unsigned RunResume = 2;
  localparam int unsigned RunStep = 3;
  localparam int unsigned RunReset = 4;

  // APB access, answered one cycle after the access phase starts
  logic        setup;
  logic        setup_q;
  logic [15:0] setup_addr_q;
  logic        setup_write_q;
  logic [31:0] setup_wdata_q;
  logic [ 3:0] setup_strb_q;
  logic        access;
  logic        respond_q;
  logic [31:0] prdata_q;
  logic        pslverr_q;
  logic        write;
  logic [15:0] address;
  logic [31:0] read_data;
  logic        decode_error;
  logic        dbg_refused;
  logic        pc_refused;

  // Registers are written whole, so a partial write is refused
  logic        partial_write;

  // Decode the access from the request taken in the setup phase. APB holds the
  // request stable and always follows a setup phase with the access phase, so
  // no late bus input reaches the register writes. A transfer whose setup phase
  // met the reset is taken in its first access cycle and answered a cycle later.
  assign setup = apb_req_i.psel && !setup_q && !respond_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q       <= 1'b0;
      setup_addr_q  <= '0;
      setup_write_q <= 1'b0;
      setup_wdata_q <= '0;
      setup_strb_q  <= '0;
    end else begin
      setup_q <= setup;
      if (setup) begin
        setup_addr_q  <= 16'(apb_req_i.paddr);
        setup_write_q <= apb_req_i.pwrite;
        setup_wdata_q <= apb_req_i.pwdata;
        setup_strb_q  <= apb_req_i.pstrb;
      end
    end
  end

  assign access        = setup_q;
  assign partial_write = setup_write_q && setup_strb_q != 4'hf;
  assign write         = access && setup_write_q && !partial_write;
  assign address       = {setup_addr_q[15:2], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      respond_q <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      respond_q <= access;
      if (access) begin
        prdata_q  <= setup_write_q ? '0 : read_data;
        pslverr_q <= decode_error || partial_write || dbg_refused || pc_refused;
      end
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = respond_q;
    apb_rsp_o.prdata  = respond_q ? prdata_q : '0;
    apb_rsp_o.pslverr = respond_q && pslverr_q;
  end

  // Decode the thread block
  logic                  thread_hit;
  logic [ThreadBits-1:0] thread_sel;
  logic [ IndexBits-1:0] sel_index;
  logic [           9:0] offset;
  logic                  dma_hit;

  assign thread_hit = address >= AddrThreadBase
                   && address < AddrThreadBase + 16'(ThreadStride * Threads);
  assign thread_sel = ThreadBits'((address - AddrThreadBase) >> $clog2(ThreadStride));
  assign sel_index = IndexBits'(thread_sel);
  assign offset = address[9:0];
  assign dma_hit = address[15:12] == AddrDmaBase[15:12];

  // DMA window on the register bus
  assign dma_reg_req_o = '{
          valid: access && dma_hit && !partial_write,
          write: setup_write_q,
          addr: setup_addr_q[11:0],
          wdata: setup_wdata_q
      };

  // Per-thread registers
  logic       [   Threads-1:0][        PcBits-1:0]             start_pc_q;
  logic       [   Threads-1:0][        PcBits-1:0]             vector_base_q;
  logic       [   Threads-1:0][              31:0]             event_cause_q;
  logic       [   Threads-1:0][              31:0]             event_enable_q;
  logic       [   Threads-1:0][              15:0]             sys_cause_q;
  logic       [   Threads-1:0][              15:0]             sys_enable_q;
  logic       [   Threads-1:0][               7:0]             share_q;
  logic       [   Threads-1:0][               7:0]             wait_bound_q;
  gj_region_t [   Threads-1:0][    NumRegions-1:0]             regions_q;
  logic       [   Threads-1:0][NumBreakpoints-1:0]             bp_enable_q;
  logic       [   Threads-1:0][NumBreakpoints-1:0][PcBits-1:0] bp_pc_q;
  logic       [   Threads-1:0][              31:0]             perf_bundles_q;
  logic       [   Threads-1:0][              31:0]             perf_ops_q;
  logic       [   Threads-1:0][              31:0]             perf_sb_stall_q;
  logic       [   Threads-1:0][              31:0]             perf_credit_stall_q;

  // Direct PC write and debug control register write, both to a halted thread
  logic                                                        pc_write;
  logic                                                        dbg_cr_write;
  logic       [ThreadBits-1:0]                                 dbg_pend_thread_q;
  logic       [           4:0]                                 dbg_pend_index_q;
  logic       [          31:0]                                 dbg_pend_wdata_q;

  // Thread outputs
  logic       [   Threads-1:0]                                 ctl_commit;
  logic       [   Threads-1:0]                                 ctl_withdraw;
  logic       [   Threads-1:0]                                 halt_event;
  logic       [   Threads-1:0]                                 sleep_exit;
  logic       [   Threads-1:0]                                 soft_reset;
  logic       [   Threads-1:0][               1:0]             state;
  logic       [   Threads-1:0][               2:0]             halt_reason;
  gj_fault_e  [   Threads-1:0]                                 fault_cause;
  logic       [   Threads-1:0][        PcBits-1:0]             fault_pc;
  logic       [   Threads-1:0][        PcBits-1:0]             pc;
  logic       [   Threads-1:0]                                 ie;
  logic       [   Threads-1:0][        PcBits-1:0]             epc;
  logic       [   Threads-1:0][               4:0]             cause;
  logic       [   Threads-1:0][       NumIrqs-1:0]             imask;
  logic       [   Threads-1:0][       NumIrqs-1:0]             pending;
  gj_loop_t   [   Threads-1:0][    LoopLevels-1:0]             loops;
  // Commit trace, read by the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   Threads-1:0]                                 trace_commit;
  logic       [   Threads-1:0][        PcBits-1:0]             trace_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Global state
  logic       [   NumSems-1:0]                                 sem_q;
  logic       [MaxThreads-1:0]                                 arrived_q;
  logic       [MaxThreads-1:0]                                 pass_q;
  logic       [   NumIrqs-1:0]                                 irq_q;
  logic       [   NumIrqs-1:0]                                 irq_edge;
  logic       [          63:0]                                 cycle_q;
  logic       [          31:0]                                 dma_beats_q;
  logic       [           1:0]                                 dma_beat_q;
  logic                                                        cycle_carry_q;
  logic       [          31:0]                                 issue_stall_q;
  logic                                                        perf_clear_q;

  typedef enum logic [1:0] {
    SleepNone  = 2'd0,
    SleepSem   = 2'd1,
    SleepDrain = 2'd2,
    SleepPass  = 2'd3
  } sleep_e;

  sleep_e [Threads-1:0]      sleep_kind_q;
  logic   [Threads-1:0][3:0] sleep_num_q;

  // Edge detection on the interrupt lines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= irq_i;
    end
  end

  assign irq_edge = irq_i & ~irq_q;

  // Semaphores and barrier for the control operation in EX2
  logic   [ThreadBits-1:0] ctl_thread;
  logic   [ IndexBits-1:0] ctl_index;
  logic   [MaxThreads-1:0] ctl_self;
  logic   [MaxThreads-1:0] barrier_mask;
  logic   [MaxThreads-1:0] barrier_all;
  logic                    sync_withdraw;
  sleep_e                  sync_sleep;

  assign ctl_thread   = ctl_i.thread;
  assign ctl_index    = IndexBits'(ctl_thread);
  assign ctl_self     = MaxThreads'(1) << ctl_thread;
  assign barrier_mask = (MaxThreads'(ctl_i.num[3:0]) & MaxThreads'((1 << Threads) - 1)) | ctl_self;
  assign barrier_all  = arrived_q | ctl_self;

  always_comb begin
    sync_withdraw = 1'b0;
    sync_sleep    = SleepNone;
    unique case (ctl_i.kind)
      CtlSemTake: begin
        sync_withdraw = sem_q[ctl_i.num[3:0]];
        sync_sleep    = SleepSem;
      end
      CtlSemGive: begin
        sync_withdraw = !replay_empty_i[ctl_index];
        sync_sleep    = SleepDrain;
      end
      CtlBarrier: begin
        if (!replay_empty_i[ctl_index]) begin
          sync_withdraw = 1'b1;
          sync_sleep    = SleepDrain;
        end else begin
          sync_withdraw = !pass_q[ctl_thread] && (barrier_all & barrier_mask) != barrier_mask;
          sync_sleep    = SleepPass;
        end
      end
      default: ;
    endcase
  end

  // Threads
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    logic            mfault_hit;
    gj_fault_e       mfault_cause;
    logic            wake;
    logic      [4:0] run_bits;

    always_comb begin
      mfault_hit   = 1'b0;
      mfault_cause = FaultNone;
      for (int slot = 1; slot >= 0; slot--) begin
        if (mfault_i[slot].valid && mfault_i[slot].thread == ThreadBits'(t)) begin
          mfault_hit   = 1'b1;
          mfault_cause = mfault_i[slot].cause;
        end
      end
    end

    always_comb begin
      unique case (sleep_kind_q[t])
        SleepSem:   wake = !sem_q[sleep_num_q[t]];
        SleepDrain: wake = replay_empty_i[t];
        SleepPass:  wake = pass_q[t];
        default:    wake = 1'b0;
      endcase
    end

    assign run_bits = (write && thread_hit && thread_sel == ThreadBits'(t) && offset == OffRunCtrl)
                    ? setup_wdata_q[4:0] : '0;

    gj_ctrl_thread #(
        .Cfg   (Cfg),
        .Thread(t)
    ) u_thread (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .rd_info_i(rd_info_i[t]),
        .mfault_i(mfault_hit),
        .mfault_cause_i(mfault_cause),
        .ctl_i(ctl_i),
        .sync_withdraw_i(sync_withdraw),
        .wake_i(wake),
        .replay_empty_i(replay_empty_i[t]),
        .cmd_start_i(run_bits[RunStart]),
        .cmd_halt_i(run_bits[RunHalt]),
        .cmd_resume_i(run_bits[RunResume]),
        .cmd_step_i(run_bits[RunStep]),
        .cmd_reset_i(run_bits[RunReset]),
        .start_pc_i(start_pc_q[t]),
        .vector_base_i(vector_base_q[t]),
        .irq_edge_i(irq_edge),
        .imask_we_i(write && thread_hit && thread_sel == ThreadBits'(t) && offset == OffIrqEnable),
        .imask_wdata_i(setup_wdata_q),
        .pending_clear_i((write && thread_hit && thread_sel == ThreadBits'(t)
                        && offset == OffIrqPending) ? setup_wdata_q : '0),
        .bp_enable_i(bp_enable_q[t]),
        .bp_pc_i(bp_pc_q[t]),
        .pc_we_i(pc_write && thread_sel == ThreadBits'(t)),
        .pc_wdata_i(setup_wdata_q[PcBits-1:0]),
        .dbg_cr_we_i(dbg_cr_write && dbg_pend_thread_q == ThreadBits'(t)),
        .dbg_cr_num_i(8'(dbg_pend_index_q)),
        .dbg_cr_data_i(dbg_pend_wdata_q),
        .kill_o(kill_o[t]),
        .run_o(run_o[t]),
        .redirect_o(redirect_o[t]),
        .ctl_release_o(ctl_release_o[t]),
        .ctl_commit_o(ctl_commit[t]),
        .ctl_withdraw_o(ctl_withdraw[t]),
        .halt_event_o(halt_event[t]),
        .sleep_exit_o(sleep_exit[t]),
        .soft_reset_o(soft_reset[t]),
        .state_o(state[t]),
        .halt_reason_o(halt_reason[t]),
        .fault_cause_o(fault_cause[t]),
        .fault_pc_o(fault_pc[t]),
        .pc_o(pc[t]),
        .ie_o(ie[t]),
        .epc_o(epc[t]),
        .cause_o(cause[t]),
        .imask_o(imask[t]),
        .pending_o(pending[t]),
        .loops_o(loops[t]),
        .trace_commit_o(trace_commit[t]),
        .trace_pc_o(trace_pc[t])
    );

    // Writable registers of the thread
    logic thread_write;

    assign thread_write = write && thread_hit && thread_sel == ThreadBits'(t);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_pc_q[t]     <= '0;
        vector_base_q[t]  <= '0;
        event_cause_q[t]  <= '0;
        event_enable_q[t] <= '0;
        sys_cause_q[t]    <= '0;
        sys_enable_q[t]   <= '0;
        share_q[t]        <= ShareReset;
        wait_bound_q[t]   <= WaitBoundReset;
        bp_enable_q[t]    <= '0;
        bp_pc_q[t]        <= '0;
        sleep_kind_q[t]   <= SleepNone;
        sleep_num_q[t]    <= '0;
      end else begin
        // Causes set by EVENT, halts and the DMA, cleared by writing ones
        if (ctl_commit[t] && ctl_i.kind == CtlEvent) begin
          event_cause_q[t][ctl_i.num[4:0]] <= 1'b1;
        end
        sys_cause_q[t] <= sys_cause_q[t] | {DmaChannels'(dma_evt_i[t]), 7'b0, halt_event[t]};
        if (thread_write) begin
          unique case (offset)
            OffStartPc:     start_pc_q[t] <= setup_wdata_q[PcBits-1:0];
            OffVectorBase:  vector_base_q[t] <= setup_wdata_q[PcBits-1:0];
            OffEventCause:  event_cause_q[t] <= event_cause_q[t] & ~setup_wdata_q;
            OffEventEnable: event_enable_q[t] <= setup_wdata_q;
            OffSysCause:    sys_cause_q[t] <= sys_cause_q[t] & ~setup_wdata_q[15:0];
            OffSysEnable:   sys_enable_q[t] <= setup_wdata_q[15:0];
            OffShare:       share_q[t] <= setup_wdata_q[7:0];
            OffWaitBound:   wait_bound_q[t] <= setup_wdata_q[7:0];
            default:        ;
          endcase
          for (int b = 0; b < NumBreakpoints; b++) begin
            if (offset == OffBreakBase + 10'(8 * b)) begin
              bp_pc_q[t][b] <= setup_wdata_q[PcBits-1:0];
            end
            if (offset == OffBreakBase + 10'(8 * b + 4)) begin
              bp_enable_q[t][b] <= setup_wdata_q[0];
            end
          end
        end

        // Remember why a withdrawn bundle sleeps
        if (ctl_withdraw[t]) begin
          sleep_kind_q[t] <= (ctl_i.kind == CtlWait) ? SleepNone : sync_sleep;
          sleep_num_q[t]  <= ctl_i.num[3:0];
        end
      end
    end

    // Protection regions, region 0 open out of reset
    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          regions_q[t][r] <= (r == 0) ?
          '{
              enable: 1'b1,
              read: 1'b1,
              write: 1'b1,
              exec: 1'b1,
              base: 32'h0,
              limit: 32'hffff_ffff
          }
          : '0;
        end else if (thread_write) begin
          if (offset == OffRegionBase + 10'(16 * r)) begin
            regions_q[t][r].base <= setup_wdata_q & ~LineMask;
          end
          if (offset == OffRegionBase + 10'(16 * r + 4)) begin
            regions_q[t][r].limit <= setup_wdata_q | LineMask;
          end
          if (offset == OffRegionBase + 10'(16 * r + 8)) begin
            regions_q[t][r].enable <= setup_wdata_q[0];
            regions_q[t][r].read   <= setup_wdata_q[1];
            regions_q[t][r].write  <= setup_wdata_q[2];
            regions_q[t][r].exec   <= setup_wdata_q[3];
          end
        end
      end
    end

    // Per-thread counters
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        perf_bundles_q[t]      <= '0;
        perf_ops_q[t]          <= '0;
        perf_sb_stall_q[t]     <= '0;
        perf_credit_stall_q[t] <= '0;
      end else if (perf_clear_q) begin
        perf_bundles_q[t]      <= '0;
        perf_ops_q[t]          <= '0;
        perf_sb_stall_q[t]     <= '0;
        perf_credit_stall_q[t] <= '0;
      end else begin
        perf_bundles_q[t]      <= perf_bundles_q[t] + 32'(sched_perf_i.bundle[t]);
        perf_ops_q[t]          <= perf_ops_q[t] + 32'(sched_perf_i.ops[t]);
        perf_sb_stall_q[t]     <= perf_sb_stall_q[t] + 32'(sched_perf_i.sb_stall[t]);
        perf_credit_stall_q[t] <= perf_credit_stall_q[t] + 32'(sched_perf_i.credit_stall[t]);
      end
    end

    assign event_o[t] = |(event_cause_q[t] & event_enable_q[t])
                     || |(sys_cause_q[t] & sys_enable_q[t]);
    assign regions_o[t] = regions_q[t];
    assign share_o[t] = share_q[t];
    assign wait_bound_o[t] = wait_bound_q[t];
  end

  // Debug register access
  logic [   Threads-1:0][ 2:0] dbg_class_q;
  logic [   Threads-1:0][ 4:0] dbg_index_q;
  logic [   Threads-1:0][ 5:0] dbg_word_q;
  logic [   Threads-1:0][31:0] dbg_data_q;
  logic [   Threads-1:0]       dbg_done_q;
  logic [   Threads-1:0][ 2:0] halt_age_q;

  logic                        dbg_start_read;
  logic                        dbg_start_write;
  logic                        dbg_index_ok;
  logic                        dbg_accept;
  logic                        dbg_pend_q;
  logic                        dbg_pend_write_q;
  logic [           2:0]       dbg_pend_class_q;
  logic [           5:0]       dbg_pend_word_q;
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

  assign dbg_start_read  = write && thread_hit && offset == OffDbgCtrl && setup_wdata_q[0];
  assign dbg_start_write = write && thread_hit && offset == OffDbgCtrl && setup_wdata_q[1];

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
                    && (state[sel_index] != StateHalted || !dbg_index_ok
                        || (dbg_start_read && dbg_start_write) || dbg_pend_q || dbg_capture_q);
  assign dbg_accept = (dbg_start_read || dbg_start_write) && !dbg_refused;

  // The PC is written directly, and only while halted
  assign pc_write = write && thread_hit && offset == OffPc && state[sel_index] == StateHalted;
  assign pc_refused = write && thread_hit && offset == OffPc && state[sel_index] != StateHalted;

  // Count the cycles since each thread halted
  for (genvar t = 0; t < Threads; t++) begin : g_halt_age
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        halt_age_q[t] <= '0;
      end else if (state[t] != StateHalted) begin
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
  assign dbg_pend_halted = state[IndexBits'(dbg_pend_thread_q)] == StateHalted;
  assign dbg_pend_settled = halt_age_q[IndexBits'(dbg_pend_thread_q)] == HaltSettle;
  assign dbg_pend_cr_free = dbg_pend_class_q != DbgCtrl || ctl_i.kind != CtlMtcr;

  // A run command in the same cycle would restart the thread with the old loop copy, so the
  // access waits, and is dropped when the thread leaves Halted
  assign dbg_pend_run_cmd = write && thread_hit && offset == OffRunCtrl
                         && thread_sel == dbg_pend_thread_q && |setup_wdata_q[4:0];
  assign dbg_fire = dbg_pend_q && dbg_pend_halted && dbg_pend_settled && dbg_pend_cr_free
                 && !dbg_pend_run_cmd && replay_empty_i[IndexBits'(dbg_pend_thread_q)];
  assign dbg_cr_write = dbg_fire && dbg_pend_write_q && dbg_pend_class_q == DbgCtrl;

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
        dbg_pend_thread_q <= thread_sel;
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

    assign dbg_write_here = write && thread_hit && thread_sel == ThreadBits'(t);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dbg_class_q[t] <= '0;
        dbg_index_q[t] <= '0;
        dbg_word_q[t]  <= '0;
        dbg_data_q[t]  <= '0;
        dbg_done_q[t]  <= 1'b0;
      end else begin
        if (dbg_write_here && offset == OffDbgAddr) begin
          dbg_index_q[t] <= setup_wdata_q[4:0];
          dbg_class_q[t] <= setup_wdata_q[10:8];
          dbg_word_q[t]  <= setup_wdata_q[21:16];
        end
        if (dbg_write_here && offset == OffDbgData) begin
          dbg_data_q[t] <= setup_wdata_q;
        end
        if (dbg_accept && thread_sel == ThreadBits'(t)) begin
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

  // Drive the register file ports
  assign dbg_thread_o = dbg_pend_thread_q;
  assign dbg_word_o   = dbg_pend_word_q;
  assign dbg_pred_o   = dbg_pend_class_q == DbgPred;
  assign dbg_wdata_o  = dbg_pend_wdata_q;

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

  // Semaphores: a thread takes and gives at commit, the host by test-and-set reads
  logic               sem_hit;
  logic [        3:0] sem_index;
  logic [NumSems-1:0] sem_thread;

  assign sem_hit   = address >= AddrSemBase && address < AddrSemBase + 16'(4 * NumSems);
  assign sem_index = address[5:2];

  always_comb begin
    sem_thread = sem_q;
    if (|ctl_commit && ctl_i.kind == CtlSemTake) sem_thread[ctl_i.num[3:0]] = 1'b1;
    if (|ctl_commit && ctl_i.kind == CtlSemGive) sem_thread[ctl_i.num[3:0]] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sem_q <= '0;
    end else begin
      sem_q <= sem_thread;
      if (access && sem_hit && !partial_write) begin
        sem_q[sem_index] <= setup_write_q ? setup_wdata_q[0] : 1'b1;
      end
    end
  end

  // Barrier arrivals and releases
  logic [MaxThreads-1:0] arrived_kept;
  logic [MaxThreads-1:0] pass_kept;

  // Withdraw an arrival when its thread leaves the sleep for any reason, because
  // an interrupt, halt or soft reset takes it away from the barrier and a wake
  // runs the BARRIER again. Drop a pending release on soft reset.
  assign arrived_kept = arrived_q & ~MaxThreads'(sleep_exit);
  assign pass_kept    = pass_q & ~MaxThreads'(soft_reset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      pass_q    <= '0;
    end else begin
      arrived_q <= arrived_kept;
      pass_q    <= pass_kept;
      if (ctl_i.kind == CtlBarrier && |ctl_commit) begin
        if (pass_q[ctl_thread]) begin
          pass_q[ctl_thread] <= 1'b0;
        end else begin
          pass_q    <= pass_kept | (barrier_mask & ~ctl_self);
          arrived_q <= arrived_kept & ~barrier_mask;
        end
      end else if (ctl_i.kind == CtlBarrier && |ctl_withdraw && sync_sleep == SleepPass) begin
        arrived_q[ctl_thread] <= 1'b1;
      end
    end
  end

  // Global counters. An issue-stall cycle is one in which a thread's ready
  // bundle was held back for lack of replay credits, the only way memory can
  // stop issue. The scheduler's events arrive one cycle late, which a count
  // does not mind.
  logic any_credit_stall;

  assign any_credit_stall = |sched_perf_i.credit_stall;

  // Register the beat strobes before counting them. They follow the bus handshake at the
  // block's inputs, too late for a 32-bit add, so a beat is counted one cycle after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dma_beat_q <= '0;
    else dma_beat_q <= dma_beat_i;
  end

  // Count cycles in two halves. The carry into the upper half is set in the cycle in which
  // the lower half is all ones, so the 64-bit value stays exact without a 64-bit carry chain.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= '0;
      cycle_carry_q <= 1'b0;
      dma_beats_q   <= '0;
      issue_stall_q <= '0;
      perf_clear_q  <= 1'b0;
    end else begin
      perf_clear_q <= write && address == AddrPerfCtrl && setup_wdata_q[0];
      cycle_carry_q <= !perf_clear_q && cycle_q[31:0] == 32'hffff_fffe;
      if (perf_clear_q) begin
        cycle_q       <= '0;
        dma_beats_q   <= '0;
        issue_stall_q <= '0;
      end else begin
        cycle_q[31:0] <= cycle_q[31:0] + 32'd1;
        cycle_q[63:32] <= cycle_q[63:32] + 32'(cycle_carry_q);
        dma_beats_q   <= dma_beats_q + 32'(dma_beat_q[0]) + 32'(dma_beat_q[1]);
        issue_stall_q <= issue_stall_q + 32'(any_credit_stall);
      end
    end
  end

  assign perf_clear_o = perf_clear_q;

  // Register reads
  always_comb begin
    read_data    = '0;
    decode_error = 1'b0;
    if (dma_hit) begin
      read_data    = dma_reg_rsp_i.rdata;
      decode_error = dma_reg_rsp_i.error;
    end else if (sem_hit) begin
      read_data = 32'(sem_thread[sem_index]);
    end else if (thread_hit) begin
      decode_error = 1'b0;
      unique case (offset)
        OffStartPc: read_data = 32'(start_pc_q[sel_index]);
        OffRunCtrl: read_data = '0;
        OffStatus:
        read_data = {
          21'b0,
          halt_reason[sel_index],
          1'b0,
          fault_cause[sel_index],
          ie[sel_index],
          1'b0,
          state[sel_index]
        };
        OffFaultPc: read_data = 32'(fault_pc[sel_index]);
        OffPc: read_data = 32'(pc[sel_index]);
        OffIrqEnable: read_data = imask[sel_index];
        OffIrqPending: read_data = pending[sel_index];
        OffVectorBase: read_data = 32'(vector_base_q[sel_index]);
        OffEventCause: read_data = event_cause_q[sel_index];
        OffEventEnable: read_data = event_enable_q[sel_index];
        OffSysCause: read_data = 32'(sys_cause_q[sel_index]);
        OffSysEnable: read_data = 32'(sys_enable_q[sel_index]);
        OffShare: read_data = 32'(share_q[sel_index]);
        OffWaitBound: read_data = 32'(wait_bound_q[sel_index]);
        OffPerfBundles: read_data = perf_bundles_q[sel_index];
        OffPerfOps: read_data = perf_ops_q[sel_index];
        OffPerfSbStall: read_data = perf_sb_stall_q[sel_index];
        OffPerfCreditStall: read_data = perf_credit_stall_q[sel_index];
        OffDbgAddr:
        read_data = {
          10'b0, dbg_word_q[sel_index], 5'b0, dbg_class_q[sel_index], 3'b0, dbg_index_q[sel_index]
        };
        OffDbgData: read_data = dbg_data_q[sel_index];
        OffDbgCtrl:
        read_data = {
          28'b0,
          (dbg_pend_q && dbg_pend_thread_q == thread_sel)
              || (dbg_capture_q && dbg_capture_thread_q == thread_sel),
          dbg_done_q[sel_index],
          2'b00
        };
        default: begin
          decode_error = 1'b1;
          for (int r = 0; r < NumRegions; r++) begin
            if (offset == OffRegionBase + 10'(16 * r)) begin
              read_data    = regions_q[sel_index][r].base;
              decode_error = 1'b0;
            end
            if (offset == OffRegionBase + 10'(16 * r + 4)) begin
              read_data    = regions_q[sel_index][r].limit;
              decode_error = 1'b0;
            end
            if (offset == OffRegionBase + 10'(16 * r + 8)) begin
              read_data = {
                28'b0,
                regions_q[sel_index][r].exec,
                regions_q[sel_index][r].write,
                regions_q[sel_index][r].read,
                regions_q[sel_index][r].enable
              };
              decode_error = 1'b0;
            end
          end
          for (int b = 0; b < NumBreakpoints; b++) begin
            if (offset == OffBreakBase + 10'(8 * b)) begin
              read_data    = 32'(bp_pc_q[sel_index][b]);
              decode_error = 1'b0;
            end
            if (offset == OffBreakBase + 10'(8 * b + 4)) begin
              read_data    = 32'(bp_enable_q[sel_index][b]);
              decode_error = 1'b0;
            end
          end
        end
      endcase
    end else begin
      unique case (address)
        AddrId:         read_data = {8'h47, 8'h4a, 8'(Cfg.vec_bits / 64), 8'(Threads)};
        AddrSemFlags:   read_data = 32'(sem_q);
        AddrPerfCtrl:   read_data = '0;
        AddrCycleLo:    read_data = cycle_q[31:0];
        AddrCycleHi:    read_data = cycle_q[63:32];
        AddrDmaBeats:   read_data = dma_beats_q;
        AddrIssueStall: read_data = issue_stall_q;
        AddrReplays:    read_data = lsu_perf_i.replays;
        AddrWaitShort:  read_data = lsu_perf_i.wait_short;
        AddrWaitMid:    read_data = lsu_perf_i.wait_mid;
        AddrWaitLong:   read_data = lsu_perf_i.wait_long;
        AddrWaitMax:    read_data = 32'(lsu_perf_i.wait_max);
        AddrConflicts:  read_data = lsu_perf_i.bank_conflicts;
        default:        decode_error = 1'b1;
      endcase
    end
  end

  // Control register broadcast after an MTCR commits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crw_o <= '0;
    end else begin
      crw_o.valid <= |ctl_commit && ctl_i.kind == CtlMtcr || dbg_cr_write;
      if (dbg_cr_write) begin
        crw_o.thread <= dbg_pend_thread_q;
        crw_o.crn    <= 8'(dbg_pend_index_q);
        crw_o.data   <= dbg_pend_wdata_q;
      end else begin
        crw_o.thread <= ctl_thread;
        crw_o.crn    <= ctl_i.num;
        crw_o.data   <= ctl_i.data;
      end
    end
  end

  // Control register reads for MFCR
  logic [IndexBits-1:0] cr_index;

  // Compare at full width, because the thread count does not fit the thread field
  assign cr_index = (32'(cr_rd_thread_i) < Threads) ? IndexBits'(cr_rd_thread_i) : '0;

  always_comb begin
    cr_rdata_o = '0;
    unique case (cr_rd_num_i)
      CrStatus:   cr_rdata_o = {30'b0, ie[cr_index], sat_i[cr_index]};
      CrEpc:      cr_rdata_o = 32'(epc[cr_index]);
      CrCause:    cr_rdata_o = 32'(cause[cr_index]);
      CrImask:    cr_rdata_o = imask[cr_index];
      CrThreadId: cr_rdata_o = 32'(cr_rd_thread_i);
      CrCycle:    cr_rdata_o = cycle_q[31:0];
      CrGoldX1:   cr_rdata_o = {1'b0, gold_i[cr_index][30:0]};
      CrGoldX2:   cr_rdata_o = {1'b0, gold_i[cr_index][61:31]};
      default: begin
        for (int l = 0; l < LoopLevels; l++) begin
          if (cr_rd_num_i == CrLoopBase + 8'(3 * l)) cr_rdata_o = 32'(loops[cr_index][l].start);
          if (cr_rd_num_i == CrLoopBase + 8'(3 * l + 1)) begin
            cr_rdata_o = 32'(loops[cr_index][l].end_pc);
          end
          if (cr_rd_num_i == CrLoopBase + 8'(3 * l + 2)) cr_rdata_o = 32'(loops[cr_index][l].count);
        end
      end
    endcase
  end

  // Control register reads for debug, from the same sources
  logic [IndexBits-1:0] dbg_cr_index;
  logic [          7:0] dbg_cr_num;

  assign dbg_cr_index = IndexBits'(dbg_pend_thread_q);
  assign dbg_cr_num   = 8'(dbg_pend_index_q);

  always_comb begin
    dbg_cr_rdata = '0;
    unique case (dbg_cr_num)
      CrStatus:   dbg_cr_rdata = {30'b0, ie[dbg_cr_index], sat_i[dbg_cr_index]};
      CrEpc:      dbg_cr_rdata = 32'(epc[dbg_cr_index]);
      CrCause:    dbg_cr_rdata = 32'(cause[dbg_cr_index]);
      CrImask:    dbg_cr_rdata = imask[dbg_cr_index];
      CrThreadId: dbg_cr_rdata = 32'(dbg_pend_thread_q);
      CrCycle:    dbg_cr_rdata = cycle_q[31:0];
      CrGoldX1:   dbg_cr_rdata = {1'b0, gold_i[dbg_cr_index][30:0]};
      CrGoldX2:   dbg_cr_rdata = {1'b0, gold_i[dbg_cr_index][61:31]};
      default: begin
        for (int l = 0; l < LoopLevels; l++) begin
          if (dbg_cr_num == CrLoopBase + 8'(3 * l))
            dbg_cr_rdata = 32'(loops[dbg_cr_index][l].start);
          if (dbg_cr_num == CrLoopBase + 8'(3 * l + 1)) begin
            dbg_cr_rdata = 32'(loops[dbg_cr_index][l].end_pc);
          end
          if (dbg_cr_num == CrLoopBase + 8'(3 * l + 2)) begin
            dbg_cr_rdata = 32'(loops[dbg_cr_index][l].count);
          end
        end
      end
    endcase
  end

`ifndef SYNTHESIS
  // Cycle counter carry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cycle_carry_q == (cycle_q[31:0] == 32'hffff_ffff));

  // APB handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup_q |-> apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite == setup_write_q
      && 16'(apb_req_i.paddr) == setup_addr_q && apb_req_i.pwdata == setup_wdata_q
      && apb_req_i.pstrb == setup_strb_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=> apb_req_i.psel && apb_req_i.penable
      && $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));

  // A memory fault always names its cause, which the commit decision relies on
  for (genvar s = 0; s < 2; s++) begin : g_mfault_cause
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mfault_i[s].valid |-> mfault_i[s].cause != FaultNone);
  end

  // At most one control outcome commits a cycle, from the thread it names
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ctl_commit | ctl_withdraw));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(ctl_commit | ctl_withdraw) |-> ((ctl_commit | ctl_withdraw) >> ctl_thread) == 1);

  // A debug access runs only on a halted thread, and one at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_fire |-> state[IndexBits'(dbg_pend_thread_q)] == StateHalted);
  assert property (@(posedge clk_i) disable iff (!rst_ni) dbg_accept |-> !dbg_pend_q && !dbg_capture_q);

  // A debug control register write never shares the broadcast with an MTCR
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dbg_fire && dbg_pend_class_q == DbgCtrl |-> !(|ctl_commit && ctl_i.kind == CtlMtcr));

  // A taken semaphore is not taken again by a thread
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |ctl_commit && ctl_i.kind == CtlSemTake |-> !sem_q[ctl_i.num[3:0]]);
`endif

endmodule
