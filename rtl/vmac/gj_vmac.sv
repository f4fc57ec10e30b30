// Vector MAC slots V0 and V1

module gj_vmac
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned VecBits = Cfg.vec_bits
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the two MAC slots are used
    input  gj_op_t  [  NumSlots-1:0]              rd_op_i,
    input  logic    [   Threads-1:0]              kill_i,
    input  logic    [  NumSlots-1:0]              ex1_guard_i,
    input  logic    [  NumSlots-1:0][       31:0] ex1_sb_i,
    input  logic    [  NumSlots-1:0][VecBits-1:0] ex1_va_i,
    input  logic    [  NumSlots-1:0][VecBits-1:0] ex1_vb_i,
    input  gj_crw_t                               crw_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output gj_vwb_t [           1:0]              wb_o,
    output gj_vwb_t [           1:0]              wb_next_o,
    output logic    [           1:0][VecBits-1:0] wdata_o,
    output logic    [   Threads-1:0]              sat_o,
    // Debug inputs default to idle, so a unit testbench that leaves them open still sees no writes
    input  logic    [ThreadBits-1:0]              dbg_thread_i = '0,
    /* verilator lint_off UNUSEDSIGNAL */
    // The index has room for the scalar file, and the small build's word one bit less
    input  logic    [           4:0]              dbg_index_i = '0,
    input  logic    [           5:0]              dbg_word_i = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  dbg_we_i = '0,
    input  logic    [          31:0]              dbg_wdata_i = '0,
    output logic    [          31:0]              dbg_rdata_o
);

  localparam int unsigned Lanes = VecBits / 16;
  localparam int unsigned MacSlots = 2;
  localparam int unsigned TidBits = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned LaneBits = $clog2(Lanes);

  typedef logic [Lanes-1:0][AccBits-1:0] acc_vec_t;

  acc_vec_t [ Threads-1:0][   NumAccs-1:0]            acc_q;
  logic     [MacSlots-1:0][ThreadBits-1:0]            rd_thread;
  logic     [MacSlots-1:0][           2:0]            rd_acc;
  logic     [MacSlots-1:0][ThreadBits-1:0]            wr_thread;
  logic     [MacSlots-1:0][           2:0]            wr_acc;
  acc_vec_t [MacSlots-1:0]                            rd_data;
  logic     [MacSlots-1:0][  MacSlots-1:0][Lanes-1:0] forward;
  acc_vec_t [MacSlots-1:0]                            last_data_q;
  logic     [MacSlots-1:0]                            we;
  logic     [MacSlots-1:0][     Lanes-1:0]            lane_we;
  acc_vec_t [MacSlots-1:0]                            wr_data;
  logic     [MacSlots-1:0]                            slot_sat;
  logic     [ Threads-1:0]                            sat_q;

  for (genvar s = 0; s < MacSlots; s++) begin : g_slot
    gj_vmac_slot #(
        .Cfg (Cfg),
        .Slot(s)
    ) u_slot (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rd_op_i      (rd_op_i[s]),
        .kill_i       (kill_i),
        .ex1_guard_i  (ex1_guard_i[s]),
        .ex1_sb_i     (ex1_sb_i[s][15:0]),
        .ex1_va_i     (ex1_va_i[s]),
        .ex1_vb_i     (ex1_vb_i[s]),
        .ex2_thread_o (rd_thread[s]),
        .ex2_acc_o    (rd_acc[s]),
        .ex2_acc_i    (rd_data[s]),
        .ex2_forward_i(forward[s]),
        .ex3_last_i   (last_data_q),
        .ex3_thread_o (wr_thread[s]),
        .ex3_acc_o    (wr_acc[s]),
        .acc_we_o     (we[s]),
        .acc_lane_we_o(lane_we[s]),
        .acc_wdata_o  (wr_data[s]),
        .sat_o        (slot_sat[s]),
        .wb_o         (wb_o[s]),
        .wb_next_o    (wb_next_o[s]),
        .wdata_o      (wdata_o[s])
    );

    // Read in EX2, and mark the lanes that this cycle's EX3 writes, slot 0 first as it wins the
    // write. EX3 takes those lanes from the registered write data instead, so the EX3 sum ends
    // in registers and never passes a bypass select.
    always_comb begin
      logic [MacSlots-1:0] bypass;
      logic [   Lanes-1:0] taken;
      for (int w = 0; w < MacSlots; w++) begin
        bypass[w] = we[w] && wr_thread[w] == rd_thread[s] && wr_acc[w] == rd_acc[s];
      end
      rd_data[s] = acc_q[TidBits'(rd_thread[s])][rd_acc[s]];
      taken = '0;
      for (int w = 0; w < MacSlots; w++) begin
        forward[s][w] = bypass[w] ? lane_we[w] & ~taken : '0;
        taken = taken | forward[s][w];
      end
    end
  end

  // Keep the EX3 write data for the forward of the next cycle
  always_ff @(posedge clk_i) begin
    last_data_q <= wr_data;
  end

  // Write accumulator entries at the end of EX3
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    for (genvar a = 0; a < NumAccs; a++) begin : g_acc
      logic [MacSlots-1:0] hit;

      for (genvar s = 0; s < MacSlots; s++) begin : g_hit
        assign hit[s] = we[s] && wr_thread[s] == ThreadBits'(t) && wr_acc[s] == 3'(a);
      end

      logic debug_hit;

      assign debug_hit = dbg_we_i && dbg_thread_i == ThreadBits'(t) && dbg_index_i[2:0] == 3'(a);

      for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
        logic debug_lane;

        assign debug_lane = debug_hit && dbg_word_i[LaneBits:1] == LaneBits'(lane);

        // Debug writes one half of a lane, low 32 bits at even words
        always_ff @(posedge clk_i) begin
          if (hit[0] && lane_we[0][lane]) begin
            acc_q[t][a][lane] <= wr_data[0][lane];
          end else if (hit[1] && lane_we[1][lane]) begin
            acc_q[t][a][lane] <= wr_data[1][lane];
          end else if (debug_lane && dbg_word_i[0]) begin
            acc_q[t][a][lane][AccBits-1:32] <= dbg_wdata_i[AccBits-33:0];
          end else if (debug_lane) begin
            acc_q[t][a][lane][31:0] <= dbg_wdata_i;
          end
        end
      end

`ifndef SYNTHESIS
      a_one_writer :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(&hit))
      else $error("both MAC slots write ACC%0d of thread %0d", a, t);

      a_debug_alone :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(debug_hit && |hit))
      else $error("a debug write meets a MAC write of ACC%0d of thread %0d", a, t);
`endif
    end
  end

`ifndef SYNTHESIS
  // The accumulator that EX3 takes equals the entry as written by every older operation
  for (genvar s = 0; s < MacSlots; s++) begin : g_forward_sva
    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      a_forward_value :
      assert property (@(posedge clk_i) disable iff (!rst_ni) g_slot[s].u_slot.ex3_valid_q
          && g_slot[s].u_slot.ex3_reads |->
          g_slot[s].u_slot.ex3_acc[lane] == acc_q[TidBits'(wr_thread[s])][wr_acc[s]][lane])
      else $error("EX3 of MAC slot %0d takes a stale accumulator lane %0d", s, lane);
    end
  end
`endif

  // Debug read of one lane, registered, then its half
  logic [AccBits-1:0] dbg_lane_q;
  logic               dbg_high_q;

  always_ff @(posedge clk_i) begin
    dbg_lane_q <= acc_q[dbg_thread_i[TidBits-1:0]][dbg_index_i[2:0]][dbg_word_i[LaneBits:1]];
    dbg_high_q <= dbg_word_i[0];
  end

  assign dbg_rdata_o = dbg_high_q ? 32'(dbg_lane_q[AccBits-1:32]) : dbg_lane_q[31:0];

  // Set sticky saturation with the VRD write. An MTCR of STATUS in the same cycle is younger and wins.
  for (genvar t = 0; t < Threads; t++) begin : g_sat
    logic set;
    logic cr_write;

    assign cr_write = crw_i.valid && crw_i.thread == ThreadBits'(t) && crw_i.crn == CrStatus;
    assign set = (slot_sat[0] && wb_o[0].thread == ThreadBits'(t))
        || (slot_sat[1] && wb_o[1].thread == ThreadBits'(t));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sat_q[t] <= 1'b0;
      end else if (cr_write) begin
        sat_q[t] <= crw_i.data[0];
      end else if (set) begin
        sat_q[t] <= 1'b1;
      end
    end

    // Show the flag in the cycle of the VRD write, so that MFCR three bundles later sees it
    assign sat_o[t] = sat_q[t] || set;
  end

endmodule
