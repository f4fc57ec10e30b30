// Cover points of one thread's run control

module gj_cover_thread
  import gj_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input gj_ctl_t                                       ctl_i,
    input logic                                          replay_empty_i,
    input logic                                          cmd_halt_i,
    input logic                                          cmd_step_i,
    input logic                                          cmd_reset_i,
    input logic         [NumBreakpoints-1:0]             bp_enable_i,
    input logic         [NumBreakpoints-1:0][PcBits-1:0] bp_pc_i,
    input gj_redirect_t                                  redirect_i,
    input logic                                          ctl_withdraw_i,
    input logic                                          halt_event_i,
    input logic         [               1:0]             state_i,
    input logic         [               2:0]             halt_reason_i,
    input gj_fault_e                                     fault_cause_i,
    input logic         [        PcBits-1:0]             fault_pc_i,
    input logic                                          ie_i,
    input logic         [        PcBits-1:0]             epc_i,
    input gj_loop_t     [    LoopLevels-1:0]             loops_i
);

  localparam logic [1:0] StHalted = 2'd0;
  localparam logic [1:0] StRunning = 2'd1;
  localparam logic [1:0] StStopping = 2'd2;
  localparam logic [1:0] StSleeping = 2'd3;
  localparam logic [2:0] HaltHost = 3'd1;
  localparam logic [2:0] HaltFault = 3'd2;
  localparam logic [2:0] HaltBreak = 3'd3;
  localparam logic [2:0] HaltStep = 3'd4;
  localparam logic [2:0] HaltSoftReset = 3'd6;

  // Halts the thread takes by itself, and every fault cause
  covergroup cg_thread_halts with function sample (logic [2:0] reason, gj_fault_e cause);
    reason_cp: coverpoint reason {
      bins fault = {HaltFault};
      bins breakpoint = {HaltBreak};
      bins step = {HaltStep};
      bins halt_op = {3'd5};
    }
    fault_cp: coverpoint cause iff (reason == HaltFault) {
      bins illegal = {FaultIllegal};
      bins fetch = {FaultFetch};
      bins exec = {FaultExec};
      bins data = {FaultData};
      bins misalign = {FaultMisalign};
    }
  endgroup

  cg_thread_halts thread_halts = new();

  // Sample the covergroups from clocked blocks, because Verilator recorded no sample of the
  // clocking event form in the top-level testbench
  always @(posedge clk_i) begin
    if (rst_ni && halt_event_i) thread_halts.sample(halt_reason_i, fault_cause_i);
  end

  // Each breakpoint
  function automatic logic stopped_at(input int unsigned index);
    return halt_event_i && halt_reason_i == HaltBreak && bp_enable_i[index]
        && bp_pc_i[index] == fault_pc_i;
  endfunction

  breakpoint_0: cover property (@(posedge clk_i) disable iff (!rst_ni) stopped_at(0));
  breakpoint_1: cover property (@(posedge clk_i) disable iff (!rst_ni) stopped_at(1));
  breakpoint_2: cover property (@(posedge clk_i) disable iff (!rst_ni) stopped_at(2));
  breakpoint_3: cover property (@(posedge clk_i) disable iff (!rst_ni) stopped_at(3));

  // Single-step
  logic in_loop;

  assign in_loop = loops_i[0].active || loops_i[1].active || loops_i[2].active;

  step_from_halt: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_step_i && state_i == StHalted);
  step_in_loop: cover property (@(posedge clk_i) disable iff (!rst_ni)
    halt_event_i && halt_reason_i == HaltStep && in_loop);

  // Interrupts, at loop ends and while asleep
  logic       ie_q;
  logic [1:0] state_q;
  logic       irq_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ie_q    <= 1'b0;
      state_q <= StHalted;
    end else begin
      ie_q    <= ie_i;
      state_q <= state_i;
    end
  end

  assign irq_taken = redirect_i.valid && ie_q && !ie_i;

  function automatic logic at_loop_start(input logic [PcBits-1:0] pc);
    logic hit;
    hit = 1'b0;
    for (int level = 0; level < LoopLevels; level++)
      if (loops_i[level].active && loops_i[level].start == pc) hit = 1'b1;
    return hit;
  endfunction

  irq_in_loop: cover property (@(posedge clk_i) disable iff (!rst_ni) irq_taken && in_loop);
  irq_at_loop_end: cover property (@(posedge clk_i) disable iff (!rst_ni)
    irq_taken && at_loop_start(epc_i));
  irq_asleep: cover property (@(posedge clk_i) disable iff (!rst_ni)
    irq_taken && state_q == StSleeping);

  // Withdrawn waits and how the sleep ends
  typedef enum logic [1:0] {
    SleepSem,
    SleepBarrier,
    SleepWait,
    SleepGive
  } sleep_kind_e;

  typedef enum logic [1:0] {
    ExitWake,
    ExitIrq,
    ExitHalt,
    ExitReset
  } sleep_exit_e;

  sleep_kind_e sleep_kind_q;
  sleep_exit_e sleep_exit;
  logic        sleep_ended;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sleep_kind_q <= SleepWait;
    else if (ctl_withdraw_i)
      unique case (ctl_i.kind)
        CtlSemTake: sleep_kind_q <= SleepSem;
        CtlBarrier: sleep_kind_q <= SleepBarrier;
        CtlSemGive: sleep_kind_q <= SleepGive;
        default:    sleep_kind_q <= SleepWait;
      endcase
  end

  assign sleep_ended = state_q == StSleeping && state_i != StSleeping;

  always_comb begin
    if (state_i == StHalted)
      sleep_exit = halt_reason_i == HaltSoftReset ? ExitReset : ExitHalt;
    // A held soft reset leaves the sleep for a drain, the only way from sleep to stopping
    else if (state_i == StStopping) sleep_exit = ExitReset;
    else if (ie_q && !ie_i) sleep_exit = ExitIrq;
    else sleep_exit = ExitWake;
  end

  covergroup cg_sleep_exits with function sample (sleep_kind_e kind, sleep_exit_e how);
    kind_cp: coverpoint kind {
      bins semaphore = {SleepSem};
      bins barrier = {SleepBarrier};
    }
    exit_cp: coverpoint how {
      bins wake = {ExitWake};
      bins irq = {ExitIrq};
      bins halt = {ExitHalt};
      bins soft_reset = {ExitReset};
    }
    kind_exit: cross kind_cp, exit_cp;
  endgroup

  cg_sleep_exits sleep_exits = new();

  always @(posedge clk_i) begin
    if (rst_ni && sleep_ended) sleep_exits.sample(sleep_kind_q, sleep_exit);
  end

  wait_woken: cover property (@(posedge clk_i) disable iff (!rst_ni)
    sleep_ended && sleep_kind_q == SleepWait && sleep_exit == ExitWake);
  wait_interrupted: cover property (@(posedge clk_i) disable iff (!rst_ni)
    sleep_ended && sleep_kind_q == SleepWait && sleep_exit == ExitIrq);
  give_withdrawn: cover property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_withdraw_i && ctl_i.kind == CtlSemGive);

  // Soft reset and halt in mid-traffic
  soft_reset_running: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_reset_i && state_i == StRunning);
  soft_reset_with_replays: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_reset_i && state_i == StRunning && !replay_empty_i);
  halt_with_replays: cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_halt_i && state_i == StRunning && !replay_empty_i);

endmodule

bind gj_ctrl_thread gj_cover_thread u_cover_thread (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctl_i         (ctl_i),
    .replay_empty_i(replay_empty_i),
    .cmd_halt_i    (cmd_halt_i),
    .cmd_step_i    (cmd_step_i),
    .cmd_reset_i   (cmd_reset_i),
    .bp_enable_i   (bp_enable_i),
    .bp_pc_i       (bp_pc_i),
    .redirect_i    (redirect_o),
    .ctl_withdraw_i(ctl_withdraw_o),
    .halt_event_i  (halt_event_o),
    .state_i       (state_o),
    .halt_reason_i (halt_reason_o),
    .fault_cause_i (fault_cause_o),
    .fault_pc_i    (fault_pc_o),
    .ie_i          (ie_o),
    .epc_i         (epc_o),
    .loops_i       (loops_o)
);
