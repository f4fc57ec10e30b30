// Scoreboard property testbench

module tb_dec_sb_props;

  localparam int unsigned SbRegs = 6;
  localparam int unsigned LoadRegs = 3;
  localparam int unsigned Trackers = 6;

  logic                   issue;
  logic [SbRegs-1:0]      dst;
  logic [SbRegs-1:0][2:0] dst_lat;
  logic [SbRegs-1:0]      dst_load;
  logic [SbRegs-1:0]      src;
  logic [SbRegs-1:0]      src_late;
  logic [SbRegs-1:0]      loss;
  logic [SbRegs-1:0]      land;
  logic                   pending;

  int unsigned            issued;
  int unsigned            stalls;
  int unsigned            dst_stalls;
  int unsigned            losses;
  int unsigned            landings;
  int unsigned            deepest;

  gj_dec_sb_props #(
      .SbRegs  (SbRegs),
      .LoadRegs(LoadRegs),
      .Trackers(Trackers)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .issue_i   (issue),
      .dst_i     (dst),
      .dst_lat_i (dst_lat),
      .dst_load_i(dst_load),
      .src_i     (src),
      .src_late_i(src_late),
      .loss_i    (loss),
      .land_i    (land)
  );

  `include "dv/formal/tb_props_bench.svh"

  // Build a random bundle of up to three reads and two writes
  function automatic void new_bundle();
    dst      = '0;
    dst_lat  = '0;
    dst_load = '0;
    src      = '0;
    src_late = '0;
    repeat ($urandom_range(0, 2)) begin
      int r;
      r = $urandom_range(0, SbRegs - 1);
      dst[r] = 1'b1;
      dst_lat[r] = 3'($urandom_range(1, 4));
      dst_load[r] = 1'b0;
      if (r < LoadRegs && $urandom_range(0, 2) == 0) begin
        dst_load[r] = 1'b1;
        dst_lat[r]  = 3'd4;
      end
    end
    repeat ($urandom_range(0, 3)) begin
      int r;
      r = $urandom_range(0, SbRegs - 1);
      if (r >= LoadRegs && $urandom_range(0, 1) == 0) src_late[r] = 1'b1;
      else src[r] = 1'b1;
    end
  endfunction

  // Hold a bundle in IS until it issues, as decode does
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      pending = 1'b0;
      issue   = 1'b0;
      loss    = '0;
      land    = '0;
    end else begin
      if (!pending || issue) begin
        new_bundle();
        pending = $urandom_range(0, 3) != 0;
      end

      // Report losses of loads one cycle after EX2 and land replays later
      loss = '0;
      land = '0;
      for (int r = 0; r < LoadRegs; r++) begin
        if (|(u_props.live[r] & u_props.lost[r]) && $urandom_range(0, 5) == 0) land[r] = 1'b1;
      end
      for (int r = 0; r < LoadRegs; r++) begin
        if (!land[r] && $urandom_range(0, 2) == 0) begin
          for (int k = 0; k < Trackers; k++) begin
            if (tracker_after_ex2(r, k)) loss[r] = 1'b1;
          end
        end
      end

      // Let readiness settle on the new bundle and the reports before deciding
      #1 issue = pending && u_props.ready && $urandom_range(0, 4) != 0;
    end
  end

  function automatic logic tracker_after_ex2(int r, int k);
    unique case (r)
      0: return u_props.g_reg[0].after_ex2[k];
      1: return u_props.g_reg[1].after_ex2[k];
      default: return u_props.g_reg[2].after_ex2[k];
    endcase
  endfunction

  // Count stalls, replays and the deepest queue of writes
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (issue) issued++;
      if (pending && !u_props.ready) stalls++;
      if (pending && !u_props.ready && dst != '0 && (src | src_late) == '0) dst_stalls++;
      losses   += $countones(loss);
      landings += $countones(land);
      for (int r = 0; r < SbRegs; r++) begin
        if ($countones(u_props.live[r]) > deepest) deepest = $countones(u_props.live[r]);
      end
    end
  end

  // Require stalls of every kind, replays and several writes in flight
  initial begin
    wait (done);
    $display("%0d issued, %0d stall cycles, %0d on a destination alone", issued, stalls, dst_stalls);
    $display("%0d losses, %0d replay landings, deepest %0d writes to one register", losses,
             landings, deepest);
    u_bench.finish(issued >= 5000 && stalls >= 1000 && dst_stalls >= 100 && losses >= 200 &&
                   landings >= 200 && deepest >= 3, "traffic too thin to exercise the properties");
  end

endmodule
