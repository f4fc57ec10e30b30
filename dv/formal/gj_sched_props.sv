// Thread scheduler properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */
// Scheduler events are not checked, and the per-thread views serve the testbench.
/* verilator lint_off UNUSEDSIGNAL */

module gj_sched_props
  import gj_pkg::*;
#(
    parameter bit Small = 1'b0,
    parameter int unsigned MaxWaitBound = 3,
    parameter bit CheckShare = 1'b1,
    parameter bit FixShares = 1'b0,
    // Check every property (0), those of issue, credits, waits and shares (1), or those of RD (2)
    parameter int unsigned Part = 0,
    localparam gj_cfg_t Cfg = Small ? GjSmallCfg : GjLargeCfg,
    localparam int unsigned Threads = Cfg.threads
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input gj_op_t       [Threads-1:0][NumSlots-1:0] is_ops_i,
    input gj_binfo_t    [Threads-1:0]               is_info_i,
    input logic         [Threads-1:0]               is_ready_i,
    input logic         [Threads-1:0]               run_i,
    input gj_redirect_t [Threads-1:0]               redirect_i,
    input logic         [Threads-1:0]               ctl_release_i,
    input logic         [Threads-1:0]               kill_i,
    input logic         [Threads-1:0][         3:0] credit_ret_i,
    input logic         [Threads-1:0][         7:0] share_i,
    input logic         [Threads-1:0][         7:0] wait_bound_i
);

  localparam int unsigned CreditBits = $clog2(MemCredits + 1);
  localparam int unsigned WaitBits = 8;
  localparam int unsigned Twin[NumSlots] = '{1, 0, 2, 4, 3, 6, 5, 7};

  logic           [ Threads-1:0] take;
  logic           [ Threads-1:0] issue;
  gj_op_t         [NumSlots-1:0] rd_op;
  gj_binfo_t      [ Threads-1:0] rd_info;
  gj_sched_perf_t                perf;

  gj_sched #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .is_ops_i     (is_ops_i),
      .is_info_i    (is_info_i),
      .is_ready_i   (is_ready_i),
      .take_o       (take),
      .run_i        (run_i),
      .redirect_i   (redirect_i),
      .ctl_release_i(ctl_release_i),
      .kill_i       (kill_i),
      .credit_ret_i (credit_ret_i),
      .share_i      (share_i),
      .wait_bound_i (wait_bound_i),
      .rd_op_o      (rd_op),
      .rd_info_o    (rd_info),
      .perf_o       (perf)
  );

  // A killed thread leaves IS but does not issue
  assign issue = take & ~kill_i;

