// Semaphore, barrier and held-command properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */
// Only the synchronization outputs and the held commands are checked, and the model views
// serve the testbench.
/* verilator lint_off UNUSEDSIGNAL */

module gj_ctrl_props
  import gj_pkg::*;
#(
    parameter bit Small = 1'b1,
    localparam gj_cfg_t Cfg = Small ? GjSmallCfg : GjLargeCfg,
    localparam int unsigned Threads = Cfg.threads
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input gj_apb_req_t                                       apb_req_i,
    input logic           [    NumIrqs-1:0]                  irq_i,
    input gj_binfo_t      [    Threads-1:0]                  rd_info_i,
    input gj_ctl_t                                           ctl_i,
    input gj_mfault_t     [            1:0]                  mfault_i,
    input logic           [    Threads-1:0]                  replay_empty_i,
    input logic           [ ThreadBits-1:0]                  cr_rd_thread_i,
    input logic           [            7:0]                  cr_rd_num_i,
    input logic           [    Threads-1:0]                  sat_i,
    input logic           [    Threads-1:0][           61:0] gold_i,
    input gj_regbus_rsp_t                                    dma_reg_rsp_i,
    input logic           [    Threads-1:0][DmaChannels-1:0] dma_evt_i,
    input logic           [            1:0]                  dma_beat_i,
    input gj_sched_perf_t                                    sched_perf_i,
    input gj_lsu_perf_t                                      lsu_perf_i,
    input logic           [           31:0]                  dbg_scalar_rdata_i,
    input logic           [           31:0]                  dbg_agu_rdata_i
);

  localparam int unsigned OwnerBits = 3;
  localparam logic [OwnerBits-1:0] OwnerFree = 3'd0;
  localparam logic [OwnerBits-1:0] OwnerHost = 3'd1;
  localparam logic [1:0] StateSleeping = 2'd3;

  gj_apb_rsp_t                                       apb_rsp;
  logic           [Threads-1:0]                      event_out;
  logic           [Threads-1:0]                      kill;
  gj_redirect_t   [Threads-1:0]                      redirect;
  logic           [Threads-1:0]                      run;
  logic           [Threads-1:0]                      ctl_release;
  gj_crw_t                                           crw;
  logic           [       31:0]                      cr_rdata;
  gj_region_t     [Threads-1:0][NumRegions-1:0]      regions;
  logic           [Threads-1:0][           7:0]      share;
  logic           [Threads-1:0][           7:0]      wait_bound;
  gj_regbus_req_t                                    dma_reg_req;
  logic                                              perf_clear;
  logic           [ThreadBits-1:0]                   dbg_thread;
  logic           [           4:0]                   dbg_index;
  logic                                              dbg_pred;
  logic                                              dbg_scalar_we;
  logic                                              dbg_agu_we;
  logic           [          31:0]                   dbg_wdata;

  gj_ctrl #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp),
      .irq_i             (irq_i),
      .event_o           (event_out),
      .rd_info_i         (rd_info_i),
      .ctl_i             (ctl_i),
      .mfault_i          (mfault_i),
      .replay_empty_i    (replay_empty_i),
      .kill_o            (kill),
      .redirect_o        (redirect),
      .run_o             (run),
      .ctl_release_o     (ctl_release),
      .crw_o             (crw),
      .cr_rd_thread_i    (cr_rd_thread_i),
      .cr_rd_num_i       (cr_rd_num_i),
      .cr_rdata_o        (cr_rdata),
      .sat_i             (sat_i),
      .gold_i            (gold_i),
      .regions_o         (regions),
      .share_o           (share),
      .wait_bound_o      (wait_bound),
      .dma_reg_req_o     (dma_reg_req),
      .dma_reg_rsp_i     (dma_reg_rsp_i),
      .dma_evt_i         (dma_evt_i),
      .dma_beat_i        (dma_beat_i),
      .sched_perf_i      (sched_perf_i),
      .lsu_perf_i        (lsu_perf_i),
      .perf_clear_o      (perf_clear),
      .dbg_thread_o      (dbg_thread),
      .dbg_index_o       (dbg_index),
      .dbg_pred_o        (dbg_pred),
      .dbg_scalar_we_o   (dbg_scalar_we),
      .dbg_agu_we_o      (dbg_agu_we),
      .dbg_wdata_o       (dbg_wdata),
      .dbg_scalar_rdata_i(dbg_scalar_rdata_i),
      .dbg_agu_rdata_i   (dbg_agu_rdata_i)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
