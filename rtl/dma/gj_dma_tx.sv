// DMA outbound data path

module gj_dma_tx
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                                                            push_i,
    input  logic         [                    LineBits-1:0]                 push_first_i,
    input  logic         [                             8:0]                 push_lines_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                 push_rot_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                 push_head_i,
    input  logic         [$clog2(Cfg.axi_data_bits/32)-1:0]                 push_tail_i,
    input  logic         [                             7:0]                 push_len_i,
    input  logic                                                            push_pre_i,
    input  logic         [                   DmaIdBits-1:0]                 push_chan_i,
    output logic                                                            full_o,
    input  logic         [                 DmaChannels-1:0]                 start_i,
    input  logic         [                 DmaChannels-1:0]                 checked_i,
    input  logic         [                 DmaChannels-1:0][ThreadBits-1:0] thread_i,
    input  gj_region_t   [                 Cfg.threads-1:0][NumRegions-1:0] regions_i,
    output logic                                                            prot_o,
    output logic         [                   DmaIdBits-1:0]                 prot_chan_o,
    output logic         [                    LineBits-1:0]                 prot_line_o,
    output logic         [                 DmaChannels-1:0]                 idle_o,
    output gj_bank_req_t [                    NumBanks-1:0]                 rd_req_o,
    output logic         [            $clog2(NumBanks)-1:0]                 rd_oldest_o,
    input  logic         [                    NumBanks-1:0]                 rd_gnt_i,
    input  logic                                                            rd_valid_i,
    input  logic         [                Cfg.vec_bits-1:0]                 rd_data_i,
    output logic                                                            w_valid_o,
    input  logic                                                            w_ready_i,
    output logic         [           Cfg.axi_data_bits-1:0]                 w_data_o,
    output logic         [         Cfg.axi_data_bits/8-1:0]                 w_strb_o,
    output logic                                                            w_last_o
);

  localparam int unsigned DataBits = Cfg.axi_data_bits;
  localparam int unsigned Words = DataBits / 32;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned Jobs = DmaMaxWrites;
  localparam int unsigned JobBits = $clog2(Jobs);
  localparam int unsigned Depth = 8;
  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [WordBits-1:0] word_idx_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [PtrBits-1:0] pos_t;

  // Write burst jobs in AW order
  logic      [       Jobs-1:0][ LineBits-1:0] job_first_q;
  logic      [       Jobs-1:0][          8:0] job_lines_q;
  word_idx_t [       Jobs-1:0]                job_rot_q;
  word_idx_t [       Jobs-1:0]                job_head_q;
  word_idx_t [       Jobs-1:0]                job_tail_q;
  logic      [       Jobs-1:0][          7:0] job_len_q;
  logic      [       Jobs-1:0]                job_pre_q;
  logic      [       Jobs-1:0][DmaIdBits-1:0] job_chan_q;
  logic      [      JobBits:0]                job_wr_q;
  logic      [      JobBits:0]                job_read_q;
  logic      [      JobBits:0]                job_asm_q;
  logic      [    JobBits-1:0]                read_job;
  logic      [    JobBits-1:0]                asm_job;

  // Line reader, one place per bank
  logic      [            8:0]                read_line_q;
  logic                                       read_next;
  logic                                       read_load;
  logic      [   LineBits-1:0]                next_line;
  bank_t                                      next_bank;
  logic      [  DmaIdBits-1:0]                read_chan;
  logic                                       next_allowed;
  logic                                       next_fail;
  logic                                       next_skip;
  logic      [DmaChannels-1:0]                prot_stop_q;
  logic      [   NumBanks-1:0]                place_q;
  logic      [   NumBanks-1:0][ LineBits-1:0] place_line_q;
  pos_t      [   NumBanks-1:0]                place_pos_q;
  logic      [   NumBanks-1:0][ NumBanks-1:0] older_q;
  logic      [   NumBanks-1:0]                twin_q;
  logic                                       next_twin;
  logic      [   NumBanks-1:0]                joined;
  logic      [   NumBanks-1:0]                leave;
  logic      [            1:0]                grant_pipe_q;
  pos_t      [            1:0]                grant_pos_q;
  logic      [            1:0]                grant_twin_q;
  pos_t                                       grant_pos;
  logic                                       grant_twin;
  logic      [DmaChannels-1:0][    PtrBits:0] chan_lines_q;

  // Line data, in W order
  logic      [      Depth-1:0][ DataBits-1:0] line_q;
  logic      [      Depth-1:0]                line_skip_q;
  logic      [      Depth-1:0]                line_ready_q;
  logic                                       hold_skip_q;
  logic                                       low_skip;
  logic                                       high_skip;
  logic                                       blank;
  pos_t                                       alloc_q;
  pos_t                                       line_rd_q;
  logic      [      PtrBits:0]                alloc_count_q;
  logic      [   DataBits-1:0]                line_head;
  logic      [   DataBits-1:0]                line_next;
  logic                                       lines_ready;

  // Beat assembler
  logic      [            7:0]                beat_q;
  logic      [            8:0]                used_q;
  logic      [   DataBits-1:0]                hold_q;
  logic                                       asm_valid;
  logic                                       first;
  logic                                       last;
  logic                                       rotated;
  logic                                       low_pop;
  logic                                       high_pop;
  logic      [            1:0]                pops;
  logic      [   DataBits-1:0]                low_line;
  logic      [   DataBits-1:0]                high_line;
  // The upper half of the shifted window is never sent
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [ 2*DataBits-1:0]                window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      Words-1:0]                strb_words;
  logic                                       asm_fire;

  assign read_job = job_read_q[JobBits-1:0];
  assign asm_job  = job_asm_q[JobBits-1:0];
  assign full_o   = job_wr_q == {~job_asm_q[JobBits], job_asm_q[JobBits-1:0]};

  // Queue the job
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      job_first_q[job_wr_q[JobBits-1:0]] <= push_first_i;
      job_lines_q[job_wr_q[JobBits-1:0]] <= push_lines_i;
      job_rot_q[job_wr_q[JobBits-1:0]]   <= push_rot_i;
      job_head_q[job_wr_q[JobBits-1:0]]  <= push_head_i;
      job_tail_q[job_wr_q[JobBits-1:0]]  <= push_tail_i;
      job_len_q[job_wr_q[JobBits-1:0]]   <= push_len_i;
      job_pre_q[job_wr_q[JobBits-1:0]]   <= push_pre_i;
      job_chan_q[job_wr_q[JobBits-1:0]]  <= push_chan_i;
    end
  end

  // Read the lines ahead of the assembler
  // Each line takes its place in the W order when it is loaded, and waits for its bank in the
  // place of that bank, so lines are read in any order. The requests leave registers, because
  // the load-store unit arbitrates with them in the same cycle.
  assign next_line = job_first_q[read_job] + LineBits'(read_line_q);
  assign next_bank = next_line[BankBits-1:0];
  assign read_chan = job_chan_q[read_job];
  assign read_next = job_read_q != job_wr_q && alloc_count_q < (PtrBits + 1)'(Depth);
  // A burst that starts inside the line where the last burst ended reads that line again. When
  // the earlier read still waits in its place, the new position joins it and takes the same data.
  assign next_twin = place_q[next_bank] && !twin_q[next_bank] &&
      place_line_q[next_bank] == next_line && place_pos_q[next_bank] + 1'b1 == alloc_q;
  assign read_load = read_next && (next_skip || !place_q[next_bank] || next_twin);

  // Check the next line before it is requested
  gj_dma_prot #(
      .Cfg(Cfg)
  ) u_prot (
      .regions_i(regions_i),
      .thread_i (thread_i[read_chan]),
      .line_i   (next_line),
      .write_i  (1'b0),
      .allowed_o(next_allowed)
  );

  assign next_fail   = checked_i[read_chan] && !next_allowed && !prot_stop_q[read_chan];
  assign next_skip   = prot_stop_q[read_chan] || (checked_i[read_chan] && !next_allowed);
  assign prot_o      = read_load && next_fail;
  assign prot_chan_o = read_chan;
  assign prot_line_o = next_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prot_stop_q <= '0;
    end else begin
      for (int c = 0; c < DmaChannels; c++) begin
        if (start_i[c]) prot_stop_q[c] <= 1'b0;
      end
      if (prot_o) prot_stop_q[read_chan] <= 1'b1;
    end
  end

  assign leave = rd_gnt_i & place_q;

  // A line that joins its place in the cycle of the grant takes the data as well
  always_comb begin
    joined = '0;
    if (read_load && !next_skip && next_twin) joined[next_bank] = 1'b1;
    grant_pos  = '0;
    grant_twin = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      if (leave[b]) begin
        grant_pos  = place_pos_q[b];
        grant_twin = twin_q[b] || joined[b];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wr_q     <= '0;
      job_read_q   <= '0;
      job_asm_q    <= '0;
      read_line_q  <= '0;
      place_q      <= '0;
      twin_q       <= '0;
      grant_pipe_q <= '0;
    end else begin
      if (push_i) job_wr_q <= job_wr_q + 1'b1;
      grant_pipe_q <= {grant_pipe_q[0], leave != '0};
      place_q <= place_q & ~leave;
      twin_q <= (twin_q | joined) & ~leave;
      if (read_load) begin
        if (!next_skip && !next_twin) place_q[next_bank] <= 1'b1;
        if (read_line_q + 9'd1 == job_lines_q[read_job]) begin
          read_line_q <= '0;
          job_read_q  <= job_read_q + 1'b1;
        end else begin
          read_line_q <= read_line_q + 9'd1;
        end
      end
      if (asm_fire && last) job_asm_q <= job_asm_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    grant_pos_q  <= {grant_pos_q[0], grant_pos};
    grant_twin_q <= {grant_twin_q[0], grant_twin};
    if (read_load && !next_skip && !next_twin) begin
      place_line_q[next_bank] <= next_line;
      place_pos_q[next_bank]  <= alloc_q;
    end
  end

  // Keep the age order of the waiting lines
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (read_load && !next_skip && !next_twin && next_bank == bank_t'(b))
        older_q[b] <= place_q & ~leave;
      else older_q[b] <= older_q[b] & ~leave;
    end
  end

  always_comb begin
    rd_oldest_o = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (place_q[b] && (older_q[b] & place_q) == '0) rd_oldest_o = bank_t'(b);
    end
    for (int b = 0; b < NumBanks; b++) begin
      rd_req_o[b].valid = place_q[b];
      rd_req_o[b].write = 1'b0;
      rd_req_o[b].line  = place_line_q[b];
    end
  end

  // Line data in W order
  // A skipped line is ready when it is loaded. The data of a read line arrives two cycles
  // after its grant and is written to its place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_ready_q  <= '0;
      alloc_q       <= '0;
      line_rd_q     <= '0;
      alloc_count_q <= '0;
      chan_lines_q  <= '0;
    end else begin
      if (asm_fire && pops != 2'd0) line_ready_q[line_rd_q] <= 1'b0;
      if (asm_fire && pops == 2'd2) line_ready_q[line_rd_q+PtrBits'(1)] <= 1'b0;
      if (read_load && next_skip) line_ready_q[alloc_q] <= 1'b1;
      if (rd_valid_i) line_ready_q[grant_pos_q[1]] <= 1'b1;
      if (rd_valid_i && grant_twin_q[1]) line_ready_q[grant_pos_q[1]+PtrBits'(1)] <= 1'b1;
      alloc_q <= alloc_q + PtrBits'(read_load);
      line_rd_q <= line_rd_q + PtrBits'(asm_fire ? pops : 2'd0);
      alloc_count_q <= alloc_count_q + (PtrBits + 1)'(read_load) -
          (PtrBits + 1)'(asm_fire ? pops : 2'd0);
      for (int c = 0; c < DmaChannels; c++) begin
        chan_lines_q[c] <= chan_lines_q[c] +
            (PtrBits + 1)'(read_load && read_chan == DmaIdBits'(c)) -
            (PtrBits + 1)'(asm_fire && job_chan_q[asm_job] == DmaIdBits'(c) ? pops : 2'd0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_load) line_skip_q[alloc_q] <= next_skip;
    if (rd_valid_i) line_q[grant_pos_q[1]] <= rd_data_i;
    if (rd_valid_i && grant_twin_q[1]) line_q[grant_pos_q[1]+PtrBits'(1)] <= rd_data_i;
  end

  always_comb begin
    for (int c = 0; c < DmaChannels; c++) idle_o[c] = chan_lines_q[c] == '0;
  end

  assign line_head = line_q[line_rd_q];
  assign line_next = line_q[line_rd_q+PtrBits'(1)];

  // Assemble one beat from two lines
  assign asm_valid = job_asm_q != job_wr_q;
  assign first = beat_q == '0;
  assign last = beat_q == job_len_q[asm_job];
  assign rotated = job_rot_q[asm_job] != '0;
  assign low_pop = !rotated || (first && !job_pre_q[asm_job]);
  assign high_pop = rotated && (used_q + 9'(low_pop)) < job_lines_q[asm_job];
  assign pops = 2'(low_pop) + 2'(high_pop);
  assign low_line = (first || !rotated) ? line_head : hold_q;
  assign high_line = low_pop ? line_next : line_head;
  assign window = {high_line, low_line} >> (32 * job_rot_q[asm_job]);

  // Send a beat that carries any byte of a skipped line with every strobe low
  assign low_skip = (first || !rotated) ? line_skip_q[line_rd_q] : hold_skip_q;
  assign high_skip = low_pop ? line_skip_q[line_rd_q+PtrBits'(1)] : line_skip_q[line_rd_q];
  assign blank = low_skip || (high_pop && high_skip);

  always_comb begin
    for (int w = 0; w < Words; w++) begin
      strb_words[w] = (!first || word_idx_t'(w) >= job_head_q[asm_job]) &&
          (!last || job_tail_q[asm_job] == '0 || word_idx_t'(w) < job_tail_q[asm_job]);
    end
  end

  assign lines_ready = (pops == 2'd0 || line_ready_q[line_rd_q]) &&
      (pops != 2'd2 || line_ready_q[line_rd_q+PtrBits'(1)]);
  assign asm_fire = asm_valid && lines_ready && (!w_valid_o || w_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= '0;
      used_q    <= '0;
      w_valid_o <= 1'b0;
    end else begin
      if (w_ready_i) w_valid_o <= 1'b0;
      if (asm_fire) begin
        w_valid_o <= 1'b1;
        beat_q    <= last ? 8'd0 : beat_q + 8'd1;
        used_q    <= last ? 9'd0 : used_q + 9'(pops);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (asm_fire) begin
      hold_q      <= high_line;
      hold_skip_q <= high_skip;
      w_data_o    <= window[DataBits-1:0];
      w_last_o    <= last;
      for (int w = 0; w < Words; w++) w_strb_o[4*w+:4] <= {4{strb_words[w] && !blank}};
    end
  end

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  a_line_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_count_q <= (PtrBits + 1)'(Depth));
  a_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i == grant_pipe_q[1]);
  a_oldest_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) place_q != '0 |-> place_q[rd_oldest_o]);
  a_twin_placed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (twin_q & ~place_q) == '0);
  a_lines_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      asm_fire && last |-> used_q + 9'(pops) == job_lines_q[asm_job]);
  for (genvar b = 0; b < NumBanks; b++) begin : g_place_sva
    a_bank_of_place :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        place_q[b] |-> place_line_q[b][BankBits-1:0] == bank_t'(b));
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        place_q[b] && !rd_gnt_i[b] |=> place_q[b] && $stable(
        place_line_q[b]
    ));
  end
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_strb_o
  ) && $stable(
      w_last_o
  ));
`endif

endmodule
