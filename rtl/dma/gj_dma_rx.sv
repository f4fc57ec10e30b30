// DMA inbound data path

module gj_dma_rx
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                enable_i,
    input  logic                                                                alloc_i,
    input  logic         [                   DmaIdBits-1:0]                     alloc_ch_i,
    input  logic         [                    LineBits-1:0]                     alloc_line_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                     alloc_rot_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                     alloc_head_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                     alloc_tail_i,
    input  logic         [                             7:0]                     alloc_len_i,
    input  logic         [                 DmaAddrBits-1:0]                     alloc_addr_i,
    output logic                                                                slot_free_o,
    output logic         [           $clog2(DmaMaxReads):0]                     slots_used_o,
    input  logic                                                                r_valid_i,
    output logic                                                                r_ready_o,
    input  logic         [                   DmaIdBits-1:0]                     r_id_i,
    input  logic         [           Cfg.axi_data_bits-1:0]                     r_data_i,
    // EXOKAY is never asked for, so only the error bit of the response is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [                             1:0]                     r_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                                r_last_i,
    output logic         [                 DmaChannels-1:0]                     error_o,
    output logic         [                 DmaAddrBits-1:0]                     error_addr_o,
    output logic         [                 DmaChannels-1:0]                     idle_o,
    input  logic         [                 DmaChannels-1:0]                     start_i,
    input  logic         [                 DmaChannels-1:0]                     checked_i,
    input  logic         [                 DmaChannels-1:0][    ThreadBits-1:0] thread_i,
    input  gj_region_t   [                 Cfg.threads-1:0][    NumRegions-1:0] regions_i,
    output logic                                                                prot_o,
    output logic         [                   DmaIdBits-1:0]                     prot_chan_o,
    output logic         [                    LineBits-1:0]                     prot_line_o,
    output gj_bank_req_t [                    NumBanks-1:0]                     wr_req_o,
    output logic         [                    NumBanks-1:0][Cfg.vec_bits/8-1:0] wr_mask_o,
    output logic         [                    NumBanks-1:0][  Cfg.vec_bits-1:0] wr_data_o,
    output logic         [            $clog2(NumBanks)-1:0]                     wr_oldest_o,
    input  logic         [                    NumBanks-1:0]                     wr_gnt_i
);

  localparam int unsigned DataBits = Cfg.axi_data_bits;
  localparam int unsigned Words = DataBits / 32;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned Slots = DmaMaxReads;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [WordBits-1:0] word_idx_t;
  typedef logic [SlotBits-1:0] slot_idx_t;
  typedef logic [BankBits-1:0] bank_t;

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

  // Line buffer, one place per bank
  logic      [   NumBanks-1:0]                  held_q;
  logic      [   NumBanks-1:0][   LineBits-1:0] held_line_q;
  logic      [   NumBanks-1:0][      Words-1:0] held_mask_q;
  logic      [   NumBanks-1:0][   DataBits-1:0] held_data_q;
  logic      [   NumBanks-1:0][  DmaIdBits-1:0] held_ch_q;
  logic      [   NumBanks-1:0][   NumBanks-1:0] older_q;
  logic      [DmaChannels-1:0][     BankBits:0] chan_lines_q;
  bank_t                                        main_bank;
  bank_t                                        spill_bank;
  logic                                         main_join;
  logic      [   NumBanks-1:0]                  enter;
  logic      [   NumBanks-1:0]                  join_held;
  logic      [   NumBanks-1:0]                  leave;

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
  // A beat moves on when the places of its line and of the line after it are empty
  // The first beat of a burst may also join the line that the channel's last burst left in
  // its place, because a row's bursts share their boundary lines.
  assign main_bank = rot_line_q[BankBits-1:0];
  assign spill_bank = main_bank + 1'b1;
  assign main_join = held_line_q[main_bank] == rot_line_q && held_ch_q[main_bank] == rot_ch_q;
  assign rot_advance = rot_valid_q && (!held_q[main_bank] || main_join) &&
      !(rot_last_q && held_q[spill_bank]);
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

  // Enter the lines into their banks' places
  // A line that joins a held line of its place merges its words into it, unless the held
  // line is written in this cycle and the place starts again with the new words.
  always_comb begin
    enter = '0;
    if (push_main) enter[main_bank] = 1'b1;
    if (push_spill) enter[spill_bank] = 1'b1;
    leave = wr_gnt_i & held_q;
    join_held = enter & held_q & ~leave;
  end

  // Count each channel's held lines
  // The grant arrives late, so both counts are formed ahead of it and the grant only picks one.
  // The lines that enter, at most two, all belong to the rotate stage's channel, and their
  // number picks among counts formed from the registers alone. A line that joins a held line
  // written in the same cycle replaces it in the count, because a line joins only a line of
  // its own channel.
  logic [            1:0]             come;
  logic [DmaChannels-1:0]             gone;
  logic [DmaChannels-1:0][BankBits:0] lines_more;
  logic [DmaChannels-1:0][BankBits:0] lines_less;

  assign come = 2'(push_main && !held_q[main_bank]) + 2'(push_spill);

  always_comb begin
    for (int c = 0; c < DmaChannels; c++) begin
      logic [1:0] mine;
      mine = rot_ch_q == DmaIdBits'(c) ? come : 2'd0;
      gone[c] = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (leave[b] && !(enter[b] && held_q[b]) && held_ch_q[b] == DmaIdBits'(c)) gone[c] = 1'b1;
      end
      case (mine)
        2'd0: begin
          lines_more[c] = chan_lines_q[c];
          lines_less[c] = chan_lines_q[c] - 1'b1;
        end
        2'd1: begin
          lines_more[c] = chan_lines_q[c] + 1'b1;
          lines_less[c] = chan_lines_q[c];
        end
        default: begin
          lines_more[c] = chan_lines_q[c] + (BankBits + 1)'(2);
          lines_less[c] = chan_lines_q[c] + 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      chan_lines_q <= '0;
    end else begin
      held_q <= (held_q & ~leave) | enter;
      for (int c = 0; c < DmaChannels; c++) begin
        chan_lines_q[c] <= gone[c] ? lines_less[c] : lines_more[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_main) begin
      held_line_q[main_bank] <= rot_line_q;
      held_ch_q[main_bank] <= rot_ch_q;
      // Only the mask sees the late grant. The words outside the mask are never written, so
      // the data keeps them without looking at it.
      held_mask_q[main_bank] <= merge_mask |
          (held_mask_q[main_bank] & {Words{join_held[main_bank]}});
      for (int w = 0; w < Words; w++) begin
        if (merge_mask[w]) held_data_q[main_bank][32*w+:32] <= merge_data[32*w+:32];
      end
    end
    if (push_spill) begin
      held_line_q[spill_bank] <= rot_line_q + LineBits'(1);
      held_mask_q[spill_bank] <= spill_mask;
      held_data_q[spill_bank] <= rot_data_q;
      held_ch_q[spill_bank]   <= rot_ch_q;
    end
  end

  // Keep the age order of the held lines
  // Row b holds the places whose lines are older than the line in place b. The spilled line
  // of a beat is younger than the beat's own line.
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (enter[b] && !join_held[b]) begin
        older_q[b] <= held_q & ~leave;
        if (push_spill && push_main && bank_t'(b) == spill_bank) older_q[b][main_bank] <= 1'b1;
      end else begin
        older_q[b] <= older_q[b] & ~leave;
      end
    end
  end

  always_comb begin
    wr_oldest_o = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (held_q[b] && (older_q[b] & held_q) == '0) wr_oldest_o = bank_t'(b);
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      wr_req_o[b].valid = held_q[b];
      wr_req_o[b].write = 1'b1;
      wr_req_o[b].line = held_line_q[b];
      wr_data_o[b] = held_data_q[b];
      for (int w = 0; w < Words; w++) wr_mask_o[b][4*w+:4] = {4{held_mask_q[b][w]}};
    end
  end

  // Channel activity
  always_comb begin
    for (int c = 0; c < DmaChannels; c++) begin
      idle_o[c] = list_count_q[c] == '0 && !(beat_valid_q && beat_id_q == DmaIdBits'(c)) &&
          !(rot_valid_q && rot_ch_q == DmaIdBits'(c)) && chan_lines_q[c] == '0;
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
  int unsigned lines_total;
  always_comb begin
    lines_total = 0;
    for (int c = 0; c < DmaChannels; c++) lines_total += int'(chan_lines_q[c]);
  end
  a_lines_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(held_q) == lines_total);
  a_spill_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_spill |-> !held_q[spill_bank]);
  a_join_same :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_main && held_q[main_bank] |-> held_line_q[main_bank] == rot_line_q);
  a_oldest_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q != '0 |-> held_q[wr_oldest_o]);
  for (genvar b = 0; b < NumBanks; b++) begin : g_held_sva
    a_bank_of_place :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q[b] |-> held_line_q[b][BankBits-1:0] == bank_t'(b));
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q[b] && !wr_gnt_i[b] |=> held_q[b] && $stable(
        held_line_q[b]
    ));
  end
`endif

endmodule
