// DMA inbound data path

module gj_dma_rx
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            enable_i,
    input  logic                                                            alloc_i,
    input  logic         [                   DmaIdBits-1:0]                 alloc_ch_i,
    input  logic         [                    LineBits-1:0]                 alloc_line_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                 alloc_rot_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                 alloc_head_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                 alloc_tail_i,
    input  logic         [                             7:0]                 alloc_len_i,
    input  logic         [                 DmaAddrBits-1:0]                 alloc_addr_i,
    output logic                                                            slot_free_o,
    output logic         [           $clog2(DmaMaxReads):0]                 slots_used_o,
    input  logic                                                            r_valid_i,
    output logic                                                            r_ready_o,
    input  logic         [                   DmaIdBits-1:0]                 r_id_i,
    input  logic         [           Cfg.axi_data_bits-1:0]                 r_data_i,
    // EXOKAY is never asked for, so only the error bit of the response is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [                             1:0]                 r_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                            r_last_i,
    output logic         [                 DmaChannels-1:0]                 error_o,
    output logic         [                 DmaAddrBits-1:0]                 error_addr_o,
    output logic         [                 DmaChannels-1:0]                 idle_o,
    input  logic         [                 DmaChannels-1:0]                 start_i,
    input  logic         [                 DmaChannels-1:0]                 checked_i,
    input  logic         [                 DmaChannels-1:0][ThreadBits-1:0] thread_i,
    input  gj_region_t   [                 Cfg.threads-1:0][NumRegions-1:0] regions_i,
    output logic                                                            prot_o,
    output logic         [                   DmaIdBits-1:0]                 prot_chan_o,
    output logic         [                    LineBits-1:0]                 prot_line_o,
    output gj_bank_req_t                                                    wr_req_o,
    output logic         [              Cfg.vec_bits/8-1:0]                 wr_mask_o,
    output logic         [                Cfg.vec_bits-1:0]                 wr_data_o,
    input  logic                                                            wr_gnt_i
);

  localparam int unsigned DataBits = Cfg.axi_data_bits;
  localparam int unsigned Words = DataBits / 32;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned Slots = DmaMaxReads;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned Depth = 4;
  localparam int unsigned PtrBits = $clog2(Depth);

  typedef logic [WordBits-1:0] word_idx_t;
  typedef logic [SlotBits-1:0] slot_idx_t;

  // Read burst slots, linked per channel in issue order
  logic      [      Slots-1:0]                  slot_busy_q;
  slot_idx_t [      Slots-1:0]                  slot_next_q;
  logic      [      Slots-1:0][   LineBits-1:0] slot_line_q;
  word_idx_t [      Slots-1:0]                  slot_rot_q;
  word_idx_t [      Slots-1:0]                  slot_head_q;
  word_idx_t [      Slots-1:0]                  slot_tail_q;
  logic      [      Slots-1:0][            7:0] slot_len_q;
  logic      [      Slots-1:0][DmaAddrBits-1:0] slot_addr_q;
  slot_idx_t                                    error_slot;
  slot_idx_t [DmaChannels-1:0]                  list_head_q;
  slot_idx_t [DmaChannels-1:0]                  list_tail_q;
  logic      [DmaChannels-1:0][     SlotBits:0] list_count_q;
  logic      [DmaChannels-1:0][            7:0] beat_index_q;
  slot_idx_t                                    free_slot;

  // Beat stage
  logic                                         beat_valid_q;
  logic      [  DmaIdBits-1:0]                  beat_id_q;
  logic      [   DataBits-1:0]                  beat_data_q;
  logic                                         beat_error_q;
  logic                                         beat_last_q;
  logic                                         beat_advance;
  slot_idx_t                                    beat_slot;
  logic      [            7:0]                  beat_index;
  logic                                         beat_end;
  logic                                         beat_error;
  logic      [      Words-1:0]                  beat_mask;
  logic      [   LineBits-1:0]                  beat_line;
  logic                                         beat_checked;
  logic                                         beat_main_allowed;
  logic                                         beat_spill_allowed;

  // Rotate stage
  logic                                         rot_valid_q;
  logic      [  DmaIdBits-1:0]                  rot_ch_q;
  logic      [   LineBits-1:0]                  rot_line_q;
  logic      [   DataBits-1:0]                  rot_data_q;
  logic      [      Words-1:0]                  rot_mask_q;
  logic      [      Words-1:0]                  rot_low_q;
  logic                                         rot_last_q;
  logic                                         rot_main_ok_q;
  logic                                         rot_spill_ok_q;
  logic                                         rot_advance;
  // Only the upper half of each doubled vector holds the rotation
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ 2*DataBits-1:0]                  data_shifted;
  logic      [    2*Words-1:0]                  mask_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      Words-1:0]                  low_words;

  // Carry of the words that belong to the next line, per channel
  logic      [DmaChannels-1:0][   DataBits-1:0] carry_data_q;
  logic      [DmaChannels-1:0][      Words-1:0] carry_mask_q;
  logic      [   DataBits-1:0]                  merge_data;
  logic      [      Words-1:0]                  merge_mask;
  logic      [      Words-1:0]                  spill_mask;
  logic                                         push_main;
  logic                                         push_spill;
  logic                                         want_main;
  logic                                         want_spill;
  logic                                         rot_blocked;
  logic                                         fail_main;
  logic                                         fail_spill;
  logic      [DmaChannels-1:0]                  prot_stop_q;

  // Bank write queue
  logic      [      Depth-1:0][   LineBits-1:0] queue_line_q;
  logic      [      Depth-1:0][      Words-1:0] queue_mask_q;
  logic      [      Depth-1:0][   DataBits-1:0] queue_data_q;
  logic      [      Depth-1:0][  DmaIdBits-1:0] queue_ch_q;
  logic      [    PtrBits-1:0]                  queue_wr_q;
  logic      [    PtrBits-1:0]                  queue_rd_q;
  logic      [      PtrBits:0]                  queue_count_q;
  logic      [    PtrBits-1:0]                  spill_ptr;
  logic                                         queue_pop;

  // Allocate a free slot
  always_comb begin
    free_slot = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (!slot_busy_q[i]) free_slot = slot_idx_t'(i);
    end
  end

  assign slot_free_o = !(&slot_busy_q);

  always_comb begin
    slots_used_o = '0;
    for (int i = 0; i < Slots; i++) slots_used_o += ($clog2(Slots) + 1)'(slot_busy_q[i]);
  end

  // Look up the beat's burst
  assign beat_slot  = list_head_q[beat_id_q];
  assign beat_index = beat_index_q[beat_id_q];
  assign beat_end   = beat_index == slot_len_q[beat_slot];
  assign beat_error = beat_error_q;

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      beat_mask[w] = !beat_error && (beat_index != '0 || word_idx_t'(w) >= slot_head_q[beat_slot]) &&
          (!beat_end || slot_tail_q[beat_slot] == '0 || word_idx_t'(w) < slot_tail_q[beat_slot]);
      low_words[w] = word_idx_t'(w) < slot_rot_q[beat_slot];
    end
  end

  assign beat_line = slot_line_q[beat_slot] + LineBits'(beat_index);

  // Check the beat's line and the line after it, ahead of the bank queue
  assign beat_checked = checked_i[beat_id_q];

  gj_dma_prot #(
      .Cfg(Cfg)
  ) u_prot_main (
      .regions_i(regions_i),
      .thread_i (thread_i[beat_id_q]),
      .line_i   (beat_line),
      .write_i  (1'b1),
      .allowed_o(beat_main_allowed)
  );

  gj_dma_prot #(
      .Cfg(Cfg)
  ) u_prot_spill (
      .regions_i(regions_i),
      .thread_i (thread_i[beat_id_q]),
      .line_i   (beat_line + LineBits'(1)),
      .write_i  (1'b1),
      .allowed_o(beat_spill_allowed)
  );

  assign data_shifted = {beat_data_q, beat_data_q} << (32 * slot_rot_q[beat_slot]);
  assign mask_shifted = {beat_mask, beat_mask} << slot_rot_q[beat_slot];

  // Pipeline control
  assign rot_advance = rot_valid_q && (queue_count_q <= (PtrBits + 1)'(Depth - 2));
  assign beat_advance = beat_valid_q && (!rot_valid_q || rot_advance);
  assign r_ready_o = enable_i && (!beat_valid_q || beat_advance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      rot_valid_q  <= 1'b0;
    end else begin
      if (r_ready_o) beat_valid_q <= r_valid_i;
      if (!rot_valid_q || rot_advance) rot_valid_q <= beat_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_ready_o && r_valid_i) begin
      beat_id_q <= r_id_i;
      beat_data_q <= r_data_i;
      beat_error_q <= r_resp_i[1];
      beat_last_q <= r_last_i;
    end
    if (beat_advance) begin
      rot_ch_q <= beat_id_q;
      rot_line_q <= beat_line;
      rot_main_ok_q <= !beat_checked || beat_main_allowed;
      rot_spill_ok_q <= !beat_checked || beat_spill_allowed;
      rot_data_q <= data_shifted[2*DataBits-1-:DataBits];
      rot_mask_q <= mask_shifted[2*Words-1-:Words];
      rot_low_q <= low_words;
      rot_last_q <= beat_end;
    end
  end

  // Report error responses
  // The error is reported when the beat is accepted, not when it leaves the
  // beat stage, because the bank queue can hold that stage for many cycles
  // while the channel goes on issuing bursts.
  always_comb begin
    error_o = '0;
    if (r_ready_o && r_valid_i && r_resp_i[1]) error_o[r_id_i] = 1'b1;
  end

  // Find the burst of the accepted beat. When the beat stage retires the last beat of a burst
  // of the same channel in this cycle, the list head has not moved yet.
  assign error_slot = beat_valid_q && beat_id_q == r_id_i && beat_end ? slot_next_q[beat_slot] :
      list_head_q[r_id_i];
  assign error_addr_o = slot_addr_q[error_slot];

  // Slot lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q  <= '0;
      list_count_q <= '0;
      beat_index_q <= '0;
    end else begin
      if (beat_advance) begin
        beat_index_q[beat_id_q] <= beat_end ? 8'd0 : beat_index + 8'd1;
      end
      if (beat_advance && beat_end) begin
        slot_busy_q[beat_slot] <= 1'b0;
      end
      if (alloc_i) begin
        slot_busy_q[free_slot] <= 1'b1;
      end
      for (int c = 0; c < DmaChannels; c++) begin
        list_count_q[c] <= list_count_q[c] +
            (SlotBits + 1)'(alloc_i && alloc_ch_i == DmaIdBits'(c)) -
            (SlotBits + 1)'(beat_advance && beat_end && beat_id_q == DmaIdBits'(c));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_advance && beat_end) begin
      list_head_q[beat_id_q] <= slot_next_q[beat_slot];
    end
    if (alloc_i) begin
      slot_line_q[free_slot]  <= alloc_line_i;
      slot_rot_q[free_slot]   <= alloc_rot_i;
      slot_head_q[free_slot]  <= alloc_head_i;
      slot_tail_q[free_slot]  <= alloc_tail_i;
      slot_len_q[free_slot]   <= alloc_len_i;
      slot_addr_q[free_slot]  <= alloc_addr_i;
      list_tail_q[alloc_ch_i] <= free_slot;
      // Link only behind a live tail, because an empty list keeps a stale tail that may now
      // belong to another channel
      if (list_count_q[alloc_ch_i] != '0) slot_next_q[list_tail_q[alloc_ch_i]] <= free_slot;
      if (list_count_q[alloc_ch_i] == '0 ||
          (list_count_q[alloc_ch_i] == (SlotBits + 1)'(1) && beat_advance && beat_end &&
           beat_id_q == alloc_ch_i)) begin
        list_head_q[alloc_ch_i] <= free_slot;
      end
    end
  end

  // Merge with the carry
  always_comb begin
    for (int w = 0; w < Words; w++) begin
      if (rot_low_q[w]) begin
        merge_data[32*w+:32] = carry_data_q[rot_ch_q][32*w+:32];
        merge_mask[w] = carry_mask_q[rot_ch_q][w];
      end else begin
        merge_data[32*w+:32] = rot_data_q[32*w+:32];
        merge_mask[w] = rot_mask_q[w];
      end
    end
  end

  assign spill_mask  = rot_mask_q & rot_low_q;

  // Drop the failing line and every later line of a channel stopped by protection
  assign want_main   = rot_advance && merge_mask != '0;
  assign want_spill  = rot_advance && rot_last_q && spill_mask != '0;
  assign rot_blocked = prot_stop_q[rot_ch_q];
  assign fail_main   = want_main && !rot_blocked && !rot_main_ok_q;
  assign fail_spill  = want_spill && !rot_blocked && !fail_main && !rot_spill_ok_q;
  assign push_main   = want_main && !rot_blocked && rot_main_ok_q;
  assign push_spill  = want_spill && !rot_blocked && !fail_main && rot_spill_ok_q;
  assign prot_o      = fail_main || fail_spill;
  assign prot_chan_o = rot_ch_q;
  assign prot_line_o = fail_main ? rot_line_q : rot_line_q + LineBits'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prot_stop_q <= '0;
    end else begin
      for (int c = 0; c < DmaChannels; c++) begin
        if (start_i[c]) prot_stop_q[c] <= 1'b0;
      end
      if (prot_o) prot_stop_q[rot_ch_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_mask_q <= '0;
    end else if (rot_advance) begin
      carry_mask_q[rot_ch_q] <= rot_last_q ? '0 : spill_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rot_advance) carry_data_q[rot_ch_q] <= rot_data_q;
  end

  // Bank write queue
  assign spill_ptr = queue_wr_q + PtrBits'(push_main);
  assign queue_pop = wr_gnt_i && queue_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_rd_q    <= '0;
      queue_count_q <= '0;
    end else begin
      queue_wr_q <= queue_wr_q + PtrBits'(push_main) + PtrBits'(push_spill);
      queue_rd_q <= queue_rd_q + PtrBits'(queue_pop);
      queue_count_q <= queue_count_q + (PtrBits + 1)'(push_main) + (PtrBits + 1)'(push_spill) -
          (PtrBits + 1)'(queue_pop);
    end
  end

  for (genvar e = 0; e < Depth; e++) begin : g_queue
    always_ff @(posedge clk_i) begin
      if (push_main && queue_wr_q == PtrBits'(e)) begin
        queue_line_q[e] <= rot_line_q;
        queue_mask_q[e] <= merge_mask;
        queue_data_q[e] <= merge_data;
        queue_ch_q[e]   <= rot_ch_q;
      end else if (push_spill && spill_ptr == PtrBits'(e)) begin
        queue_line_q[e] <= rot_line_q + LineBits'(1);
        queue_mask_q[e] <= spill_mask;
        queue_data_q[e] <= rot_data_q;
        queue_ch_q[e]   <= rot_ch_q;
      end
    end
  end

  always_comb begin
    wr_req_o.valid = queue_count_q != '0;
    wr_req_o.write = 1'b1;
    wr_req_o.line = queue_line_q[queue_rd_q];
    wr_data_o = queue_data_q[queue_rd_q];
    for (int w = 0; w < Words; w++) wr_mask_o[4*w+:4] = {4{queue_mask_q[queue_rd_q][w]}};
  end

  // Channel activity
  always_comb begin
    for (int c = 0; c < DmaChannels; c++) begin
      idle_o[c] = list_count_q[c] == '0 && !(beat_valid_q && beat_id_q == DmaIdBits'(c)) &&
          !(rot_valid_q && rot_ch_q == DmaIdBits'(c));
      for (int e = 0; e < Depth; e++) begin
        if (PtrBits'(e - int'(queue_rd_q)) < queue_count_q[PtrBits-1:0] || queue_count_q == (PtrBits + 1)'(Depth)) begin
          if (queue_ch_q[e] == DmaIdBits'(c)) idle_o[c] = 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_alloc_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> slot_free_o);
  a_beat_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q |-> list_count_q[beat_id_q] != '0);
  a_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_advance |-> beat_last_q == beat_end);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_q <= (PtrBits + 1)'(Depth));
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_o.valid && !wr_gnt_i |=> wr_req_o.valid && $stable(
      wr_req_o.line
  ) && $stable(
      wr_mask_o
  ) && $stable(
      wr_data_o
  ));
`endif

endmodule