`ifdef FORMAL
  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
`endif

  // Capture what each thread offered
  logic [Threads-1:0]                    issued_q;
  logic [Threads-1:0][NumSlots-1:0]      need_q;
  logic [Threads-1:0][NumSlots-1:0][5:0] opc_q;
  logic [Threads-1:0][         7:0]      share_q;
  logic [Threads-1:0][         7:0]      wait_bound_q;

  logic                                  started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q  <= '0;
      started_q <= 1'b0;
    end else begin
      issued_q  <= issue;
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    share_q      <= share_i;
    wait_bound_q <= wait_bound_i;
    for (int t = 0; t < Threads; t++) begin
      for (int s = 0; s < NumSlots; s++) begin
        need_q[t][s] <= is_ops_i[t][s].valid;
        opc_q[t][s]  <= is_ops_i[t][s].opc;
      end
    end
  end

  // Count the share window from reset, as the scheduler does
  localparam int unsigned Window = 256;

  logic [7:0] window_q;
  logic       later_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      later_q  <= 1'b0;
    end else begin
      window_q <= window_q + 8'd1;
      if (window_q == '1) later_q <= 1'b1;
    end
  end

  // Hold two threads to shares of 186 and 64 with wait bounds of 3, a load of 256, where the
  // prover does not finish the share property over every setting
  if (FixShares) begin : g_fixed
`ifdef FORMAL
    always_comb begin
      assume (share_i[0] == 8'd186 && share_i[Threads-1] == 8'd64);
      for (int t = 0; t < Threads; t++) assume (wait_bound_i[t] == 8'd3);
    end
`endif
  end

  // Check the settings against the conditions of the guarantee table. A thread issuable alone
  // counts each thread's share and its returns by the wait bound, the threads issuable together
  // the larger of the two.
  logic [Threads-1:0][8:0] claim;
  logic                    load_fits;
  logic                    alone_fits;

  always_comb begin
    int unsigned load;
    int unsigned alone;
    load  = 3 * Threads;
    alone = 3 * Threads;
    for (int t = 0; t < Threads; t++) begin
      claim[t] = 9'((Window + 32'(wait_bound_i[t])) / (32'(wait_bound_i[t]) + 1));
      alone += 32'(claim[t]) + 32'(share_i[t]);
      if (9'(share_i[t]) > claim[t]) claim[t] = 9'(share_i[t]);
      load += 32'(claim[t]);
    end
    load_fits  = load <= Window;
    alone_fits = alone <= Window;
  end

  // Take the first rank group from the scheduler, and note the threads in it by their floor alone
  logic [Threads-1:0] urgent;
  logic [Threads-1:0] floor_only_q;

  assign urgent = u_dut.urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_only_q <= '0;
    end else begin
      floor_only_q <= u_dut.floor_d & ~u_dut.late_d;
    end
  end

  logic [Threads-1:0][CreditBits-1:0] held;
  logic [Threads-1:0][CreditBits-1:0] free_credits;
  logic [Threads-1:0]                 blocked;
  logic [Threads-1:0][  WaitBits-1:0] waited;
  logic [Threads-1:0][  WaitBits-1:0] passed;
  logic [Threads-1:0]                 share_checked;
  logic [Threads-1:0]                 steady;

  for (genvar t = 0; t < Threads; t++) begin : g_thread
    logic [CreditBits-1:0] rd_mem_q;
    logic [CreditBits-1:0] ex1_mem_q;
    logic [CreditBits-1:0] held_q;
    logic [CreditBits-1:0] free;
    logic                  blocked_q;
    logic                  issuable;
    logic [  WaitBits-1:0] waited_q;
    logic [  WaitBits-1:0] passed_q;
    logic [    NumSlots:0] offered;
    logic [    NumSlots:0] placed;
    logic [  NumSlots-1:0] present;
    logic [           8:0] count_q;
    logic                  throughout_q;
    logic                  share_due;

    // Decoder contract on the offered bundle
    for (genvar s = 0; s < NumSlots; s++) begin : g_op
      assume property (@(posedge clk_i) !rst_ni || !is_ops_i[t][s].valid ||
          (is_ops_i[t][s].thread == ThreadBits'(t) && is_ops_i[t][s].enc_slot == gj_slot_e'(s)));
    end

    assume property (@(posedge clk_i) !rst_ni || is_info_i[t].num_mem ==
        2'(is_ops_i[t][SlotM0].valid) + 2'(is_ops_i[t][SlotM1].valid));
    assume property (@(posedge clk_i) !rst_ni || wait_bound_i[t] <= 8'(MaxWaitBound));
    assume property (@(posedge clk_i) !started_q ||
        (share_i[t] == share_q[t] && wait_bound_i[t] == wait_bound_q[t]));
    assume property (@(posedge clk_i) !rst_ni || credit_ret_i[t] <= 4'(held_q));

    // Credits as the interface describes them
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_mem_q  <= '0;
        ex1_mem_q <= '0;
        held_q    <= '0;
      end else begin
        rd_mem_q  <= issue[t] ? CreditBits'(is_info_i[t].num_mem) : '0;
        ex1_mem_q <= kill_i[t] ? '0 : rd_mem_q;
        held_q    <= held_q + (kill_i[t] ? '0 : ex1_mem_q) - CreditBits'(credit_ret_i[t]);
      end
    end

    assign free            = CreditBits'(MemCredits) - rd_mem_q - ex1_mem_q - held_q;
    assign held[t]         = held_q;
    assign free_credits[t] = free;
    assign blocked[t]      = blocked_q;
    assign waited[t]       = waited_q;
    assign passed[t]       = passed_q;
    assign share_checked[t] = share_due;

    // Control block as the interface describes it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        blocked_q <= 1'b0;
      end else if (redirect_i[t].valid || ctl_release_i[t]) begin
        blocked_q <= 1'b0;
      end else if (issue[t] && is_info_i[t].ctl) begin
        blocked_q <= 1'b1;
      end
    end

    // Count cycles an issuable bundle goes unissued
    assign issuable = is_ready_i[t] && run_i[t] && !redirect_i[t].valid && !kill_i[t] &&
                      !blocked_q && free >= CreditBits'(is_info_i[t].num_mem);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q <= '0;
      end else if (!issuable || issue[t]) begin
        waited_q <= '0;
      end else if (waited_q != '1) begin
        waited_q <= waited_q + 1'b1;
      end
    end

    // Count cycles an urgent thread is passed over
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= '0;
      end else if (!issuable || issue[t] || !urgent[t]) begin
        passed_q <= '0;
      end else if (passed_q != '1) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    // Count bundles of the window and whether every cycle of it was issuable
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q      <= '0;
        throughout_q <= 1'b1;
      end else if (window_q == '1) begin
        count_q      <= '0;
        throughout_q <= 1'b1;
      end else begin
        count_q      <= count_q + 9'(issue[t]);
        throughout_q <= throughout_q && issuable;
      end
    end

    // A share written at reset takes full effect from the second window
    assign steady[t] = throughout_q && issuable;
    assign share_due = rst_ni && later_q && window_q == '1 && steady[t] &&
                       (alone_fits || (load_fits && &steady));

    // Count this thread's operations in RD
    always_comb begin
      offered = '0;
      placed  = '0;
      present = '0;
      for (int s = 0; s < NumSlots; s++) begin
        offered += (NumSlots + 1)'(need_q[t][s]);
        if (rd_op[s].valid && rd_op[s].thread == ThreadBits'(t)) begin
          placed += (NumSlots + 1)'(1);
          present[rd_op[s].enc_slot] = 1'b1;
        end
      end
    end

    if (Part != 2) begin : g_issue
      // Issue only what may issue
      assert property (@(posedge clk_i) !rst_ni || !issue[t] ||
          (is_ready_i[t] && run_i[t] && !redirect_i[t].valid && !blocked_q));
      assert property (@(posedge clk_i) !rst_ni || !issue[t] ||
          free >= CreditBits'(is_info_i[t].num_mem));

      // Take a bundle out of IS only when it would issue but for a kill
      assert property (@(posedge clk_i) !rst_ni || !take[t] ||
          (is_ready_i[t] && run_i[t] && !redirect_i[t].valid && !blocked_q &&
           free >= CreditBits'(is_info_i[t].num_mem)));
    end

    if (Part != 1) begin : g_rd_bundle
      // Whole bundle in RD, every operation once
      assert property (@(posedge clk_i) !rst_ni || rd_info[t].valid == issued_q[t]);
      assert property (@(posedge clk_i) !rst_ni || !issued_q[t] || placed == offered);
      assert property (@(posedge clk_i) !rst_ni || !issued_q[t] || present == need_q[t]);
      assert property (@(posedge clk_i) !rst_ni || issued_q[t] || placed == '0);
    end

    if (Part != 2) begin : g_accounts
      // Scheduler credit count agrees and stays in range
      assert property (@(posedge clk_i) !rst_ni || u_dut.credits_q[t] == free);
      assert property (@(posedge clk_i) !rst_ni ||
          rd_mem_q + ex1_mem_q + held_q <= CreditBits'(MemCredits));

      // Bounded wait
      assert property (@(posedge clk_i) !rst_ni || !issuable || issue[t] ||
          waited_q < WaitBits'(wait_bound_i[t]) + WaitBits'(Threads));

      // Urgent thread issued within T cycles
      assert property (@(posedge clk_i) !rst_ni || !issuable || issue[t] || !urgent[t] ||
          passed_q < WaitBits'(Threads - 1));

      // Share of a thread issuable throughout the window
      if (CheckShare) begin : g_share
        assert property (@(posedge clk_i) !share_due || count_q + 9'(issue[t]) >= 9'(share_i[t]));
      end
    end

    cover property (@(posedge clk_i) rst_ni && issuable && issue[t] &&
        waited_q == WaitBits'(wait_bound_i[t]) + WaitBits'(Threads));
    cover property (@(posedge clk_i) rst_ni && issue[t] && free == CreditBits'(is_info_i[t].num_mem) &&
        is_info_i[t].num_mem != '0);
    cover property (@(posedge clk_i) rst_ni && issuable && issue[t] && floor_only_q[t] &&
        passed_q == WaitBits'(Threads - 1));

`ifdef GJ_SVA
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue[t] |-> is_ready_i[t] && run_i[t] && !redirect_i[t].valid && !blocked_q &&
        free >= CreditBits'(is_info_i[t].num_mem));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue[t] |=> rd_info[t].valid && placed == offered && present == need_q[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !issue[t] |=> !rd_info[t].valid && placed == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.credits_q[t] == free);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issuable && waited_q == WaitBits'(wait_bound_i[t]) + WaitBits'(Threads) |-> issue[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issuable && urgent[t] && passed_q == WaitBits'(Threads - 1) |-> issue[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        share_due |-> count_q + 9'(issue[t]) >= 9'(share_i[t]));
`endif
  end

  if (Part != 1) begin : g_rd
    // Every RD operation belongs to an issued bundle and sits on its slot or twin
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      logic [ThreadBits-1:0] owner;
      logic [2:0] encoded;

      assign owner   = rd_op[s].thread;
      assign encoded = rd_op[s].enc_slot;

      assert property (@(posedge clk_i) !rst_ni || !rd_op[s].valid ||
          (32'(owner) < Threads && issued_q[owner] && need_q[owner][encoded]));
      assert property (@(posedge clk_i) !rst_ni || !rd_op[s].valid ||
          32'(encoded) == s || 32'(encoded) == Twin[s]);
      assert property (@(posedge clk_i) !rst_ni || !rd_op[s].valid ||
          rd_op[s].opc == opc_q[owner][encoded]);

`ifdef GJ_SVA
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rd_op[s].valid |-> issued_q[owner] && need_q[owner][encoded] &&
          rd_op[s].opc == opc_q[owner][encoded] && (32'(encoded) == s || 32'(encoded) == Twin[s]));
`endif
    end
  end

endmodule
