// DMA burst properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */
// Data paths and events are not checked, and the model views serve the testbench.
/* verilator lint_off UNUSEDSIGNAL */

module gj_dma_props
  import gj_pkg::*;
#(
    parameter int unsigned ActiveChannels = 2,
    parameter int unsigned DataBits = 256,
    parameter int unsigned Group = 0,
    localparam gj_cfg_t Cfg = '{
        threads: 2,
        vec_bits: DataBits,
        dmem_bytes: GjSmallCfg.dmem_bytes,
        axi_data_bits: DataBits
    }
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       ar_ready_i,
    input logic                       aw_ready_i,
    input logic                       w_ready_i,
    input logic                       r_valid_i,
    input logic       [DmaIdBits-1:0] r_id_i,
    input logic       [ DataBits-1:0] r_data_i,
    input logic       [          1:0] r_resp_i,
    input logic                       r_last_i,
    input logic                       b_valid_i,
    input logic       [DmaIdBits-1:0] b_id_i,
    input logic       [          1:0] b_resp_i,
    input gj_regbus_req_t             reg_req_i,
    input gj_crw_t                    crw_i,
    input logic                       wr_gnt_i,
    input logic                       rd_gnt_i,
    input logic                       rd_valid_i,
    input logic       [ DataBits-1:0] rd_data_i
);

  localparam int unsigned ReadBits = $clog2(DmaMaxReads) + 1;
  localparam int unsigned WriteBits = $clog2(DmaMaxWrites) + 1;
  localparam int unsigned ChanBits = $clog2(DmaChannels);
  localparam int unsigned TotalBits = 8;
  localparam int unsigned MaxAfterStop = 2;

  // Property groups, proved in separate tasks because one prover run on all of them is slow
  localparam int unsigned GroupLimits = 1;
  localparam int unsigned GroupWriteBook = 2;
  localparam int unsigned GroupReadBook = 3;
  localparam int unsigned GroupIdle = 4;
  localparam int unsigned GroupStop = 5;

  // AXI channels at the width of this proof
  typedef struct packed {
    logic [DataBits-1:0]   data;
    logic [DataBits/8-1:0] strb;
    logic                  last;
  } w_t;

  typedef struct packed {
    logic [DmaIdBits-1:0] id;
    logic [DataBits-1:0]  data;
    logic [1:0]           resp;
    logic                 last;
  } r_t;

  typedef struct packed {
    gj_dma_ax_t aw;
    logic       aw_valid;
    w_t         w;
    logic       w_valid;
    logic       b_ready;
    gj_dma_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    gj_dma_b_t  b;
    logic       b_valid;
    logic       ar_ready;
    r_t         r;
    logic       r_valid;
  } axi_rsp_t;

  axi_req_t                                         axi_req;
  axi_rsp_t                                         axi_rsp_i;
  gj_regbus_rsp_t                                   reg_rsp;
  gj_bank_req_t                                     wr_req;
  logic           [DataBits/8-1:0]                  wr_mask;
  logic           [  DataBits-1:0]                  wr_data;
  gj_bank_req_t                                     rd_req;
  logic           [   Cfg.threads-1:0][DmaChannels-1:0] evt;
  logic           [             1:0]                beat;

  assign axi_rsp_i = '{
          aw_ready: aw_ready_i,
          w_ready: w_ready_i,
          b: '{id: b_id_i, resp: b_resp_i},
          b_valid: b_valid_i,
          ar_ready: ar_ready_i,
          r: '{id: r_id_i, data: r_data_i, resp: r_resp_i, last: r_last_i},
          r_valid: r_valid_i
      };

  gj_dma #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axi_req_o (axi_req),
      .axi_rsp_i (axi_rsp_i),
      .reg_req_i (reg_req_i),
      .reg_rsp_o (reg_rsp),
      .crw_i     (crw_i),
      .wr_req_o  (wr_req),
      .wr_mask_o (wr_mask),
      .wr_data_o (wr_data),
      .wr_gnt_i  (wr_gnt_i),
      .rd_req_o  (rd_req),
      .rd_gnt_i  (rd_gnt_i),
      .rd_valid_i(rd_valid_i),
      .rd_data_i (rd_data_i),
      .evt_o     (evt),
      .beat_o    (beat)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
