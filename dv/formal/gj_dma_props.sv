// DMA burst properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */
// Data paths and events are not checked, and the model views serve the testbench.
/* verilator lint_off UNUSEDSIGNAL */

// Assert a fact in its own layer and assume it in the later ones
// The proof checks facts on the current cycle's values, so that induction needs one step less.
// A layer can be split into parts. A task that proves one part assumes the layer's other
// facts only on the previous cycle, which keeps the step sound: together the parts show
// that all facts of one cycle imply all facts of the next.
`ifdef FORMAL
`define GJ_DMA_PART(layer, part, fact) \
  if (Proof == 0 || (Proof == (layer) && (Part == 0 || Part == (part)))) begin \
    always_comb if (rst_ni) assert (fact); \
  end else if (Proof == (layer)) begin \
    logic held_q; \
    always_ff @(posedge clk_i) held_q <= !rst_ni || (fact); \
    always_comb assume (held_q); \
  end else if (Proof > (layer)) begin \
    always_comb if (rst_ni) assume (fact); \
  end
`else
`define GJ_DMA_PART(layer, part, fact) \
  if (Proof == 0 || Proof == (layer)) begin \
    assert property (@(posedge clk_i) !rst_ni || (fact)); \
  end
`endif
`define GJ_DMA_FACT(layer, fact) `GJ_DMA_PART(layer, 1, fact)

module gj_dma_props
  import gj_pkg::*;
#(
    parameter int unsigned ActiveChannels = 2,
    parameter int unsigned DataBits = 256,
    parameter int unsigned Proof = 0,
    parameter int unsigned Part = 0,
    localparam gj_cfg_t Cfg = '{
        threads: 2,
        vec_bits: DataBits,
        dmem_bytes: GjSmallCfg.dmem_bytes,
        axi_data_bits: DataBits
    }
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           ar_ready_i,
    input logic                           aw_ready_i,
    input logic                           w_ready_i,
    input logic                           r_valid_i,
    input logic           [DmaIdBits-1:0] r_id_i,
    input logic           [ DataBits-1:0] r_data_i,
    input logic           [          1:0] r_resp_i,
    input logic                           r_last_i,
    input logic                           b_valid_i,
    input logic           [DmaIdBits-1:0] b_id_i,
    input logic           [          1:0] b_resp_i,
    input gj_regbus_req_t                 reg_req_i,
    input gj_crw_t                        crw_i,
    input logic           [ NumBanks-1:0] wr_gnt_i,
    input logic           [ NumBanks-1:0] rd_gnt_i,
    input logic                           rd_valid_i,
    input logic           [ DataBits-1:0] rd_data_i
);

  localparam int unsigned ReadBits = $clog2(DmaMaxReads) + 1;
  localparam int unsigned WriteBits = $clog2(DmaMaxWrites) + 1;
  localparam int unsigned ChanBits = $clog2(DmaChannels);
  localparam int unsigned TotalBits = 8;
  localparam int unsigned MaxAfterStop = 2;
  localparam int unsigned Slots = DmaMaxReads;
  localparam int unsigned SlotBits = $clog2(Slots);

  // Fact layers, proved in order with the earlier layers assumed (Proof 0 checks all)
  localparam int unsigned LayerWalker = 1;
  localparam int unsigned LayerWrites = 2;
  localparam int unsigned LayerSlots = 3;
  localparam int unsigned LayerReads = 4;
  localparam int unsigned LayerLimits = 5;
  localparam int unsigned LayerChannels = 6;

  // Channel states in the channel's own encoding
  localparam logic [2:0] StateSum = 3'd2;
  localparam logic [2:0] StateLimit = 3'd3;
  localparam logic [2:0] StateRun = 3'd4;
  localparam logic [2:0] StateDrain = 3'd5;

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
    logic      aw_ready;
    logic      w_ready;
    gj_dma_b_t b;
    logic      b_valid;
    logic      ar_ready;
    r_t        r;
    logic      r_valid;
  } axi_rsp_t;

  axi_req_t                                               axi_req;
  axi_rsp_t                                               axi_rsp_i;
  gj_regbus_rsp_t                                         reg_rsp;
  gj_region_t     [     Cfg.threads-1:0][ NumRegions-1:0] regions;
  gj_bank_req_t   [        NumBanks-1:0]                  wr_req;
  logic           [        NumBanks-1:0][ DataBits/8-1:0] wr_mask;
  logic           [        NumBanks-1:0][   DataBits-1:0] wr_data;
  logic           [$clog2(NumBanks)-1:0]                  wr_oldest;
  gj_bank_req_t   [        NumBanks-1:0]                  rd_req;
  logic           [$clog2(NumBanks)-1:0]                  rd_oldest;
  logic           [        NumBanks-1:0]                  wr_held;
  logic           [        NumBanks-1:0]                  rd_held;
  logic           [     Cfg.threads-1:0][DmaChannels-1:0] evt;
  logic           [                 1:0]                  beat;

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
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp_i),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp),
      .crw_i      (crw_i),
      .regions_i  (regions),
      .wr_req_o   (wr_req),
      .wr_mask_o  (wr_mask),
      .wr_data_o  (wr_data),
      .wr_oldest_o(wr_oldest),
      .wr_gnt_i   (wr_gnt_i),
      .rd_req_o   (rd_req),
      .rd_oldest_o(rd_oldest),
      .rd_gnt_i   (rd_gnt_i),
      .rd_valid_i (rd_valid_i),
      .rd_data_i  (rd_data_i),
      .evt_o      (evt),
      .beat_o     (beat)
  );

  // Open every region to every thread, so that no protection stop occurs in these proofs
  always_comb begin
    regions = '0;
    for (int t = 0; t < Cfg.threads; t++) begin
      regions[t][0].enable = 1'b1;
      regions[t][0].read   = 1'b1;
      regions[t][0].write  = 1'b1;
      regions[t][0].limit  = '1;
    end
  end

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

  // Bursts in flight per channel and per write ID, counted from the ports
  logic [ DmaChannels-1:0][ ReadBits-1:0] reads_q;
  logic [ DmaChannels-1:0][WriteBits-1:0] writes_q;
  logic [DmaMaxWrites-1:0][WriteBits-1:0] slot_writes_q;
  logic [    ChanBits-1:0]                aw_chan;
  logic [    ChanBits-1:0]                b_chan;

  // A write ID names a slot, and the DMA's slot table gives its channel
  assign aw_chan = u_dut.write_chan_q[axi_req.aw.id];
  assign b_chan  = u_dut.write_chan_q[axi_rsp_i.b.id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_writes_q <= '0;
    end else begin
      for (int s = 0; s < DmaMaxWrites; s++) begin
        slot_writes_q[s] <= slot_writes_q[s] +
            WriteBits'(aw_fire && axi_req.aw.id == DmaIdBits'(s)) -
            WriteBits'(b_fire && axi_rsp_i.b.id == DmaIdBits'(s));
      end
    end
  end
  logic [TotalBits-1:0] reads_total;
  logic [TotalBits-1:0] writes_total;

  always_comb begin
    reads_total  = '0;
    writes_total = '0;
    for (int c = 0; c < DmaChannels; c++) begin
      reads_total += TotalBits'(reads_q[c]);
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

  // The bank streams are granted at most one held line each per cycle
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      wr_held[b] = wr_req[b].valid;
      rd_held[b] = rd_req[b].valid;
    end
  end

  assume property (@(posedge clk_i) !rst_ni || (wr_gnt_i & (wr_gnt_i - 1'b1)) == '0);
  assume property (@(posedge clk_i) !rst_ni || (rd_gnt_i & (rd_gnt_i - 1'b1)) == '0);
  assume property (@(posedge clk_i) !rst_ni || (wr_gnt_i & ~wr_held) == '0);
  assume property (@(posedge clk_i) !rst_ni || (rd_gnt_i & ~rd_held) == '0);

  // The DMA registers the control register write, which keeps the same rules
  logic crw_kept;

  assign crw_kept = !u_dut.crw_q.valid || u_dut.crw_q.crn[7:6] != CrDmaBase[7:6] ||
      (32'(u_dut.crw_q.crn[5:3]) < ActiveChannels &&
       (u_dut.crw_q.crn[2:0] != 3'd0 || u_dut.crw_q.data[15:8] == '0));

  `GJ_DMA_FACT(LayerWalker, crw_kept)

  // The subordinate answers only bursts it holds
  assume property (@(posedge clk_i) !rst_ni || !axi_rsp_i.r_valid || reads_q[axi_rsp_i.r.id] != '0);
  assume property (@(posedge clk_i) !rst_ni || !axi_rsp_i.b_valid ||
      slot_writes_q[axi_rsp_i.b.id] != '0);

  // Number every read slot in its channel's issue order, and count the pops per channel, so
  // that a slot's place in its list is its number less the channel's pops
  logic                                 pop;
  logic [   ChanBits-1:0]               pop_chan;
  logic [      Slots-1:0]               slot_busy;
  logic [      Slots-1:0][SlotBits-1:0] slot_next;
  logic [DmaChannels-1:0][  SlotBits:0] list_count;
  logic [  TotalBits-1:0]               listed_total;
  logic [  TotalBits-1:0]               slots_held;
  logic [      Slots-1:0][ChanBits-1:0] slot_channel_q;
  logic [      Slots-1:0][SlotBits-1:0] slot_order_q;
  logic [DmaChannels-1:0][SlotBits-1:0] head_order_q;

  assign pop        = u_dut.u_rx.beat_advance && u_dut.u_rx.beat_end;
  assign pop_chan   = u_dut.u_rx.beat_id_q;
  assign slot_busy  = u_dut.u_rx.slot_busy_q;
  assign slot_next  = u_dut.u_rx.slot_next_q;
  assign list_count = u_dut.u_rx.list_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) head_order_q <= '0;
    else if (pop) head_order_q[pop_chan] <= head_order_q[pop_chan] + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (u_dut.ar_take) begin
      slot_channel_q[u_dut.u_rx.free_slot] <= u_dut.ar_pick;
      slot_order_q[u_dut.u_rx.free_slot]   <= head_order_q[u_dut.ar_pick] +
                                               SlotBits'(list_count[u_dut.ar_pick]);
    end
  end

  always_comb begin
    listed_total = '0;
    slots_held   = '0;
    for (int c = 0; c < DmaChannels; c++) listed_total += TotalBits'(list_count[c]);
    for (int s = 0; s < Slots; s++) slots_held += TotalBits'(slot_busy[s]);
  end

  logic [DmaChannels-1:0]      busy;
  logic [DmaChannels-1:0]      stop_events;
  logic [DmaChannels-1:0]      stopped_q;
  logic [DmaChannels-1:0][1:0] after_stop_q;

  for (genvar c = 0; c < DmaChannels; c++) begin : g_chan
    logic               ar_here;
    logic               aw_here;
    logic               ar_wait;
    logic               aw_wait;
    logic               r_here;
    logic               b_here;
    logic               beat_held;
    logic               stop_event;
    logic [ ReadBits:0] read_book;
    logic [WriteBits:0] write_book;
    logic               write_retired;
    logic               read_retired;
    logic               nothing_left;
    logic               stop_kept;

    assign ar_here = ar_fire && axi_req.ar.id == ChanBits'(c);
    assign aw_here = aw_fire && aw_chan == ChanBits'(c);
    assign ar_wait = axi_req.ar_valid && axi_req.ar.id == ChanBits'(c);
    assign aw_wait = axi_req.aw_valid && aw_chan == ChanBits'(c);
    assign r_here = r_end && axi_rsp_i.r.id == ChanBits'(c);
    assign b_here = b_fire && b_chan == ChanBits'(c);
    assign busy[c] = u_dut.chan_busy[c];

    // A last beat taken but not yet retired by the DMA
    assign beat_held = u_dut.u_rx.beat_valid_q && u_dut.u_rx.beat_last_q &&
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

    // Every burst retires exactly once, as the channel's own books show against the ports
    // The sums carry one bit more than the counts, so that a wrapped count cannot match.
    assign read_book     = (ReadBits + 1)'(reads_q[c]) + (ReadBits + 1)'(ar_wait) +
                           (ReadBits + 1)'(beat_held);
    assign write_book = (WriteBits + 1)'(writes_q[c]) + (WriteBits + 1)'(aw_wait);
    assign write_retired = (WriteBits + 1)'(u_dut.chan_writes_q[c]) == write_book;
    assign read_retired = (ReadBits + 1)'(list_count[c]) == read_book;

    // An idle channel has nothing in flight
    assign nothing_left = busy[c] ||
        (reads_q[c] == '0 && writes_q[c] == '0 && !ar_wait && !aw_wait && !beat_held);

    // At most two bursts accepted after a stop
    assign stop_kept = after_stop_q[c] <= 2'(MaxAfterStop);

    `GJ_DMA_FACT(LayerWrites, write_retired)
    `GJ_DMA_FACT(LayerReads, read_retired)
    `GJ_DMA_FACT(LayerChannels, nothing_left)
    `GJ_DMA_FACT(LayerChannels, stop_kept)

`ifdef GJ_SVA
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_retired);
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_retired);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !busy[c] |-> reads_q[c] == '0 && writes_q[c] == '0 && !ar_wait && !aw_wait && !beat_held);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stopped_q[c] && after_stop_q[c] == 2'(MaxAfterStop) |-> !(ar_here || aw_here));
`endif
  end

  // Bursts in flight within the specification's limits
  logic reads_limited;
  logic writes_limited;
  logic writes_summed;
  logic [TotalBits-1:0] chan_writes_total;

  always_comb begin
    chan_writes_total = '0;
    for (int c = 0; c < DmaChannels; c++) chan_writes_total += TotalBits'(u_dut.chan_writes_q[c]);
  end

  assign reads_limited = reads_total <= TotalBits'(DmaMaxReads);
  assign writes_limited = writes_total <= TotalBits'(DmaMaxWrites);
  assign writes_summed  = chan_writes_total == TotalBits'(u_dut.writes_q) &&
                          TotalBits'(u_dut.writes_q) <= TotalBits'(DmaMaxWrites);

  // Each write slot holds at most one burst, busy from its AW until its B response, and every
  // channel counts exactly the busy slots that name it
  for (genvar w = 0; w < DmaMaxWrites; w++) begin : g_write_slot
    logic aw_here;
    logic slot_sane;

    assign aw_here = axi_req.aw_valid && axi_req.aw.id == DmaIdBits'(w);
    assign slot_sane = slot_writes_q[w] <= WriteBits'(1) && !(slot_writes_q[w] != '0 && aw_here) &&
        u_dut.write_busy_q[w] == (slot_writes_q[w] != '0 || aw_here);

    `GJ_DMA_FACT(LayerWrites, slot_sane)
  end

  for (genvar c = 0; c < DmaChannels; c++) begin : g_write_chan
    logic [WriteBits:0] slots_named;
    logic               slots_counted;

    always_comb begin
      slots_named = '0;
      for (int w = 0; w < DmaMaxWrites; w++) begin
        slots_named += (WriteBits + 1)'(u_dut.write_busy_q[w] &&
                                        u_dut.write_chan_q[w] == ChanBits'(c));
      end
    end

    assign slots_counted = (WriteBits + 1)'(u_dut.chan_writes_q[c]) == slots_named;

    `GJ_DMA_FACT(LayerWrites, slots_counted)
  end

  `GJ_DMA_FACT(LayerLimits, reads_limited)
  `GJ_DMA_FACT(LayerWrites, writes_limited)
  `GJ_DMA_FACT(LayerWrites, writes_summed)

`ifdef GJ_SVA
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_limited && writes_limited);
`endif

  // Invariants that let induction close
  // Every busy slot holds a one-beat burst, sits at a place below its list's length and,
  // unless it is the tail, links to the slot one place further.
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    logic [ChanBits-1:0] channel;
    logic [  SlotBits:0] place;
    logic [SlotBits-1:0] next;
    logic                one_beat;
    logic                place_held;
    logic                linked;

    assign channel    = slot_channel_q[s];
    assign place      = (SlotBits + 1)'(SlotBits'(slot_order_q[s] - head_order_q[channel]));
    assign next       = slot_next[s];
    assign one_beat   = !slot_busy[s] || u_dut.u_rx.slot_len_q[s] == '0;
    assign place_held = !slot_busy[s] || place < list_count[channel];
    assign linked     = slot_busy[s] && place + 1'b1 < list_count[channel];

    `GJ_DMA_FACT(LayerSlots, one_beat)
    `GJ_DMA_PART(LayerReads, 4, place_held)

    // Check each possible successor on its own, which the solver handles far faster than a
    // lookup through the next pointer.
    for (genvar t = 0; t < Slots; t++) begin : g_other
      logic next_held;
      logic apart;

      assign next_held = !linked || next != SlotBits'(t) ||
          (slot_busy[t] && slot_channel_q[t] == channel &&
           slot_order_q[t] == slot_order_q[s] + 1'b1);
      assign apart = t <= s || !slot_busy[s] || !slot_busy[t] || slot_channel_q[t] != channel ||
                     slot_order_q[t] != slot_order_q[s];

      `GJ_DMA_PART(LayerReads, s < Slots / 2 ? 2 : 3, next_held)
      `GJ_DMA_PART(LayerReads, 4, apart)
    end
  end

  // The beat stage holds only last beats, and nothing in the cycle after reset
  logic beat_sane;

  assign beat_sane = !u_dut.u_rx.beat_valid_q || (u_dut.u_rx.beat_last_q && u_dut.enable_q);

  `GJ_DMA_FACT(LayerSlots, beat_sane)

  // Every listed burst holds a slot
  logic slots_listed;

  assign slots_listed = listed_total == slots_held;

  `GJ_DMA_FACT(LayerReads, slots_listed)

  // Each list's head and tail, the channel's walker, its direction and its stop window
  for (genvar c = 0; c < DmaChannels; c++) begin : g_chan_fact
    logic [SlotBits-1:0] head;
    logic [SlotBits-1:0] tail;
    logic [         2:0] state;
    logic [        15:0] row_len;
    logic [        15:0] row_left;
    logic [         2:0] stop_load;
    logic                list_sane;
    logic                walker_sane;
    logic                active;
    logic                quiet;
    logic                direction_kept;
    logic                stop_window;

    assign head = u_dut.u_rx.list_head_q[c];
    assign tail = u_dut.u_rx.list_tail_q[c];
    assign list_sane = u_dut.u_rx.beat_index_q[c] == '0 && (list_count[c] == '0 ||
        (c < ActiveChannels &&
         slot_busy[head] && slot_channel_q[head] == ChanBits'(c) &&
         slot_order_q[head] == head_order_q[c] &&
         slot_busy[tail] && slot_channel_q[tail] == ChanBits'(c) &&
         slot_order_q[tail] == head_order_q[c] + SlotBits'(list_count[c] - 1'b1)));

    // The walker offers one-beat bursts of at least one byte
    assign state = u_dut.g_chan[c].u_chan.state_q;
    assign row_len = u_dut.g_chan[c].u_chan.row_len_q;
    assign row_left = u_dut.g_chan[c].u_chan.row_left_q;
    assign walker_sane = state <= StateDrain &&
        (!busy[c] || u_dut.g_chan[c].u_chan.max_len_q == '0) &&
        (!u_dut.offer_valid[c] ||
         (u_dut.offer_len[c] == '0 && (state == StateRun || state == StateDrain))) &&
        (state != StateSum || row_left == row_len) &&
        (state != StateLimit || row_left == row_len) &&
        (state != StateRun || (row_len != '0 && row_left != '0));
    assign active = c < ActiveChannels || !busy[c];

    // A channel before its run holds no slot, no write count and no offer
    assign quiet = state >= StateRun ||
        (list_count[c] == '0 && u_dut.chan_writes_q[c] == '0 && !u_dut.offer_valid[c]);

    // A burst waiting on AR or AW belongs to a channel of that direction
    assign direction_kept = !(g_chan[c].ar_wait && u_dut.chan_out[c]) &&
                            !(g_chan[c].aw_wait && !u_dut.chan_out[c]);

    // After a stop the bursts accepted, waiting or offered stay within the limit
    assign stop_load = 3'(after_stop_q[c]) + 3'(g_chan[c].ar_wait) + 3'(g_chan[c].aw_wait) +
                       3'(u_dut.offer_valid[c]);
    assign stop_window = (stopped_q[c] || after_stop_q[c] == '0) &&
        (!stopped_q[c] || !busy[c] ||
         (u_dut.g_chan[c].u_chan.stop && stop_load <= 3'(MaxAfterStop)));

    `GJ_DMA_FACT(LayerWalker, walker_sane)
    `GJ_DMA_FACT(LayerWalker, active)
    `GJ_DMA_FACT(LayerReads, list_sane)
    `GJ_DMA_FACT(LayerChannels, quiet)
    `GJ_DMA_FACT(LayerChannels, direction_kept)
    `GJ_DMA_FACT(LayerChannels, stop_window)
  end

  // Corners the proof must reach
  cover property (@(posedge clk_i) rst_ni && reads_total == TotalBits'(4));
  cover property (@(posedge clk_i) rst_ni && writes_total == TotalBits'(2));
  cover property (@(posedge clk_i) rst_ni && stopped_q[0] && writes_q[0] != '0);
  cover property (@(posedge clk_i) rst_ni && stopped_q[1] && reads_q[1] != '0);

endmodule

`undef GJ_DMA_FACT
`undef GJ_DMA_PART
