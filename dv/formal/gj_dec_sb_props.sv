// Scoreboard properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */
// The tracker views serve the testbench.
/* verilator lint_off UNUSEDSIGNAL */

module gj_dec_sb_props #(
    parameter int unsigned SbRegs = 2,
    parameter int unsigned LoadRegs = 1,
    parameter int unsigned Trackers = 6
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   issue_i,
    input logic [SbRegs-1:0]      dst_i,
    input logic [SbRegs-1:0][2:0] dst_lat_i,
    input logic [SbRegs-1:0]      dst_load_i,
    input logic [SbRegs-1:0]      src_i,
    input logic [SbRegs-1:0]      src_late_i,
    input logic [SbRegs-1:0]      loss_i,
    input logic [SbRegs-1:0]      land_i
);

  localparam logic [2:0] LoadLat = 3'd4;
  localparam logic [2:0] LossRemain = 3'd2;
  localparam logic [2:0] ReadRemain = 3'd2;
  localparam logic [2:0] LateRemain = 3'd4;
  localparam logic [2:0] GrantRemain = 3'd2;

  logic ready;

  gj_dec_sb #(
      .SbRegs(SbRegs)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .issue_i   (issue_i),
      .dst_i     (dst_i),
      .dst_lat_i (dst_lat_i),
      .dst_load_i(dst_load_i),
      .src_i     (src_i),
      .src_late_i(src_late_i),
      .loss_i    (loss_i),
      .land_i    (land_i),
      .ready_o   (ready)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
