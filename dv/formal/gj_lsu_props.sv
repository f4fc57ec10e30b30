// Load-store unit properties

// The prover takes one expression per property, so reset is sampled as data here.
/* verilator lint_off SYNCASYNCNET */
// Data paths, faults and counters are not checked.
/* verilator lint_off UNUSEDSIGNAL */

module gj_lsu_check
  import gj_pkg::*;
#(
    parameter gj_cfg_t Cfg = GjLargeCfg,
    parameter int unsigned Group = 0,
    parameter type record_t = logic,
    localparam int unsigned Threads = Cfg.threads,
    localparam int unsigned Entries = MemCredits,
    localparam int unsigned AllEntries = Threads * Entries,
    localparam int unsigned EntryBits = $clog2(AllEntries),
    localparam int unsigned CountBits = $clog2(AllEntries + 1),
    localparam int unsigned VecBytes = Cfg.vec_bits / 8,
    localparam int unsigned OffBits = $clog2(VecBytes)
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input gj_mreq_t [           1:0]                             mreq_i,
    input logic     [   Threads-1:0]                             kill_i,
    input logic     [   Threads-1:0][                       3:0] credit_ret_i,
    input record_t  [AllEntries-1:0]                             entry_i,
    input logic     [AllEntries-1:0]                             blocked_i,
    input logic     [  NumBanks-1:0]                             forced_i,
    input logic     [           2:0]                             agent_force_i,
    input logic     [           1:0]                             alloc_i,
    input logic     [           1:0][             EntryBits-1:0] alloc_entry_i,
    input logic     [AllEntries-1:0]                             free_now_i,
    input logic     [AllEntries-1:0]                             replay_done_i,
    input logic     [AllEntries-1:0]                             use0_i,
    input logic     [AllEntries-1:0]                             use1_i,
    input logic     [  NumBanks-1:0]                             use_bank_i,
    input logic     [  NumBanks-1:0]                             head_valid_i,
    input logic     [  NumBanks-1:0]                             head_blocked_i,
    input logic     [  NumBanks-1:0]                             pop_i,
    input logic     [  NumBanks-1:0][             EntryBits-1:0] head_entry_i,
    input logic     [  NumBanks-1:0]                             head_line1_i,
    input logic     [  NumBanks-1:0][             CountBits-1:0] queue_count_i,
    input logic     [  NumBanks-1:0][                       1:0] stage_i,
    input logic     [  NumBanks-1:0][1:0][           EntryBits:0] stage_elem_i,
    input logic     [  NumBanks-1:0][AllEntries+1:0][EntryBits:0] ring_i,
    input logic     [  NumBanks-1:0][$clog2(AllEntries+2)-1:0]   ring_read_i,
    input logic                                                  hold_valid_i,
    input logic     [ EntryBits-1:0]                             hold_entry_i,
    input logic     [  AllEntries:0][               EntryBits:0] hold_ring_i,
    input logic     [$clog2(AllEntries+1)-1:0]                   hold_read_i,
    input logic     [ CountBits-1:0]                             hold_count_i,
    input logic     [           1:0]                             hold_stage_i,
    input logic     [           1:0][               EntryBits:0] hold_stage_elem_i,
    input logic                                                  lanes_full_i,
    input logic     [           1:0]                             new_use0_i,
    input logic     [           1:0]                             new_use1_i,
    input logic     [           1:0]                             new_done_i,
    input logic     [           1:0]                             fwd_i,
    input logic     [           1:0]                             lane_only_i
);

  // Replay bound for T threads of C credits, as the LSU chapter derives it for the queues
  localparam int unsigned LaneStalls = (AllEntries + ReturnLanes - 2) / ReturnLanes;
  localparam int unsigned ReplayBound = (16 * AllEntries * (AllEntries + LaneStalls) + 39) / 7;
  localparam int unsigned CreditBits = $clog2(Entries + 1) + 1;
  localparam int unsigned WaitBits = $clog2(ReplayBound + 1) + 1;
  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [VecBytes-1:0] mask_t;
  typedef logic [LineBits-1:0] line_t;

  // Lines and byte masks of an access, as the bank sees them
  typedef struct packed {
    line_t line0;
    line_t line1;
    logic  two;
    mask_t mask0;
    mask_t mask1;
  } bytes_t;

  function automatic bytes_t bytes_of(input line_t line, input logic [OffBits-1:0] off,
                                      input logic vector, input logic [1:0] size);
    bytes_t result;
    logic [2*VecBytes-1:0] window;
    if (vector) begin
      window = {{VecBytes{1'b0}}, {VecBytes{1'b1}}} << off;
    end else begin
      window = (2*VecBytes)'(size == 2'd0 ? 4'b0001 : size == 2'd1 ? 4'b0011 : 4'b1111) << off;
      window[2*VecBytes-1:VecBytes] = '0;
    end
    result.line0 = line;
    result.line1 = line + 1'b1;
    result.two   = window[2*VecBytes-1:VecBytes] != '0;
    result.mask0 = window[VecBytes-1:0];
    result.mask1 = window[2*VecBytes-1:VecBytes];
    return result;
  endfunction

  function automatic int unsigned thread_of(input int unsigned entry);
    return entry / Entries;
  endfunction

  // Decode the entries and the new accesses
  bytes_t [AllEntries-1:0] entry_bytes;
  logic   [AllEntries-1:0] valid;
  logic   [AllEntries-1:0] writes;
  bytes_t [           1:0] new_bytes;
  logic   [           1:0] new_live;
  logic                    pair;
  logic                    elder;

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      entry_bytes[e] = bytes_of(entry_i[e].span.line0, entry_i[e].span.off, entry_i[e].vector,
                                entry_i[e].size);
      valid[e] = entry_i[e].valid;
      writes[e] = entry_i[e].store;
    end
    for (int s = 0; s < 2; s++) begin
      new_bytes[s] = bytes_of(mreq_i[s].addr[OffBits+:LineBits], mreq_i[s].addr[OffBits-1:0],
                              mreq_i[s].vector, mreq_i[s].size);
      new_live[s] = mreq_i[s].valid && mreq_i[s].exec && !kill_i[mreq_i[s].thread];
    end
    pair  = mreq_i[0].valid && mreq_i[0].exec && mreq_i[1].valid && mreq_i[1].exec
            && mreq_i[0].thread == mreq_i[1].thread;
    elder = mreq_i[0].enc_m1;
  end

  // Ghost books: credits, live entries, lines left, lane waits, program order and waits
  logic [   Threads-1:0][CreditBits-1:0] free_q;
  logic [   Threads-1:0][CreditBits-1:0] owed_q;
  logic [AllEntries-1:0]                 live_q;
  logic [AllEntries-1:0]                 open_q;
  logic [AllEntries-1:0]                 todo0_q;
  logic [AllEntries-1:0]                 todo1_q;
  logic [AllEntries-1:0]                 lane_q;
  logic [AllEntries-1:0][AllEntries-1:0] before_q;
  logic [AllEntries-1:0][  WaitBits-1:0] wait_q;

  logic [   Threads-1:0][CreditBits-1:0] arrivals;
  logic [   Threads-1:0][CreditBits-1:0] held;
  logic [   Threads-1:0][CreditBits-1:0] freed;
  logic [   Threads-1:0][CreditBits-1:0] passed;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      arrivals[t] = '0;
      held[t] = '0;
      freed[t] = '0;
      passed[t] = '0;
      for (int i = 0; i < Entries; i++) freed[t] += CreditBits'(free_now_i[t*Entries+i]);
      for (int s = 0; s < 2; s++) begin
        if (mreq_i[s].valid && 32'(mreq_i[s].thread) == t) begin
          arrivals[t] += 1'b1;
          if (!alloc_i[s]) passed[t] += 1'b1;
        end
      end
      for (int i = 0; i < Entries; i++) held[t] += CreditBits'(valid[t*Entries+i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < Threads; t++) free_q[t] <= CreditBits'(Entries);
      owed_q   <= '0;
      live_q   <= '0;
      open_q   <= '0;
      todo0_q  <= '0;
      todo1_q  <= '0;
      lane_q   <= '0;
      before_q <= '0;
      wait_q   <= '0;
    end else begin
      for (int t = 0; t < Threads; t++) begin
        free_q[t] <= free_q[t] - arrivals[t] + CreditBits'(credit_ret_i[t]);
      end

      // Credits of freed entries and of accesses that took no entry are owed for one cycle
      for (int t = 0; t < Threads; t++) owed_q[t] <= freed[t] + passed[t];

      // Retire lines, finished accesses and freed entries
      for (int e = 0; e < AllEntries; e++) begin
        if (use0_i[e]) todo0_q[e] <= 1'b0;
        if (use1_i[e]) todo1_q[e] <= 1'b0;
        if (replay_done_i[e]) begin
          open_q[e] <= 1'b0;
          lane_q[e] <= 1'b0;
        end
        if (free_now_i[e]) live_q[e] <= 1'b0;
        if (open_q[e] && !replay_done_i[e] && wait_q[e] != '1) wait_q[e] <= wait_q[e] + 1'b1;
      end

      // Record each new entry behind every live one
      for (int s = 0; s < 2; s++) begin
        if (alloc_i[s]) begin
          live_q[alloc_entry_i[s]]  <= 1'b1;
          open_q[alloc_entry_i[s]]  <= 1'b1;
          todo0_q[alloc_entry_i[s]] <= !lane_only_i[s] && !new_use0_i[s];
          todo1_q[alloc_entry_i[s]] <= !lane_only_i[s] && new_bytes[s].two && !new_use1_i[s];
          lane_q[alloc_entry_i[s]]  <= lane_only_i[s];
          wait_q[alloc_entry_i[s]]  <= '0;
          for (int o = 0; o < AllEntries; o++) begin
            before_q[alloc_entry_i[s]][o] <= live_q[o] && !free_now_i[o];
            before_q[o][alloc_entry_i[s]] <= 1'b0;
          end
        end
      end

      // Same cycle: the bundle's encoded M0 is older, else physical M0
      if (alloc_i[0] && alloc_i[1]) begin
        if (pair && elder) before_q[alloc_entry_i[0]][alloc_entry_i[1]] <= 1'b1;
        else before_q[alloc_entry_i[1]][alloc_entry_i[0]] <= 1'b1;
      end
    end
  end

  // Credits: free credits, held entries and credits in the return register make up each
  // thread's credits
  logic [Threads-1:0] credit_ok;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      credit_ok[t] = free_q[t] + held[t] + owed_q[t] == CreditBits'(Entries);
    end
  end

  // Ownership: an entry is taken only when free and freed only once, after its lines
  logic alloc_ok;
  logic free_ok;
  logic done_ok;
  logic books_ok;

  always_comb begin
    alloc_ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      if (alloc_i[s] && (live_q[alloc_entry_i[s]]
          || thread_of(32'(alloc_entry_i[s])) != 32'(mreq_i[s].thread))) begin
        alloc_ok = 1'b0;
      end
    end
    if (alloc_i[0] && alloc_i[1] && alloc_entry_i[0] == alloc_entry_i[1]) alloc_ok = 1'b0;

    free_ok = 1'b1;
    done_ok = 1'b1;
    books_ok = valid == live_q;
    for (int e = 0; e < AllEntries; e++) begin
      logic lines_left;
      lines_left = (todo0_q[e] && !use0_i[e]) || (todo1_q[e] && !use1_i[e]);
      if (free_now_i[e] && (!live_q[e] || lines_left || (open_q[e] && !replay_done_i[e]))) begin
        free_ok = 1'b0;
      end
      if (replay_done_i[e] && (!live_q[e] || !open_q[e] || lines_left)) done_ok = 1'b0;
      if (live_q[e] && (entry_i[e].pend0 != todo0_q[e] || entry_i[e].pend1 != todo1_q[e]
                        || entry_i[e].lane_wait != lane_q[e])) begin
        books_ok = 1'b0;
      end
    end
  end

  // Queues: each bank's head, body and stage hold exactly the live entries with a line left on
  // that bank, each line once, and the lane queue the entries that wait for a lane. With every
  // entry counted once, no queue holds more than all the entries of the block.
  function automatic logic needs(input int unsigned e, input int unsigned bank);
    return (todo0_q[e] && 32'(entry_bytes[e].line0[BankBits-1:0]) == bank)
        || (todo1_q[e] && 32'(entry_bytes[e].line1[BankBits-1:0]) == bank);
  endfunction

  // The bank queues' rings have two places more than the entries, for the appends written past
  // the tail, and the lane queue's ring one
  function automatic int unsigned place(input int unsigned read, input int unsigned step,
                                        input int unsigned ring);
    return read + step >= ring ? read + step - ring : read + step;
  endfunction

  logic [NumBanks-1:0][CountBits-1:0] needed;
  logic                               queue_ok;
  logic                               room_ok;

  always_comb begin
    logic [AllEntries-1:0][1:0][CountBits-1:0] seen;
    logic [AllEntries-1:0][CountBits-1:0]      waiting;
    queue_ok = 1'b1;
    room_ok  = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      needed[b] = '0;
      seen = '0;
      if (head_valid_i[b]) seen[head_entry_i[b]][head_line1_i[b]] += 1'b1;
      for (int i = 0; i < AllEntries; i++) begin
        logic [EntryBits:0] elem;
        elem = ring_i[b][place(32'(ring_read_i[b]), i, AllEntries + 2)];
        if (i < 32'(queue_count_i[b])) seen[elem[EntryBits:1]][elem[0]] += 1'b1;
      end
      for (int k = 0; k < 2; k++) begin
        if (stage_i[b][k]) seen[stage_elem_i[b][k][EntryBits:1]][stage_elem_i[b][k][0]] += 1'b1;
      end
      for (int e = 0; e < AllEntries; e++) begin
        logic want0;
        logic want1;
        want0 = live_q[e] && todo0_q[e] && 32'(entry_bytes[e].line0[BankBits-1:0]) == b;
        want1 = live_q[e] && todo1_q[e] && 32'(entry_bytes[e].line1[BankBits-1:0]) == b;
        if (seen[e][0] != CountBits'(want0) || seen[e][1] != CountBits'(want1)) queue_ok = 1'b0;
        if (live_q[e] && needs(e, b)) needed[b] += 1'b1;
      end
      if (32'(queue_count_i[b]) + 32'(head_valid_i[b]) + 32'($countones(stage_i[b])) > AllEntries)
        room_ok = 1'b0;
    end

    waiting = '0;
    if (hold_valid_i) waiting[hold_entry_i] += 1'b1;
    for (int i = 0; i < AllEntries; i++) begin
      logic [EntryBits:0] elem;
      elem = hold_ring_i[place(32'(hold_read_i), i, AllEntries + 1)];
      if (i < 32'(hold_count_i)) waiting[elem[EntryBits:1]] += 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (hold_stage_i[k]) waiting[hold_stage_elem_i[k][EntryBits:1]] += 1'b1;
    end
    for (int e = 0; e < AllEntries; e++) begin
      if (waiting[e] != CountBits'(live_q[e] && lane_q[e])) queue_ok = 1'b0;
    end
  end

  // Stamps: a live entry's allocation stamp is older than those of the entries behind it
  logic stamp_ok;

  always_comb begin
    stamp_ok = 1'b1;
    for (int e = 0; e < AllEntries; e++) begin
      for (int o = 0; o < AllEntries; o++) begin
        logic [$bits(entry_i[0].stamp)-1:0] diff;
        diff = entry_i[o].stamp - entry_i[e].stamp;
        if (live_q[e] && live_q[o] && o != e && before_q[e][o] != diff[$bits(diff)-1]) begin
          stamp_ok = 1'b0;
        end
      end
    end
  end

  // Lines: each line of an access reaches its bank exactly once
  logic line_ok;

  always_comb begin
    line_ok = 1'b1;
    for (int e = 0; e < AllEntries; e++) begin
      if ((use0_i[e] && !(live_q[e] && todo0_q[e])) || (use1_i[e] && !(live_q[e] && todo1_q[e]))) begin
        line_ok = 1'b0;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int c = b + 1; c < NumBanks; c++) begin
        if (use_bank_i[b] && use_bank_i[c] && head_entry_i[b] == head_entry_i[c]
            && head_line1_i[b] == head_line1_i[c]) begin
          line_ok = 1'b0;
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (new_done_i[s] && !fwd_i[s]
          && !(new_use0_i[s] && (!new_bytes[s].two || new_use1_i[s]))) begin
        line_ok = 1'b0;
      end
      if (!new_bytes[s].two && new_use1_i[s]) line_ok = 1'b0;
    end
  end

  // Order: no line of an access is performed while an older access of its thread
  // still has a conflicting line to do
  function automatic logic blocks(input bytes_t older, input logic older_store, input logic left0,
                                  input logic left1, input line_t line, input mask_t mask,
                                  input logic store);
    return (store || older_store)
        && ((left0 && older.line0 == line && |(older.mask0 & mask))
         || (left1 && older.two && older.line1 == line && |(older.mask1 & mask)));
  endfunction

  logic order_ok;

  always_comb begin
    order_ok = 1'b1;

    // Replayed lines against older entries
    for (int b = 0; b < NumBanks; b++) begin
      int unsigned e;
      line_t       line;
      mask_t       mask;
      e = 32'(head_entry_i[b]);
      line = head_line1_i[b] ? entry_bytes[e].line1 : entry_bytes[e].line0;
      mask = head_line1_i[b] ? entry_bytes[e].mask1 : entry_bytes[e].mask0;
      if (use_bank_i[b]) begin
        for (int o = 0; o < AllEntries; o++) begin
          if (before_q[e][o] && live_q[o] && thread_of(o) == thread_of(e)
              && blocks(entry_bytes[o], writes[o], todo0_q[o], todo1_q[o], line, mask,
                        writes[e])) begin
            order_ok = 1'b0;
          end
        end
      end
    end

    // New lines against the thread's entries and the older slot of the bundle
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 2; k++) begin
        logic  used;
        line_t line;
        mask_t mask;
        used = (k == 0 ? new_use0_i[s] : new_use1_i[s]) && new_live[s];
        line = k == 0 ? new_bytes[s].line0 : new_bytes[s].line1;
        mask = k == 0 ? new_bytes[s].mask0 : new_bytes[s].mask1;
        if (used) begin
          for (int o = 0; o < AllEntries; o++) begin
            if (live_q[o] && thread_of(o) == 32'(mreq_i[s].thread)
                && blocks(entry_bytes[o], writes[o], todo0_q[o], todo1_q[o], line, mask,
                          mreq_i[s].store)) begin
              order_ok = 1'b0;
            end
          end
          if (pair && s != int'(elder)
              && blocks(new_bytes[elder], mreq_i[elder].store,
                        !fwd_i[elder] && !new_use0_i[elder],
                        !fwd_i[elder] && !new_use1_i[elder], line, mask, mreq_i[s].store)) begin
            order_ok = 1'b0;
          end
        end
      end
    end
  end

  // Progress: every entry finishes within the bound after its EX2
  logic bound_ok;

  always_comb begin
    bound_ok = 1'b1;
    for (int e = 0; e < AllEntries; e++) begin
      if (open_q[e] && wait_q[e] >= WaitBits'(ReplayBound)) bound_ok = 1'b0;
    end
  end

  // An entry with lines left waits for every older conflicting entry of its thread that has lines
  // left, and for no other entry
  function automatic logic spans_meet(input bytes_t a, input bytes_t b);
    return (a.line0 == b.line0 && |(a.mask0 & b.mask0))
        || (b.two && a.line0 == b.line1 && |(a.mask0 & b.mask1))
        || (a.two && a.line1 == b.line0 && |(a.mask1 & b.mask0))
        || (a.two && b.two && a.line1 == b.line1 && |(a.mask1 & b.mask1));
  endfunction

  logic deps_ok;

  always_comb begin
    deps_ok = 1'b1;
    for (int e = 0; e < AllEntries; e++) begin
      logic must_wait;
      must_wait = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        int unsigned o;
        o = thread_of(e) * Entries + i;
        if (live_q[e] && live_q[o] && before_q[e][o] && (todo0_q[e] || todo1_q[e])
            && (todo0_q[o] || todo1_q[o]) && (writes[e] || writes[o])
            && spans_meet(entry_bytes[e], entry_bytes[o])) begin
          must_wait = 1'b1;
          if (!entry_i[e].deps[i]) deps_ok = 1'b0;
        end

        // and counts no younger entry. A bit for an entry with no lines left counts for nothing,
        // and one is left for a cycle when the older access of a bundle takes no entry.
        if (live_q[e] && entry_i[e].deps[i] && live_q[o] && (todo0_q[o] || todo1_q[o])
            && !before_q[e][o]) begin
          deps_ok = 1'b0;
        end
      end

      // A queue head leaves for the tail exactly when it must wait
      if (live_q[e] && (todo0_q[e] || todo1_q[e]) && blocked_i[e] != must_wait) deps_ok = 1'b0;
    end
  end

  // Heads move: a bank's head is granted or, when it must wait, goes to the tail in every cycle
  // in which no agent takes the bank by force and the replayed loads leave a lane free. The
  // oldest open entry waits for no entry, so once it heads every queue that it is in, it
  // finishes in such a cycle.
  logic heads_ok;
  logic progress_ok;

  always_comb begin
    heads_ok = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if (head_valid_i[b] && !forced_i[b] && !lanes_full_i
          && !(pop_i[b] && (use_bank_i[b] || head_blocked_i[b]))) begin
        heads_ok = 1'b0;
      end
    end

    progress_ok = 1'b1;
    for (int e = 0; e < AllEntries; e++) begin
      logic oldest;
      logic heads;
      logic taken;
      oldest = open_q[e] && !(|(before_q[e] & open_q));
      heads = 1'b1;
      taken = lanes_full_i;
      for (int b = 0; b < NumBanks; b++) begin
        if (live_q[e] && needs(e, b)) begin
          if (!(head_valid_i[b] && 32'(head_entry_i[b]) == e)) heads = 1'b0;
          if (forced_i[b]) taken = 1'b1;
        end
      end
      if (lane_q[e] && !(hold_valid_i && 32'(hold_entry_i) == e)) heads = 1'b0;
      if (oldest && heads && !taken && !replay_done_i[e]) progress_ok = 1'b0;
    end
  end

  // A DMA stream takes a bank by force at most once in four cycles, the host once in sixteen
  localparam int unsigned DmaSpacing = 4;
  localparam int unsigned HostSpacing = 16;

  logic [2:0][4:0] since_q;
  logic            spacing_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '1;
    end else begin
      for (int a = 0; a < 3; a++) begin
        if (agent_force_i[a]) since_q[a] <= '0;
        else if (since_q[a] != '1) since_q[a] <= since_q[a] + 1'b1;
      end
    end
  end

  always_comb begin
    spacing_ok = !(agent_force_i[0] && since_q[0] < 5'(DmaSpacing - 1))
              && !(agent_force_i[1] && since_q[1] < 5'(DmaSpacing - 1))
              && !(agent_force_i[2] && since_q[2] < 5'(HostSpacing - 1));
  end

`ifdef FORMAL
  // Property groups, proved in separate tasks because one prover run on all of them is slow
  localparam int unsigned GroupBooks = 1;
  localparam int unsigned GroupOrder = 2;
  localparam int unsigned GroupBound = 3;
  localparam int unsigned GroupWaits = 4;
  localparam int unsigned GroupProgress = 5;
  localparam int unsigned GroupQueues = 6;

  logic books_all;

  always_comb begin
    books_all = &credit_ok && alloc_ok && free_ok && done_ok && books_ok && line_ok;
  end

  // Each group assumes what the groups before it prove: books, queues, waits, then order and
  // progress, and the bound last. The stamp order rests on the bound, which no task proves, so
  // only the simulation checks it.
  if (Group == 0 || Group == GroupBooks) begin : g_books
    for (genvar t = 0; t < Threads; t++) begin : g_credit
      credits: assert property (@(posedge clk_i) !rst_ni || credit_ok[t]);
    end
    alloc_once: assert property (@(posedge clk_i) !rst_ni || alloc_ok);
    free_once: assert property (@(posedge clk_i) !rst_ni || free_ok);
    done_once: assert property (@(posedge clk_i) !rst_ni || done_ok);
    books: assert property (@(posedge clk_i) !rst_ni || books_ok);
    line_once: assert property (@(posedge clk_i) !rst_ni || line_ok);
  end else begin : g_books_held
    assume property (@(posedge clk_i) !rst_ni || books_all);
  end
  if (Group == 0 || Group == GroupQueues) begin : g_queues
    queue_books: assert property (@(posedge clk_i) !rst_ni || queue_ok);
    queue_room: assert property (@(posedge clk_i) !rst_ni || room_ok);
  end else if (Group != GroupBooks) begin : g_queues_held
    assume property (@(posedge clk_i) !rst_ni || queue_ok);
  end
  if (Group == 0 || Group == GroupWaits) begin : g_waits
    waits_recorded: assert property (@(posedge clk_i) !rst_ni || deps_ok);
  end else if (Group != GroupBooks && Group != GroupQueues) begin : g_waits_held
    assume property (@(posedge clk_i) !rst_ni || deps_ok);
  end
  if (Group == 0 || Group == GroupOrder) begin : g_order
    program_order: assert property (@(posedge clk_i) !rst_ni || order_ok);
  end
  if (Group == 0 || Group == GroupProgress) begin : g_progress
    heads_move: assert property (@(posedge clk_i) !rst_ni || heads_ok);
    oldest_progress: assert property (@(posedge clk_i) !rst_ni || progress_ok);
    agent_spacing: assert property (@(posedge clk_i) !rst_ni || spacing_ok);
  end else if (Group == GroupBound) begin : g_progress_held
    assume property (@(posedge clk_i) !rst_ni || (heads_ok && progress_ok && spacing_ok));
  end
  if (Group == 0 || Group == GroupBound) begin : g_bound
    replay_bound: assert property (@(posedge clk_i) !rst_ni || bound_ok);
  end
`else
  for (genvar t = 0; t < Threads; t++) begin : g_credit
    credits: assert property (@(posedge clk_i) disable iff (!rst_ni) credit_ok[t])
    else $error("thread %0d: %0d free credits, %0d entries and %0d returning", t, free_q[t],
                held[t], owed_q[t]);
  end
  alloc_once: assert property (@(posedge clk_i) disable iff (!rst_ni) |alloc_i |-> alloc_ok)
  else $error("an entry was taken while live");
  free_once: assert property (@(posedge clk_i) disable iff (!rst_ni) |free_now_i |-> free_ok)
  else $error("an entry was freed twice or before its lines");
  done_once: assert property (@(posedge clk_i) disable iff (!rst_ni) |replay_done_i |-> done_ok)
  else $error("an entry finished twice or with lines left");
  books: assert property (@(posedge clk_i) disable iff (!rst_ni) books_ok)
  else $error("entry state differs from the allocation and grant history");
  line_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
    |{use0_i, use1_i, new_done_i} |-> line_ok)
  else $error("a line was performed twice or left out");
  queue_books: assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ok)
  else $error("a replay queue does not hold exactly the entries that need its bank");
  queue_room: assert property (@(posedge clk_i) disable iff (!rst_ni) room_ok)
  else $error("a replay queue holds more than every entry of the block");
  stamp_order: assert property (@(posedge clk_i) disable iff (!rst_ni) stamp_ok)
  else $error("allocation stamps do not follow the allocation order");
  waits_recorded: assert property (@(posedge clk_i) disable iff (!rst_ni) deps_ok)
  else $error("an entry does not wait for exactly its older conflicting entries");
  program_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    |{use_bank_i, new_use0_i, new_use1_i} |-> order_ok)
  else $error("a line was performed ahead of an older conflicting access");
  heads_move: assert property (@(posedge clk_i) disable iff (!rst_ni) |head_valid_i |-> heads_ok)
  else $error("a queue head neither took its bank nor went to the tail in a free cycle");
  oldest_progress: assert property (@(posedge clk_i) disable iff (!rst_ni) |open_q |-> progress_ok)
  else $error("the oldest open entry headed its queues and did not finish in a free cycle");
  agent_spacing: assert property (@(posedge clk_i) disable iff (!rst_ni) |agent_force_i |-> spacing_ok)
  else $error("an agent took a bank by force too soon after its last forced grant");
  replay_bound: assert property (@(posedge clk_i) disable iff (!rst_ni) |open_q |-> bound_ok)
  else $error("an entry waited %0d cycles or more", ReplayBound);

  // Count what the properties saw, so that a run without replays shows
  int unsigned entries_taken;
  int unsigned replay_lines;
  int unsigned order_waits;
  int unsigned tail_moves;
  int unsigned longest_wait;
  int unsigned deepest_queue;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      entries_taken <= entries_taken + 32'($countones(alloc_i));
      replay_lines  <= replay_lines + 32'($countones(use_bank_i));
      tail_moves    <= tail_moves + 32'($countones(head_blocked_i));
      for (int e = 0; e < AllEntries; e++) begin
        if (open_q[e] && 32'(wait_q[e]) + 1 > longest_wait) longest_wait <= 32'(wait_q[e]) + 1;
        if (live_q[e] && entry_i[e].deps != '0) order_waits <= order_waits + 1;
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (32'(needed[b]) > deepest_queue) deepest_queue <= 32'(needed[b]);
      end
    end
  end

  final begin
    $display("lsu properties: %0d entries, %0d replayed lines, %0d entry cycles behind an older entry",
             entries_taken, replay_lines, order_waits);
    $display("lsu properties: %0d heads sent to the tail, deepest queue %0d entries",
             tail_moves, deepest_queue);
    $display("lsu properties: longest wait %0d cycles against the bound of %0d", longest_wait,
             ReplayBound);
  end
`endif

endmodule

// Formal harness: the LSU at the proof's sizes with free inputs
module gj_lsu_props
  import gj_pkg::*;
#(
    parameter int unsigned DataBits = 32,
    parameter int unsigned Group = 0,
    localparam gj_cfg_t Cfg = '{
        threads: 2,
        vec_bits: DataBits,
        dmem_bytes: NumBanks * BankLines * DataBits / 8,
        axi_data_bits: DataBits
    }
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input gj_mreq_t     [        1:0]                          mreq_i,
    input logic         [        1:0][          DataBits-1:0]  mreq_data_i,
    input logic         [Cfg.threads-1:0]                      kill_i,
    input gj_region_t   [Cfg.threads-1:0][        NumRegions-1:0] regions_i,
    input gj_bank_req_t                                        dma_wr_req_i,
    input logic         [DataBits/8-1:0]                       dma_wr_mask_i,
    input logic         [  DataBits-1:0]                       dma_wr_data_i,
    input gj_bank_req_t                                        dma_rd_req_i,
    input gj_bank_req_t                                        host_req_i,
    input logic         [DataBits/8-1:0]                       host_mask_i,
    input logic         [  DataBits-1:0]                       host_wdata_i
);

  localparam int unsigned Threads = Cfg.threads;

  gj_mdest_t    [          1:0]                mloss;
  gj_mdest_t    [ReturnLanes-1:0]              mland;
  gj_lane_t     [ReturnLanes-1:0]              lane;
  gj_lane_t     [ReturnLanes-1:0]              lane_next;
  logic         [ReturnLanes-1:0][DataBits-1:0] lane_data;
  logic         [    Threads-1:0][        3:0] credit_ret;
  logic         [    Threads-1:0]              replay_empty;
  logic         [   NumBanks-1:0]              dma_wr_gnt;
  logic         [   NumBanks-1:0]              dma_rd_gnt;
  gj_bank_req_t [   NumBanks-1:0]              dma_wr_place;
  logic         [   NumBanks-1:0][DataBits/8-1:0] dma_wr_place_mask;
  logic         [   NumBanks-1:0][  DataBits-1:0] dma_wr_place_data;
  gj_bank_req_t [   NumBanks-1:0]              dma_rd_place;

  // Each DMA stream holds one line, in the place of its bank
  always_comb begin
    dma_wr_place = '0;
    dma_wr_place_mask = '0;
    dma_wr_place_data = '0;
    dma_rd_place = '0;
    dma_wr_place[bank_of_line(dma_wr_req_i.line)] = dma_wr_req_i;
    dma_wr_place_mask[bank_of_line(dma_wr_req_i.line)] = dma_wr_mask_i;
    dma_wr_place_data[bank_of_line(dma_wr_req_i.line)] = dma_wr_data_i;
    dma_rd_place[bank_of_line(dma_rd_req_i.line)] = dma_rd_req_i;
  end
  logic                                        dma_rd_valid;
  logic         [   DataBits-1:0]              dma_rd_data;
  logic                                        host_gnt;
  logic                                        host_rvalid;
  logic         [   DataBits-1:0]              host_rdata;
  gj_lsu_perf_t                                perf;

  gj_lsu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mreq_i        (mreq_i),
      .mreq_data_i   (mreq_data_i),
      .kill_i        (kill_i),
      .mloss_o       (mloss),
      .mland_o       (mland),
      .lane_o        (lane),
      .lane_next_o   (lane_next),
      .lane_data_o   (lane_data),
      .credit_ret_o  (credit_ret),
      .replay_empty_o(replay_empty),
      .dma_wr_req_i  (dma_wr_place),
      .dma_wr_mask_i (dma_wr_place_mask),
      .dma_wr_data_i (dma_wr_place_data),
      .dma_wr_oldest_i(bank_of_line(dma_wr_req_i.line)),
      .dma_wr_gnt_o  (dma_wr_gnt),
      .dma_rd_req_i  (dma_rd_place),
      .dma_rd_oldest_i(bank_of_line(dma_rd_req_i.line)),
      .dma_rd_gnt_o  (dma_rd_gnt),
      .dma_rd_valid_o(dma_rd_valid),
      .dma_rd_data_o (dma_rd_data),
      .host_req_i    (host_req_i),
      .host_mask_i   (host_mask_i),
      .host_wdata_i  (host_wdata_i),
      .host_gnt_o    (host_gnt),
      .host_rvalid_o (host_rvalid),
      .host_rdata_o  (host_rdata),
      .perf_clear_i  (1'b0),
      .perf_o        (perf)
  );

  // Entry fields that the checker reads, and the line of each bank's head
  localparam int unsigned AllEntries = Threads * MemCredits;
  localparam int unsigned LaneStalls = (AllEntries + ReturnLanes - 2) / ReturnLanes;
  localparam int unsigned ReplayBound = (16 * AllEntries * (AllEntries + LaneStalls) + 39) / 7;
  localparam int unsigned StampBits = $clog2(ReplayBound + 1) + 2;

  typedef struct packed {
    logic [LineBits-1:0]             line0;
    logic [$clog2(DataBits/8)-1:0]   off;
  } span_t;

  typedef struct packed {
    logic                  valid;
    logic                  store;
    logic                  vector;
    logic [1:0]            size;
    span_t                 span;
    logic                  pend0;
    logic                  pend1;
    logic                  lane_wait;
    logic [MemCredits-1:0] deps;
    logic [StampBits-1:0]  stamp;
  } record_t;

  record_t [AllEntries-1:0]                                entry;
  logic    [  NumBanks-1:0]                                head_line1;
  logic    [  NumBanks-1:0][AllEntries+1:0][$clog2(AllEntries):0] ring;
  logic    [  NumBanks-1:0][$clog2(AllEntries+2)-1:0]      ring_read;
  logic    [  NumBanks-1:0][$clog2(AllEntries+1)-1:0]      ring_count;
  logic    [  NumBanks-1:0][1:0]                           stage;
  logic    [  NumBanks-1:0][1:0][$clog2(AllEntries):0]     stage_elem;

  for (genvar b = 0; b < NumBanks; b++) begin : g_ring
    assign ring[b]       = u_dut.u_queues.g_bank[b].u_queue.body_q;
    assign ring_read[b]  = u_dut.u_queues.g_bank[b].u_queue.read_q;
    assign ring_count[b] = u_dut.u_queues.g_bank[b].u_queue.count_q;
    assign stage[b]      = u_dut.u_queues.g_bank[b].u_queue.stage_q;
    assign stage_elem[b] = u_dut.u_queues.g_bank[b].u_queue.stage_elem_q;
  end

  always_comb begin
    for (int e = 0; e < AllEntries; e++) begin
      entry[e].valid      = u_dut.entry[e].valid;
      entry[e].store      = u_dut.entry[e].store;
      entry[e].vector     = u_dut.entry[e].vector;
      entry[e].size       = u_dut.entry[e].size;
      entry[e].span.line0 = u_dut.entry[e].span.line0;
      entry[e].span.off   = u_dut.entry[e].span.off;
      entry[e].pend0      = u_dut.entry[e].pend0;
      entry[e].pend1      = u_dut.entry[e].pend1;
      entry[e].lane_wait  = u_dut.entry[e].lane_wait;
      entry[e].deps       = u_dut.entry[e].deps;
      entry[e].stamp      = u_dut.entry[e].stamp;
    end
    for (int b = 0; b < NumBanks; b++) head_line1[b] = u_dut.head[b].line1;
  end

  gj_lsu_check #(
      .Cfg     (Cfg),
      .Group   (Group),
      .record_t(record_t)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mreq_i        (mreq_i),
      .kill_i        (kill_i),
      .credit_ret_i  (credit_ret),
      .entry_i       (entry),
      .blocked_i     (u_dut.blocked),
      .forced_i      (u_dut.forced_bank),
      .agent_force_i ({u_dut.u_agents.force_host, u_dut.u_agents.force_rd, u_dut.u_agents.force_wr}),
      .alloc_i       (u_dut.alloc),
      .alloc_entry_i (u_dut.alloc_entry),
      .free_now_i    (u_dut.u_entries.free_now),
      .replay_done_i (u_dut.replay_done),
      .use0_i        (u_dut.use0),
      .use1_i        (u_dut.use1),
      .use_bank_i    (u_dut.use_bank),
      .head_valid_i  (u_dut.head_valid),
      .head_blocked_i(u_dut.head_blocked),
      .pop_i         (u_dut.u_queues.pop),
      .head_entry_i  (u_dut.head_entry),
      .head_line1_i  (head_line1),
      .queue_count_i (ring_count),
      .stage_i       (stage),
      .stage_elem_i  (stage_elem),
      .ring_i        (ring),
      .ring_read_i   (ring_read),
      .hold_valid_i  (u_dut.hold_valid),
      .hold_entry_i  (u_dut.hold_entry),
      .hold_ring_i   (u_dut.u_queues.u_hold.body_q),
      .hold_read_i   (u_dut.u_queues.u_hold.read_q),
      .hold_count_i  (u_dut.u_queues.u_hold.count_q),
      .hold_stage_i  (u_dut.u_queues.u_hold.stage_q),
      .hold_stage_elem_i(u_dut.u_queues.u_hold.stage_elem_q),
      .lanes_full_i  (32'(u_dut.u_grant.replay_lanes) == ReturnLanes),
      .new_use0_i    (u_dut.new_use0),
      .new_use1_i    (u_dut.new_use1),
      .new_done_i    (u_dut.new_done),
      .fwd_i         (u_dut.fwd),
      .lane_only_i   (u_dut.lane_only)
  );

`ifdef FORMAL
  logic init_q = 1'b1;

  // Start in reset
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);
`endif

  // Requests come from the build's threads, and only with a free credit each
  logic [Threads-1:0] credits_held;

  always_comb begin
    for (int t = 0; t < Threads; t++) begin
      credits_held[t] = u_check.arrivals[t] <= u_check.free_q[t];
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assume property (@(posedge clk_i) !mreq_i[s].valid || 32'(mreq_i[s].thread) < Threads);
  end
  assume property (@(posedge clk_i) !rst_ni || &credits_held);

  // A losing DMA stream or host holds its request
  logic                wr_wait_q;
  logic                rd_wait_q;
  logic                host_wait_q;
  logic [LineBits-1:0] wr_line_q;
  logic [LineBits-1:0] rd_line_q;
  logic [LineBits-1:0] host_line_q;
  logic                host_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_wait_q   <= 1'b0;
      rd_wait_q   <= 1'b0;
      host_wait_q <= 1'b0;
    end else begin
      wr_wait_q   <= dma_wr_req_i.valid && dma_wr_gnt == '0;
      rd_wait_q   <= dma_rd_req_i.valid && dma_rd_gnt == '0;
      host_wait_q <= host_req_i.valid && !host_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_line_q    <= dma_wr_req_i.line;
    rd_line_q    <= dma_rd_req_i.line;
    host_line_q  <= host_req_i.line;
    host_write_q <= host_req_i.write;
  end

  assume property (@(posedge clk_i) !wr_wait_q ||
      (dma_wr_req_i.valid && dma_wr_req_i.line == wr_line_q));
  assume property (@(posedge clk_i) !rd_wait_q ||
      (dma_rd_req_i.valid && dma_rd_req_i.line == rd_line_q));
  assume property (@(posedge clk_i) !host_wait_q ||
      (host_req_i.valid && host_req_i.line == host_line_q && host_req_i.write == host_write_q));

  // Corners the proof must reach
  cover property (@(posedge clk_i) rst_ni && &u_check.valid);
  cover property (@(posedge clk_i) rst_ni && u_dut.queue_count[0] + u_dut.head_valid[0] >= 3);
  cover property (@(posedge clk_i) rst_ni && |(u_dut.head_valid & u_dut.forced_bank));
  cover property (@(posedge clk_i) rst_ni && |u_dut.head_blocked && |u_dut.use_bank);
  cover property (@(posedge clk_i) rst_ni && |u_dut.replay_done && |u_dut.alloc);
  cover property (@(posedge clk_i) rst_ni && u_dut.hold_valid && |u_dut.use_bank);
  cover property (@(posedge clk_i) rst_ni && |u_dut.blocked && |u_dut.use_bank);
  cover property (@(posedge clk_i) rst_ni && u_check.open_q[0] && u_check.wait_q[0] >= 5);

endmodule
