// LSU bank and lane replay queues

module gj_lsu_queues
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter type span_t = logic,
    parameter type elem_t = logic,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Entries = MemCredits,
    localparam int unsigned AllEntries = Threads * Entries,
    localparam int unsigned EntryBits = $clog2(AllEntries),
    localparam int unsigned EntrySpan = 2 ** EntryBits,
    localparam int unsigned CountBits = $clog2(AllEntries + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The appends read the lines of a span only
    input  span_t [           1:0]                   new_span_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     young_i,
    input  logic  [           1:0]                   alloc_i,
    input  logic  [           1:0]                   lane_only_i,
    input  logic  [           1:0]                   fresh_pend0_i,
    input  logic  [           1:0]                   fresh_pend1_i,
    input  logic  [           1:0][   EntryBits-1:0] alloc_entry_i,
    input  logic  [AllEntries-1:0]                   blocked_i,
    input  logic  [  NumBanks-1:0]                   use_bank_i,
    input  logic                                     hold_pop_i,
    output logic  [  NumBanks-1:0]                   head_valid_o,
    output logic  [  NumBanks-1:0]                   head_blocked_o,
    output elem_t [  NumBanks-1:0]                   head_o,
    output logic  [  NumBanks-1:0][   CountBits-1:0] count_o,
    output logic                                     hold_valid_o,
    output logic  [ EntryBits-1:0]                   hold_entry_o
);

  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [BankBits-1:0] bank_t;

  // Order the new accesses, the older one first
  logic [1:0] order;

  assign order[0] = !young_i;
  assign order[1] = young_i;

  // Pad the flags to every index a head can hold, so that no read passes their end
  logic [EntrySpan-1:0] blocked_pad;

  assign blocked_pad = EntrySpan'(blocked_i);

  // Bank queues: the two new accesses, and the head that must wait
  logic  [NumBanks-1:0]      head_valid;
  elem_t [NumBanks-1:0]      head;
  logic  [NumBanks-1:0]      head_blocked;
  logic  [NumBanks-1:0][1:0] push;
  elem_t [NumBanks-1:0][1:0] push_elem;
  logic  [NumBanks-1:0]      pop;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      head_blocked[b] = head_valid[b] && blocked_pad[head[b].entry];
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < 2; k++) begin
        int s;
        logic want0;
        logic want1;
        s = int'(order[k]);
        want0 = fresh_pend0_i[s] && bank_of_line(new_span_i[s].line0) == bank_t'(b);
        want1 = fresh_pend1_i[s] && bank_of_line(new_span_i[s].line1) == bank_t'(b);
        push[b][k] = alloc_i[s] && (want0 || want1);
        push_elem[b][k].entry = alloc_entry_i[s];
        push_elem[b][k].line1 = !want0;
      end
    end
  end

  assign pop = head_blocked | use_bank_i;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    gj_lsu_queue #(
        .elem_t(elem_t),
        .Depth (AllEntries),
        .Again (1'b1)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .new_push_i  (push[b]),
        .new_elem_i  (push_elem[b]),
        .again_i     (head_blocked[b]),
        .pop_i       (pop[b]),
        .head_valid_o(head_valid[b]),
        .head_o      (head[b]),
        .count_o     (count_o[b])
    );
  end

  assign head_valid_o   = head_valid;
  assign head_blocked_o = head_blocked;
  assign head_o         = head;

  // Lane queue of the entries that wait only for a lane
  logic  [1:0] hold_push;
  elem_t [1:0] hold_elem;
  /* verilator lint_off UNUSEDSIGNAL */
  // The lane queue keeps no line
  elem_t       hold_head;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      int s;
      s = int'(order[k]);
      hold_push[k] = alloc_i[s] && lane_only_i[s];
      hold_elem[k].entry = alloc_entry_i[s];
      hold_elem[k].line1 = 1'b0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The lane queue's occupancy is not counted
  gj_lsu_queue #(
      .elem_t(elem_t),
      .Depth (AllEntries),
      .Again (1'b0)
  ) u_hold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .new_push_i  (hold_push),
      .new_elem_i  (hold_elem),
      .again_i     (1'b0),
      .pop_i       (hold_pop_i),
      .head_valid_o(hold_valid_o),
      .head_o      (hold_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign hold_entry_o = hold_head.entry;

`ifndef SYNTHESIS
  // A pending line appends to its own bank only once
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_sva
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(push[b][0] && push[b][1] && push_elem[b][0].entry == push_elem[b][1].entry))
    else $error("bank %0d: one entry appended twice in a cycle", b);
  end
`endif

endmodule
