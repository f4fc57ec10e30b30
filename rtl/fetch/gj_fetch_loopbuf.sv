// Loop buffer of one thread

module gj_fetch_loopbuf
  import gj_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    input  logic                write_i,
    input  logic          [4:0] write_index_i,
    // Valid and fault are implied for a buffered bundle, so they are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  gj_fe_bundle_t       write_bundle_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [5:0] length_i,
    input  logic                play_i,
    input  logic                pop_i,
    output logic                head_valid_o,
    output logic                head_last_o,
    output gj_fe_bundle_t       head_o
);

  localparam int unsigned Entries = LoopBufBundles;
  localparam int unsigned IndexBits = $clog2(Entries);
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned SeedEntries = 2;

  typedef struct packed {
    logic [PcBits-1:0]          pc;
    logic [PcBits-1:0]          next_pc;
    logic [3:0]                 num_ops;
    logic [PacketOps-1:0][31:0] ops;
  } entry_t;

  localparam int unsigned EntryBits = $bits(entry_t);

  entry_t                 write_entry;
  entry_t                 read_entry;
  entry_t                 fifo_data;
  entry_t                 fifo_head;
  logic                   fifo_push;
  logic                   fifo_full;
  logic                   fifo_empty;
  logic   [          1:0] fifo_count;
  logic                   seed;
  logic                   bypass;
  entry_t                 head_entry;
  logic                   read_room;
  logic                   read_issue;
  logic                   read_pending_q;
  logic   [IndexBits-1:0] read_index_q;
  logic   [IndexBits-1:0] last_index_q;
  logic   [IndexBits-1:0] head_index_q;

  assign write_entry = '{
          pc: write_bundle_i.pc,
          next_pc: write_bundle_i.next_pc,
          num_ops: write_bundle_i.num_ops,
          ops: write_bundle_i.ops
      };

  gj_ram_1r1w #(
      .Depth(Entries),
      .Width(EntryBits)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read_room),
      .raddr_i(read_index_q),
      .rdata_o(read_entry),
      .we_i   (write_i),
      .waddr_i(write_index_i),
      .wdata_i(write_entry)
  );

  // Seed the first two entries while filling, so playback starts without a gap
  assign seed = write_i && write_index_i < IndexBits'(SeedEntries);

  // Pass returning data straight through when the prefetch queue is empty
  assign bypass = fifo_empty && read_pending_q;
  assign fifo_push = seed || (read_pending_q && !flush_i && !(bypass && pop_i));
  assign fifo_data = read_pending_q ? read_entry : write_entry;

  // Prefetch queue. The free entry at the write pointer is loaded whenever the queue has room,
  // and only the pointers and the count take the push, pop and flush, which arrive late from
  // the stop-bit scan and the loop end. An entry loaded without a push is never read.
  localparam logic [1:0] LastEntry = 2'(PrefetchDepth - 1);

  entry_t [PrefetchDepth-1:0] queue_q;
  logic   [              1:0] queue_write_q;
  logic   [              1:0] queue_read_q;
  logic   [              1:0] queue_count_q;
  logic                       do_push;
  logic                       do_pop;

  assign fifo_full  = queue_count_q == 2'(PrefetchDepth);
  assign fifo_empty = queue_count_q == '0;
  assign fifo_count = queue_count_q;
  assign do_push    = fifo_push && !fifo_full;
  assign do_pop     = pop_i && !bypass && !fifo_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (flush_i) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (do_push) begin
        queue_write_q <= (queue_write_q == LastEntry) ? '0 : queue_write_q + 1'b1;
      end
      if (do_pop) begin
        queue_read_q <= (queue_read_q == LastEntry) ? '0 : queue_read_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

  for (genvar i = 0; i < PrefetchDepth; i++) begin : g_queue
    always_ff @(posedge clk_i) begin
      if (!fifo_full && queue_write_q == 2'(i)) begin
        queue_q[i] <= fifo_data;
      end
    end
  end

  // Read the head entry, entry 0 for the unused pointer value
  always_comb begin
    fifo_head = queue_q[0];
    for (int i = 1; i < PrefetchDepth; i++) begin
      if (queue_read_q == 2'(i)) begin
        fifo_head = queue_q[i];
      end
    end
  end

  // Read ahead while the prefetch queue has room
  assign read_room  = play_i && ({1'b0, fifo_count} + {1'b0, read_pending_q} < 3'(PrefetchDepth));
  assign read_issue = read_room && !flush_i;

  // Load the playback pointers in every idle cycle and step them without the flush, so the late
  // start and end decisions reach none of them. A flush always ends playback, and the pointers are
  // reloaded before the next one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_index_q   <= '0;
      last_index_q   <= '0;
    end else begin
      read_pending_q <= read_issue;

      // Step first and reload after it, so that the idle reload wins without an else-if, which would
      // leave x in the equivalence check's reference
      if (read_room) begin
        read_index_q <= (read_index_q == last_index_q) ? '0 : read_index_q + 1'b1;
      end
      if (!play_i) begin
        last_index_q <= IndexBits'(length_i - 6'd1);
        read_index_q <= (length_i > 6'(SeedEntries)) ? IndexBits'(SeedEntries) : '0;
      end
    end
  end

  // Track the entry at the head, so the loop end needs no compare on read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_index_q <= '0;
    end else if (!play_i) begin
      head_index_q <= '0;
    end else if (pop_i) begin
      head_index_q <= (head_index_q == last_index_q) ? '0 : head_index_q + 1'b1;
    end
  end

  assign head_last_o = head_index_q == last_index_q;
  assign head_valid_o = !fifo_empty || read_pending_q;
  assign head_entry = bypass ? read_entry : fifo_head;
  assign head_o = '{
          valid: 1'b1,
          pc: head_entry.pc,
          next_pc: head_entry.next_pc,
          num_ops: head_entry.num_ops,
          fault: FaultNone,
          ops: head_entry.ops
      };

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(seed && read_pending_q))
  else $error("gj_fetch_loopbuf: seed and read return in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> !fifo_full)
  else $error("gj_fetch_loopbuf: prefetch overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_i inside {[1 : Entries]});
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && !bypass |-> !fifo_empty)
  else $error("gj_fetch_loopbuf: prefetch pop while empty");
`endif

endmodule
