// Fetch queue, align and loops of one thread

module gj_fetch_thread
  import gj_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned LineBytes = 64,
    localparam int unsigned PacketAddrBits = $clog2(PmemPackets)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  gj_redirect_t                       redirect_i,
    input  logic                               run_i,
    input  gj_region_t    [    NumRegions-1:0] regions_i,
    output logic                               fetch_req_o,
    output logic                               fetch_urgent_o,
    output logic          [PacketAddrBits-1:0] fetch_packet_o,
    input  logic                               fetch_gnt_i,
    input  logic          [    PacketBits-1:0] packet_i,
    output gj_fe_bundle_t                      bundle_o,
    input  logic                               bundle_ready_i
);

  localparam int unsigned QueuePtrBits = $clog2(QueueDepth);
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);
  localparam int unsigned AlignPcBits = PcBits + 1;
  localparam int unsigned FillBits = $clog2(LoopBufBundles);
  localparam logic [PacketAddrBits-1:0] LastPacket = PacketAddrBits'(PmemPackets - 1);
  localparam logic [QueuePtrBits-1:0] LastSlot = QueuePtrBits'(QueueDepth - 1);
  localparam logic [FillBits-1:0] LastFill = FillBits'(LoopBufBundles - 1);
  localparam int unsigned LineShift = $clog2(LineBytes);
  localparam int unsigned LineAddrBits = PcBits - LineShift;
  localparam int unsigned LineWords = LineBytes / 4;
  localparam int unsigned PermLines = 3;

  typedef logic [LineAddrBits-1:0] line_t;

  // Queue state
  logic          [    QueueDepth-1:0][PacketBits-1:0] queue_q;
  logic          [  QueuePtrBits-1:0]                 head_q;
  logic          [  QueuePtrBits-1:0]                 tail_q;
  logic          [QueueCountBits-1:0]                 count_q;
  logic                                               pending_q;
  logic          [  QueuePtrBits-1:0]                 second;
  logic                                               push;
  logic                                               pop;
  logic                                               flush;
  logic                                               room;

  // Fetch and align state
  logic          [PacketAddrBits-1:0]                 fetch_packet_q;
  logic                                               fetch_end_q;
  logic                                               urgent_q;
  logic          [   AlignPcBits-1:0]                 align_pc_q;
  logic                                               stopped_q;
  gj_loop_t      [    LoopLevels-1:0]                 loops_q;
  logic                                               out_valid_q;
  gj_fe_bundle_t                                      out_q;

  // Loop buffer state
  logic                                               filling_q;
  logic          [      FillBits-1:0]                 fill_index_q;
  logic                                               playing_q;

  // Align results
  logic                                               complete;
  logic                                               overrun;
  logic          [               3:0]                 num_ops;
  logic          [     PacketOps-1:0]                 last_op;
  logic          [     PacketOps-1:0][          31:0] ops;
  logic          [        PcBits-1:0]                 queue_pc;
  logic                                               wrapped;
  logic          [   AlignPcBits-1:0]                 queue_next_pc;

  // Candidate bundle
  gj_fe_bundle_t                                      play_head;
  logic                                               play_valid;
  logic                                               play_last;
  logic          [     PacketOps-1:0]                 end_match;
  logic                                               queue_end;
  gj_fe_bundle_t                                      candidate;
  gj_fe_bundle_t                                      fill_bundle;
  logic                                               candidate_valid;
  logic                                               take;
  logic                                               faulted;

  // Execute permission
  logic          [    NumRegions-1:0]                 exec_region_q;
  line_t         [    NumRegions-1:0]                 exec_base_q;
  line_t         [    NumRegions-1:0]                 exec_limit_q;
  line_t                                              align_line;
  logic          [     PermLines-1:0]                 line_exec;
  logic                                               exec_valid_q;
  logic                                               exec_here_q;
  logic                                               exec_next_q;
  logic          [     PacketOps-1:0]                 ends_next;
  logic          [     PacketOps-1:0]                 moves_next;
  logic                                               exec_cross_fault;
  logic                                               line_step;

  // Loop decisions
  logic                                               inner_active;
  logic          [               1:0]                 inner_level;
  logic          [        PcBits-1:0]                 inner_start;
  logic          [        PcBits-1:0]                 inner_end;
  logic          [              15:0]                 inner_count;
  logic                                               loop_end;
  logic                                               loop_again;
  logic                                               at_start;
  logic                                               fill_write;
  logic          [      FillBits-1:0]                 fill_index;
  logic                                               fill_done;
  logic                                               begin_play;
  logic                                               end_play;
  logic                                               loop_back;
  logic                                               filling_next;
  logic                                               playing_next;
  logic                                               buffer_flush;
  logic          [PacketAddrBits-1:0]                 packet_carry;
  logic          [PacketAddrBits-1:0]                 packet_next;

  // Assemble the align window
  assign second   = (head_q == LastSlot) ? '0 : head_q + 1'b1;
  assign queue_pc = align_pc_q[PcBits-1:0];
  assign wrapped  = align_pc_q[PcBits];

  gj_fetch_align u_align (
      .window_i   ({queue_q[second], queue_q[head_q]}),
      .present_i  ({count_q > QueueCountBits'(1), count_q != '0}),
      .head_last_i(queue_pc[PcBits-1:5] == LastPacket),
      .offset_i   (queue_pc[4:2]),
      .complete_o (complete),
      .overrun_o  (overrun),
      .num_ops_o  (num_ops),
      .last_o     (last_op),
      .ops_o      (ops)
  );

  assign queue_next_pc = align_pc_q + AlignPcBits'({num_ops, 2'b00});

  // Register the execute view of the regions as lines of the 16-bit PC space
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_region_q <= '0;
    end else begin
      for (int r = 0; r < NumRegions; r++) begin
        exec_region_q[r] <= regions_i[r].enable && regions_i[r].exec
                         && regions_i[r].base[31:PcBits] == '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < NumRegions; r++) begin
      exec_base_q[r] <= regions_i[r].base[PcBits-1:LineShift];
      exec_limit_q[r] <= (regions_i[r].limit[31:PcBits] != '0) ? '1
                       : regions_i[r].limit[PcBits-1:LineShift];
    end
  end

  // Look up the align line and the two lines after it. The line above the top one wraps to
  // line 0, which only a bundle past the end of program memory reaches, and that faults first.
  assign align_line = queue_pc[PcBits-1:LineShift];

  for (genvar i = 0; i < PermLines; i++) begin : g_line_exec
    line_t line;

    assign line = align_line + line_t'(i);

    always_comb begin
      line_exec[i] = 1'b0;
      for (int r = 0; r < NumRegions; r++) begin
        if (exec_region_q[r] && exec_base_q[r] <= line && line <= exec_limit_q[r]) begin
          line_exec[i] = 1'b1;
        end
      end
    end
  end

  // Mark the bundle ends whose last word, or whose next PC, lies in the next line
  for (genvar k = 0; k < PacketOps; k++) begin : g_line_end
    assign ends_next[k]  = int'(queue_pc[LineShift-1:2]) + k >= LineWords;
    assign moves_next[k] = int'(queue_pc[LineShift-1:2]) + k + 1 >= LineWords;
  end

  assign exec_cross_fault = !exec_next_q && |(last_op & ends_next);
  assign line_step = take && !playing_q && !faulted && |(last_op & moves_next);

  // Hold the permission of the align line and the next one for the following cycle, so align
  // only selects. After a redirect or loop-back, align waits one cycle for the permission of its
  // new line, which the refill of the queue hides.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exec_valid_q <= 1'b0;
      exec_here_q  <= 1'b0;
      exec_next_q  <= 1'b0;
    end else begin
      exec_valid_q <= !redirect_i.valid && !loop_back;
      if (line_step) begin
        exec_here_q <= line_exec[1];
        exec_next_q <= line_exec[2];
      end else begin
        exec_here_q <= line_exec[0];
        exec_next_q <= line_exec[1];
      end
    end
  end

  // Compare every possible bundle end with the loop end while align runs
  for (genvar k = 0; k < PacketOps; k++) begin : g_end
    assign end_match[k] = queue_pc + PcBits'(4 * (k + 1)) == inner_end;
  end

  // Match the loop end on the scan's one-hot last op, which skips the count and its decode
  assign queue_end = |(last_op & end_match);

  // Pick the next bundle from the buffer or the queue
  always_comb begin
    candidate         = '0;
    candidate.valid   = 1'b1;
    candidate.pc      = queue_pc;
    candidate.next_pc = queue_pc;
    candidate.fault   = FaultNone;
    candidate_valid   = 1'b0;
    if (stopped_q) begin
      candidate_valid = 1'b0;
    end else if (playing_q) begin
      candidate_valid = play_valid;
      candidate       = play_head;
    end else if (!exec_valid_q) begin
      candidate_valid = 1'b0;
    end else if (wrapped) begin
      candidate_valid = 1'b1;
      candidate.fault = FaultFetch;
    end else if (!exec_here_q) begin
      candidate_valid = 1'b1;
      candidate.fault = FaultExec;
    end else if (overrun) begin
      candidate_valid = 1'b1;
      candidate.fault = FaultFetch;
    end else if (exec_cross_fault) begin
      candidate_valid = 1'b1;
      candidate.fault = FaultExec;
    end else if (complete) begin
      candidate_valid   = 1'b1;
      candidate.next_pc = queue_next_pc[PcBits-1:0];
      candidate.num_ops = num_ops;
      candidate.ops     = ops;
    end
  end

  assign faulted = candidate.fault != FaultNone;
  assign take = candidate_valid && (!out_valid_q || bundle_ready_i);

  // Find the innermost active loop level and read it, level 0 when none is active
  always_comb begin
    inner_active = 1'b0;
    inner_level  = 2'd0;
    inner_start  = loops_q[0].start;
    inner_end    = loops_q[0].end_pc;
    inner_count  = loops_q[0].count;
    for (int l = 0; l < LoopLevels; l++) begin
      if (loops_q[l].active) begin
        inner_active = 1'b1;
        inner_level  = 2'(l);
        inner_start  = loops_q[l].start;
        inner_end    = loops_q[l].end_pc;
        inner_count  = loops_q[l].count;
      end
    end
  end

  assign loop_end = inner_active && !faulted && (playing_q ? play_last : queue_end);
  assign loop_again = loop_end && inner_count > 16'd1;

  // Fill the buffer on the first pass over the innermost body
  assign at_start = inner_active && !playing_q && !faulted && queue_pc == inner_start;
  assign fill_write = take && !playing_q && !faulted && (filling_q || at_start);
  assign fill_index = filling_q ? fill_index_q : '0;
  assign fill_done = fill_write && loop_end;
  assign begin_play = fill_done && loop_again;
  assign end_play = take && playing_q && (faulted || (loop_end && !loop_again));
  assign loop_back = take && loop_again && !playing_q && !begin_play;

  assign filling_next = fill_write ? (!loop_end && fill_index != LastFill) : (filling_q && !take);
  assign playing_next = begin_play || (playing_q && !end_play);
  assign buffer_flush = redirect_i.valid || (!filling_next && !playing_next);

  // Fill from the align results without the candidate select. A fill write excludes playback
  // and faults, so the candidate holds the same bundle whenever the buffer takes it.
  always_comb begin
    fill_bundle         = '0;
    fill_bundle.valid   = 1'b1;
    fill_bundle.pc      = queue_pc;
    fill_bundle.next_pc = queue_next_pc[PcBits-1:0];
    fill_bundle.num_ops = num_ops;
    fill_bundle.ops     = ops;
    fill_bundle.fault   = FaultNone;
  end

  gj_fetch_loopbuf u_loopbuf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (buffer_flush),
      .write_i       (fill_write && !redirect_i.valid),
      .write_index_i (fill_index),
      .write_bundle_i(fill_bundle),
      .length_i      ({1'b0, fill_index} + 6'd1),
      .play_i        (playing_q),
      .pop_i         (take && playing_q),
      .head_valid_o  (play_valid),
      .head_last_o   (play_last),
      .head_o        (play_head)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q    <= 1'b0;
      fill_index_q <= '0;
      playing_q    <= 1'b0;
    end else if (redirect_i.valid) begin
      filling_q <= 1'b0;
      playing_q <= 1'b0;
    end else begin
      filling_q <= filling_next;
      playing_q <= playing_next;
      if (fill_write) begin
        fill_index_q <= fill_index + 1'b1;
      end
    end
  end

  // Step the front-end loop copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loops_q <= '0;
    end else if (redirect_i.valid) begin
      loops_q <= redirect_i.loops;
    end else if (take && loop_end) begin
      if (loop_again) begin
        loops_q[inner_level].count <= inner_count - 16'd1;
      end else begin
        loops_q[inner_level].active <= 1'b0;
      end
    end
  end

  // Advance align and stop after a fault
  assign pop = take && !playing_q && !faulted && ({1'b0, queue_pc[4:2]} + num_ops > 4'd7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_pc_q <= '0;
      stopped_q  <= 1'b1;
    end else if (redirect_i.valid) begin
      align_pc_q <= {1'b0, redirect_i.pc[PcBits-1:2], 2'b00};
      stopped_q  <= 1'b0;
    end else if (take) begin
      if (faulted) begin
        stopped_q <= 1'b1;
      end else if (loop_back) begin
        align_pc_q <= {1'b0, inner_start[PcBits-1:2], 2'b00};
      end else if (!playing_q) begin
        align_pc_q <= queue_next_pc;
      end
    end
  end

  // Request packets while the queue has room
  assign room = count_q + QueueCountBits'(pending_q) < QueueCountBits'(QueueDepth);
  assign fetch_req_o = run_i && (redirect_i.valid
                    || (!stopped_q && !playing_q && !fetch_end_q && room));
  assign fetch_urgent_o = redirect_i.valid || urgent_q;
  assign fetch_packet_o = redirect_i.valid ? redirect_i.pc[PcBits-1:5] : fetch_packet_q;

  // Form the next packet as a toggle mask of the early address bits, so the late grant only
  // selects. Written as an add, it became a carry chain fed by the grant.
  assign packet_carry[0] = 1'b1;

  for (genvar i = 1; i < PacketAddrBits; i++) begin : g_carry
    assign packet_carry[i] = &fetch_packet_o[i-1:0];
  end

  assign packet_next = fetch_packet_o ^ packet_carry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_packet_q <= '0;
      fetch_end_q    <= 1'b1;
      urgent_q       <= 1'b0;
      pending_q      <= 1'b0;
    end else begin
      pending_q <= fetch_gnt_i && (redirect_i.valid || !loop_back);
      if (redirect_i.valid || !loop_back) begin
        if (fetch_gnt_i) begin
          fetch_packet_q <= packet_next;
          fetch_end_q    <= fetch_packet_o == LastPacket;
          urgent_q       <= 1'b0;
        end else if (redirect_i.valid) begin
          fetch_packet_q <= fetch_packet_o;
          fetch_end_q    <= 1'b0;
          urgent_q       <= 1'b1;
        end
      end else begin
        fetch_packet_q <= inner_start[PcBits-1:5];
        fetch_end_q    <= 1'b0;
        urgent_q       <= 1'b1;
      end
    end
  end

  // Queue pointers, a flush drops the packet returning in the same cycle
  assign flush = redirect_i.valid || loop_back;
  assign push  = pending_q && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == LastSlot) ? '0 : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= second;
      end
      count_q <= count_q + QueueCountBits'(push) - QueueCountBits'(pop);
    end
  end

  for (genvar i = 0; i < QueueDepth; i++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (push && tail_q == QueuePtrBits'(i)) begin
        queue_q[i] <= packet_i;
      end
    end
  end

  // Hold the bundle until decode takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (redirect_i.valid) begin
      out_valid_q <= 1'b0;
    end else if (take) begin
      out_valid_q <= 1'b1;
    end else if (bundle_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      out_q <= candidate;
    end
  end

  always_comb begin
    bundle_o       = out_q;
    bundle_o.valid = out_valid_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_q && !bundle_ready_i && !redirect_i.valid |=> $stable(
      bundle_o
  ))
  else $error("gj_fetch_thread: bundle changed while held");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q + QueueCountBits'(pending_q) <= QueueCountBits'(QueueDepth))
  else $error("gj_fetch_thread: fetch queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("gj_fetch_thread: fetch queue underflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_gnt_i |-> fetch_req_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(filling_q && playing_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) playing_q |-> inner_active);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_write |-> fill_bundle == candidate)
  else $error("gj_fetch_thread: loop buffer fill differs from the taken bundle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) bundle_o.valid |->
    bundle_o.next_pc == bundle_o.pc + {10'd0, bundle_o.num_ops, 2'b00});
`endif

endmodule