`endif

  // Keep the control outcome to its encoding
  assume property (@(posedge clk_i) !rst_ni || ctl_i.kind <= CtlHalt);
  assume property (@(posedge clk_i) !rst_ni || ctl_i.kind == CtlNone ||
      32'(ctl_i.thread) < Threads);

  // Hold younger bundles back while a control bundle is in EX1 or EX2, as the scheduler does,
  // and give a control outcome only to a control bundle in EX2
  for (genvar t = 0; t < Threads; t++) begin : g_contract
    gj_binfo_t ex1;
    gj_binfo_t ex2;

    assign ex1 = u_dut.g_thread[t].u_thread.ex1_q;
    assign ex2 = u_dut.g_thread[t].u_thread.ex2_q;

    assume property (@(posedge clk_i) !rst_ni || !rd_info_i[t].valid ||
        !((ex1.valid && ex1.ctl) || (ex2.valid && ex2.ctl)));
    assume property (@(posedge clk_i) !rst_ni || ctl_i.kind == CtlNone ||
        ctl_i.thread != ThreadBits'(t) || (ex2.valid && ex2.ctl));
  end

  // Keep APB to its protocol: a setup phase is followed by the access phase, and the request
  // stays until PREADY. The control unit decodes the access from its own copy of the request,
  // taken in the setup phase or in the first access cycle after a reset.
  logic        apb_setup_q;
  gj_apb_req_t apb_setup_req_q;

  always_ff @(posedge clk_i) begin
    apb_setup_q     <= rst_ni && u_dut.u_apb.setup;
    apb_setup_req_q <= apb_req_i;
  end

  assume property (@(posedge clk_i) !rst_ni || !apb_setup_q ||
      (apb_req_i.psel && apb_req_i.penable && apb_req_i.paddr == apb_setup_req_q.paddr &&
       apb_req_i.pwrite == apb_setup_req_q.pwrite && apb_req_i.pwdata == apb_setup_req_q.pwdata &&
       apb_req_i.pstrb == apb_setup_req_q.pstrb));

  // Commit, withdraw and host events
  logic [Threads-1:0] commit;
  logic [Threads-1:0] withdraw;
  logic [Threads-1:0] soft_reset;
  logic [Threads-1:0][1:0] state;
  logic               host_access;
  logic               host_sem;
  logic [3:0]         host_index;
  logic [3:0]         ctl_sem;
  logic [MaxThreads-1:0] ctl_mask;
  logic [MaxThreads-1:0] at_barrier_q;
  logic [MaxThreads-1:0] arrived;
  logic [MaxThreads-1:0] pass_q;
  logic [MaxThreads-1:0] pass_held_q;
  logic                  barrier_commit;
  logic                  round_done;
  logic                  round_ready;
  logic                  barrier_wait;
  logic [MaxThreads-1:0] others;

  assign commit      = u_dut.ctl_commit;
  assign withdraw    = u_dut.ctl_withdraw;
  assign soft_reset  = u_dut.soft_reset;
  assign state       = u_dut.state;
  assign host_access = u_dut.access && !u_dut.partial_write;
  assign host_sem    = host_access && u_dut.sem_hit;
  assign host_index  = u_dut.u_sync.sem_index;
  assign ctl_sem     = ctl_i.num[3:0];
  assign ctl_mask    = (MaxThreads'(ctl_i.num[3:0]) & MaxThreads'((1 << Threads) - 1)) |
                       (MaxThreads'(1) << ctl_i.thread);

  // Semaphore owners: free, the host, or thread t as t + 2
  logic [NumSems-1:0][OwnerBits-1:0] owner_q;
  logic [NumSems-1:0]                thread_take;
  logic [NumSems-1:0]                thread_give;
  logic [NumSems-1:0]                host_take;
  logic [NumSems-1:0]                host_write;
  logic [OwnerBits-1:0]              ctl_owner;

  assign ctl_owner = OwnerBits'(ctl_i.thread) + OwnerBits'(2);

  for (genvar s = 0; s < NumSems; s++) begin : g_sem
    logic [OwnerBits-1:0] after_thread;

    assign thread_take[s] = |commit && ctl_i.kind == CtlSemTake && ctl_sem == 4'(s);
    assign thread_give[s] = |commit && ctl_i.kind == CtlSemGive && ctl_sem == 4'(s);
    assign host_take[s]   = host_sem && !apb_req_i.pwrite && host_index == 4'(s) &&
                            u_dut.u_apb.read_data == '0;
    assign host_write[s]  = host_sem && apb_req_i.pwrite && host_index == 4'(s);

    // Order the thread's outcome before the host access of the same cycle
    always_comb begin
      after_thread = owner_q[s];
      if (thread_take[s]) after_thread = ctl_owner;
      if (thread_give[s]) after_thread = OwnerFree;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owner_q[s] <= OwnerFree;
      end else if (host_write[s]) begin
        owner_q[s] <= apb_req_i.pwdata[0] ? OwnerHost : OwnerFree;
      end else if (host_take[s]) begin
        owner_q[s] <= OwnerHost;
      end else begin
        owner_q[s] <= after_thread;
      end
    end

    // One owner at a time
    assert property (@(posedge clk_i) !rst_ni || !thread_take[s] || owner_q[s] == OwnerFree);
    assert property (@(posedge clk_i) !rst_ni || !host_take[s] || after_thread == OwnerFree);
    assert property (@(posedge clk_i) !rst_ni || !(host_take[s] && thread_take[s]));
    assert property (@(posedge clk_i) !rst_ni || u_dut.u_sync.sem_q[s] == (owner_q[s] != OwnerFree));

    // A give frees the semaphore whoever owns it
    assert property (@(posedge clk_i) !rst_ni || !thread_give[s] || host_write[s] ||
        !u_dut.u_sync.sem_thread[s]);

`ifdef GJ_SVA
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        thread_take[s] |-> owner_q[s] == OwnerFree && !host_take[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) host_take[s] |-> after_thread == OwnerFree);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.u_sync.sem_q[s] == (owner_q[s] != OwnerFree));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        thread_give[s] && !host_write[s] && !host_take[s] |=> !u_dut.u_sync.sem_q[s]);
`endif
  end

  // Barrier arrivals, taken from the thread's own sleep and used up by the round they complete

  for (genvar t = 0; t < MaxThreads; t++) begin : g_arrival
    if (t < Threads) begin : g_live
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          at_barrier_q[t] <= 1'b0;
        end else if (withdraw[t]) begin
          at_barrier_q[t] <= ctl_i.kind == CtlBarrier && replay_empty_i[t];
        end else if (state[t] != StateSleeping || (round_done && others[t])) begin
          at_barrier_q[t] <= 1'b0;
        end
      end

      assign arrived[t] = at_barrier_q[t] && state[t] == StateSleeping;
    end else begin : g_absent
      assign at_barrier_q[t] = 1'b0;
      assign arrived[t]      = 1'b0;
    end
  end

  assign others         = ctl_mask & ~(MaxThreads'(1) << ctl_i.thread);
  assign barrier_commit = |commit && ctl_i.kind == CtlBarrier;
  assign round_done     = barrier_commit && !pass_q[ctl_i.thread];
  assign round_ready    = (others & ~arrived) == '0;
  assign barrier_wait   = |withdraw && ctl_i.kind == CtlBarrier;

  // Releases handed out by completed rounds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q      <= '0;
      pass_held_q <= '0;
    end else begin
      pass_q      <= pass_q & ~MaxThreads'(soft_reset);
      pass_held_q <= pass_q;
      if (barrier_commit) begin
        if (pass_q[ctl_i.thread]) begin
          pass_q[ctl_i.thread] <= 1'b0;
        end else begin
          pass_q <= (pass_q & ~MaxThreads'(soft_reset)) | others;
        end
      end
    end
  end

  // A round completes only with every other member asleep at the barrier
  assert property (@(posedge clk_i) !rst_ni || !round_done || round_ready);

  // and never waits once they all are
  assert property (@(posedge clk_i) !rst_ni || !barrier_wait ||
      !replay_empty_i[ctl_i.thread] || (!pass_q[ctl_i.thread] && !round_ready));

  // Older accesses drain before SEMGIVE and BARRIER take effect
  assert property (@(posedge clk_i) !rst_ni || !(|commit) ||
      !(ctl_i.kind == CtlSemGive || ctl_i.kind == CtlBarrier) || replay_empty_i[ctl_i.thread]);

  // A released member leaves the sleep at once
  for (genvar t = 0; t < Threads; t++) begin : g_wake
    assert property (@(posedge clk_i) !rst_ni || !(arrived[t] && pass_q[t] && pass_held_q[t]));

`ifdef GJ_SVA
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        arrived[t] && pass_q[t] |=> !arrived[t]);
`endif
  end

  // Run commands are held only while a thread drains or sleeps, and a drain for a command
  // holds one
  for (genvar t = 0; t < Threads; t++) begin : g_held
    logic [1:0] held;
    logic       command_drain;

    assign held          = u_dut.g_thread[t].u_thread.held_q;
    assign command_drain = state[t] == 2'd2 && u_dut.g_thread[t].u_thread.stop_q == 2'd0;

    assert property (@(posedge clk_i) !rst_ni || state[t][1] || held == '0);
    assert property (@(posedge clk_i) !rst_ni || !command_drain || held != '0);

`ifdef GJ_SVA
    assert property (@(posedge clk_i) disable iff (!rst_ni) !state[t][1] |-> held == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni) command_drain |-> held != '0);
`endif
  end

  // Corners the proof must reach
  cover property (@(posedge clk_i) rst_ni && round_done && others != '0);
  cover property (@(posedge clk_i) rst_ni && barrier_wait && replay_empty_i[ctl_i.thread] &&
      (others & at_barrier_q & ~arrived) != '0);
  cover property (@(posedge clk_i) rst_ni && |thread_give && ctl_owner != owner_q[ctl_sem] &&
      owner_q[ctl_sem] != OwnerFree);
  cover property (@(posedge clk_i) rst_ni && host_sem && !apb_req_i.pwrite && |commit &&
      ctl_i.kind == CtlSemTake && ctl_sem == host_index);

`ifdef GJ_SVA
  assert property (@(posedge clk_i) disable iff (!rst_ni) round_done |-> round_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      barrier_wait && replay_empty_i[ctl_i.thread] |-> !pass_q[ctl_i.thread] && !round_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |commit && (ctl_i.kind == CtlSemGive || ctl_i.kind == CtlBarrier) |->
      replay_empty_i[ctl_i.thread]);
`endif

endmodule
