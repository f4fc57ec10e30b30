// DMA engine

module gj_dma
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type axi_req_t = gj_dma_req_large_t,
    parameter type axi_rsp_t = gj_dma_rsp_large_t
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    output axi_req_t                                                  axi_req_o,
    input  axi_rsp_t                                                  axi_rsp_i,
    input  gj_regbus_req_t                                            reg_req_i,
    output gj_regbus_rsp_t                                            reg_rsp_o,
    input  gj_crw_t                                                   crw_i,
    input  gj_region_t     [     Cfg.threads-1:0][    NumRegions-1:0] regions_i,
    output gj_bank_req_t   [        NumBanks-1:0]                     wr_req_o,
    output logic           [        NumBanks-1:0][Cfg.vec_bits/8-1:0] wr_mask_o,
    output logic           [        NumBanks-1:0][  Cfg.vec_bits-1:0] wr_data_o,
    output logic           [$clog2(NumBanks)-1:0]                     wr_oldest_o,
    input  logic           [        NumBanks-1:0]                     wr_gnt_i,
    output gj_bank_req_t   [        NumBanks-1:0]                     rd_req_o,
    output logic           [$clog2(NumBanks)-1:0]                     rd_oldest_o,
    input  logic           [        NumBanks-1:0]                     rd_gnt_i,
    input  logic                                                      rd_valid_i,
    input  logic           [    Cfg.vec_bits-1:0]                     rd_data_i,
    output logic           [     Cfg.threads-1:0][   DmaChannels-1:0] evt_o,
    output logic           [                 1:0]                     beat_o
);

  localparam int unsigned DataBits = Cfg.axi_data_bits;
  localparam int unsigned BeatBytes = DataBits / 8;
  localparam int unsigned WordBits = $clog2(DataBits / 32);
  localparam int unsigned ChanBits = $clog2(DmaChannels);
  localparam int unsigned WriteSlots = DmaMaxWrites;
  localparam int unsigned WriteSlotBits = $clog2(WriteSlots);
  localparam int unsigned LineOffBits = $clog2(Cfg.vec_bits / 8);

  typedef logic [WordBits-1:0] word_idx_t;

  logic                                                              enable_q;

  // Register access
  logic                                                              reg_hit;
  logic       [          ChanBits-1:0]                               reg_chan;
  logic       [                   2:0]                               reg_idx;
  logic                                                              err_hit;
  logic       [          ChanBits-1:0]                               err_chan;
  logic       [                   1:0]                               err_idx;
  logic       [                   3:0][                  31:0]       err_row;
  gj_crw_t                                                           crw_q;
  logic                                                              crw_hit;
  logic       [          ChanBits-1:0]                               crw_chan;
  logic       [                   2:0]                               crw_idx;

  // Channels
  logic       [       DmaChannels-1:0][                   7:0][31:0] chan_regs;
  logic       [       DmaChannels-1:0]                               chan_busy;
  logic       [       DmaChannels-1:0]                               chan_out;
  logic       [       DmaChannels-1:0]                               offer_valid;
  logic       [       DmaChannels-1:0][       DmaAddrBits-1:0]       offer_addr;
  logic       [       DmaChannels-1:0][                   7:0]       offer_len;
  logic       [       DmaChannels-1:0][          LineBits-1:0]       offer_line;
  logic       [       DmaChannels-1:0][          LineBits-1:0]       offer_first;
  logic       [       DmaChannels-1:0][                   8:0]       offer_lines;
  word_idx_t  [       DmaChannels-1:0]                               offer_rot;
  word_idx_t  [       DmaChannels-1:0]                               offer_head;
  word_idx_t  [       DmaChannels-1:0]                               offer_tail;
  logic       [       DmaChannels-1:0]                               offer_pre;
  logic       [       DmaChannels-1:0]                               offer_take;
  logic       [       DmaChannels-1:0]                               chan_error;
  logic       [       DmaChannels-1:0]                               chan_record;
  logic       [       DmaChannels-1:0][                   2:0]       chan_error_cause;
  logic       [       DmaChannels-1:0][       DmaAddrBits-1:0]       chan_error_addr;
  logic       [       DmaChannels-1:0][                   2:0][31:0] chan_error_regs;
  logic       [       DmaChannels-1:0]                               chan_start;
  logic       [       DmaChannels-1:0]                               chan_checked;
  logic       [       DmaChannels-1:0][        ThreadBits-1:0]       chan_thread;
  logic       [       DmaChannels-1:0]                               chan_idle;
  logic       [       DmaChannels-1:0]                               chan_evt;
  logic       [       DmaChannels-1:0][        ThreadBits-1:0]       chan_evt_thread;

  // Burst issue
  logic       [          ChanBits-1:0]                               ar_ptr_q;
  logic       [          ChanBits-1:0]                               aw_ptr_q;
  logic                                                              ar_pick_valid;
  logic       [          ChanBits-1:0]                               ar_pick;
  logic                                                              aw_pick_valid;
  logic       [          ChanBits-1:0]                               aw_pick;
  logic                                                              ar_take;
  logic                                                              aw_take;
  logic                                                              ar_valid_q;
  gj_dma_ax_t                                                        ar_q;
  logic                                                              aw_valid_q;
  gj_dma_ax_t                                                        aw_q;
  logic                                                              slot_free;
  logic       [ $clog2(DmaMaxReads):0]                               slots_used;
  logic       [$clog2(DmaMaxWrites):0]                               writes_q;
  logic       [       DmaChannels-1:0][$clog2(DmaMaxWrites):0]       chan_writes_q;
  logic                                                              tx_full;
  logic       [        WriteSlots-1:0]                               write_busy_q;
  logic       [        WriteSlots-1:0][          ChanBits-1:0]       write_chan_q;
  logic       [        WriteSlots-1:0][       DmaAddrBits-1:0]       write_addr_q;
  logic       [     WriteSlotBits-1:0]                               write_free;
  logic       [     WriteSlotBits-1:0]                               b_slot;
  logic       [          ChanBits-1:0]                               b_chan;

  // AXI data channels
  logic                                                              r_ready;
  logic                                                              w_valid;
  logic       [          DataBits-1:0]                               w_data;
  logic       [         BeatBytes-1:0]                               w_strb;
  logic                                                              w_last;
  logic                                                              b_fire;
  logic                                                              b_error;
  logic       [       DmaChannels-1:0]                               rx_error;
  logic       [       DmaChannels-1:0]                               rx_idle;
  logic       [       DmaChannels-1:0]                               tx_idle;
  logic       [       DmaAddrBits-1:0]                               rx_error_addr;
  logic                                                              rx_prot;
  logic       [          ChanBits-1:0]                               rx_prot_chan;
  logic       [          LineBits-1:0]                               rx_prot_line;
  logic                                                              tx_prot;
  logic                                                              r_error;
  logic       [          ChanBits-1:0]                               r_error_chan;
  logic                                                              r_record_q;
  logic       [          ChanBits-1:0]                               r_record_chan_q;
  logic                                                              r_record_decode_q;
  logic       [       DmaAddrBits-1:0]                               r_record_addr_q;
  logic                                                              b_record_q;
  logic       [          ChanBits-1:0]                               b_record_chan_q;
  logic                                                              b_record_decode_q;
  logic       [       DmaAddrBits-1:0]                               b_record_addr_q;
  logic                                                              rx_record_q;
  logic       [          ChanBits-1:0]                               rx_record_chan_q;
  logic       [          LineBits-1:0]                               rx_record_line_q;
  logic                                                              tx_record_q;
  logic       [          ChanBits-1:0]                               tx_record_chan_q;
  logic       [          LineBits-1:0]                               tx_record_line_q;
  logic       [          ChanBits-1:0]                               tx_prot_chan;
  logic       [          LineBits-1:0]                               tx_prot_line;

  // Hold every ready low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Register a control register write at the boundary, because the control unit's register
  // drives every unit that takes these writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) crw_q <= '0;
    else crw_q <= crw_i;
  end

  // Decode register accesses
  assign reg_hit = reg_req_i.valid && reg_req_i.addr[11:8] == 4'h0;
  assign reg_chan = reg_req_i.addr[7:5];
  assign reg_idx = reg_req_i.addr[4:2];
  assign crw_hit = crw_q.valid && crw_q.crn[7:6] == CrDmaBase[7:6];
  assign crw_chan = crw_q.crn[5:3];
  assign crw_idx = crw_q.crn[2:0];
  assign err_hit  = reg_req_i.valid && reg_req_i.addr[11:7] == 5'b00010 &&
      reg_req_i.addr[3:2] != 2'd3;
  assign err_chan = reg_req_i.addr[6:4];
  assign err_idx = reg_req_i.addr[3:2];

  // Pad the error row to the index's four values, so that no read passes the array
  assign err_row = {32'h0, chan_error_regs[err_chan]};

  // Refuse writes to the status and error registers and to a busy channel's descriptor
  always_comb begin
    reg_rsp_o.rdata = '0;
    reg_rsp_o.error = 1'b0;
    if (reg_req_i.valid && !reg_hit && !err_hit) begin
      reg_rsp_o.error = 1'b1;
    end else if (err_hit) begin
      reg_rsp_o.rdata = err_row[err_idx];
      reg_rsp_o.error = reg_req_i.write;
    end else if (reg_hit) begin
      reg_rsp_o.rdata = chan_regs[reg_chan][reg_idx];
      if (reg_req_i.write) begin
        reg_rsp_o.error = reg_idx == 3'd1 || (reg_idx != 3'd0 && chan_busy[reg_chan]);
      end
    end
  end

  // Channels
  for (genvar c = 0; c < DmaChannels; c++) begin : g_chan
    gj_dma_chan #(
        .Cfg(Cfg)
    ) u_chan (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .wr_en_i      (reg_hit && reg_req_i.write && reg_chan == ChanBits'(c)),
        .wr_idx_i     (reg_idx),
        .wr_data_i    (reg_req_i.wdata),
        .move_en_i    (crw_hit && crw_chan == ChanBits'(c)),
        .move_idx_i   (crw_idx),
        .move_data_i  (crw_q.data),
        .move_thread_i(crw_q.thread),
        .regs_o       (chan_regs[c]),
        .busy_o       (chan_busy[c]),
        .outbound_o   (chan_out[c]),
        .offer_valid_o(offer_valid[c]),
        .offer_addr_o (offer_addr[c]),
        .offer_len_o  (offer_len[c]),
        .offer_line_o (offer_line[c]),
        .offer_first_o(offer_first[c]),
        .offer_lines_o(offer_lines[c]),
        .offer_rot_o  (offer_rot[c]),
        .offer_head_o (offer_head[c]),
        .offer_tail_o (offer_tail[c]),
        .offer_pre_o  (offer_pre[c]),
        .offer_take_i (offer_take[c]),
        .error_i      (chan_error[c]),
        .record_i     (chan_record[c]),
        .error_cause_i(chan_error_cause[c]),
        .error_addr_i (chan_error_addr[c]),
        .error_regs_o (chan_error_regs[c]),
        .start_o      (chan_start[c]),
        .checked_o    (chan_checked[c]),
        .thread_o     (chan_thread[c]),
        .idle_i       (chan_idle[c]),
        .evt_o        (chan_evt[c]),
        .evt_thread_o (chan_evt_thread[c])
    );
  end

  // Pick the next channel in turn for each direction
  always_comb begin
    ar_pick_valid = 1'b0;
    ar_pick = '0;
    aw_pick_valid = 1'b0;
    aw_pick = '0;
    for (int i = DmaChannels - 1; i >= 0; i--) begin
      if (offer_valid[ar_ptr_q+ChanBits'(i)] && !chan_out[ar_ptr_q+ChanBits'(i)]) begin
        ar_pick_valid = 1'b1;
        ar_pick = ar_ptr_q + ChanBits'(i);
      end
      if (offer_valid[aw_ptr_q+ChanBits'(i)] && chan_out[aw_ptr_q+ChanBits'(i)]) begin
        aw_pick_valid = 1'b1;
        aw_pick = aw_ptr_q + ChanBits'(i);
      end
    end
  end

  // Take a new request only into an empty address register. The ready of the bus arrives
  // late and would otherwise reach the channel state through the pick, at the cost of one
  // idle cycle between requests of a direction.
  assign ar_take = ar_pick_valid && slot_free && !ar_valid_q;
  assign aw_take = aw_pick_valid && !(&write_busy_q) && !tx_full && !aw_valid_q;

  // Pick the lowest free write slot, whose number is the AWID
  always_comb begin
    write_free = '0;
    for (int i = WriteSlots - 1; i >= 0; i--) begin
      if (!write_busy_q[i]) write_free = WriteSlotBits'(i);
    end
  end

  always_comb begin
    offer_take = '0;
    if (ar_take) offer_take[ar_pick] = 1'b1;
    if (aw_take) offer_take[aw_pick] = 1'b1;
  end

  // Address channels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      ar_ptr_q   <= '0;
      aw_ptr_q   <= '0;
    end else begin
      if (axi_rsp_i.ar_ready) ar_valid_q <= 1'b0;
      if (axi_rsp_i.aw_ready) aw_valid_q <= 1'b0;
      if (ar_take) begin
        ar_valid_q <= 1'b1;
        ar_ptr_q   <= ar_pick + 1'b1;
      end
      if (aw_take) begin
        aw_valid_q <= 1'b1;
        aw_ptr_q   <= aw_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_q.id    <= ar_pick;
      ar_q.addr  <= offer_addr[ar_pick];
      ar_q.len   <= offer_len[ar_pick];
      ar_q.size  <= 3'($clog2(BeatBytes));
      ar_q.burst <= AxiIncr;
    end
    if (aw_take) begin
      aw_q.id    <= DmaIdBits'(write_free);
      aw_q.addr  <= offer_addr[aw_pick];
      aw_q.len   <= offer_len[aw_pick];
      aw_q.size  <= 3'($clog2(BeatBytes));
      aw_q.burst <= AxiIncr;
    end
  end

  // Write responses, completing their slot in any order
  assign b_fire  = axi_rsp_i.b_valid && enable_q;
  assign b_error = axi_rsp_i.b.resp != AxiOkay;
  assign b_slot  = WriteSlotBits'(axi_rsp_i.b.id);
  assign b_chan  = write_chan_q[b_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q <= '0;
    end else begin
      if (b_fire) write_busy_q[b_slot] <= 1'b0;
      if (aw_take) write_busy_q[write_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      write_chan_q[write_free] <= aw_pick;
      write_addr_q[write_free] <= offer_addr[aw_pick];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q      <= '0;
      chan_writes_q <= '0;
    end else begin
      writes_q <= writes_q + ($clog2(
          DmaMaxWrites
      ) + 1)'(aw_take) - ($clog2(
          DmaMaxWrites
      ) + 1)'(b_fire);
      for (int c = 0; c < DmaChannels; c++) begin
        chan_writes_q[c] <=
            chan_writes_q[c] + ($clog2(DmaMaxWrites) + 1)'(aw_take && aw_pick == ChanBits'(c)) -
            ($clog2(DmaMaxWrites) + 1)'(b_fire && b_chan == ChanBits'(c));
      end
    end
  end

  // Stop a channel in the cycle of its error
  assign r_error = |rx_error;

  always_comb begin
    r_error_chan = '0;
    for (int c = 0; c < DmaChannels; c++) begin
      if (rx_error[c]) r_error_chan = ChanBits'(c);
    end
  end

  always_comb begin
    for (int c = 0; c < DmaChannels; c++) begin
      chan_error[c] = rx_error[c] || (b_fire && b_error && b_chan == ChanBits'(c)) ||
          (rx_prot && rx_prot_chan == ChanBits'(c)) || (tx_prot && tx_prot_chan == ChanBits'(c));
      chan_idle[c] = rx_idle[c] && tx_idle[c] && chan_writes_q[c] == '0;
    end
  end

  // Register the error records, because the responses arrive late in the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_record_q  <= 1'b0;
      b_record_q  <= 1'b0;
      rx_record_q <= 1'b0;
      tx_record_q <= 1'b0;
    end else begin
      r_record_q  <= r_error;
      b_record_q  <= b_fire && b_error;
      rx_record_q <= rx_prot;
      tx_record_q <= tx_prot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_error) begin
      r_record_chan_q   <= r_error_chan;
      r_record_decode_q <= axi_rsp_i.r.resp[0];
      r_record_addr_q   <= rx_error_addr;
    end
    if (b_fire && b_error) begin
      b_record_chan_q   <= b_chan;
      b_record_decode_q <= axi_rsp_i.b.resp[0];
      b_record_addr_q   <= write_addr_q[b_slot];
    end
    if (rx_prot) begin
      rx_record_chan_q <= rx_prot_chan;
      rx_record_line_q <= rx_prot_line;
    end
    if (tx_prot) begin
      tx_record_chan_q <= tx_prot_chan;
      tx_record_line_q <= tx_prot_line;
    end
  end

  // Give each channel its record, the lowest cause first
  always_comb begin
    for (int c = 0; c < DmaChannels; c++) begin
      chan_record[c] = 1'b0;
      chan_error_cause[c] = '0;
      chan_error_addr[c] = '0;
      if (tx_record_q && tx_record_chan_q == ChanBits'(c)) begin
        chan_record[c] = 1'b1;
        chan_error_cause[c] = 3'd5;
        chan_error_addr[c] = DmaAddrBits'({tx_record_line_q, LineOffBits'(0)});
      end
      if (rx_record_q && rx_record_chan_q == ChanBits'(c)) begin
        chan_record[c] = 1'b1;
        chan_error_cause[c] = 3'd6;
        chan_error_addr[c] = DmaAddrBits'({rx_record_line_q, LineOffBits'(0)});
      end
      if (b_record_q && b_record_chan_q == ChanBits'(c)) begin
        chan_record[c] = 1'b1;
        chan_error_cause[c] = b_record_decode_q ? 3'd4 : 3'd3;
        chan_error_addr[c] = b_record_addr_q;
      end
      if (r_record_q && r_record_chan_q == ChanBits'(c)) begin
        chan_record[c] = 1'b1;
        chan_error_cause[c] = r_record_decode_q ? 3'd2 : 3'd1;
        chan_error_addr[c] = r_record_addr_q;
      end
    end
  end

  // Inbound data
  gj_dma_rx #(
      .Cfg(Cfg)
  ) u_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_q),
      .alloc_i     (ar_take),
      .alloc_ch_i  (ar_pick),
      .alloc_line_i(offer_line[ar_pick]),
      .alloc_rot_i (offer_rot[ar_pick]),
      .alloc_head_i(offer_head[ar_pick]),
      .alloc_tail_i(offer_tail[ar_pick]),
      .alloc_len_i (offer_len[ar_pick]),
      .alloc_addr_i(offer_addr[ar_pick]),
      .slot_free_o (slot_free),
      .slots_used_o(slots_used),
      .r_valid_i   (axi_rsp_i.r_valid),
      .r_ready_o   (r_ready),
      .r_id_i      (axi_rsp_i.r.id),
      .r_data_i    (axi_rsp_i.r.data),
      .r_resp_i    (axi_rsp_i.r.resp),
      .r_last_i    (axi_rsp_i.r.last),
      .error_o     (rx_error),
      .error_addr_o(rx_error_addr),
      .idle_o      (rx_idle),
      .start_i     (chan_start),
      .checked_i   (chan_checked),
      .thread_i    (chan_thread),
      .regions_i   (regions_i),
      .prot_o      (rx_prot),
      .prot_chan_o (rx_prot_chan),
      .prot_line_o (rx_prot_line),
      .wr_req_o    (wr_req_o),
      .wr_mask_o   (wr_mask_o),
      .wr_data_o   (wr_data_o),
      .wr_oldest_o (wr_oldest_o),
      .wr_gnt_i    (wr_gnt_i)
  );

  // Outbound data
  gj_dma_tx #(
      .Cfg(Cfg)
  ) u_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (aw_take),
      .push_first_i(offer_first[aw_pick]),
      .push_lines_i(offer_lines[aw_pick]),
      .push_rot_i  (offer_rot[aw_pick]),
      .push_head_i (offer_head[aw_pick]),
      .push_tail_i (offer_tail[aw_pick]),
      .push_len_i  (offer_len[aw_pick]),
      .push_pre_i  (offer_pre[aw_pick]),
      .push_chan_i (aw_pick),
      .full_o      (tx_full),
      .start_i     (chan_start),
      .checked_i   (chan_checked),
      .thread_i    (chan_thread),
      .regions_i   (regions_i),
      .prot_o      (tx_prot),
      .prot_chan_o (tx_prot_chan),
      .prot_line_o (tx_prot_line),
      .idle_o      (tx_idle),
      .rd_req_o    (rd_req_o),
      .rd_oldest_o (rd_oldest_o),
      .rd_gnt_i    (rd_gnt_i),
      .rd_valid_i  (rd_valid_i),
      .rd_data_i   (rd_data_i),
      .w_valid_o   (w_valid),
      .w_ready_i   (axi_rsp_i.w_ready),
      .w_data_o    (w_data),
      .w_strb_o    (w_strb),
      .w_last_o    (w_last)
  );

  // Manager outputs
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar_q;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = enable_q;
  end

  // Events and beat strobes
  always_comb begin
    evt_o = '0;
    for (int c = 0; c < DmaChannels; c++) begin
      for (int t = 0; t < Cfg.threads; t++) begin
        if (chan_evt[c] && chan_evt_thread[c] == ThreadBits'(t)) evt_o[t][c] = 1'b1;
      end
    end
  end

  assign beat_o[0] = axi_rsp_i.r_valid && r_ready;
  assign beat_o[1] = w_valid && axi_rsp_i.w_ready;

`ifndef SYNTHESIS
  initial
    assert (DataBits == $bits(axi_req_o.w.data))
    else $fatal(1, "gj_dma: Cfg.axi_data_bits does not match the AXI request type");

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.r_valid && !axi_req_o.r_ready |=> axi_rsp_i.r_valid && $stable(
      axi_rsp_i.r
  ));
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid && !axi_req_o.b_ready |=> axi_rsp_i.b_valid && $stable(
      axi_rsp_i.b
  ));
  a_reads_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_used <= ($clog2(
      DmaMaxReads
  ) + 1)'(DmaMaxReads));
  a_writes_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q <= ($clog2(
      DmaMaxWrites
  ) + 1)'(DmaMaxWrites));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rsp_i.b_valid && axi_req_o.b_ready |-> write_busy_q[b_slot]);
  a_write_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q == ($clog2(
      DmaMaxWrites
  ) + 1)'($countones(
      write_busy_q
  )));
  a_ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid |-> (axi_req_o.ar.addr[11:0] >> $clog2(
      BeatBytes
  )) + 12'(axi_req_o.ar.len) < 12'(4096 / BeatBytes));
  a_aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> (axi_req_o.aw.addr[11:0] >> $clog2(
      BeatBytes
  )) + 12'(axi_req_o.aw.len) < 12'(4096 / BeatBytes));
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !enable_q |-> !axi_req_o.r_ready && !axi_req_o.b_ready);
`endif

endmodule