`endif

  // Issue only a ready bundle, as the scheduler does
  assume property (@(posedge clk_i) !rst_ni || !issue_i || ready);

  logic [SbRegs-1:0] reg_ok;
  logic [SbRegs-1:0] overflow;
  logic [SbRegs-1:0] early_land;
  logic [SbRegs-1:0][Trackers-1:0] live;
  logic [SbRegs-1:0][Trackers-1:0] lost;
  logic [SbRegs-1:0][Trackers-1:0][2:0] remain;

  for (genvar r = 0; r < SbRegs; r++) begin : g_reg
    // Every write in flight to this register, in its own tracker
    logic [Trackers-1:0]               valid_q;
    logic [Trackers-1:0][2:0]          remain_q;
    logic [Trackers-1:0]               load_q;
    logic [Trackers-1:0]               lost_q;
    logic [Trackers-1:0][Trackers-1:0] older_q;

    logic [Trackers-1:0]               lands;
    logic [Trackers-1:0]               after_ex2;
    logic [Trackers-1:0]               lost_now;
    logic [Trackers-1:0][2:0]          remain_now;
    logic [Trackers-1:0]               src_bad;
    logic [Trackers-1:0]               late_bad;
    logic [Trackers-1:0]               dst_bad;
    logic [Trackers-1:0]               free_slot;
    logic                              alloc;
    logic                              has_free;

    // Declared latencies, and loads only where the class allows them
    assume property (@(posedge clk_i) !rst_ni || !dst_i[r] ||
        (dst_lat_i[r] >= 3'd1 && dst_lat_i[r] <= LoadLat));
    assume property (@(posedge clk_i) !rst_ni || !dst_i[r] || !dst_load_i[r] ||
        dst_lat_i[r] == LoadLat);
    if (r < LoadRegs) begin : g_load_class
      assume property (@(posedge clk_i) !rst_ni || !src_late_i[r]);
    end else begin : g_late_class
      assume property (@(posedge clk_i) !rst_ni || !dst_i[r] || !dst_load_i[r]);
    end

    // Loss reported only in the cycle after a load's EX2, landing only for a replaying load
    assume property (@(posedge clk_i) !rst_ni || !loss_i[r] || |after_ex2);
    assume property (@(posedge clk_i) !rst_ni || !land_i[r] || (|(valid_q & lost_q) && !loss_i[r]));

    for (genvar k = 0; k < Trackers; k++) begin : g_track
      assign lands[k]    = valid_q[k] && !lost_q[k] && remain_q[k] == '0;
      assign after_ex2[k] = valid_q[k] && load_q[k] && !lost_q[k] && remain_q[k] == LossRemain;

      // A report describes the cycle before it, so it applies at once
      assign lost_now[k] = (lost_q[k] && !land_i[r]) || (loss_i[r] && after_ex2[k]);
      assign remain_now[k] = land_i[r] && lost_q[k] ? GrantRemain : remain_q[k];

      assign src_bad[k]  = valid_q[k] && (lost_now[k] || remain_now[k] > ReadRemain);
      assign late_bad[k] = valid_q[k] && (lost_now[k] || remain_now[k] > LateRemain);
      assign dst_bad[k]  = valid_q[k] && (lost_now[k] || remain_now[k] > dst_lat_i[r] + 3'd1 ||
                           (load_q[k] && remain_now[k] > ReadRemain));
    end

    // Lowest free tracker takes a new write, a landing one included
    always_comb begin
      free_slot = '0;
      has_free  = 1'b0;
      for (int k = Trackers - 1; k >= 0; k--) begin
        if (!valid_q[k] || lands[k]) begin
          free_slot = Trackers'(1) << k;
          has_free  = 1'b1;
        end
      end
    end

    assign alloc = issue_i && dst_i[r];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
        lost_q  <= '0;
      end else begin
        for (int k = 0; k < Trackers; k++) begin
          if (lands[k]) begin
            valid_q[k] <= 1'b0;
          end else if (valid_q[k] && !lost_q[k]) begin
            remain_q[k] <= remain_q[k] - 3'd1;
          end
          if (loss_i[r] && after_ex2[k]) lost_q[k] <= 1'b1;
          if (land_i[r] && valid_q[k] && lost_q[k]) begin
            lost_q[k]   <= 1'b0;
            remain_q[k] <= GrantRemain - 3'd1;
          end
          older_q[k] <= older_q[k] & ~lands;
          if (alloc && free_slot[k]) begin
            valid_q[k]  <= 1'b1;
            lost_q[k]   <= 1'b0;
            load_q[k]   <= dst_load_i[r];
            remain_q[k] <= dst_lat_i[r] + 3'd1;
            older_q[k]  <= valid_q & ~lands;
          end
        end
      end
    end

    assign reg_ok[r] = !(src_i[r] && |src_bad) && !(src_late_i[r] && |late_bad) &&
                       !(dst_i[r] && |dst_bad);
    assign overflow[r] = alloc && !has_free;

    always_comb begin
      early_land[r] = 1'b0;
      for (int k = 0; k < Trackers; k++) begin
        if (lands[k] && |(older_q[k] & valid_q)) early_land[r] = 1'b1;
      end
    end

    assign live[r]   = valid_q;
    assign lost[r]   = lost_q;
    assign remain[r] = remain_q;

    // Enough trackers for every write in flight
    assert property (@(posedge clk_i) !rst_ni || !overflow[r]);

    // Writes to one register land in issue order, never two in one cycle
    assert property (@(posedge clk_i) !rst_ni || !early_land[r]);

`ifdef GJ_SVA
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> has_free);
    assert property (@(posedge clk_i) disable iff (!rst_ni) |lands |-> !early_land[r]);
`endif

    cover property (@(posedge clk_i) rst_ni && $countones(valid_q) >= 3);
    if (r < LoadRegs) begin : g_replay_cover
      cover property (@(posedge clk_i) rst_ni && land_i[r] && |lands);
    end
  end

  // Ready exactly when the declared-latency rule allows every operand
  assert property (@(posedge clk_i) !rst_ni || !ready || &reg_ok);
  assert property (@(posedge clk_i) !rst_ni || ready || !(&reg_ok));

  cover property (@(posedge clk_i) rst_ni && issue_i && dst_i[0] && dst_lat_i[0] == 3'd1 &&
      g_reg[0].valid_q != '0);
  cover property (@(posedge clk_i) rst_ni && !ready && |(dst_i & ~src_i & ~src_late_i));

`ifdef GJ_SVA
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready |-> &reg_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) &reg_ok |-> ready);
`endif

endmodule