`endif

  // Handshakes seen on the AXI ports
  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic r_end;
  logic b_fire;

  assign ar_fire = axi_req.ar_valid && axi_rsp_i.ar_ready;
  assign aw_fire = axi_req.aw_valid && axi_rsp_i.aw_ready;
  assign r_fire  = axi_rsp_i.r_valid && axi_req.r_ready;
  assign r_end   = r_fire && axi_rsp_i.r.last;
  assign b_fire  = axi_rsp_i.b_valid && axi_req.b_ready;

  // Bursts in flight per channel, counted from the ports
  logic [DmaChannels-1:0][ReadBits-1:0]  reads_q;
  logic [DmaChannels-1:0][WriteBits-1:0] writes_q;
  logic [TotalBits-1:0]                  reads_total;
  logic [TotalBits-1:0]                  writes_total;

  always_comb begin
    reads_total  = '0;
    writes_total = '0;
    for (int c = 0; c < DmaChannels; c++) begin
      reads_total  += TotalBits'(reads_q[c]);
      writes_total += TotalBits'(writes_q[c]);
    end
  end

  // Keep the traffic on the active channels, and every burst to one beat (MAX_LEN 0)
  logic reg_ctrl_write;
  logic move_ctrl_write;

  assign reg_ctrl_write  = reg_req_i.valid && reg_req_i.write && reg_req_i.addr[11:8] == 4'h0 &&
                           reg_req_i.addr[4:2] == 3'd0;
  assign move_ctrl_write = crw_i.valid && crw_i.crn[7:6] == CrDmaBase[7:6] && crw_i.crn[2:0] == 3'd0;

  assume property (@(posedge clk_i) !rst_ni || !reg_req_i.valid ||
      32'(reg_req_i.addr[7:5]) < ActiveChannels);
  assume property (@(posedge clk_i) !rst_ni || !crw_i.valid || crw_i.crn[7:6] != CrDmaBase[7:6] ||
      32'(crw_i.crn[5:3]) < ActiveChannels);
  assume property (@(posedge clk_i) !rst_ni || !reg_ctrl_write || reg_req_i.wdata[15:8] == '0);
  assume property (@(posedge clk_i) !rst_ni || !move_ctrl_write || crw_i.data[15:8] == '0);
  assume property (@(posedge clk_i) !rst_ni || !axi_rsp_i.r_valid || axi_rsp_i.r.last);

  // The subordinate answers only bursts it holds
  assume property (@(posedge clk_i) !rst_ni || !axi_rsp_i.r_valid ||
      reads_q[axi_rsp_i.r.id] != '0);
  assume property (@(posedge clk_i) !rst_ni || !axi_rsp_i.b_valid ||
      writes_q[axi_rsp_i.b.id] != '0);

  logic [DmaChannels-1:0] busy;
  logic [DmaChannels-1:0] stop_events;
  logic [DmaChannels-1:0] stopped_q;
  logic [DmaChannels-1:0][1:0] after_stop_q;

  for (genvar c = 0; c < DmaChannels; c++) begin : g_chan
    logic ar_here;
    logic aw_here;
    logic ar_wait;
    logic aw_wait;
    logic r_here;
    logic b_here;
    logic beat_held;
    logic stop_event;
    logic [ReadBits-1:0] read_book;
    logic [WriteBits-1:0] write_book;

    assign ar_here    = ar_fire && axi_req.ar.id == ChanBits'(c);
    assign aw_here    = aw_fire && axi_req.aw.id == ChanBits'(c);
    assign ar_wait    = axi_req.ar_valid && axi_req.ar.id == ChanBits'(c);
    assign aw_wait    = axi_req.aw_valid && axi_req.aw.id == ChanBits'(c);
    assign r_here     = r_end && axi_rsp_i.r.id == ChanBits'(c);
    assign b_here     = b_fire && axi_rsp_i.b.id == ChanBits'(c);
    assign busy[c]    = u_dut.chan_busy[c];

    // A last beat taken but not yet retired by the DMA
    assign beat_held  = u_dut.u_rx.beat_valid_q && u_dut.u_rx.beat_last_q &&
                        u_dut.u_rx.beat_id_q == ChanBits'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reads_q[c]  <= '0;
        writes_q[c] <= '0;
      end else begin
        reads_q[c]  <= reads_q[c] + ReadBits'(ar_here) - ReadBits'(r_here);
        writes_q[c] <= writes_q[c] + WriteBits'(aw_here) - WriteBits'(b_here);
      end
    end

    // The channel's own books against the ports
    assign read_book  = reads_q[c] + ReadBits'(ar_wait) + ReadBits'(beat_held);
    assign write_book = writes_q[c] + WriteBits'(aw_wait);

    // Check the channels that carry traffic
    if (c < ActiveChannels && (Group == 0 || Group == GroupWriteBook)) begin : g_write_book
      assert property (@(posedge clk_i) !rst_ni || u_dut.chan_writes_q[c] == write_book);
    end
    if (c < ActiveChannels && (Group == 0 || Group == GroupReadBook)) begin : g_read_book
      assert property (@(posedge clk_i) !rst_ni || u_dut.u_rx.list_count_q[c] == read_book);
    end

    // An idle channel has nothing in flight
    if (c < ActiveChannels && (Group == 0 || Group == GroupIdle)) begin : g_idle
      assert property (@(posedge clk_i) !rst_ni || busy[c] ||
          (reads_q[c] == '0 && writes_q[c] == '0 && !ar_wait && !aw_wait && !beat_held));
    end

    // Count bursts handed over after an error response or an abort
    assign stop_event = (r_fire && axi_rsp_i.r.id == ChanBits'(c) && axi_rsp_i.r.resp[1]) ||
                        (b_here && axi_rsp_i.b.resp[1]) || u_dut.g_chan[c].u_chan.abort;
    assign stop_events[c] = stop_event;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stopped_q[c]    <= 1'b0;
        after_stop_q[c] <= '0;
      end else if (!busy[c]) begin
        stopped_q[c]    <= 1'b0;
        after_stop_q[c] <= '0;
      end else begin
        if (stop_event) stopped_q[c] <= 1'b1;
        if (stopped_q[c] && (ar_here || aw_here) && after_stop_q[c] != 2'd3) begin
          after_stop_q[c] <= after_stop_q[c] + 2'd1;
        end
      end
    end

    if (c < ActiveChannels && (Group == 0 || Group == GroupStop)) begin : g_stop
      assert property (@(posedge clk_i) !rst_ni || after_stop_q[c] <= 2'(MaxAfterStop));
    end

`ifdef GJ_SVA
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.chan_writes_q[c] == write_book);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.u_rx.list_count_q[c] == read_book);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !busy[c] |-> reads_q[c] == '0 && writes_q[c] == '0 && !ar_wait && !aw_wait && !beat_held);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stopped_q[c] && after_stop_q[c] == 2'(MaxAfterStop) |-> !(ar_here || aw_here));
`endif
  end

  // Bursts in flight within the specification's limits
  if (Group == 0 || Group == GroupLimits) begin : g_limits
    assert property (@(posedge clk_i) !rst_ni || reads_total <= TotalBits'(DmaMaxReads));
    assert property (@(posedge clk_i) !rst_ni || writes_total <= TotalBits'(DmaMaxWrites));
  end

  // Corners the proof must reach
  cover property (@(posedge clk_i) rst_ni && reads_total == TotalBits'(4));
  cover property (@(posedge clk_i) rst_ni && writes_total == TotalBits'(2));
  cover property (@(posedge clk_i) rst_ni && stopped_q[0] && writes_q[0] != '0);
  cover property (@(posedge clk_i) rst_ni && stopped_q[1] && reads_q[1] != '0);

`ifdef GJ_SVA
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reads_total <= TotalBits'(DmaMaxReads) && writes_total <= TotalBits'(DmaMaxWrites));
`endif

endmodule
