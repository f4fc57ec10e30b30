// Commit and run control of one thread

module gj_ctrl_thread
  import gj_pkg::*;
#(
    // Sizes here are common to both builds
    /* verilator lint_off UNUSEDPARAM */
    parameter gj_cfg_t     Cfg    = GjLargeCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Thread = 0
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  gj_binfo_t                                     rd_info_i,
    input  logic                                          mfault_i,
    input  gj_fault_e                                     mfault_cause_i,
    // The valid bit is gated by kill, so the kind is used instead
    /* verilator lint_off UNUSEDSIGNAL */
    input  gj_ctl_t                                       ctl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          sync_withdraw_i,
    input  logic                                          wake_i,
    input  logic                                          replay_empty_i,
    input  logic                                          cmd_start_i,
    input  logic                                          cmd_halt_i,
    input  logic                                          cmd_resume_i,
    input  logic                                          cmd_step_i,
    input  logic                                          cmd_reset_i,
    input  logic         [        PcBits-1:0]             start_pc_i,
    input  logic         [        PcBits-1:0]             vector_base_i,
    input  logic         [       NumIrqs-1:0]             irq_edge_i,
    input  logic                                          imask_we_i,
    input  logic         [       NumIrqs-1:0]             imask_wdata_i,
    input  logic         [       NumIrqs-1:0]             pending_clear_i,
    input  logic         [NumBreakpoints-1:0]             bp_enable_i,
    input  logic         [NumBreakpoints-1:0][PcBits-1:0] bp_pc_i,
    input  logic                                          pc_we_i,
    input  logic         [        PcBits-1:0]             pc_wdata_i,
    input  logic                                          dbg_cr_we_i,
    input  logic         [               7:0]             dbg_cr_num_i,
    input  logic         [              31:0]             dbg_cr_data_i,
    output logic                                          kill_o,
    output logic                                          run_o,
    output gj_redirect_t                                  redirect_o,
    output logic                                          ctl_release_o,
    output logic                                          ctl_commit_o,
    output logic                                          ctl_withdraw_o,
    output logic                                          halt_event_o,
    output logic                                          sleep_exit_o,
    output logic                                          soft_reset_o,
    output logic         [               1:0]             state_o,
    output logic         [               2:0]             halt_reason_o,
    output gj_fault_e                                     fault_cause_o,
    output logic         [        PcBits-1:0]             fault_pc_o,
    output logic         [        PcBits-1:0]             pc_o,
    output logic                                          ie_o,
    output logic         [        PcBits-1:0]             epc_o,
    output logic         [               4:0]             cause_o,
    output logic         [       NumIrqs-1:0]             imask_o,
    output logic         [       NumIrqs-1:0]             pending_o,
    output gj_loop_t     [    LoopLevels-1:0]             loops_o,
    output logic                                          trace_commit_o,
    output logic         [        PcBits-1:0]             trace_pc_o
);

  typedef enum logic [1:0] {
    StHalted   = 2'd0,
    StRunning  = 2'd1,
    StStopping = 2'd2,
    StSleeping = 2'd3
  } state_e;

  typedef enum logic [1:0] {
    StopCommand = 2'd0,
    StopIrq     = 2'd1,
    StopStep    = 2'd2
  } stop_e;

  // Commands held until taken
  localparam int unsigned HeldHalt = 0;
  localparam int unsigned HeldReset = 1;
  localparam int unsigned HeldBits = 2;

  localparam logic [2:0] HaltReset = 3'd0;
  localparam logic [2:0] HaltHost = 3'd1;
  localparam logic [2:0] HaltFault = 3'd2;
  localparam logic [2:0] HaltBreak = 3'd3;
  localparam logic [2:0] HaltStep = 3'd4;
  localparam logic [2:0] HaltOp = 3'd5;
  localparam logic [2:0] HaltSoftReset = 3'd6;

  // Vector entries are one fetch packet apart
  localparam int unsigned VectorShift = 5;

  state_e                        state_q;
  stop_e                         stop_q;
  logic                          stepping_q;
  logic         [           1:0] step_hold_q;
  logic                          step_long_q;
  logic                          skip_bp_q;
  logic         [  HeldBits-1:0] held_q;
  gj_binfo_t                     ex1_q;
  // Operation counts are not needed at commit
  /* verilator lint_off UNUSEDSIGNAL */
  gj_binfo_t                     ex2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    PcBits-1:0] pc_q;
  gj_loop_t     [LoopLevels-1:0] loops_q;
  gj_redirect_t                  redirect_q;
  logic                          ie_q;
  logic         [    PcBits-1:0] epc_q;
  logic         [           4:0] cause_q;
  logic         [   NumIrqs-1:0] imask_q;
  logic         [   NumIrqs-1:0] pending_q;
  logic         [           2:0] halt_reason_q;
  gj_fault_e                     fault_cause_q;
  logic         [    PcBits-1:0] fault_pc_q;

  // EX2 outcome
  logic                          ctl_here;
  logic                          ctl_done;
  gj_fault_e                     fault;
  logic                          bp_hit;
  logic                          wait_withdraw;
  logic                          withdraw_early;
  logic                          withdraw;
  logic                          kill_kept;
  logic                          kill_early;
  logic                          commit_kept;
  logic                          commit_early;
  logic                          commit;
  logic                          late_fault;
  logic                          flushing;
  logic                          drained;
  logic                          irq_request;
  logic         [           4:0] irq_number;

  assign ctl_here = ctl_i.kind != CtlNone && ctl_i.thread == ThreadBits'(Thread) && ex2_q.valid;
  assign ctl_done = ctl_here && ctl_i.taken;
  assign fault = ex2_q.fault;

  always_comb begin
    bp_hit = 1'b0;
    for (int b = 0; b < NumBreakpoints; b++) begin
      if (bp_enable_i[b] && bp_pc_i[b] == ex2_q.pc) bp_hit = 1'b1;
    end
    bp_hit = bp_hit && ex2_q.valid && !skip_bp_q;
  end

  // Withdraw a WAIT until an enabled interrupt is pending
  assign wait_withdraw = ctl_i.kind == CtlWait && !(|(pending_q & imask_q));
  assign withdraw_early = ctl_done && (sync_withdraw_i || wait_withdraw) && fault == FaultNone && !bp_hit;

  // Drop anything that reaches a stopped thread
  assign flushing = state_q == StHalted || state_q == StSleeping;
  assign kill_kept = (ex2_q.valid && (fault != FaultNone || bp_hit))
                  || (flushing && (rd_info_i.valid || ex1_q.valid || ex2_q.valid));
  assign kill_early = kill_kept || (ex2_q.valid && withdraw_early);

  // Commit as if the control operation were kept, and let a withdraw undo it below. The withdraw
  // comes late from the semaphores and barrier, so it only picks the final PC and loop copy.
  assign commit_kept = ex2_q.valid && !kill_kept;
  assign commit_early = commit_kept && !withdraw_early;

  // Apply the memory fault last. It arrives late in the cycle, so everything
  // above is decided without it and the fault only picks the final values.
  assign late_fault = mfault_i && ex2_q.valid && fault == FaultNone && !flushing;
  assign kill_o = kill_early || (ex2_q.valid && mfault_i);
  assign commit = commit_early && !mfault_i;
  assign withdraw = withdraw_early && !mfault_i;

  assign drained = !rd_info_i.valid && !ex1_q.valid && !ex2_q.valid;

  // Take one command a write, by priority
  logic                cmd_reset;
  logic                cmd_halt;
  logic                cmd_step;
  logic                cmd_resume;
  logic                cmd_start;
  logic [HeldBits-1:0] held;

  assign cmd_reset  = cmd_reset_i;
  assign cmd_halt   = cmd_halt_i && !cmd_reset_i;
  assign cmd_step   = cmd_step_i && !cmd_halt_i && !cmd_reset_i;
  assign cmd_resume = cmd_resume_i && !cmd_step_i && !cmd_halt_i && !cmd_reset_i;
  assign cmd_start  = cmd_start_i && !cmd_resume_i && !cmd_step_i && !cmd_halt_i && !cmd_reset_i;

  // A thread that halts by itself with a soft reset held goes on to the reset
  state_e halt_state;

  assign halt_state = held[HeldReset] ? StStopping : StHalted;

  // Hold a halt and a soft reset until they are taken. A halt of a halted thread is dropped.
  always_comb begin
    held            = held_q;
    held[HeldReset] = held_q[HeldReset] || cmd_reset;
    held[HeldHalt]  = held_q[HeldHalt] || (cmd_halt && state_q != StHalted);
  end

  // Lowest pending enabled line wins
  always_comb begin
    irq_number = '0;
    for (int i = NumIrqs - 1; i >= 0; i--) begin
      if (pending_q[i] && imask_q[i]) irq_number = 5'(i);
    end
  end
  assign irq_request = ie_q && |(pending_q & imask_q);

  // Take the interrupt where a drain ends without a command or event, or where a sleep ends
  logic              irq_enter;
  logic [PcBits-1:0] irq_vector;

  assign irq_vector = vector_base_i + PcBits'({irq_number, VectorShift'(0)});
  assign irq_enter = irq_request && !held[HeldReset] && !held[HeldHalt]
                  && ((state_q == StStopping && drained && stop_q != StopStep)
                   || (state_q == StSleeping && !stepping_q));

  // Next architectural PC and loop copy at commit
  logic     [    PcBits-1:0] pc_next;
  gj_loop_t [LoopLevels-1:0] loops_next;
  logic                      redirect_next;
  logic                      release_next;
  logic     [           1:0] inner_level;
  logic                      inner_active;
  logic                      mtcr_loop;
  logic     [           1:0] mtcr_level;
  logic     [           1:0] mtcr_field;

  always_comb begin
    inner_active = 1'b0;
    inner_level  = '0;
    for (int l = 0; l < LoopLevels; l++) begin
      if (loops_q[l].active) begin
        inner_active = 1'b1;
        inner_level  = 2'(l);
      end
    end
  end

  assign mtcr_loop = ctl_i.kind == CtlMtcr && ctl_i.num >= CrLoopBase
                  && ctl_i.num < CrLoopBase + 8'(3 * LoopLevels);

  always_comb begin
    mtcr_level = '0;
    mtcr_field = '0;
    for (int l = 0; l < LoopLevels; l++) begin
      for (int f = 0; f < 3; f++) begin
        if (ctl_i.num == CrLoopBase + 8'(3 * l + f)) begin
          mtcr_level = 2'(l);
          mtcr_field = 2'(f);
        end
      end
    end
  end

  always_comb begin
    pc_next       = ex2_q.next_pc;
    loops_next    = loops_q;
    redirect_next = 1'b0;
    release_next  = ex2_q.ctl;

    // Step the innermost loop at its last bundle
    for (int l = 0; l < LoopLevels; l++) begin
      if (inner_active && 2'(l) == inner_level && ex2_q.next_pc == loops_q[l].end_pc) begin
        if (loops_q[l].count > 16'd1) begin
          loops_next[l].count = loops_q[l].count - 16'd1;
          pc_next = loops_q[l].start;
        end else begin
          loops_next[l].active = 1'b0;
          loops_next[l].count  = '0;
        end
      end
    end

    if (ctl_done) begin
      unique case (ctl_i.kind)
        CtlBranch: begin
          pc_next       = ctl_i.target;
          loops_next    = loops_q;
          redirect_next = 1'b1;
        end
        CtlLoop: begin
          for (int l = 0; l < LoopLevels; l++) begin
            if (ctl_i.loop_level == 2'(l)) begin
              loops_next[l] = '{
                  active: ctl_i.loop_count != '0,
                  start: ctl_i.target,
                  end_pc: ctl_i.loop_end,
                  count: ctl_i.loop_count
              };
            end
          end
          pc_next       = (ctl_i.loop_count == '0) ? ctl_i.loop_end : ctl_i.target;
          redirect_next = 1'b1;
        end
        CtlRti: begin
          pc_next       = epc_q;
          loops_next    = loops_q;
          redirect_next = 1'b1;
        end
        CtlMtcr: begin
          if (mtcr_loop) begin
            for (int l = 0; l < LoopLevels; l++) begin
              if (mtcr_level == 2'(l)) begin
                unique case (mtcr_field)
                  2'd0: loops_next[l].start = ctl_i.data[PcBits-1:0];
                  2'd1: loops_next[l].end_pc = ctl_i.data[PcBits-1:0];
                  default: begin
                    loops_next[l].count  = ctl_i.data[15:0];
                    loops_next[l].active = ctl_i.data[15:0] != '0;
                  end
                endcase
              end
            end
            redirect_next = 1'b1;
          end
        end
        CtlHalt: release_next = 1'b0;
        default: ;
      endcase
    end
    if (redirect_next) release_next = 1'b0;
  end

  // Pipeline records up to EX2. A kill clears the valid bits alone, because
  // it arrives late and nothing reads a record that is not valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex1_q <= '0;
      ex2_q <= '0;
    end else begin
      ex1_q <= rd_info_i;
      ex2_q <= ex1_q;
      if (kill_o) begin
        ex1_q.valid <= 1'b0;
        ex2_q.valid <= 1'b0;
      end
    end
  end

  // Run control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StHalted;
      stop_q        <= StopCommand;
      stepping_q    <= 1'b0;
      step_hold_q   <= '0;
      step_long_q   <= 1'b0;
      skip_bp_q     <= 1'b0;
      held_q        <= '0;
      pc_q          <= '0;
      loops_q       <= '0;
      redirect_q    <= '0;
      ie_q          <= 1'b0;
      epc_q         <= '0;
      cause_q       <= '0;
      imask_q       <= '0;
      pending_q     <= '0;
      halt_reason_q <= HaltReset;
      fault_cause_q <= FaultNone;
      fault_pc_q    <= '0;
      halt_event_o  <= 1'b0;
      soft_reset_o  <= 1'b0;
    end else begin
      redirect_q.valid <= 1'b0;
      halt_event_o     <= 1'b0;
      soft_reset_o     <= 1'b0;
      held_q           <= held;

      // Latch interrupt edges of enabled lines
      pending_q        <= (pending_q | (irq_edge_i & imask_q)) & ~pending_clear_i;
      if (imask_we_i) begin
        imask_q <= imask_wdata_i;
      end

      // Control registers written by MTCR
      if (commit_early && ctl_done && ctl_i.kind == CtlMtcr) begin
        unique case (ctl_i.num)
          CrStatus: ie_q <= ctl_i.data[1];
          CrEpc:    epc_q <= ctl_i.data[PcBits-1:0];
          CrCause:  cause_q <= ctl_i.data[4:0];
          CrImask:  imask_q <= ctl_i.data;
          default: ;
        endcase
      end
      if (commit_early && ctl_done && ctl_i.kind == CtlRti) begin
        ie_q <= 1'b1;
      end

      // Debug writes of a halted thread's PC and control registers
      if (pc_we_i) begin
        pc_q <= pc_wdata_i;
      end
      if (dbg_cr_we_i) begin
        unique case (dbg_cr_num_i)
          CrStatus: ie_q <= dbg_cr_data_i[1];
          CrEpc:    epc_q <= dbg_cr_data_i[PcBits-1:0];
          CrCause:  cause_q <= dbg_cr_data_i[4:0];
          CrImask:  imask_q <= dbg_cr_data_i;
          default: ;
        endcase
        for (int l = 0; l < LoopLevels; l++) begin
          if (dbg_cr_num_i == CrLoopBase + 8'(3 * l)) begin
            loops_q[l].start <= dbg_cr_data_i[PcBits-1:0];
          end
          if (dbg_cr_num_i == CrLoopBase + 8'(3 * l + 1)) begin
            loops_q[l].end_pc <= dbg_cr_data_i[PcBits-1:0];
          end
          if (dbg_cr_num_i == CrLoopBase + 8'(3 * l + 2)) begin
            loops_q[l].count  <= dbg_cr_data_i[15:0];
            loops_q[l].active <= dbg_cr_data_i[15:0] != '0;
          end
        end
      end

      // Commit. The redirect target is loaded in every cycle, because it is
      // read only with the valid bit and the commit decision comes late.
      redirect_q.pc    <= pc_next;
      redirect_q.loops <= loops_next;
      if (commit_kept) begin
        pc_q    <= pc_next;
        loops_q <= loops_next;
      end
      if (commit_early) begin
        skip_bp_q <= 1'b0;
        if (redirect_next) begin
          redirect_q.valid <= 1'b1;
        end
      end

      // Restart the step pacing at a resume or step command. The write stays outside the state
      // case, because writes in two exclusive arms leave x in the equivalence check's reference.
      if (state_q == StHalted && (cmd_resume || cmd_step)) begin
        step_hold_q <= '0;
        step_long_q <= 1'b0;
      end

      unique case (state_q)
        StHalted: begin
          stepping_q <= 1'b0;
          if (cmd_start) begin
            pc_q       <= start_pc_i;
            loops_q    <= '0;
            redirect_q <= '{valid: 1'b1, pc: start_pc_i, loops: '0};
            skip_bp_q  <= 1'b0;
            state_q    <= StRunning;
          end else if (cmd_resume || cmd_step) begin
            redirect_q <= '{valid: 1'b1, pc: pc_q, loops: loops_q};
            skip_bp_q  <= 1'b1;
            stepping_q <= cmd_step;
            state_q    <= StRunning;
          end
        end

        StRunning, StStopping: begin
          if (ex2_q.valid && (fault != FaultNone || bp_hit)) begin
            // Halt at the faulting bundle, which wrote nothing
            halt_reason_q <= (fault != FaultNone) ? HaltFault : HaltBreak;
            fault_cause_q <= fault;
            fault_pc_q    <= ex2_q.pc;
            pc_q          <= ex2_q.pc;
            halt_event_o  <= 1'b1;

            state_q          <= halt_state;
            stop_q           <= StopCommand;
            held_q[HeldHalt] <= 1'b0;
          end else if (withdraw_early) begin
            // Sleep even when a command is held, because only the exit of the sleep withdraws
            // the barrier arrival of the withdrawn bundle. The sleep then takes the command.
            state_q <= StSleeping;
            pc_q    <= ex2_q.pc;
            loops_q <= loops_q;
          end else if (commit_early && ctl_done && ctl_i.kind == CtlHalt) begin
            state_q          <= halt_state;
            stop_q           <= StopCommand;
            held_q[HeldHalt] <= 1'b0;
            halt_reason_q    <= HaltOp;
            halt_event_o     <= 1'b1;
          end else if (state_q == StRunning) begin
            if (stepping_q) begin
              // Open issue for one cycle, then hold it closed for one or two
              // cycles in turn until the bundle reaches RD. A fixed two-cycle
              // period lines up with the scheduler's priority rotation, and a
              // thread that ranks low at every open cycle never issues.
              if (step_hold_q != '0) begin
                step_hold_q <= step_hold_q - 2'd1;
              end else if (!redirect_q.valid) begin
                step_hold_q <= step_long_q ? 2'd2 : 2'd1;
                step_long_q <= !step_long_q;
              end
            end
            if (stepping_q && rd_info_i.valid) begin
              state_q <= StStopping;
              stop_q  <= StopStep;
            end else if (|held) begin
              state_q <= StStopping;
              stop_q  <= StopCommand;
            end else if (irq_request && !stepping_q) begin
              state_q <= StStopping;
              stop_q  <= StopIrq;
            end
          end else if (drained && stop_q == StopStep) begin
            state_q          <= halt_state;
            stop_q           <= StopCommand;
            held_q[HeldHalt] <= 1'b0;
            halt_reason_q    <= HaltStep;
            halt_event_o     <= 1'b1;
          end else if (drained && (!held[HeldReset] || replay_empty_i)) begin
            if (held[HeldReset]) begin
              state_q       <= StHalted;
              held_q        <= '0;
              halt_reason_q <= HaltSoftReset;
              soft_reset_o  <= 1'b1;
              pc_q          <= start_pc_i;
              loops_q       <= '0;
              ie_q          <= 1'b0;
              pending_q     <= '0;
              fault_cause_q <= FaultNone;
            end else if (held[HeldHalt]) begin
              state_q          <= StHalted;
              held_q[HeldHalt] <= 1'b0;
              halt_reason_q    <= HaltHost;
            end else begin
              // Run on, entering the interrupt below if it is still wanted
              state_q <= StRunning;
            end
          end
        end

        default: begin
          // Sleeping: the withdrawn bundle runs again when woken
          if (held[HeldReset]) begin
            state_q <= StStopping;
            stop_q  <= StopCommand;
          end else if (held[HeldHalt]) begin
            state_q          <= StHalted;
            held_q[HeldHalt] <= 1'b0;
            halt_reason_q    <= HaltHost;
          end else if (irq_request && !stepping_q) begin
            state_q <= StRunning;
          end else if (wake_i || (|(pending_q & imask_q))) begin
            redirect_q <= '{valid: 1'b1, pc: pc_q, loops: loops_q};
            state_q    <= StRunning;
          end
        end
      endcase

      // Enter an interrupt at the end of its drain or from a sleep. Neither has a bundle in EX2,
      // so the PC register holds the return PC.
      if (irq_enter) begin
        epc_q                 <= pc_q;
        cause_q               <= irq_number;
        ie_q                  <= 1'b0;
        pending_q[irq_number] <= 1'b0;
        pc_q                  <= irq_vector;
        redirect_q            <= '{valid: 1'b1, pc: irq_vector, loops: loops_q};
      end

      // Reset a halted thread through Stopping, which waits for the replay buffer. This write and
      // the next stay outside the state case, because writes of different values in exclusive
      // arms leave x in the equivalence check's reference.
      if (state_q == StHalted && cmd_reset) begin
        state_q <= StStopping;
        stop_q  <= StopCommand;
      end

      // The stepped bundle left issue in the cycle of a halt or soft reset write, so the drain
      // ends the step
      if (state_q == StStopping && stepping_q && rd_info_i.valid && !ex2_q.valid) begin
        stop_q <= StopStep;
      end

      // Halt at a bundle with a late memory fault. The bundle commits nothing,
      // so the writes of its commit and of a run command are taken back.
      if (late_fault) begin
        state_q          <= halt_state;
        stop_q           <= StopCommand;
        held_q           <= held & ~(HeldBits'(1) << HeldHalt);
        halt_reason_q    <= HaltFault;
        fault_cause_q    <= mfault_cause_i;
        fault_pc_q       <= ex2_q.pc;
        pc_q             <= ex2_q.pc;
        halt_event_o     <= 1'b1;
        step_hold_q      <= step_hold_q;
        step_long_q      <= step_long_q;
        skip_bp_q        <= skip_bp_q;
        loops_q          <= loops_q;
        redirect_q.valid <= 1'b0;
        ie_q             <= ie_q;
        epc_q            <= epc_q;
        cause_q          <= cause_q;
        imask_q          <= imask_we_i ? imask_wdata_i : imask_q;
      end
    end
  end

  // Issue is open while running, one cycle at a time when stepping. The same-cycle
  // kill is left out because the scheduler applies it after placement, which
  // keeps this output a flop decode for timing.
  assign run_o = state_q == StRunning && !(stepping_q && step_hold_q != '0) && !redirect_q.valid;

  assign redirect_o = redirect_q;
  assign ctl_release_o = commit && release_next;
  assign ctl_commit_o = commit && ctl_done;
  assign ctl_withdraw_o = withdraw;
  assign sleep_exit_o = state_q == StSleeping
                     && (|held || irq_request || wake_i || |(pending_q & imask_q));
  assign state_o = state_q;
  assign halt_reason_o = halt_reason_q;
  assign fault_cause_o = fault_cause_q;
  assign fault_pc_o = fault_pc_q;
  assign pc_o = pc_q;
  assign ie_o = ie_q;
  assign epc_o = epc_q;
  assign cause_o = cause_q;
  assign imask_o = imask_q;
  assign pending_o = pending_q;

  // Forward the loop step of the bundle in EX2 to an MFCR in EX1. A plain
  // bundle can close a loop body right before the MFCR, and anything that
  // kills the EX2 bundle also kills the MFCR behind it.
  assign loops_o = ex2_q.valid ? loops_next : loops_q;

  assign trace_commit_o = commit;
  assign trace_pc_o = ex2_q.pc;

`ifndef SYNTHESIS
  // Debug writes reach only a halted thread
  assert property (@(posedge clk_i) disable iff (!rst_ni) pc_we_i || dbg_cr_we_i |-> state_q == StHalted);

  // A stopped thread issues nothing
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != StRunning |-> !run_o);

  // Records move one stage a cycle and never come from a killed bundle
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_o |=> !ex1_q.valid && !ex2_q.valid);

  // Commit and kill are exclusive
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit && kill_o));

  // A control bundle either releases, redirects, halts or sleeps
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit && ex2_q.ctl |-> ctl_release_o || redirect_next || (ctl_done && ctl_i.kind == CtlHalt));

  // Commands are held only while the thread drains or sleeps, and a drain for a command holds one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StHalted || state_q == StRunning |-> held_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StStopping && stop_q == StopCommand |-> held_q != '0);

  // A halt or soft reset written to the thread is held or taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_reset |=> held_q[HeldReset] || (state_q == StHalted && halt_reason_q == HaltSoftReset));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_halt && state_q != StHalted |=> held_q[HeldHalt] || held_q[HeldReset] || state_q == StHalted);

  // A held halt is taken once RD to EX2 drain, and a held soft reset once the replay buffer empties
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q[HeldHalt] && !held_q[HeldReset] |-> ##[0:4] state_q == StHalted || held_q[HeldReset]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StStopping && stop_q == StopCommand && held_q[HeldReset] && drained && replay_empty_i
    |=> state_q == StHalted && halt_reason_q == HaltSoftReset);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StSleeping && held_q[HeldReset] |=> state_q == StStopping);
`endif

endmodule
