// Semaphore and barrier property testbench

module tb_ctrl_props;

  import gj_pkg::*;

  localparam int unsigned Threads = GjLargeCfg.threads;
  localparam logic [1:0] StateHalted = 2'd0;
  localparam logic [1:0] StateSleeping = 2'd3;

  logic                                              clk_i;
  logic                                              rst_ni;
  gj_apb_req_t                                       apb_req;
  logic           [    NumIrqs-1:0]                  irq;
  gj_binfo_t      [    Threads-1:0]                  rd_info;
  gj_ctl_t                                           ctl;
  gj_mfault_t     [            1:0]                  mfault;
  logic           [    Threads-1:0]                  replay_empty;

  int unsigned                                       cycles;
  logic                                              quiet;
  logic                                              done;
  int unsigned                                       rounds;
  int unsigned                                       waits;
  int unsigned                                       foreign_gives;
  int unsigned                                       host_takes;
  int unsigned                                       thread_takes;
  int unsigned                                       withdrawn;
  logic           [    Threads-1:0]                  blocked;
  logic           [    Threads-1:0]                  released;

  gj_ctrl_props #(
      .Small(1'b0)
  ) u_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (apb_req),
      .irq_i             (irq),
      .rd_info_i         (rd_info),
      .ctl_i             (ctl),
      .mfault_i          (mfault),
      .replay_empty_i    (replay_empty),
      .cr_rd_thread_i    ('0),
      .cr_rd_num_i       ('0),
      .sat_i             ('0),
      .gold_i            ('0),
      .dma_reg_rsp_i     ('0),
      .dma_evt_i         ('0),
      .dma_beat_i        ('0),
      .sched_perf_i      ('0),
      .lsu_perf_i        ('0),
      .dbg_scalar_rdata_i('0),
      .dbg_agu_rdata_i   ('0)
  );

  tb_props_bench #(
      .Cycles        (40000),
      .WatchdogCycles(50000),
      .ResetCycles   (2),
      .QuietCycles   (40)
  ) u_bench (
      .clk_o   (clk_i),
      .rst_no  (rst_ni),
      .cycles_o(cycles),
      .quiet_o (quiet),
      .done_o  (done)
  );

  // Write one APB register
  task automatic apb_write(logic [15:0] address, logic [31:0] data);
    @(negedge clk_i);
    apb_req.paddr   = address;
    apb_req.pwrite  = 1'b1;
    apb_req.pwdata  = data;
    apb_req.pstrb   = 4'hf;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    do @(negedge clk_i); while (!u_props.apb_rsp.pready && rst_ni);
    @(negedge clk_i);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  // Read one APB register, which takes a free semaphore
  task automatic apb_read(logic [15:0] address);
    @(negedge clk_i);
    apb_req.paddr   = address;
    apb_req.pwrite  = 1'b0;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    do @(negedge clk_i); while (!u_props.apb_rsp.pready && rst_ni);
    @(negedge clk_i);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  function automatic logic [15:0] run_ctrl(int t);
    return 16'h1004 + 16'(t * 'h400);
  endfunction

  // Offer a bundle to RD, at most one control bundle a cycle. A thread waits
  // behind its control bundle until the cycle after it commits or is withdrawn,
  // as the scheduler's block does.
  always @(negedge clk_i) begin
    logic ctl_taken;
    ctl_taken = 1'b0;
    for (int t = 0; t < Threads; t++) begin
      rd_info[t] = '0;
      if (!rst_ni || released[t]) blocked[t] = 1'b0;
      released[t] = u_props.redirect[t].valid || u_props.ctl_release[t] || u_props.kill[t];
      if (rst_ni && u_props.run[t] && !blocked[t] && $urandom_range(0, 3) != 0) begin
        rd_info[t].valid   = 1'b1;
        rd_info[t].pc      = PcBits'($urandom);
        rd_info[t].next_pc = rd_info[t].pc + PcBits'(4);
        rd_info[t].ctl     = !ctl_taken && $urandom_range(0, 2) == 0;
        if (rd_info[t].ctl) begin
          ctl_taken  = 1'b1;
          blocked[t] = 1'b1;
        end
      end
    end
    replay_empty = '0;
    for (int t = 0; t < Threads; t++) replay_empty[t] = $urandom_range(0, 7) != 0;
    mfault = '0;
  end

  // Give the control bundle in EX2 its outcome
  always @(negedge clk_i) begin
    ctl = '0;
    for (int t = 0; t < Threads; t++) begin
      gj_binfo_t ex2;
      unique case (t)
        0: ex2 = u_props.u_dut.g_thread[0].u_thread.ex2_q;
        1: ex2 = u_props.u_dut.g_thread[1].u_thread.ex2_q;
        2: ex2 = u_props.u_dut.g_thread[2].u_thread.ex2_q;
        default: ex2 = u_props.u_dut.g_thread[3].u_thread.ex2_q;
      endcase
      if (rst_ni && ex2.valid && ex2.ctl) begin
        int pick;
        pick       = $urandom_range(0, 99);
        ctl.valid  = 1'b1;
        ctl.thread = ThreadBits'(t);
        ctl.taken  = 1'b1;
        ctl.num    = 8'($urandom_range(0, 1));
        if (pick < 40) begin
          ctl.kind = CtlBarrier;
          ctl.num  = $urandom_range(0, 3) == 0 ? 8'($urandom_range(0, 15)) : 8'hf;
        end else if (pick < 65) begin
          ctl.kind = CtlSemTake;
        end else if (pick < 90) begin
          ctl.kind = CtlSemGive;
        end else if (pick < 93) begin
          ctl.kind = CtlWait;
        end else begin
          ctl.kind = CtlEvent;
        end
      end
    end
  end

  // Interrupt edges now and then
  always @(negedge clk_i) begin
    irq = '0;
    if (rst_ni && $urandom_range(0, 299) == 0) irq[$urandom_range(0, 1)] = 1'b1;
  end

  // Count the corners that the properties speak about
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_props.round_done && u_props.others != '0) rounds++;
      if (u_props.barrier_wait && replay_empty[ctl.thread]) waits++;
      if (|u_props.thread_give && u_props.owner_q[ctl.num[3:0]] != u_props.ctl_owner &&
          u_props.owner_q[ctl.num[3:0]] != '0)
        foreign_gives++;
      if (|u_props.host_take) host_takes++;
      if (|u_props.thread_take) thread_takes++;
      for (int t = 0; t < Threads; t++) begin
        if (u_props.arrived[t] && u_props.u_dut.sleep_exit[t] && !u_props.pass_q[t]) withdrawn++;
      end
    end
  end

  // Host traffic: run control, interrupt enables and semaphores
  task automatic host_step();
    int pick;
    int t;
    pick = $urandom_range(0, 99);
    t    = $urandom_range(0, Threads - 1);
    if (u_props.state[t] == StateHalted) begin
      apb_write(run_ctrl(t), $urandom_range(0, 1) ? 32'h1 : 32'h4);
    end else if (pick < 4) begin
      apb_write(run_ctrl(t), 32'h2);
    end else if (pick < 7) begin
      apb_write(run_ctrl(t), 32'h10);
    end else if (pick < 30) begin
      apb_read(16'h0100 + 16'(4 * $urandom_range(0, 1)));
    end else if (pick < 45) begin
      apb_write(16'h0100 + 16'(4 * $urandom_range(0, 1)), 32'h0);
    end else if (pick < 48) begin
      apb_write(16'h1014 + 16'(t * 'h400), 32'(($urandom_range(0, 1)) ? 3 : 0));
    end else begin
      repeat ($urandom_range(1, 20)) @(negedge clk_i);
    end
  endtask

  // Run host traffic, pausing around the mid-run reset
  initial begin
    apb_req  = '0;
    blocked  = '0;
    released = '0;
    wait (rst_ni);
    while (!done) begin
      if (quiet) @(negedge clk_i);
      else host_step();
    end

    // Require the corners behind the properties
    $display("%0d rounds, %0d barrier waits, %0d withdrawn arrivals", rounds, waits, withdrawn);
    $display("%0d thread takes, %0d host takes, %0d gives by a non-owner", thread_takes,
             host_takes, foreign_gives);
    u_bench.finish(rounds >= 50 && waits >= 200 && withdrawn >= 20 && thread_takes >= 100 &&
                   host_takes >= 50 && foreign_gives >= 20,
                   "traffic too thin to exercise the properties");
  end

endmodule
