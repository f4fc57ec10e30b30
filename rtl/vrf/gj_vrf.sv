// Vector register file

module gj_vrf
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned VecBits = Cfg.vec_bits
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the vector source fields are read here
    input  gj_op_t   [   NumSlots-1:0]              rd_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [   NumSlots-1:0][VecBits-1:0] ex1_va_o,
    output logic     [   NumSlots-1:0][VecBits-1:0] ex1_vb_o,
    input  gj_vwb_t  [            1:0]              mac_wb_i,
    input  gj_vwb_t  [            1:0]              mac_wb_next_i,
    input  logic     [            1:0][VecBits-1:0] mac_wdata_i,
    input  gj_vwb_t  [            1:0]              alu_wb_i,
    input  gj_vwb_t  [            1:0]              alu_bypass_i,
    input  gj_vwb_t  [            1:0]              alu_wb_next_i,
    input  logic     [            1:0][VecBits-1:0] alu_wdata_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Scalar load lanes carry a 5-bit index, of which the vector file uses four bits
    input  gj_lane_t [ReturnLanes-1:0]              lane_i,
    input  gj_lane_t [ReturnLanes-1:0]              lane_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [ReturnLanes-1:0][VecBits-1:0] lane_data_i,
    // Debug inputs default to idle, so a unit testbench that leaves them open still sees no writes
    input  logic     [ ThreadBits-1:0]              dbg_thread_i = '0,
    /* verilator lint_off UNUSEDSIGNAL */
    // The index has room for the scalar file and the word for accumulators
    input  logic     [            4:0]              dbg_index_i = '0,
    input  logic     [            5:0]              dbg_word_i = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    dbg_we_i = '0,
    input  logic     [           31:0]              dbg_wdata_i = '0,
    output logic     [           31:0]              dbg_rdata_o
);

  localparam int unsigned Ports = 4 + ReturnLanes;
  localparam int unsigned V2Lat1 = 2;
  localparam int unsigned V2Lat2 = 3;
  localparam int unsigned TidBits = (Threads > 1) ? $clog2(Threads) : 1;
  localparam int unsigned Words = VecBits / 32;
  localparam int unsigned WordBits = $clog2(Words);

  // Read ports exist for va on V0, V1, V2, M0 and M1 and for vb on V0, V1 and V2
  localparam logic [NumSlots-1:0] VaSlots = 8'b0001_1111;
  localparam logic [NumSlots-1:0] VbSlots = 8'b0000_0111;

  typedef logic [VecBits-1:0] vec_t;

  typedef struct packed {
    logic [ThreadBits-1:0] thread;
    logic [3:0]            idx;
  } reg_ref_t;

  // Commit-trace point
  gj_vwb_t [  Ports-1:0]               trace_vwb;
  vec_t    [  Ports-1:0]               trace_vdata;
  gj_vwb_t [  Ports-1:0]               bypass_vwb;
  gj_vwb_t [  Ports-1:0]               write_vwb;

  vec_t    [Threads-1:0][NumVregs-1:0] regs_q;

  // Turn a load return lane into a write port, which takes only vector loads
  function automatic gj_vwb_t lane_port(input gj_lane_t lane);
    return '{valid: lane.valid && lane.vector, thread: lane.thread, idx: lane.idx[3:0]};
  endfunction

  // Gather the write ports
  always_comb begin
    trace_vwb[0]   = mac_wb_i[0];
    trace_vwb[1]   = mac_wb_i[1];
    trace_vwb[2]   = alu_wb_i[0];
    trace_vwb[3]   = alu_wb_i[1];
    trace_vdata[0] = mac_wdata_i[0];
    trace_vdata[1] = mac_wdata_i[1];
    trace_vdata[2] = alu_wdata_i[0];
    trace_vdata[3] = alu_wdata_i[1];
    for (int k = 0; k < ReturnLanes; k++) begin
      trace_vwb[4+k]   = lane_port(lane_i[k]);
      trace_vdata[4+k] = lane_data_i[k];
    end
  end

  // Write ports of the next cycle, in the same order
  gj_vwb_t [Ports-1:0] next_vwb;

  always_comb begin
    next_vwb[0] = mac_wb_next_i[0];
    next_vwb[1] = mac_wb_next_i[1];
    next_vwb[2] = alu_wb_next_i[0];
    next_vwb[3] = alu_wb_next_i[1];
    for (int k = 0; k < ReturnLanes; k++) begin
      next_vwb[4+k] = lane_port(lane_next_i[k]);
    end
  end

  // Take the V2 writes before the commit decision for the bypasses
  always_comb begin
    bypass_vwb    = trace_vwb;
    bypass_vwb[2] = alu_bypass_i[0];
    bypass_vwb[3] = alu_bypass_i[1];
  end

  // Apply the commit decision to the latency-1 V2 write alone
  always_comb begin
    write_vwb          = bypass_vwb;
    write_vwb[2].valid = alu_wb_i[0].valid;
  end

  // Write the register entries
  for (genvar t = 0; t < Threads; t++) begin : g_thread
    for (genvar r = 0; r < NumVregs; r++) begin : g_reg
      logic [Ports-1:0] hit;
      vec_t             data;

      // Select the data before the commit decision, with the latency-1 V2 write lowest
      // The register is matched on the early thread and index, so the late kill reaches only
      // the enable. A killed V2 write that meets a committed write of the same register must
      // not take the data, so it comes first.
      always_comb begin
        data = '0;
        for (int p = 0; p < Ports; p++) begin
          hit[p] = write_vwb[p].valid && write_vwb[p].thread == ThreadBits'(t)
              && write_vwb[p].idx == 4'(r);
        end
        if (bypass_vwb[2].valid && bypass_vwb[2].thread == ThreadBits'(t)
            && bypass_vwb[2].idx == 4'(r)) begin
          data = trace_vdata[2];
        end
        for (int p = 0; p < Ports; p++) begin
          if (p != 2 && bypass_vwb[p].valid && bypass_vwb[p].thread == ThreadBits'(t)
              && bypass_vwb[p].idx == 4'(r)) begin
            data = trace_vdata[p];
          end
        end
      end

      logic debug_hit;

      assign debug_hit = dbg_we_i && dbg_thread_i == ThreadBits'(t) && dbg_index_i[3:0] == 4'(r);

      // Write the whole register from a pipeline port, or one word from debug
      always_ff @(posedge clk_i) begin
        if (|hit) begin
          regs_q[t][r] <= data;
        end else if (debug_hit) begin
          for (int w = 0; w < Words; w++) begin
            if (dbg_word_i[WordBits-1:0] == WordBits'(w)) begin
              regs_q[t][r][32*w+:32] <= dbg_wdata_i;
            end
          end
        end
      end

`ifndef SYNTHESIS
      a_one_writer :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit))
      else $error("two writes to V%0d of thread %0d in one cycle", r, t);

      a_debug_alone :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(debug_hit && |hit))
      else $error("a debug write meets a pipeline write of V%0d of thread %0d", r, t);
`endif
    end
  end

  // Debug read of one word, registered
  logic [31:0] dbg_rdata_q;

  always_ff @(posedge clk_i) begin
    dbg_rdata_q <= regs_q[dbg_thread_i[TidBits-1:0]][dbg_index_i[3:0]][32*dbg_word_i[WordBits-1:0]+:32];
  end

  assign dbg_rdata_o = dbg_rdata_q;

  // Serve the read ports
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    for (genvar b = 0; b < 2; b++) begin : g_src
      if ((b == 0) ? VaSlots[s] : VbSlots[s]) begin : g_port
        reg_ref_t         rd_ref;
        vec_t             rd_data;
        logic [Ports-1:0] rd_early;
        vec_t             ex1_data_q;
        logic [Ports-1:0] ex1_early_q;
        logic             ex1_keep_q;
        vec_t             ex1_data;

        assign rd_ref = '{
                thread: rd_op_i[s].thread,
                idx: (b == 0) ? rd_op_i[s].va : rd_op_i[s].vb
            };

        // Read with write-through in RD
        always_comb begin
          rd_data = regs_q[TidBits'(rd_ref.thread)][rd_ref.idx];
          for (int p = 0; p < Ports; p++) begin
            if (bypass_vwb[p].valid && bypass_vwb[p].thread == rd_ref.thread
                && bypass_vwb[p].idx == rd_ref.idx) begin
              rd_data = trace_vdata[p];
            end
          end
        end

        // Match the writes of the next cycle in RD, so that EX1 only selects data
        always_comb begin
          for (int p = 0; p < Ports; p++) begin
            rd_early[p] = next_vwb[p].valid && next_vwb[p].thread == rd_ref.thread
                && next_vwb[p].idx == rd_ref.idx;
          end
        end

        always_ff @(posedge clk_i) begin
          ex1_data_q  <= rd_data;
          ex1_early_q <= rd_early;
          ex1_keep_q  <= rd_early == '0;
        end

        // Select the EX1 data with an AND-OR
        // Only one port can match a live reader. Two writes of one register meet only when one
        // of them is killed, and that kill also drops every reader of its thread.
        always_comb begin
          ex1_data = ex1_keep_q ? ex1_data_q : '0;
          for (int p = 0; p < Ports; p++) begin
            ex1_data |= ex1_early_q[p] ? trace_vdata[p] : '0;
          end
        end

`ifndef SYNTHESIS
        // Check the early selects against a match of this cycle's write ports
        reg_ref_t         ex1_ref_q;
        logic [Ports-1:0] ex1_match;

        always_ff @(posedge clk_i) begin
          ex1_ref_q <= rd_ref;
        end

        always_comb begin
          for (int p = 0; p < Ports; p++) begin
            ex1_match[p] = bypass_vwb[p].valid && bypass_vwb[p].thread == ex1_ref_q.thread
                && bypass_vwb[p].idx == ex1_ref_q.idx;
          end
        end

        for (genvar p = 0; p < Ports; p++) begin : g_check
          if (p == V2Lat1 || p == V2Lat2) begin : g_v2
            // A kill in RD drops a V2 write after its early match, and the reader with it
            a_early_select :
            assert property (@(posedge clk_i) disable iff (!rst_ni)
                ex1_early_q[p] |-> ex1_match[p] || !bypass_vwb[p].valid)
            else $error("early bypass select of port %0d without its write", p);

            a_early_found :
            assert property (@(posedge clk_i) disable iff (!rst_ni)
                ex1_match[p] |-> ex1_early_q[p])
            else $error("early bypass select misses the write of port %0d", p);
          end else begin : g_exact
            a_early_select :
            assert property (@(posedge clk_i) disable iff (!rst_ni)
                ex1_early_q[p] == ex1_match[p])
            else $error("early bypass select of port %0d differs from the write match", p);
          end
        end
`endif

        if (b == 0) begin : g_a
          assign ex1_va_o[s] = ex1_data;
        end else begin : g_b
          assign ex1_vb_o[s] = ex1_data;
        end
      end else if (b == 0) begin : g_no_a
        assign ex1_va_o[s] = '0;

`ifndef SYNTHESIS
        a_no_read :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(rd_op_i[s].valid && rd_op_i[s].va_en))
        else $error("vector source A on slot %0d, which has no read port", s);
`endif
      end else begin : g_no_b
        assign ex1_vb_o[s] = '0;

`ifndef SYNTHESIS
        a_no_read :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(rd_op_i[s].valid && rd_op_i[s].vb_en))
        else $error("vector source B on slot %0d, which has no read port", s);
`endif
      end
    end
  end

endmodule
