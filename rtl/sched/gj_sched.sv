// Thread scheduler

module gj_sched
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  gj_op_t         [Cfg.threads-1:0][NumSlots-1:0] is_ops_i,
    input  gj_binfo_t      [Cfg.threads-1:0]               is_info_i,
    input  logic           [Cfg.threads-1:0]               is_ready_i,
    output logic           [Cfg.threads-1:0]               take_o,
    input  logic           [Cfg.threads-1:0]               run_i,
    input  gj_redirect_t   [Cfg.threads-1:0]               redirect_i,
    input  logic           [Cfg.threads-1:0]               ctl_release_i,
    input  logic           [Cfg.threads-1:0]               kill_i,
    input  logic           [Cfg.threads-1:0][         3:0] credit_ret_i,
    input  logic           [Cfg.threads-1:0][         7:0] share_i,
    input  logic           [Cfg.threads-1:0][         7:0] wait_bound_i,
    output gj_op_t         [   NumSlots-1:0]               rd_op_o,
    output gj_binfo_t      [Cfg.threads-1:0]               rd_info_o,
    output gj_sched_perf_t                                 perf_o
);

  localparam int unsigned Threads = Cfg.threads;
  localparam int unsigned RankBits = $clog2(Threads);
  localparam int unsigned CreditBits = $clog2(MemCredits + 1);
  localparam int unsigned WindowBits = 8;
  localparam int unsigned PaceBits = 2 * WindowBits;
  localparam int unsigned NumPairs = 3;
  localparam int unsigned FloorShare = 256 / Threads;

  // Twin pairs, first slot of each, and each slot's partner
  localparam gj_slot_e PairFirst[NumPairs] = '{SlotV0, SlotM0, SlotS0};
  localparam int unsigned Twin[NumSlots] = '{1, 0, 2, 4, 3, 6, 5, 7};

  logic   [  RankBits-1:0]                 pointer_q;
  logic   [   Threads-1:0]                 blocked_q;
  logic   [   Threads-1:0][CreditBits-1:0] credits_q;
  logic   [   Threads-1:0][           1:0] rd_mem_q;
  logic   [   Threads-1:0][           1:0] ex1_mem_q;
  logic   [WindowBits-1:0]                 window_q;
  logic   [   Threads-1:0][WindowBits-1:0] issued_q;
  logic   [   Threads-1:0][WindowBits-1:0] waited_q;
  logic   [   Threads-1:0][  PaceBits-1:0] pace_q;
  logic   [   Threads-1:0][  PaceBits-1:0] floor_pace_q;

  logic   [   Threads-1:0]                 credit_ok;
  logic   [   Threads-1:0]                 eligible;
  logic   [   Threads-1:0]                 urgent_q;
  logic   [   Threads-1:0][WindowBits-1:0] floor_share;
  logic   [   Threads-1:0][   Threads-1:0] order_q;
  logic   [   Threads-1:0][WindowBits-1:0] issued_d;
  logic   [   Threads-1:0][WindowBits-1:0] waited_d;
  logic   [   Threads-1:0][  PaceBits-1:0] pace_d;
  logic   [   Threads-1:0][  PaceBits-1:0] floor_pace_d;
  logic   [   Threads-1:0]                 late_d;
  logic   [   Threads-1:0]                 floor_d;
  logic   [   Threads-1:0]                 urgent_d;
  logic   [   Threads-1:0]                 behind_d;
  logic   [   Threads-1:0]                 short_d;
  logic   [  RankBits-1:0]                 pointer_d;
  logic   [   Threads-1:0][  RankBits+1:0] key_d;
  logic   [   Threads-1:0][   Threads-1:0] order_d;
  logic   [   Threads-1:0][  NumSlots-1:0] need;
  logic   [   Threads-1:0]                 placed;
  logic   [   Threads-1:0]                 issue;
  logic   [   Threads-1:0][  NumSlots-1:0] phys;
  logic   [   Threads-1:0][  NumSlots-1:0] own;
  logic   [   Threads-1:0][  NumSlots-1:0] twin;
  gj_op_t [  NumSlots-1:0]                 rd_op_d;

  // Users of each resource: three twin pairs of two slots, then V2 and C
  localparam int NumRes = NumPairs + 2;

  function automatic logic [NumRes-1:0][1:0] demand(input logic [NumSlots-1:0] want);
    demand[0] = 2'(want[SlotV0]) + 2'(want[SlotV1]);
    demand[1] = 2'(want[SlotM0]) + 2'(want[SlotM1]);
    demand[2] = 2'(want[SlotS0]) + 2'(want[SlotS1]);
    demand[3] = 2'(want[SlotV2]);
    demand[4] = 2'(want[SlotC]);
  endfunction

  // Gate issue per thread
  for (genvar t = 0; t < Threads; t++) begin : g_gate
    for (genvar s = 0; s < NumSlots; s++) begin : g_need
      assign need[t][s] = is_ops_i[t][s].valid;
    end

    assign credit_ok[t] = credits_q[t] >= CreditBits'(is_info_i[t].num_mem);
    assign eligible[t]  = is_ready_i[t] && run_i[t] && !blocked_q[t] && credit_ok[t] &&
                          !redirect_i[t].valid;
  end

  // Rank threads for the next cycle in four groups, each in rotating order: threads at their
  // wait bound or behind their floor pace, threads behind their paced share, threads short of
  // their share, the rest.
  // The ranking sees only this cycle's registers, to keep issue out of the path. It takes the
  // thread at the top of this cycle's order as issued, because that thread either issues or is
  // not eligible, and both clear its wait. A new window starts from zero bundles.
  assign pointer_d = pointer_q + RankBits'(1);

  for (genvar t = 0; t < Threads; t++) begin : g_rank
    logic                top;
    logic                restart;
    logic                floor_full;
    logic [WindowBits:0] counted;
    logic [WindowBits:0] due;
    logic [WindowBits:0] floor_due;

    assign top            = order_q[0][t];
    assign restart        = window_q == '1;
    assign floor_full     = 32'(share_i[t]) >= FloorShare;
    assign floor_share[t] = floor_full ? WindowBits'(FloorShare) : share_i[t];
    assign counted        = restart ? '0 : {1'b0, issued_q[t]} + (WindowBits + 1)'(top);
    assign due            = restart ? '0 : {1'b0, pace_q[t][PaceBits-1-:WindowBits]};
    assign floor_due      = {1'b0, floor_pace_q[t][PaceBits-1-:WindowBits]};

    // A full floor is due from the first cycle of a window, because a thread that misses its
    // first turn in the rotation cannot win back the turn when every other thread is urgent.
    assign late_d[t]   = !top && waited_q[t] >= wait_bound_i[t];
    assign floor_d[t]  = restart ? floor_full :
                         counted < floor_due && counted < {1'b0, floor_share[t]};
    assign urgent_d[t] = late_d[t] || floor_d[t];
    assign behind_d[t] = counted < due;
    assign short_d[t]  = counted < {1'b0, share_i[t]};
    assign key_d[t]    = {urgent_d[t] ? 2'd0 : behind_d[t] ? 2'd1 : short_d[t] ? 2'd2 : 2'd3,
                          RankBits'(t) - pointer_d};
  end

  always_comb begin
    order_d = '0;
    for (int t = 0; t < Threads; t++) begin
      logic [RankBits-1:0] rank;
      rank = '0;
      for (int u = 0; u < Threads; u++) begin
        if (key_d[u] < key_d[t]) rank += RankBits'(1);
      end
      order_d[rank][t] = 1'b1;
    end
  end

  // Put each thread's bundle at its priority position
  logic [Threads-1:0][NumSlots-1:0]      pos_need;
  logic [Threads-1:0][  NumRes-1:0][1:0] pos_demand;

  always_comb begin
    pos_need = '0;
    for (int k = 0; k < Threads; k++) begin
      for (int t = 0; t < Threads; t++) begin
        if (order_q[k][t]) begin
          pos_need[k] = need[t];
        end
      end
      pos_demand[k] = demand(pos_need[k]);
    end
  end

  // Place bundles in priority order. A lone twin can take either slot of its pair, so a
  // bundle fits when every pair has room by count. Each position is evaluated for every
  // outcome of the positions above it, from the bundles alone. Readiness arrives last, so the
  // placement and the steering are then worked out for every pattern of eligible threads, and
  // the real pattern picks one with an AND-OR.
  localparam int unsigned Patterns = 1 << Threads;

  logic [Threads-1:0][(1 << (Threads - 1))-1:0] fits;
  logic [Patterns-1:0][Threads-1:0]             placed_for;
  logic [Patterns-1:0][Threads-1:0]             placed_thread_for;

  always_comb begin
    for (int k = 0; k < Threads; k++) begin
      fits[k] = '0;
      for (int m = 0; m < (1 << k); m++) begin
        logic [NumRes-1:0][2:0] total;
        logic                   room;
        for (int r = 0; r < NumRes; r++) begin
          total[r] = 3'(pos_demand[k][r]);
          for (int j = 0; j < k; j++) begin
            if (m[j]) total[r] += 3'(pos_demand[j][r]);
          end
        end
        room = 1'b1;
        for (int r = 0; r < NumRes; r++) begin
          room &= total[r] <= ((r < NumPairs) ? 3'd2 : 3'd1);
        end
        fits[k][m] = room;
      end
    end
  end

  // Work out the placement of every pattern of eligible threads
  always_comb begin
    for (int p = 0; p < Patterns; p++) begin
      logic [Threads-1:0] pattern;
      logic [Threads-1:0] pos_pattern;
      pattern     = Threads'(p);
      pos_pattern = '0;
      for (int k = 0; k < Threads; k++) begin
        for (int t = 0; t < Threads; t++) begin
          if (order_q[k][t]) pos_pattern[k] = pattern[t];
        end
      end

      placed_for[p] = '0;
      for (int k = 0; k < Threads; k++) begin
        placed_for[p][k] = pos_pattern[k] && fits[k][32'(placed_for[p])&((1<<k)-1)];
      end

      placed_thread_for[p] = '0;
      for (int t = 0; t < Threads; t++) begin
        for (int k = 0; k < Threads; k++) begin
          if (order_q[k][t]) placed_thread_for[p][t] = placed_for[p][k];
        end
      end
    end
  end

  // Steer, for every pattern, a lone twin whose slot a placed bundle above it already holds.
  // A slot takes its operation from the same encoded slot (own) or from its twin (twin).
  logic [Patterns-1:0][Threads-1:0][NumSlots-1:0] own_for;
  logic [Patterns-1:0][Threads-1:0][NumSlots-1:0] twin_for;

  always_comb begin
    for (int p = 0; p < Patterns; p++) begin
      logic [Threads-1:0][NumSlots-1:0] pos_own;
      logic [Threads-1:0][NumSlots-1:0] pos_twin;
      logic [NumSlots-1:0]              above;
      above = '0;
      for (int k = 0; k < Threads; k++) begin
        pos_own[k]  = placed_for[p][k] ? pos_need[k] : '0;
        pos_twin[k] = '0;
        for (int q = 0; q < NumPairs; q++) begin
          if (^pos_need[k][PairFirst[q]+:2] && |(pos_need[k][PairFirst[q]+:2] & above[PairFirst[q]+:2])) begin
            pos_own[k][PairFirst[q]+:2]  = '0;
            pos_twin[k][PairFirst[q]+:2] = placed_for[p][k] ?
                {pos_need[k][PairFirst[q]], pos_need[k][PairFirst[q]+1]} : 2'b00;
          end
        end
        if (placed_for[p][k]) above |= pos_need[k];
      end

      // Return to thread order
      own_for[p]  = '0;
      twin_for[p] = '0;
      for (int t = 0; t < Threads; t++) begin
        for (int k = 0; k < Threads; k++) begin
          if (order_q[k][t]) begin
            own_for[p][t]  = pos_own[k];
            twin_for[p][t] = pos_twin[k];
          end
        end
      end
    end
  end

  // Pick the real pattern with reductions, which synthesis builds as trees rather than chains
  logic [Patterns-1:0]                              match;
  logic [ Threads-1:0][Patterns-1:0]               placed_column;
  logic [ Threads-1:0][NumSlots-1:0][Patterns-1:0] own_column;
  logic [ Threads-1:0][NumSlots-1:0][Patterns-1:0] twin_column;

  always_comb begin
    for (int p = 0; p < Patterns; p++) begin
      match[p] = eligible == Threads'(p);
      for (int t = 0; t < Threads; t++) begin
        placed_column[t][p] = placed_thread_for[p][t];
        for (int s = 0; s < NumSlots; s++) begin
          own_column[t][s][p]  = own_for[p][t][s];
          twin_column[t][s][p] = twin_for[p][t][s];
        end
      end
    end
    for (int t = 0; t < Threads; t++) begin
      placed[t] = |(match & placed_column[t]);
      for (int s = 0; s < NumSlots; s++) begin
        own[t][s]  = |(match & own_column[t][s]);
        twin[t][s] = |(match & twin_column[t][s]);
      end
    end
  end

  assign phys = own | twin;

  // Drop a thread whose older bundle is killed this cycle
  assign issue  = placed & ~kill_i;

  // Take a placed bundle out of IS even when it is killed. The late kill then reaches only the
  // RD valid bits and the counters below, not the IS and DE enables of decode. Every kill halts
  // its thread until a redirect flushes IS and DE, so the taken bundle is never missed.
  assign take_o = placed;

  // Route operations to physical slots, and squash the slots of a killed thread
  logic [NumSlots-1:0] rd_kill;

  always_comb begin
    rd_op_d = '0;
    rd_kill = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int t = 0; t < Threads; t++) begin
        rd_op_d[s] = rd_op_d[s] | (own[t][s] ? is_ops_i[t][s] : '0) |
                     (twin[t][s] ? is_ops_i[t][Twin[s]] : '0);
        rd_kill[s] = rd_kill[s] | (phys[t][s] && kill_i[t]);
      end
    end
  end

  // RD stage registers
  logic      [NumSlots-1:0] rd_valid_q;
  gj_op_t    [NumSlots-1:0] rd_op_q;
  logic      [ Threads-1:0] rd_info_valid_q;
  gj_binfo_t [ Threads-1:0] rd_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q      <= '0;
      rd_info_valid_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) rd_valid_q[s] <= rd_op_d[s].valid && !rd_kill[s];
      rd_info_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_op_q   <= rd_op_d;
    rd_info_q <= is_info_i;
  end

  always_comb begin
    rd_op_o   = rd_op_q;
    rd_info_o = rd_info_q;
    for (int s = 0; s < NumSlots; s++) rd_op_o[s].valid = rd_valid_q[s];
    for (int t = 0; t < Threads; t++) rd_info_o[t].valid = rd_info_valid_q[t];
  end

  // Rotate priority and count the share window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      window_q  <= '0;
      urgent_q  <= '0;
      for (int k = 0; k < Threads; k++) order_q[k] <= Threads'(1) << k;
    end else begin
      urgent_q  <= urgent_d;
      order_q   <= order_d;
      pointer_q <= pointer_d;
      window_q  <= window_q + WindowBits'(1);
    end
  end

  for (genvar t = 0; t < Threads; t++) begin : g_state
    logic [CreditBits-1:0] taken;
    logic [CreditBits-1:0] refund;

    assign taken  = issue[t] ? CreditBits'(is_info_i[t].num_mem) : '0;
    assign refund = kill_i[t] ? CreditBits'(rd_mem_q[t]) + CreditBits'(ex1_mem_q[t]) : '0;

    // Pace the share over the window. In window cycle w the pace holds share x (w + 2), whose
    // upper byte is the number of bundles due by the end of the next cycle. The floor pace runs
    // T - 1 cycles ahead, so that a thread behind it is ranked urgent in time for its last turn.
    always_comb begin
      if (window_q == '1) begin
        pace_d[t]       = PaceBits'({share_i[t], 1'b0});
        floor_pace_d[t] = PaceBits'(floor_share[t]) * PaceBits'(Threads + 1);
      end else begin
        pace_d[t]       = pace_q[t] + PaceBits'(share_i[t]);
        floor_pace_d[t] = floor_pace_q[t] + PaceBits'(floor_share[t]);
      end
    end

    // Count bundles in this window and cycles spent issuable without issuing
    always_comb begin
      if (window_q == '1) begin
        issued_d[t] = '0;
      end else if (issue[t] && issued_q[t] != '1) begin
        issued_d[t] = issued_q[t] + WindowBits'(1);
      end else begin
        issued_d[t] = issued_q[t];
      end

      if (issue[t] || !eligible[t]) begin
        waited_d[t] = '0;
      end else if (waited_q[t] != '1) begin
        waited_d[t] = waited_q[t] + WindowBits'(1);
      end else begin
        waited_d[t] = waited_q[t];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        blocked_q[t] <= 1'b0;
        credits_q[t] <= CreditBits'(MemCredits);
        rd_mem_q[t]  <= '0;
        ex1_mem_q[t] <= '0;
        issued_q[t]  <= '0;
        waited_q[t]  <= '0;
        pace_q[t]    <= '0;
        floor_pace_q[t] <= '0;
      end else begin
        // Block behind a control bundle until it commits
        if (redirect_i[t].valid || ctl_release_i[t]) begin
          blocked_q[t] <= 1'b0;
        end else if (issue[t] && is_info_i[t].ctl) begin
          blocked_q[t] <= 1'b1;
        end

        // Take and return credits, refunding killed bundles before EX2
        credits_q[t] <= credits_q[t] - taken + CreditBits'(credit_ret_i[t]) + refund;
        rd_mem_q[t]  <= taken[1:0];
        ex1_mem_q[t] <= kill_i[t] ? 2'd0 : rd_mem_q[t];

        issued_q[t]  <= issued_d[t];
        waited_q[t]  <= waited_d[t];
        pace_q[t]    <= pace_d[t];
        floor_pace_q[t] <= floor_pace_d[t];
      end
    end
  end

  // Report events a cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_o <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        perf_o.bundle[t]       <= issue[t];
        perf_o.ops[t]          <= issue[t] ? is_info_i[t].num_ops : '0;
        perf_o.sb_stall[t]     <= is_info_i[t].valid && run_i[t] && !blocked_q[t] && !is_ready_i[t];
        perf_o.credit_stall[t] <= is_ready_i[t] && run_i[t] && !blocked_q[t] && !credit_ok[t];
      end
    end
  end

`ifndef SYNTHESIS
  // Bundles never split or share a slot
  for (genvar t = 0; t < Threads; t++) begin : g_check
    int unsigned urgent_wait;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        urgent_wait <= 0;
      end else if (eligible[t] && urgent_q[t] && !kill_i[t] && !issue[t]) begin
        urgent_wait <= urgent_wait + 1;
      end else begin
        urgent_wait <= 0;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) issue[t] |-> $countones(
        phys[t]
    ) == $countones(
        need[t]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue[t] |-> is_ready_i[t] && run_i[t] && !blocked_q[t] && credit_ok[t]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credits_q[t]) <= MemCredits);
    assert property (@(posedge clk_i) disable iff (!rst_ni) urgent_wait < Threads);

    for (genvar u = t + 1; u < Threads; u++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          issue[t] && issue[u] |-> (phys[t] & phys[u]) == '0);
    end
  end

  // Steered operations keep their encoded slot
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_op_d[s].valid |-> 32'(rd_op_d[s].enc_slot) == s || 32'(rd_op_d[s].enc_slot) == Twin[s]);
  end
`endif

endmodule
