// Control unit semaphores and barrier

module gj_ctrl_sync
  import gj_pkg::*;
  import gj_ctrl_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  gj_ctl_kind_e                   ctl_kind_i,
    input  logic         [ ThreadBits-1:0] ctl_thread_i,
    input  logic         [            3:0] ctl_num_i,
    input  logic         [Cfg.threads-1:0] replay_empty_i,
    input  logic         [Cfg.threads-1:0] ctl_commit_i,
    input  logic         [Cfg.threads-1:0] ctl_withdraw_i,
    input  logic         [Cfg.threads-1:0] sleep_exit_i,
    input  logic         [Cfg.threads-1:0] soft_reset_i,
    output logic                           sync_withdraw_o,
    output logic         [Cfg.threads-1:0] wake_o,
    input  logic                           access_i,
    input  logic                           is_write_i,
    input  logic                           partial_write_i,
    input  logic         [           15:0] address_i,
    input  logic                           wdata_i,
    output logic                           sem_hit_o,
    output logic                           sem_rdata_o,
    output logic         [    NumSems-1:0] sem_flags_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned IndexBits = (Cfg.threads > 1) ? $clog2(Cfg.threads) : 1;

  typedef enum logic [1:0] {
    SleepNone  = 2'd0,
    SleepSem   = 2'd1,
    SleepDrain = 2'd2,
    SleepPass  = 2'd3
  } sleep_e;

  logic   [   NumSems-1:0]      sem_q;
  logic   [MaxThreads-1:0]      arrived_q;
  logic   [MaxThreads-1:0]      pass_q;
  sleep_e [   Threads-1:0]      sleep_kind_q;
  logic   [   Threads-1:0][3:0] sleep_num_q;

  // Semaphores and barrier for the control operation in EX2
  logic   [ThreadBits-1:0]      ctl_thread;
  logic   [ IndexBits-1:0]      ctl_index;
  logic   [MaxThreads-1:0]      ctl_self;
  logic   [MaxThreads-1:0]      barrier_mask;
  logic   [MaxThreads-1:0]      barrier_missing;
  logic                         sync_withdraw;
  sleep_e                       sync_sleep;

  assign ctl_thread = ctl_thread_i;
  assign ctl_index = IndexBits'(ctl_thread);
  assign ctl_self = MaxThreads'(1) << ctl_thread;
  assign barrier_mask = (MaxThreads'(ctl_num_i) & MaxThreads'((1 << Threads) - 1)) | ctl_self;
  assign barrier_missing = MaxThreads'(ctl_num_i) & MaxThreads'((1 << Threads) - 1) & ~arrived_q
                         & ~ctl_self;

  always_comb begin
    sync_withdraw = 1'b0;
    sync_sleep    = SleepNone;
    unique case (ctl_kind_i)
      CtlSemTake: begin
        sync_withdraw = sem_q[ctl_num_i];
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
          sync_withdraw = !pass_q[ctl_thread] && |barrier_missing;
          sync_sleep    = SleepPass;
        end
      end
      default: ;
    endcase
  end

  assign sync_withdraw_o = sync_withdraw;

  // Remember why a withdrawn bundle sleeps, and wake it when that is over
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sleep_kind_q[t] <= SleepNone;
        sleep_num_q[t]  <= '0;
      end else if (ctl_withdraw_i[t]) begin
        sleep_kind_q[t] <= (ctl_kind_i == CtlWait) ? SleepNone : sync_sleep;
        sleep_num_q[t]  <= ctl_num_i;
      end
    end

    always_comb begin
      unique case (sleep_kind_q[t])
        SleepSem:   wake_o[t] = !sem_q[sleep_num_q[t]];
        SleepDrain: wake_o[t] = replay_empty_i[t];
        SleepPass:  wake_o[t] = pass_q[t];
        default:    wake_o[t] = 1'b0;
      endcase
    end
  end

  // Semaphores: a thread takes and gives at commit, the host by test-and-set reads
  logic [       15:0] address;
  logic               sem_hit;
  logic [        3:0] sem_index;
  logic [NumSems-1:0] sem_thread;

  assign address   = address_i;
  assign sem_hit   = address >= AddrSemBase && address < AddrSemBase + 16'(4 * NumSems);
  assign sem_index = address[5:2];

  always_comb begin
    sem_thread = sem_q;
    if (|ctl_commit_i && ctl_kind_i == CtlSemTake) sem_thread[ctl_num_i] = 1'b1;
    if (|ctl_commit_i && ctl_kind_i == CtlSemGive) sem_thread[ctl_num_i] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sem_q <= '0;
    end else begin
      sem_q <= sem_thread;
      if (access_i && sem_hit && !partial_write_i) begin
        sem_q[sem_index] <= is_write_i ? wdata_i : 1'b1;
      end
    end
  end

  assign sem_hit_o   = sem_hit;
  assign sem_rdata_o = sem_thread[sem_index];
  assign sem_flags_o = sem_q;

  // Barrier arrivals and releases
  logic [MaxThreads-1:0] arrived_kept;
  logic [MaxThreads-1:0] pass_kept;

  // Withdraw an arrival when its thread leaves the sleep for any reason, because
  // an interrupt, halt or soft reset takes it away from the barrier and a wake
  // runs the BARRIER again. Drop a pending release on soft reset.
  assign arrived_kept = arrived_q & ~MaxThreads'(sleep_exit_i);
  assign pass_kept    = pass_q & ~MaxThreads'(soft_reset_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      pass_q    <= '0;
    end else begin
      arrived_q <= arrived_kept;
      pass_q    <= pass_kept;
      if (ctl_kind_i == CtlBarrier && |ctl_commit_i) begin
        if (pass_q[ctl_thread]) begin
          pass_q[ctl_thread] <= 1'b0;
        end else begin
          pass_q    <= pass_kept | (barrier_mask & ~ctl_self);
          arrived_q <= arrived_kept & ~barrier_mask;
        end
      end else if (ctl_kind_i == CtlBarrier && |ctl_withdraw_i && sync_sleep == SleepPass) begin
        arrived_q[ctl_thread] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // A taken semaphore is not taken again by a thread
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |ctl_commit_i && ctl_kind_i == CtlSemTake |-> !sem_q[ctl_num_i]);
`endif

endmodule
