// Thread scheduler property testbench

module tb_sched_props;

  import gj_pkg::*;

  localparam int unsigned MaxWaitBound = 16;
  localparam int unsigned Threads = GjLargeCfg.threads;
  localparam int unsigned ReturnDelay = 6;
  localparam int unsigned CalmCycles = 768;
  localparam int SkewedShares[4] = '{64, 90, 20, 64};

  gj_op_t       [Threads-1:0][NumSlots-1:0] is_ops;
  gj_binfo_t    [Threads-1:0]               is_info;
  logic         [Threads-1:0]               is_ready;
  logic         [Threads-1:0]               run;
  gj_redirect_t [Threads-1:0]               redirect;
  logic         [Threads-1:0]               ctl_release;
  logic         [Threads-1:0]               kill;
  logic         [Threads-1:0][         3:0] credit_ret;
  logic         [Threads-1:0][         7:0] share;
  logic         [Threads-1:0][         7:0] wait_bound;

  int unsigned                              issued        [Threads];
  int unsigned                              merged;
  int unsigned                              steered;
  int unsigned                              credit_stalls;
  int unsigned                              longest;
  int unsigned                              release_timer [Threads];
  int unsigned                              share_checks;
  int unsigned                              floor_turns;
  logic                                     calm;
  int unsigned                              reset_at = 0;

  gj_sched_props #(
      .Small       (1'b0),
      .MaxWaitBound(MaxWaitBound)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .is_ops_i     (is_ops),
      .is_info_i    (is_info),
      .is_ready_i   (is_ready),
      .run_i        (run),
      .redirect_i   (redirect),
      .ctl_release_i(ctl_release),
      .kill_i       (kill),
      .credit_ret_i (credit_ret),
      .share_i      (share),
      .wait_bound_i (wait_bound)
  );

  `include "dv/formal/tb_props_bench.svh"

  // Build a random legal bundle for one thread
  function automatic void new_bundle(int t);
    logic [NumSlots-1:0] mask;
    mask = NumSlots'($urandom);
    if ($urandom_range(0, 3) != 0) mask &= NumSlots'($urandom);
    is_info[t] = '0;
    for (int s = 0; s < NumSlots; s++) begin
      is_ops[t][s]          = '0;
      is_ops[t][s].valid    = mask[s];
      is_ops[t][s].thread   = ThreadBits'(t);
      is_ops[t][s].enc_slot = gj_slot_e'(s);
      is_ops[t][s].opc      = 6'($urandom);
      is_ops[t][s].d        = 5'($urandom);
      is_info[t].num_ops += 4'(mask[s]);
    end
    is_info[t].valid   = 1'b1;
    is_info[t].pc      = PcBits'($urandom);
    is_info[t].num_mem = 2'(mask[SlotM0]) + 2'(mask[SlotM1]);
    is_info[t].ctl     = mask[SlotC] && $urandom_range(0, 3) == 0;
  endfunction

  // Drive each thread between clock edges
  always @(negedge clk_i) begin
    // Alternate calm stretches, in which every thread may issue in every cycle, with random
    // traffic after the mid-run reset
    if (!rst_ni && cycles > 100) reset_at = cycles;
    calm = reset_at != 0 && ((cycles - reset_at) / CalmCycles) % 2 == 0;

    for (int t = 0; t < Threads; t++) begin
      logic [3:0] held;
      held = 4'(u_props.held[t]);

      // Take skewed shares and wait bounds of 16 at the mid-run reset. Three of the shares are at
      // least the full floor of 64, so that several threads can be behind their floor pace at once.
      if (reset_at != 0 && !rst_ni) begin
        share[t]      = 8'(SkewedShares[t]);
        wait_bound[t] = 8'd16;
      end

      if (!rst_ni) begin
        new_bundle(t);
        release_timer[t] = 0;
      end else if (u_props.issue[t] || (!calm && $urandom_range(0, 9) == 0)) begin
        new_bundle(t);
      end
      if (calm) is_info[t].ctl = 1'b0;
      is_ready[t]       = calm || $urandom_range(0, 9) != 0;
      run[t]            = calm || $urandom_range(0, 199) != 0;
      kill[t]           = !calm && $urandom_range(0, 499) == 0;
      redirect[t]       = '0;
      redirect[t].valid = kill[t] || (!calm && $urandom_range(0, 299) == 0);

      // Release a control bundle a few cycles after it issues
      ctl_release[t]    = 1'b0;
      if (u_props.blocked[t]) begin
        release_timer[t]++;
        if (release_timer[t] == 3) begin
          ctl_release[t]   = 1'b1;
          release_timer[t] = 0;
        end
      end

      // Return credits slowly so that threads run short of them, except in calm stretches
      if (calm) begin
        credit_ret[t] = held;
      end else if ((cycles / 2000) % 2 == 0) begin
        credit_ret[t] = (held != 0 && cycles % ReturnDelay == 0) ? 4'd1 : 4'd0;
      end else begin
        credit_ret[t] = held != 0 ? 4'($urandom_range(0, held)) : 4'd0;
      end
    end
  end

  // Count merges, steering, credit stalls and waits
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int t = 0; t < Threads; t++) begin
        if (u_props.issue[t]) issued[t]++;
        if (is_ready[t] && !u_props.blocked[t] && u_props.free_credits[t] < 5'(is_info[t].num_mem))
          credit_stalls++;
        if (32'(u_props.waited[t]) > longest) longest = 32'(u_props.waited[t]);
        if (u_props.share_checked[t]) share_checks++;
        if (u_props.issue[t] && u_props.floor_only_q[t] && u_props.passed[t] != 0) floor_turns++;
      end
      if ($countones(u_props.issue) > 1) merged++;
      for (int s = 0; s < NumSlots; s++) begin
        if (u_props.rd_op[s].valid && 32'(u_props.rd_op[s].enc_slot) != s) steered++;
      end
    end
  end

  // Start every thread idle
  initial begin
    for (int t = 0; t < Threads; t++) begin
      share[t]      = t == 0 ? 8'd40 : 8'd0;
      wait_bound[t] = t == Threads - 1 ? 8'(MaxWaitBound) : 8'(t);
      new_bundle(t);
      is_ready[t]    = 1'b0;
      run[t]         = 1'b0;
      kill[t]        = 1'b0;
      redirect[t]    = '0;
      ctl_release[t] = 1'b0;
      credit_ret[t]  = '0;
    end
  end

  // Require merging, steering, credit stalls and issue from every thread
  initial begin
    logic enough;
    wait (done);
    for (int t = 0; t < Threads; t++) $display("thread %0d: %0d bundles", t, issued[t]);
    $display("%0d merged cycles, %0d steered operations, %0d credit stalls, longest wait %0d",
             merged, steered, credit_stalls, longest);
    $display("%0d windows with a thread issuable throughout and its share checked", share_checks);
    $display("%0d bundles issued behind the floor pace after the thread was passed over",
             floor_turns);
    enough = merged >= 100 && steered >= 100 && credit_stalls >= 100 && share_checks >= 8 &&
             floor_turns >= 10;
    for (int t = 0; t < Threads; t++) begin
      if (issued[t] < 500) enough = 1'b0;
    end
    u_bench.finish(enough, "traffic too thin to exercise the properties");
  end

endmodule
