// LSU order and forwarding search

module gj_lsu_order
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type span_t = logic,
    parameter type record_t = logic,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Entries = MemCredits,
    localparam int unsigned AllEntries = Threads * Entries,
    localparam int unsigned EntryBits = $clog2(AllEntries),
    localparam int unsigned LocalBits = $clog2(MemCredits),
    localparam int unsigned ThreadSel = (Threads > 1) ? $clog2(Threads) : 1,
    localparam int unsigned OffBits = $clog2(Cfg.vec_bits / 8)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  span_t    [           1:0]                 new_span_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The search reads the valid, store and slot order flags of a request, and the order fields
    // of an entry only
    input  gj_mreq_t [           1:0]                 mreq_i,
    input  record_t  [AllEntries-1:0]                 entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [           1:0]                 new_req_i,
    input  logic     [           1:0][ThreadBits-1:0] new_thread_i,
    output logic     [           1:0][   Entries-1:0] hazard_o,
    output logic     [           1:0][ EntryBits-1:0] fwd_entry_o,
    output logic                                      pair_o,
    output logic                                      pair_hazard_o,
    output logic                                      pair_fwd_o,
    output logic                                      elder_o,
    output logic                                      young_o,
    output logic     [           1:0]                 fwd_o,
    output logic     [           1:0]                 fwd_pair_o,
    output logic     [           1:0]                 behind_o
);

  typedef logic [OffBits-1:0] off_t;
  typedef logic [OffBits:0] end_t;
  typedef logic [EntryBits-1:0] entry_t;

  function automatic logic overlap(input span_t a, input span_t b);
    return (a.line0 == b.line0 && |(a.mask0 & b.mask0))
        || (b.two && a.line0 == b.line1 && |(a.mask0 & b.mask1))
        || (a.two && a.line1 == b.line0 && |(a.mask1 & b.mask0))
        || (a.two && b.two && a.line0 == b.line0 && |(a.mask1 & b.mask1));
  endfunction

  // The same test as overlap, from byte offsets instead of shifted masks
  // Each first-line byte range is [off, end) and each second-line range [0, off), and the line
  // matches arrive as flags so that the entry side can form them from its own registers.
  function automatic logic overlap_at(input logic same00, input logic same01, input logic same10,
                                      input off_t a_off, input end_t a_end, input logic a_two,
                                      input off_t b_off, input end_t b_end, input logic b_two);
    return (same00 && end_t'(a_off) < b_end && end_t'(b_off) < a_end)
        || (b_two && same01 && a_off < b_off)
        || (a_two && same10 && b_off < a_off)
        || (a_two && b_two && same00);
  endfunction

  // Every byte of inner is written by outer
  function automatic logic contains(input span_t outer, input span_t inner);
    logic first_ok;
    logic second_ok;
    first_ok = (inner.line0 == outer.line0 && (inner.mask0 & ~outer.mask0) == '0)
            || (outer.two && inner.line0 == outer.line1 && (inner.mask0 & ~outer.mask1) == '0);
    second_ok = !inner.two
             || (inner.line1 == outer.line0 && (inner.mask1 & ~outer.mask0) == '0)
             || (outer.two && inner.line1 == outer.line1 && (inner.mask1 & ~outer.mask1) == '0);
    return first_ok && second_ok;
  endfunction

  // The same test as contains, from byte offsets
  // Flag same_io is set when line i of inner equals line o of outer.
  function automatic logic contains_at(input logic same00, input logic same01, input logic same10,
                                       input logic same11, input off_t out_off, input end_t out_end,
                                       input logic out_two, input off_t in_off, input end_t in_end,
                                       input logic in_two);
    logic first_ok;
    logic second_ok;
    first_ok = (same00 && in_off >= out_off && in_end <= out_end)
            || (out_two && same01 && in_end <= end_t'(out_off));
    second_ok = !in_two
             || (same10 && out_off == '0 && end_t'(in_off) <= out_end)
             || (out_two && same11 && in_off <= out_off);
    return first_ok && second_ok;
  endfunction

  // Order against the older entries of the issuing thread
  logic [1:0][Entries-1:0] fwd_hot;
  logic [1:0]              entry_fwd;
  logic [1:0]              entry_behind;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [Entries-1:0]              hit;
      logic [Entries-1:0]              contained;
      logic [Entries-1:0]              store_hit;
      logic [Entries-1:0]              youngest;
      logic [Entries-1:0]              active;
      int                              base;
      base = int'(new_thread_i[s][ThreadSel-1:0]) * Entries;
      for (int i = 0; i < Entries; i++) begin
        active[i] = entry_i[base+i].valid && (entry_i[base+i].pend0 || entry_i[base+i].pend1);
      end
      for (int i = 0; i < Entries; i++) begin
        logic same_line;
        logic next_line;
        logic line_before;
        same_line = new_span_i[s].line0 == entry_i[base+i].span.line0;
        next_line = new_span_i[s].line0 == entry_i[base+i].span.line1;
        line_before = new_span_i[s].line0 == entry_i[base+i].span.prior;
        hit[i] = active[i] && overlap_at(
          same_line,
          next_line,
          line_before,
          new_span_i[s].off,
          new_span_i[s].last,
          new_span_i[s].two,
          entry_i[base+i].span.off,
          entry_i[base+i].span.last,
          entry_i[base+i].span.two
        );
        contained[i] = contains_at(
          same_line,
          next_line,
          line_before,
          same_line,
          entry_i[base+i].span.off,
          entry_i[base+i].span.last,
          entry_i[base+i].span.two,
          new_span_i[s].off,
          new_span_i[s].last,
          new_span_i[s].two
        );
        hazard_o[s][i] = hit[i] && (entry_i[base+i].store || mreq_i[s].store);
        store_hit[i] = hit[i] && entry_i[base+i].store;
      end
      // A younger overlapping store that also overlaps entry i waits for it
      // Every store that overlaps the new load and is younger than a store that holds all of the
      // load's bytes overlaps that store, so its dependence bits tell the youngest one.
      for (int i = 0; i < Entries; i++) begin
        logic younger_hit;
        younger_hit = 1'b0;
        for (int j = 0; j < Entries; j++) begin
          if (store_hit[j] && entry_i[base+j].deps[i]) younger_hit = 1'b1;
        end
        youngest[i]   = store_hit[i] && !younger_hit;
        fwd_hot[s][i] = youngest[i] && !mreq_i[s].store && contained[i];
      end
      entry_fwd[s] = |fwd_hot[s];
      entry_behind[s] = |hazard_o[s] && !entry_fwd[s];
      begin
        logic [LocalBits-1:0] index;
        index = '0;
        for (int i = 0; i < Entries; i++) begin
          if (fwd_hot[s][i]) index = index | LocalBits'(i);
        end
        fwd_entry_o[s] = entry_t'(base) + entry_t'(index);
      end
    end
  end

  // Same-bundle order by encoded slot
  logic elder;

  assign elder   = mreq_i[0].enc_m1;
  assign elder_o = elder;
  assign pair_o  = new_req_i[0] && new_req_i[1] && new_thread_i[0] == new_thread_i[1];
  assign young_o = pair_o ? !elder : 1'b1;

  // Line matches of the two new accesses
  logic pair_same;
  logic pair_next0;
  logic pair_next1;

  assign pair_same = new_span_i[0].line0 == new_span_i[1].line0;
  assign pair_next0 = new_span_i[0].line0 == new_span_i[1].line1;
  assign pair_next1 = new_span_i[0].line1 == new_span_i[1].line0;
  assign pair_hazard_o = pair_o && overlap_at(
      pair_same,
      pair_next0,
      pair_next1,
      new_span_i[0].off,
      new_span_i[0].last,
      new_span_i[0].two,
      new_span_i[1].off,
      new_span_i[1].last,
      new_span_i[1].two
  ) && (mreq_i[0].store || mreq_i[1].store);
  assign pair_fwd_o = pair_hazard_o && mreq_i[elder].store && !mreq_i[!elder].store && contains_at(
      pair_same,
      elder ? pair_next0 : pair_next1,
      elder ? pair_next1 : pair_next0,
      pair_same,
      new_span_i[elder].off,
      new_span_i[elder].last,
      new_span_i[elder].two,
      new_span_i[!elder].off,
      new_span_i[!elder].last,
      new_span_i[!elder].two
  );

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (pair_hazard_o && s != int'(elder)) begin
        fwd_o[s] = pair_fwd_o;
        fwd_pair_o[s] = 1'b1;
        behind_o[s] = !pair_fwd_o;
      end else begin
        fwd_o[s] = entry_fwd[s];
        fwd_pair_o[s] = 1'b0;
        behind_o[s] = entry_behind[s];
      end
    end
  end

`ifndef SYNTHESIS
  // Check that a request's thread exists in this build
  // The entry groups are indexed with only the build's thread bits, so a higher thread would
  // silently reach another thread's entries.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < 2; s++) begin
        assert (!mreq_i[s].valid || 32'(new_thread_i[s]) < Threads)
        else $error("slot %0d: thread %0d is past the build's %0d threads", s, new_thread_i[s],
                    Threads);
      end
    end
  end

  // The offset form of the overlap test agrees with the masks
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int s = 0; s < 2; s++) begin
        for (int e = 0; e < AllEntries; e++) begin
          assert (overlap_at(
              new_span_i[s].line0 == entry_i[e].span.line0,
              new_span_i[s].line0 == entry_i[e].span.line1,
              new_span_i[s].line0 == entry_i[e].span.prior,
              new_span_i[s].off,
              new_span_i[s].last,
              new_span_i[s].two,
              entry_i[e].span.off,
              entry_i[e].span.last,
              entry_i[e].span.two
          ) == overlap(
              new_span_i[s], entry_i[e].span
          ) || !entry_i[e].valid || !mreq_i[s].valid)
          else $error("slot %0d and entry %0d: offset overlap disagrees with the masks", s, e);
        end
      end
      for (int s = 0; s < 2; s++) begin
        for (int e = 0; e < AllEntries; e++) begin
          assert (contains_at(
              new_span_i[s].line0 == entry_i[e].span.line0,
              new_span_i[s].line0 == entry_i[e].span.line1,
              new_span_i[s].line0 == entry_i[e].span.prior,
              new_span_i[s].line0 == entry_i[e].span.line0,
              entry_i[e].span.off,
              entry_i[e].span.last,
              entry_i[e].span.two,
              new_span_i[s].off,
              new_span_i[s].last,
              new_span_i[s].two
          ) == contains(
              entry_i[e].span, new_span_i[s]
          ) || !entry_i[e].valid || !mreq_i[s].valid)
          else $error("slot %0d and entry %0d: offset containment disagrees with the masks", s, e);
        end
      end
      assert (pair_hazard_o == (pair_o && overlap(
          new_span_i[0], new_span_i[1]
      ) && (mreq_i[0].store || mreq_i[1].store)))
      else $error("same-bundle overlap disagrees with the masks");
      assert (pair_fwd_o == (pair_hazard_o && mreq_i[elder].store && !mreq_i[!elder].store
                             && contains(
          new_span_i[elder], new_span_i[!elder]
      )))
      else $error("same-bundle containment disagrees with the masks");
    end
  end
`endif

endmodule
