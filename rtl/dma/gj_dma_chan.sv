// DMA channel

module gj_dma_chan
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          wr_en_i,
    input  logic [                             2:0]       wr_idx_i,
    input  logic [                            31:0]       wr_data_i,
    input  logic                                          move_en_i,
    input  logic [                             2:0]       move_idx_i,
    input  logic [                            31:0]       move_data_i,
    input  logic [                  ThreadBits-1:0]       move_thread_i,
    output logic [                             7:0][31:0] regs_o,
    output logic                                          busy_o,
    output logic                                          outbound_o,
    output logic                                          offer_valid_o,
    output logic [                 DmaAddrBits-1:0]       offer_addr_o,
    output logic [                             7:0]       offer_len_o,
    output logic [                    LineBits-1:0]       offer_line_o,
    output logic [                    LineBits-1:0]       offer_first_o,
    output logic [                             8:0]       offer_lines_o,
    output logic [$clog2(Cfg.axi_data_bits/32)-1:0]       offer_rot_o,
    output logic [$clog2(Cfg.axi_data_bits/32)-1:0]       offer_head_o,
    output logic [$clog2(Cfg.axi_data_bits/32)-1:0]       offer_tail_o,
    output logic                                          offer_pre_o,
    input  logic                                          offer_take_i,
    input  logic                                          error_i,
    input  logic                                          record_i,
    input  logic [                             2:0]       error_cause_i,
    input  logic [                 DmaAddrBits-1:0]       error_addr_i,
    output logic [                             2:0][31:0] error_regs_o,
    output logic                                          start_o,
    output logic                                          checked_o,
    output logic [                  ThreadBits-1:0]       thread_o,
    input  logic                                          idle_i,
    output logic                                          evt_o,
    output logic [                  ThreadBits-1:0]       evt_thread_o
);

  localparam int unsigned BeatBytes = Cfg.axi_data_bits / 8;
  localparam int unsigned OffBits = $clog2(BeatBytes);
  localparam int unsigned LocalBits = 20;
  localparam int unsigned PageBytes = 4096;

  // Register indices
  localparam logic [2:0] RegCtrl = 3'd0;
  localparam logic [2:0] RegStatus = 3'd1;
  localparam logic [2:0] RegSysLo = 3'd2;
  localparam logic [2:0] RegSysHi = 3'd3;
  localparam logic [2:0] RegLocal = 3'd4;
  localparam logic [2:0] RegSize = 3'd5;
  localparam logic [2:0] RegSysStride = 3'd6;
  localparam logic [2:0] RegLocalStride = 3'd7;

  localparam logic [7:0] DefaultMaxLen = 8'd15;

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StSum,
    StLimit,
    StRun,
    StDrain
  } state_e;

  state_e                    state_q;

  // Descriptor
  logic                      outbound_q;
  logic                      evt_en_q;
  logic   [  ThreadBits-1:0] evt_thread_q;
  logic   [             7:0] max_len_q;
  logic   [ DmaAddrBits-1:0] sys_addr_q;
  logic   [   LocalBits-1:0] local_addr_q;
  logic   [            15:0] row_len_q;
  logic   [            15:0] row_count_q;
  logic   [            31:0] sys_stride_q;
  logic   [   LocalBits-1:0] local_stride_q;

  // Status
  logic                      done_q;
  logic                      error_q;
  logic                      cfg_error_q;
  logic                      aborted_q;
  logic   [             2:0] error_cause_q;
  logic   [ DmaAddrBits-1:0] error_addr_q;
  logic                      checked_q;
  logic   [  ThreadBits-1:0] thread_q;

  // Walker
  logic   [ DmaAddrBits-1:0] cur_sys_q;
  logic   [   LocalBits-1:0] cur_local_q;
  logic   [ DmaAddrBits-1:0] next_sys_q;
  logic   [   LocalBits-1:0] next_local_q;
  logic   [ DmaAddrBits-1:0] next_sys_base;
  logic   [ DmaAddrBits-1:0] next_sys_sum;
  logic   [   LocalBits-1:0] next_local_base;
  logic                      row_step;
  logic   [            15:0] row_left_q;
  logic   [            15:0] rows_left_q;
  logic   [ LocalBits+8-1:0] extent_low_q;
  logic   [ LocalBits+8-1:0] extent_high_q;
  logic   [LocalBits+17-1:0] end_base_q;
  logic   [LocalBits+17-1:0] local_end_q;

  logic                      stop;
  logic                      drained;
  logic                      start;
  logic                      move_start;
  logic                      abort;
  logic                      desc_write;
  logic                      desc_move;
  logic                      bad_desc;
  logic                      limit_error;
  logic   [LocalBits+17-1:0] local_end;
  logic   [ LocalBits+8-1:0] extent_low;
  logic   [ LocalBits+8-1:0] extent_high;

  // Burst sizing
  logic   [     OffBits-1:0] sys_off;
  logic   [     OffBits-1:0] local_off;
  logic   [            15:0] to_page;
  logic   [            15:0] to_max;
  logic   [            15:0] max_bytes;
  logic   [            15:0] burst_bytes;
  // Byte offsets below a word and counts above a beat are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [            16:0] sys_last;
  logic   [            16:0] local_span;
  logic   [   LocalBits-1:0] local_base;
  logic   [     OffBits-1:0] tail_off;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      row_end;
  logic                      page_first;
  logic   [            15:0] run_bytes;
  logic   [ DmaAddrBits-1:0] next_page_sys;
  logic   [ DmaAddrBits-1:0] next_max_sys;
  logic   [ DmaAddrBits-1:0] page_sys_q;
  logic   [ DmaAddrBits-1:0] max_sys_q;
  logic                      load_offer;

  assign busy_o = state_q != StIdle;
  assign outbound_o = outbound_q;
  assign evt_thread_o = evt_thread_q;
  assign stop = error_q || aborted_q;
  assign drained = idle_i && !offer_valid_o;

  // Decode register writes, the APB write first and the thread's move second
  assign desc_write = wr_en_i && !busy_o;
  assign desc_move = move_en_i && !busy_o;
  assign move_start = desc_move && move_idx_i == RegCtrl && move_data_i[0];
  assign start = (desc_write && wr_idx_i == RegCtrl && wr_data_i[0]) || move_start;
  assign start_o = start;
  assign checked_o = checked_q;
  assign thread_o = thread_q;
  assign abort = busy_o && ((wr_en_i && wr_idx_i == RegCtrl && wr_data_i[1]) ||
      (move_en_i && move_idx_i == RegCtrl && move_data_i[1]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outbound_q     <= 1'b0;
      evt_en_q       <= 1'b0;
      evt_thread_q   <= '0;
      max_len_q      <= DefaultMaxLen;
      sys_addr_q     <= '0;
      local_addr_q   <= '0;
      row_len_q      <= '0;
      row_count_q    <= '0;
      sys_stride_q   <= '0;
      local_stride_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        logic        enable;
        logic [ 2:0] idx;
        logic [31:0] data;
        enable = port == 0 ? desc_write : desc_move;
        idx    = port == 0 ? wr_idx_i : move_idx_i;
        data   = port == 0 ? wr_data_i : move_data_i;
        if (enable) begin
          case (idx)
            RegCtrl: begin
              outbound_q   <= data[2];
              evt_en_q     <= data[3];
              evt_thread_q <= data[4+:ThreadBits];
              max_len_q    <= data[15:8];
            end
            RegSysLo: sys_addr_q[31:0] <= data;
            RegSysHi: sys_addr_q[DmaAddrBits-1:32] <= data[DmaAddrBits-33:0];
            RegLocal: local_addr_q <= data[LocalBits-1:0];
            RegSize: begin
              row_len_q   <= data[15:0];
              row_count_q <= data[31:16];
            end
            RegSysStride: sys_stride_q <= data;
            RegLocalStride: local_stride_q <= data[LocalBits-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  // Read back
  always_comb begin
    regs_o = '0;
    regs_o[RegCtrl][2] = outbound_q;
    regs_o[RegCtrl][3] = evt_en_q;
    regs_o[RegCtrl][4+:ThreadBits] = evt_thread_q;
    regs_o[RegCtrl][15:8] = max_len_q;
    regs_o[RegStatus][0] = busy_o;
    regs_o[RegStatus][1] = done_q;
    regs_o[RegStatus][2] = error_q;
    regs_o[RegStatus][3] = cfg_error_q;
    regs_o[RegStatus][4] = aborted_q;
    regs_o[RegSysLo] = sys_addr_q[31:0];
    regs_o[RegSysHi][DmaAddrBits-33:0] = sys_addr_q[DmaAddrBits-1:32];
    regs_o[RegLocal][LocalBits-1:0] = local_addr_q;
    regs_o[RegSize] = {row_count_q, row_len_q};
    regs_o[RegSysStride] = sys_stride_q;
    regs_o[RegLocalStride][LocalBits-1:0] = local_stride_q;
    error_regs_o = '0;
    error_regs_o[0][2:0] = error_cause_q;
    error_regs_o[1] = error_addr_q[31:0];
    error_regs_o[2][DmaAddrBits-33:0] = error_addr_q[DmaAddrBits-1:32];
  end

  // Check the descriptor
  assign bad_desc = sys_addr_q[1:0] != 2'b00 || local_addr_q[1:0] != 2'b00 ||
      row_len_q[1:0] != 2'b00 || sys_stride_q[1:0] != 2'b00 || local_stride_q[1:0] != 2'b00 ||
      row_len_q == '0 || row_count_q == '0;
  // The extent holds every row's stride, and the last stride comes off the base, to keep the
  // decrement out of the multiply. A row count of 0 is caught by bad_desc either way. The
  // extent is kept as two byte products of the row count. StSum adds them and StLimit compares,
  // so no product or sum feeds the compare in its own cycle.
  gj_dma_extent #(
      .StrideBits(LocalBits)
  ) u_extent_low (
      .count_i  (row_count_q[7:0]),
      .stride_i (local_stride_q),
      .product_o(extent_low)
  );

  gj_dma_extent #(
      .StrideBits(LocalBits)
  ) u_extent_high (
      .count_i  (row_count_q[15:8]),
      .stride_i (local_stride_q),
      .product_o(extent_high)
  );

  assign local_end = end_base_q + (LocalBits + 17)'(extent_low_q) +
      ((LocalBits + 17)'(extent_high_q) << 8);

  // Size the next burst
  assign sys_off = cur_sys_q[OffBits-1:0];
  assign local_off = cur_local_q[OffBits-1:0];
  assign to_page = 16'(PageBytes) - 16'(cur_sys_q[11:0]);
  assign max_bytes = (16'(max_len_q) + 16'd1) * 16'(BeatBytes);
  assign to_max = max_bytes - 16'(sys_off);

  always_comb begin
    burst_bytes = row_left_q;
    if (to_page < burst_bytes) burst_bytes = to_page;
    if (to_max < burst_bytes) burst_bytes = to_max;
  end

  // Take AxLEN from the burst's last byte, which saves the decrement after the beat count
  assign sys_last = 17'(sys_off) + 17'(burst_bytes) - 17'd1;
  assign local_span = 17'(local_off) + 17'(burst_bytes) + 17'(BeatBytes - 1);
  assign local_base = cur_local_q - LocalBits'(sys_off);
  assign tail_off = sys_off + OffBits'(burst_bytes);

  // Step within a row without the three-way minimum
  // A burst that does not end its row stops at the page or at the burst limit, so the next
  // address is one of two sums formed beside the compare rather than after it.
  assign row_end = row_left_q <= to_page && row_left_q <= to_max;
  assign page_first = to_page <= to_max;
  assign run_bytes = page_first ? to_page : to_max;
  assign next_page_sys = {cur_sys_q[DmaAddrBits-1:12] + (DmaAddrBits - 12)'(1), 12'b0};
  assign next_max_sys = {cur_sys_q[DmaAddrBits-1:OffBits], OffBits'(0)} + DmaAddrBits'(max_bytes);
  // Load an offer only into an empty offer register. The take follows the pick over every
  // channel and would otherwise enable the whole walker. The cycle this costs falls in the
  // idle cycle between two requests of a direction.
  assign load_offer = state_q == StRun && !stop && rows_left_q != '0 && !offer_valid_o;
  assign row_step = load_offer && row_end;
  assign limit_error = bad_desc || local_end_q > (LocalBits + 17)'(Cfg.dmem_bytes);

  // Channel state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= StIdle;
      done_q        <= 1'b0;
      error_q       <= 1'b0;
      cfg_error_q   <= 1'b0;
      aborted_q     <= 1'b0;
      error_cause_q <= '0;
      error_addr_q  <= '0;
      checked_q     <= 1'b0;
      thread_q      <= '0;
      offer_valid_o <= 1'b0;
      evt_o         <= 1'b0;
    end else begin
      evt_o <= 1'b0;
      if (error_i && busy_o) error_q <= 1'b1;

      // Keep the first error of the transfer
      if (record_i && busy_o && error_cause_q == '0) begin
        error_cause_q <= error_cause_i;
        error_addr_q  <= error_addr_i;
      end
      if (abort) aborted_q <= 1'b1;
      if (offer_take_i || stop) offer_valid_o <= 1'b0;
      if (load_offer) offer_valid_o <= 1'b1;

      // Clear the done and configuration error flags at a start, and set them where they are found.
      // These writes stay outside the state case, because writes in two exclusive arms leave x in
      // the equivalence check's reference.
      if (state_q == StIdle && start) begin
        done_q      <= 1'b0;
        cfg_error_q <= 1'b0;
      end
      if (state_q == StLimit && limit_error) cfg_error_q <= 1'b1;
      if (state_q == StDrain && drained) done_q <= !error_q && !aborted_q;

      case (state_q)
        StIdle: begin
          if (start) begin
            error_q       <= 1'b0;
            aborted_q     <= 1'b0;
            error_cause_q <= '0;
            error_addr_q  <= '0;
            checked_q     <= move_start;
            thread_q      <= move_thread_i;
            state_q       <= StCheck;
          end
        end
        StCheck: state_q <= StSum;
        StSum:   state_q <= StLimit;
        StLimit: begin
          if (limit_error) begin
            evt_o   <= evt_en_q;
            state_q <= StIdle;
          end else begin
            state_q <= StRun;
          end
        end
        StRun: begin
          if (stop || (rows_left_q == '0 && (!offer_valid_o || offer_take_i))) state_q <= StDrain;
        end
        StDrain: begin
          if (drained) begin
            evt_o   <= evt_en_q;
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Walk the rows
  // Each register steps at an offer and loads at the check in two plain ifs, the check last, as
  // the states never meet and an else-if would leave x in the equivalence check's reference.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_left_q <= '0;
    end else begin
      if (row_step) rows_left_q <= rows_left_q - 16'd1;
      if (state_q == StCheck) rows_left_q <= row_count_q;
    end
  end

  // Form both steps within the row a cycle ahead, so that the compare only selects a register.
  // An offer never loads in two successive cycles, so they always follow cur_sys_q.
  always_ff @(posedge clk_i) begin
    page_sys_q <= next_page_sys;
    max_sys_q  <= next_max_sys;
  end

  // Form the next row's start one row ahead, so that the row step loads a register
  assign next_sys_base = state_q == StCheck ? sys_addr_q : next_sys_q;
  assign next_local_base = state_q == StCheck ? local_addr_q : next_local_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // Addresses wrap, so the sum has no carry out
  gj_prefix_add #(
      .Width(DmaAddrBits)
  ) u_next_sys (
      .a_i    (next_sys_base),
      .b_i    (DmaAddrBits'(sys_stride_q)),
      .carry_i(1'b0),
      .sum_o  (next_sys_sum),
      .carry_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    if (row_step || state_q == StCheck) begin
      next_sys_q   <= next_sys_sum;
      next_local_q <= next_local_base + local_stride_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_offer) begin
      if (row_end) begin
        cur_sys_q   <= next_sys_q;
        cur_local_q <= next_local_q;
        row_left_q  <= row_len_q;
      end else begin
        cur_sys_q   <= page_first ? page_sys_q : max_sys_q;
        cur_local_q <= cur_local_q + LocalBits'(run_bytes);
        row_left_q  <= row_left_q - run_bytes;
      end
    end
    if (state_q == StSum) local_end_q <= local_end;
    if (state_q == StCheck) begin
      cur_sys_q <= sys_addr_q;
      cur_local_q <= local_addr_q;
      row_left_q <= row_len_q;
      extent_low_q <= extent_low;
      extent_high_q <= extent_high;
      end_base_q    <= (LocalBits + 17)'(local_addr_q) + (LocalBits + 17)'(row_len_q) -
          (LocalBits + 17)'(local_stride_q);
    end
  end

  // Offer the burst
  always_ff @(posedge clk_i) begin
    if (load_offer) begin
      offer_addr_o  <= cur_sys_q;
      offer_len_o   <= 8'(sys_last[16:OffBits]);
      offer_line_o  <= local_base[OffBits+:LineBits];
      offer_first_o <= cur_local_q[OffBits+:LineBits];
      offer_lines_o <= 9'(local_span[16:OffBits]);
      offer_rot_o   <= local_base[OffBits-1:2];
      offer_head_o  <= sys_off[OffBits-1:2];
      offer_tail_o  <= tail_off[OffBits-1:2];
      offer_pre_o   <= local_off < sys_off;
    end
  end

`ifndef SYNTHESIS
  initial
    assert (Cfg.axi_data_bits == Cfg.vec_bits)
    else $fatal(1, "gj_dma_chan: AXI width must equal the line width");

  a_offer_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_offer |=> !load_offer);
  a_steps_formed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_offer |-> page_sys_q == next_page_sys && max_sys_q == next_max_sys);
  a_extent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StSum |-> extent_low_q == (LocalBits + 8)'(row_count_q[7:0]) *
      (LocalBits + 8)'(local_stride_q) && extent_high_q == (LocalBits + 8)'(row_count_q[15:8]) *
      (LocalBits + 8)'(local_stride_q));
  a_offer_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_valid_o |-> busy_o);
  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_take_i |-> offer_valid_o);
  a_run_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_offer && !row_end |-> run_bytes == burst_bytes);
  a_burst_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_offer |-> burst_bytes != '0);
  a_no_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_offer |-> 13'(cur_sys_q[11:0]) + 13'(burst_bytes) <= 13'(PageBytes));
`endif

endmodule
