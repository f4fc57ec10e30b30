-- LSU replay queues, EX2 to EX4 pipeline and replay buffers, cycle by cycle

const
  NumThreads: 2;
  Entries0: 3;
  Entries1: 1;
  NumGlobal: 4;
  QueueSize: 4;
  NumLines: 2;
  NumOps: 3;
  NumLanes: 1;
  DmaBound: 3;
  StallBound: 4;

type
  thread_t: 0..NumThreads-1;
  global_t: 0..NumGlobal-1;
  count_t: 0..QueueSize;
  place_t: 0..QueueSize-1;
  bundle_t: 0..42;
  single_t: 0..2;
  input_t: 0..104;
  line_t: 0..NumLines-1;
  half_t: 0..1;
  slot_t: 0..1;
  value_t: 0..NumOps;
  op_t: 1..NumOps;
  kind_t: enum { LOAD, STORE };
  shape_t: enum { L0, U10, H10 };

  image_t: array [line_t] of array [half_t] of value_t;

  access_t: record
    thread: thread_t;
    enc_m1: boolean;
    kind: kind_t;
    shape: shape_t;
    op: op_t;
    expect: image_t;
  end;

  -- A load that waits only for a lane has no lines pending and lane_wait set
  entry_rec_t: record
    valid: boolean;
    acc: access_t;
    pending: array [line_t] of boolean;
    lane_wait: boolean;
    drain: 0..2;
    data: image_t;
  end;

  -- Entries in the order they were appended; slot 0 is the head register
  queue_t: record
    count: count_t;
    slot: array [place_t] of global_t;
  end;

  -- Load on its way to a lane; from_entry names the replay entry it merges,
  -- from_store the store entry whose data it reads in EX3
  lane_rec_t: record
    valid: boolean;
    acc: access_t;
    data: image_t;
    have: array [line_t] of boolean;
    from_entry: boolean;
    entry: global_t;
    from_store: boolean;
    store: global_t;
  end;

  -- First line of a split load, written into its entry from EX4
  part_rec_t: record
    valid: boolean;
    entry: global_t;
    line: line_t;
    data: image_t;
  end;

  -- Store data that a lane-only entry takes from a store entry in EX3
  fill_rec_t: record
    valid: boolean;
    entry: global_t;
    store: global_t;
  end;

var
  issued: array [thread_t] of 0..NumOps;
  credits: array [thread_t] of 0..Entries0;
  back: array [thread_t] of 0..Entries0;
  reference: array [thread_t] of image_t;
  mem: array [thread_t] of image_t;
  ex2_valid: array [slot_t] of boolean;
  ex2: array [slot_t] of access_t;
  entries: array [global_t] of entry_rec_t;
  payload: array [global_t] of value_t;
  queue: array [line_t] of queue_t;
  lane_queue: queue_t;
  older: array [global_t] of array [global_t] of boolean;
  ex3_lane: lane_rec_t;
  ex4_lane: lane_rec_t;
  out_lane: lane_rec_t;
  ex3_part: array [line_t] of part_rec_t;
  ex4_part: array [line_t] of part_rec_t;
  ex3_fill: fill_rec_t;
  dma_valid: boolean;
  dma_line: line_t;
  dma_lost: 0..DmaBound;
  stalled: 0..StallBound;

function covers(s: shape_t; l: line_t; h: half_t): boolean;
begin
  switch s
  case L0: return l = 0;
  case U10: return (l = 1 & h = 1) | (l = 0 & h = 0);
  case H10: return l = 1 & h = 0;
  endswitch;
end;

function touches(s: shape_t; l: line_t): boolean;
begin
  return covers(s, l, 0) | covers(s, l, 1);
end;

function overlap(a: shape_t; b: shape_t): boolean;
begin
  for l: line_t do
    for h: half_t do
      if covers(a, l, h) & covers(b, l, h) then
        return true;
      endif;
    endfor;
  endfor;
  return false;
end;

function contains(outer: shape_t; inner: shape_t): boolean;
begin
  for l: line_t do
    for h: half_t do
      if covers(inner, l, h) & !covers(outer, l, h) then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

function hazard(a: access_t; b: access_t): boolean;
begin
  return overlap(a.shape, b.shape) & (a.kind = STORE | b.kind = STORE);
end;

function op_limit(t: thread_t): 0..NumOps;
begin
  if t = 0 then
    return NumOps;
  else
    return 1;
  endif;
end;

function size(t: thread_t): 1..Entries0;
begin
  if t = 0 then
    return Entries0;
  else
    return Entries1;
  endif;
end;

-- Thread 0 owns the first entries, thread 1 the rest
function owner(g: global_t): thread_t;
begin
  if g < Entries0 then
    return 0;
  else
    return 1;
  endif;
end;

-- Number of accesses thread 0 issues for a bundle input
function count0(b: bundle_t): 0..2;
begin
  if b = 0 then
    return 0;
  elsif b <= 6 then
    return 1;
  else
    return 2;
  endif;
end;

-- Kind and shape of access i of a thread-0 bundle input
function kind0(b: bundle_t; i: slot_t): kind_t;
var
  a: 0..5;
begin
  if b <= 6 then
    a := b - 1;
  elsif i = 0 then
    a := (b - 7) / 6;
  else
    a := (b - 7) % 6;
  endif;
  if a < 3 then
    return LOAD;
  else
    return STORE;
  endif;
end;

function shape0(b: bundle_t; i: slot_t): shape_t;
var
  a: 0..5;
begin
  if b <= 6 then
    a := b - 1;
  elsif i = 0 then
    a := (b - 7) / 6;
  else
    a := (b - 7) % 6;
  endif;
  switch a % 3
  case 0: return L0;
  case 1: return U10;
  case 2: return H10;
  endswitch;
end;

-- The 105 issue inputs of a cycle: thread 0's bundle, thread 1's access and
-- whether thread 0's single access, or the encoded M0 of its pair, goes to
-- physical M1
function bundle0(i: input_t): bundle_t;
begin
  if i <= 2 then
    return 0;
  elsif i <= 8 then
    return i - 2;
  elsif i <= 32 then
    return 1 + (i - 9) / 4;
  elsif i <= 68 then
    return i - 26;
  else
    return i - 62;
  endif;
end;

function single1(i: input_t): single_t;
begin
  if i <= 2 then
    return i;
  elsif i <= 8 | i >= 33 then
    return 0;
  else
    return 1 + (i - 9) % 2;
  endif;
end;

function swapped(i: input_t): boolean;
begin
  return (i >= 9 & i <= 32 & ((i - 9) / 2) % 2 = 1) | i >= 69;
end;

-- An entry still has lines to do
function active(g: global_t): boolean;
begin
  if !entries[g].valid then
    return false;
  endif;
  for l: line_t do
    if entries[g].pending[l] then
      return true;
    endif;
  endfor;
  return false;
end;

-- An entry waits while an older active entry of its thread overlaps it
function blocked(g: global_t): boolean;
begin
  for o: global_t do
    if o != g & owner(o) = owner(g) & active(o) & older[o][g]
       & hazard(entries[o].acc, entries[g].acc) then
      return true;
    endif;
  endfor;
  return false;
end;

-- Valid entries of a thread
function held(t: thread_t): 0..NumGlobal;
var
  n: 0..NumGlobal;
begin
  n := 0;
  for g: global_t do
    if entries[g].valid & owner(g) = t then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Times an entry appears in a queue
function occurs(q: queue_t; g: global_t): 0..QueueSize;
var
  n: 0..QueueSize;
begin
  n := 0;
  for p: place_t do
    if p < q.count & q.slot[p] = g then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure append(var q: queue_t; g: global_t);
begin
  if q.count = QueueSize then
    error "replay queue overflow";
  endif;
  q.slot[q.count] := g;
  q.count := q.count + 1;
end;

-- Drop the head; the next entry becomes the head register
procedure pop(var q: queue_t);
begin
  if q.count = 0 then
    error "pop of an empty queue";
  endif;
  for p: place_t do
    if p + 1 < q.count then
      q.slot[p] := q.slot[p + 1];
    endif;
  endfor;
  q.count := q.count - 1;
  undefine q.slot[q.count];
end;

procedure clear_queue(var q: queue_t);
begin
  q.count := 0;
  undefine q.slot;
end;

procedure clear_image(var d: image_t);
begin
  for l: line_t do
    for h: half_t do
      d[l][h] := 0;
    endfor;
  endfor;
end;

procedure clear_lane(var r: lane_rec_t);
begin
  r.valid := false;
  undefine r.acc;
  undefine r.data;
  undefine r.have;
  undefine r.from_entry;
  undefine r.entry;
  r.from_store := false;
  undefine r.store;
end;

procedure clear_part(var r: part_rec_t);
begin
  r.valid := false;
  undefine r.entry;
  undefine r.line;
  undefine r.data;
end;

procedure clear_fill(var r: fill_rec_t);
begin
  r.valid := false;
  undefine r.entry;
  undefine r.store;
end;

procedure free_entry(g: global_t);
begin
  entries[g].valid := false;
  undefine entries[g].acc;
  undefine entries[g].pending;
  undefine entries[g].lane_wait;
  undefine entries[g].drain;
  undefine entries[g].data;
  for o: global_t do
    older[g][o] := false;
    older[o][g] := false;
  endfor;
end;

procedure check_load(a: access_t; d: image_t);
begin
  for l: line_t do
    for h: half_t do
      if covers(a.shape, l, h) & d[l][h] != a.expect[l][h] then
        error "lane returned data out of program order";
      endif;
    endfor;
  endfor;
end;

procedure restart();
begin
  for t: thread_t do
    issued[t] := 0;
    credits[t] := size(t);
    back[t] := 0;
    clear_image(reference[t]);
    clear_image(mem[t]);
  endfor;
  for s: slot_t do
    ex2_valid[s] := false;
    undefine ex2[s];
  endfor;
  for g: global_t do
    free_entry(g);
    undefine payload[g];
  endfor;
  for l: line_t do
    clear_queue(queue[l]);
  endfor;
  clear_queue(lane_queue);
  clear_lane(ex3_lane);
  clear_lane(ex4_lane);
  clear_lane(out_lane);
  for l: line_t do
    clear_part(ex3_part[l]);
    clear_part(ex4_part[l]);
  endfor;
  clear_fill(ex3_fill);
  dma_valid := false;
  undefine dma_line;
  dma_lost := 0;
  stalled := 0;
end;

-- Build an issued access; its expected data is taken in EX2, where a kill is known
procedure make_access(var a: access_t; t: thread_t; m1: boolean; k: kind_t;
                      s: shape_t);
begin
  a.thread := t;
  a.enc_m1 := m1;
  a.kind := k;
  a.shape := s;
  a.op := issued[t] + 1;
  clear_image(a.expect);
  issued[t] := issued[t] + 1;
  credits[t] := credits[t] - 1;
end;

-- Step the thread's sequential image by an access that takes effect
procedure program_order(var a: access_t);
begin
  for l: line_t do
    for h: half_t do
      if covers(a.shape, l, h) then
        if a.kind = LOAD then
          a.expect[l][h] := reference[a.thread][l][h];
        else
          reference[a.thread][l][h] := a.op;
        endif;
      endif;
    endfor;
  endfor;
end;

startstate "reset"
  restart();
end;

-- One clock cycle. The parameters are the issue, kill and DMA inputs of the
-- cycle: the issue input picks thread 0's bundle (none, one of six accesses
-- or one of 36 pairs in either slot order) and thread 1's access (none, a
-- wrapping load or a wrapping store), kill1 kills thread 1's access in EX2
-- and dma_in starts a DMA write to line 1. To stay inside five minutes,
-- thread 1 issues only the wrapping shape, only thread 1 is killed and the
-- DMA stream writes only line 1.
ruleset i: input_t; dma_in: boolean; kill1: boolean do
  rule "clock"
    (kill1 -> ((ex2_valid[0] & ex2[0].thread = 1)
               | (ex2_valid[1] & ex2[1].thread = 1)))
    & (dma_in -> (!dma_valid & issued[0] < op_limit(0)))
    & issued[0] + count0(bundle0(i)) <= op_limit(0)
    & count0(bundle0(i)) <= credits[0]
    & (single1(i) != 0 -> (issued[1] < op_limit(1) & credits[1] >= 1))
  ==>
  var
    bank_busy: array [line_t] of boolean;
    replay_grant: array [global_t] of array [line_t] of boolean;
    new_grant: array [slot_t] of array [line_t] of boolean;
    rotate: array [line_t] of boolean;
    rotated: array [line_t] of global_t;
    finishing: array [global_t] of boolean;
    candidate: array [global_t] of boolean;
    lane_won: array [global_t] of boolean;
    rank: 0..NumGlobal;
    lanes_used: 0..NumLanes;
    lane_head: global_t;
    lane_head_valid: boolean;
    effective: array [slot_t] of boolean;
    placed: array [slot_t] of boolean;
    placed_entry: array [slot_t] of global_t;
    behind: boolean;
    forward: boolean;
    forward_data: image_t;
    youngest: global_t;
    h: global_t;
    found: boolean;
    complete: boolean;
    killed: boolean;
    all_granted: boolean;
    done: array [line_t] of boolean;
    d: image_t;
    drained: array [thread_t] of 0..Entries0;
    returning: array [thread_t] of 0..Entries0;
    progress: boolean;
    k2: kind_t;
    s2: shape_t;
    free_slot: global_t;
    dma_starving: boolean;
    a: access_t;
    t: thread_t;
    first: slot_t;
    second: slot_t;
    s: slot_t;
    next_lane: lane_rec_t;
    next_part: array [line_t] of part_rec_t;
    next_fill: fill_rec_t;
    forward_store: boolean;
    b0: bundle_t;
    b1: single_t;
    swap: boolean;
    start_valid: array [global_t] of boolean;
    start_active: array [global_t] of boolean;
    start_acc: array [global_t] of access_t;
  begin
    b0 := bundle0(i);
    b1 := single1(i);
    swap := swapped(i);
    for th: thread_t do
      drained[th] := 0;
      returning[th] := 0;
    endfor;
    progress := false;

    -- Lane write port, g+3
    if out_lane.valid then
      check_load(out_lane.acc, out_lane.data);
    endif;

    -- EX4: merge the data the entry already holds, then free drained loads.
    -- A load entry freed here stands for one freed at the end of the last cycle,
    -- so its credit has been in the return register during this cycle.
    clear_lane(out_lane);
    if ex4_lane.valid then
      out_lane := ex4_lane;
      if ex4_lane.from_entry then
        for l: line_t do
          if !ex4_lane.have[l] then
            for hf: half_t do
              out_lane.data[l][hf] := entries[ex4_lane.entry].data[l][hf];
            endfor;
          endif;
        endfor;
      endif;
    endif;
    for l: line_t do
      if ex4_part[l].valid then
        if !entries[ex4_part[l].entry].valid then
          error "split load data for a free entry";
        endif;
        for hf: half_t do
          if covers(entries[ex4_part[l].entry].acc.shape, l, hf) then
            entries[ex4_part[l].entry].data[l][hf] := ex4_part[l].data[l][hf];
          endif;
        endfor;
      endif;
    endfor;
    for g: global_t do
      if entries[g].valid & !active(g) & !entries[g].lane_wait then
        if entries[g].drain = 0 then
          error "drained entry still held";
        endif;
        entries[g].drain := entries[g].drain - 1;
        if entries[g].drain = 0 then
          drained[owner(g)] := drained[owner(g)] + 1;
          progress := true;
          free_entry(g);
        endif;
      endif;
    endfor;

    -- EX3: a forwarded load reads its store entry's data now, for the lane or
    -- for its lane-only entry. The store entry may have been freed at its
    -- grant, but it is not taken again before this.
    if ex3_lane.valid & ex3_lane.from_store then
      for l: line_t do
        for hf: half_t do
          if covers(ex3_lane.acc.shape, l, hf) then
            ex3_lane.data[l][hf] := payload[ex3_lane.store];
          endif;
        endfor;
      endfor;
      ex3_lane.from_store := false;
      undefine ex3_lane.store;
    endif;
    if ex3_fill.valid then
      if !entries[ex3_fill.entry].valid | !entries[ex3_fill.entry].lane_wait then
        error "store data for an entry that does not wait for a lane";
      endif;
      for l: line_t do
        for hf: half_t do
          if covers(entries[ex3_fill.entry].acc.shape, l, hf) then
            entries[ex3_fill.entry].data[l][hf] := payload[ex3_fill.store];
          endif;
        endfor;
      endfor;
    endif;

    -- EX3 to EX4
    ex4_lane := ex3_lane;
    ex4_part := ex3_part;
    clear_lane(next_lane);
    for l: line_t do
      clear_part(next_part[l]);
    endfor;
    clear_fill(next_fill);

    -- Entry state at the start of EX2
    for g: global_t do
      start_valid[g] := entries[g].valid;
      start_active[g] := active(g);
      if entries[g].valid then
        start_acc[g] := entries[g].acc;
      else
        undefine start_acc[g];
      endif;
    endfor;

    -- EX2: a starving DMA stream, then the queue heads
    dma_starving := dma_valid & dma_lost = DmaBound;
    for l: line_t do
      bank_busy[l] := dma_starving & dma_line = l;
    endfor;
    for g: global_t do
      for l: line_t do
        replay_grant[g][l] := false;
      endfor;
    endfor;

    -- A head that waits for an older entry of its thread leaves the head
    for l: line_t do
      rotate[l] := false;
      undefine rotated[l];
      if queue[l].count > 0 then
        h := queue[l].slot[0];
        if !active(h) | !entries[h].pending[l] then
          error "queue head names an entry that does not need the bank";
        endif;
        if blocked(h) then
          rotate[l] := true;
        elsif !bank_busy[l] then
          replay_grant[h][l] := true;
          bank_busy[l] := true;
        endif;
      endif;
    endfor;

    -- Lane claims: granted loads that finish and the lane queue's head, by age
    lane_head_valid := lane_queue.count > 0;
    if lane_head_valid then
      lane_head := lane_queue.slot[0];
      if !entries[lane_head].valid | !entries[lane_head].lane_wait then
        error "lane queue head names an entry that does not wait for a lane";
      endif;
    else
      undefine lane_head;
    endif;
    for g: global_t do
      finishing[g] := false;
      if active(g) then
        all_granted := true;
        for l: line_t do
          if entries[g].pending[l] & !replay_grant[g][l] then
            all_granted := false;
          endif;
        endfor;
        finishing[g] := all_granted;
      endif;
      candidate[g] := (finishing[g] & entries[g].acc.kind = LOAD)
                      | (lane_head_valid & lane_head = g);
    endfor;
    lanes_used := 0;
    for g: global_t do
      lane_won[g] := false;
      if candidate[g] then
        rank := 0;
        for o: global_t do
          if o != g & candidate[o] & older[o][g] then
            rank := rank + 1;
          endif;
        endfor;
        if rank < NumLanes then
          lane_won[g] := true;
          lanes_used := lanes_used + 1;
        elsif finishing[g] then
          finishing[g] := false;
          for l: line_t do
            replay_grant[g][l] := false;
          endfor;
        endif;
      endif;
    endfor;

    -- Replayed lines take effect
    for g: global_t do
      for l: line_t do
        if replay_grant[g][l] then
          t := owner(g);
          entries[g].pending[l] := false;
          if entries[g].acc.kind = STORE then
            for hf: half_t do
              if covers(entries[g].acc.shape, l, hf) then
                mem[t][l][hf] := entries[g].acc.op;
              endif;
            endfor;
          elsif finishing[g] then
            if !next_lane.valid then
              next_lane.valid := true;
              next_lane.acc := entries[g].acc;
              next_lane.from_entry := true;
              next_lane.entry := g;
              clear_image(next_lane.data);
              for k: line_t do
                next_lane.have[k] := false;
              endfor;
            endif;
            next_lane.have[l] := true;
            for hf: half_t do
              next_lane.data[l][hf] := mem[t][l][hf];
            endfor;
          else
            next_part[l].valid := true;
            next_part[l].entry := g;
            next_part[l].line := l;
            clear_image(next_part[l].data);
            for hf: half_t do
              next_part[l].data[l][hf] := mem[t][l][hf];
            endfor;
          endif;
        endif;
      endfor;
      if finishing[g] then
        if entries[g].acc.kind = STORE then
          returning[owner(g)] := returning[owner(g)] + 1;
          progress := true;
          free_entry(g);
        else
          entries[g].drain := 2;
        endif;
      endif;
    endfor;

    -- The lane queue's head reads its bytes from the entry
    if lane_head_valid then
      if lane_won[lane_head] then
        if next_lane.valid then
          error "two loads on one lane";
        endif;
        next_lane.valid := true;
        next_lane.acc := entries[lane_head].acc;
        next_lane.from_entry := true;
        next_lane.entry := lane_head;
        clear_image(next_lane.data);
        for k: line_t do
          next_lane.have[k] := false;
        endfor;
        entries[lane_head].lane_wait := false;
        entries[lane_head].drain := 2;
        pop(lane_queue);
      endif;
    endif;

    -- Granted heads and heads that wait leave the head
    for l: line_t do
      if queue[l].count > 0 then
        h := queue[l].slot[0];
        if rotate[l] then
          rotated[l] := h;
          pop(queue[l]);
        elsif replay_grant[h][l] then
          pop(queue[l]);
        endif;
      endif;
    endfor;

    -- New accesses take the banks left, physical M0 first
    for s3: slot_t do
      for l: line_t do
        new_grant[s3][l] := false;
        if ex2_valid[s3] & touches(ex2[s3].shape, l) & !bank_busy[l] then
          new_grant[s3][l] := true;
          bank_busy[l] := true;
        endif;
      endfor;
    endfor;

    -- Resolve new accesses, encoded M0 of a bundle first
    first := 0;
    second := 1;
    if ex2_valid[0] & ex2_valid[1] & ex2[0].thread = ex2[1].thread & ex2[0].enc_m1 then
      first := 1;
      second := 0;
    endif;
    for s3: slot_t do
      effective[s3] := false;
      placed[s3] := false;
      undefine placed_entry[s3];
    endfor;
    for step: slot_t do
      if step = 0 then
        s := first;
      else
        s := second;
      endif;
      if ex2_valid[s] then
        a := ex2[s];
        t := a.thread;
        killed := kill1 & t = 1;
        if !killed then
          program_order(a);
        endif;
        behind := false;
        forward := false;
        forward_store := false;
        clear_image(forward_data);

        -- Same-bundle older access first, then the thread's entries as they
        -- stood at the start of the cycle, as the registered order search sees
        -- them
        if step = 1 & ex2_valid[first] & ex2[first].thread = t
           & hazard(ex2[first], a) & ex2[first].kind = STORE & a.kind = LOAD
           & contains(ex2[first].shape, a.shape) then
          forward := true;
          for l: line_t do
            for hf: half_t do
              forward_data[l][hf] := ex2[first].op;
            endfor;
          endfor;
        elsif step = 1 & ex2_valid[first] & ex2[first].thread = t
              & hazard(ex2[first], a) & !effective[first] then
          behind := true;
        else
          found := false;
          youngest := 0;
          for g: global_t do
            if owner(g) = t & start_active[g] & start_acc[g].kind = STORE
               & overlap(start_acc[g].shape, a.shape) then
              if !found | start_acc[youngest].op < start_acc[g].op then
                youngest := g;
              endif;
              found := true;
            endif;
          endfor;
          if a.kind = LOAD & found & contains(start_acc[youngest].shape, a.shape) then
            forward := true;
            forward_store := true;
          else
            for g: global_t do
              if owner(g) = t & start_active[g] & hazard(start_acc[g], a) then
                behind := true;
              endif;
            endfor;
          endif;
        endif;

        -- A load that completes or forwards here also needs a lane. A killed
        -- load still counts against the lanes.
        complete := !behind;
        if !forward & !behind then
          for l: line_t do
            if touches(a.shape, l) & !new_grant[s][l] then
              complete := false;
            endif;
          endfor;
        endif;
        if complete & a.kind = LOAD then
          if lanes_used = NumLanes then
            complete := false;
            if !forward then
              for l: line_t do
                new_grant[s][l] := false;
              endfor;
            endif;
          else
            lanes_used := lanes_used + 1;
          endif;
        endif;

        for l: line_t do
          done[l] := false;
        endfor;
        clear_image(d);
        if !behind & !forward & !killed then
          for l: line_t do
            if new_grant[s][l] then
              done[l] := true;
              for hf: half_t do
                if covers(a.shape, l, hf) then
                  if a.kind = STORE then
                    mem[t][l][hf] := a.op;
                  else
                    d[l][hf] := mem[t][l][hf];
                  endif;
                endif;
              endfor;
            endif;
          endfor;
        endif;

        if killed then
          -- No entry, no append and no lane; the credit comes back registered
          returning[t] := returning[t] + 1;
        elsif complete then
          effective[s] := true;
          returning[t] := returning[t] + 1;
          progress := true;
          if a.kind = LOAD then
            if next_lane.valid then
              error "two loads on one lane";
            endif;
            next_lane.valid := true;
            next_lane.acc := a;
            next_lane.from_entry := false;
            undefine next_lane.entry;
            if forward_store then
              clear_image(next_lane.data);
              next_lane.from_store := true;
              next_lane.store := youngest;
            elsif forward then
              next_lane.data := forward_data;
            else
              next_lane.data := d;
            endif;
            for l: line_t do
              next_lane.have[l] := true;
            endfor;
          endif;
        else
          -- Take an entry that was free at the start of the cycle, younger
          -- than every entry held
          found := false;
          for g: global_t do
            if !found & owner(g) = t & !start_valid[g] & !entries[g].valid then
              found := true;
              free_slot := g;
            endif;
          endfor;
          if !found then
            error "access lost: replay buffer full";
          endif;
          entries[free_slot].valid := true;
          entries[free_slot].acc := a;
          if a.kind = STORE then
            payload[free_slot] := a.op;
          else
            undefine payload[free_slot];
          endif;
          entries[free_slot].drain := 0;
          clear_image(entries[free_slot].data);
          entries[free_slot].lane_wait := forward;
          for l: line_t do
            entries[free_slot].pending[l] := !forward & touches(a.shape, l) & !done[l];
            if done[l] & a.kind = LOAD then
              next_part[l].valid := true;
              next_part[l].entry := free_slot;
              next_part[l].line := l;
              next_part[l].data := d;
            endif;
          endfor;
          if forward_store then
            next_fill.valid := true;
            next_fill.entry := free_slot;
            next_fill.store := youngest;
          elsif forward then
            entries[free_slot].data := forward_data;
          endif;
          for o: global_t do
            older[free_slot][o] := false;
            older[o][free_slot] := entries[o].valid & o != free_slot;
          endfor;
          placed[s] := true;
          placed_entry[s] := free_slot;
        endif;
      endif;
    endfor;

    -- Appends at the end of EX2: the head that waits, then the older new
    -- access and the younger one, which the RTL stages for a cycle
    for l: line_t do
      if rotate[l] then
        append(queue[l], rotated[l]);
      endif;
    endfor;
    for step: slot_t do
      if step = 0 then
        s := first;
      else
        s := second;
      endif;
      if placed[s] then
        if entries[placed_entry[s]].lane_wait then
          append(lane_queue, placed_entry[s]);
        endif;
        for l: line_t do
          if entries[placed_entry[s]].pending[l] then
            append(queue[l], placed_entry[s]);
          endif;
        endfor;
      endif;
    endfor;

    -- DMA stream after the threads, with its starvation bound
    if dma_valid then
      if dma_starving | !bank_busy[dma_line] then
        bank_busy[dma_line] := true;
        dma_valid := false;
        undefine dma_line;
        dma_lost := 0;
      elsif dma_lost = DmaBound then
        error "DMA stream lost past its bound";
      else
        dma_lost := dma_lost + 1;
      endif;
    endif;

    ex3_lane := next_lane;
    ex3_part := next_part;
    ex3_fill := next_fill;

    -- Store data is kept only while an entry or an EX3 read needs it
    for g2: global_t do
      if !entries[g2].valid
         & !(ex3_lane.valid & ex3_lane.from_store & ex3_lane.store = g2)
         & !(ex3_fill.valid & ex3_fill.store = g2) then
        undefine payload[g2];
      endif;
    endfor;

    -- Issue for the next cycle
    for s3: slot_t do
      ex2_valid[s3] := false;
      undefine ex2[s3];
    endfor;
    if b1 = 2 then
      k2 := STORE;
    else
      k2 := LOAD;
    endif;
    s2 := U10;
    if count0(b0) = 2 & swap then
      make_access(ex2[1], 0, false, kind0(b0, 0), shape0(b0, 0));
      make_access(ex2[0], 0, true, kind0(b0, 1), shape0(b0, 1));
      ex2_valid[0] := true;
      ex2_valid[1] := true;
    elsif count0(b0) = 2 then
      make_access(ex2[0], 0, false, kind0(b0, 0), shape0(b0, 0));
      make_access(ex2[1], 0, true, kind0(b0, 1), shape0(b0, 1));
      ex2_valid[0] := true;
      ex2_valid[1] := true;
    else
      if count0(b0) = 1 then
        if swap then
          make_access(ex2[1], 0, false, kind0(b0, 0), shape0(b0, 0));
          ex2_valid[1] := true;
        else
          make_access(ex2[0], 0, false, kind0(b0, 0), shape0(b0, 0));
          ex2_valid[0] := true;
        endif;
      endif;
      if b1 != 0 then
        if count0(b0) = 1 & !swap then
          make_access(ex2[1], 1, false, k2, s2);
          ex2_valid[1] := true;
        else
          make_access(ex2[0], 1, false, k2, s2);
          ex2_valid[0] := true;
        endif;
      endif;
    endif;

    -- Count cycles with entries held in which no entry is freed and no new
    -- access completes
    found := false;
    for g: global_t do
      if entries[g].valid then
        found := true;
      endif;
    endfor;
    if !found | progress then
      stalled := 0;
    elsif stalled = StallBound then
      error "replay entries made no progress within the bound";
    else
      stalled := stalled + 1;
    endif;

    -- Credits in the return register reach the scheduler at the edge, one
    -- cycle after the access completed or the entry was freed
    for th: thread_t do
      if credits[th] + back[th] + drained[th] > size(th) then
        error "credit returned above the thread's total";
      endif;
      credits[th] := credits[th] + back[th] + drained[th];
      back[th] := returning[th];
    endfor;
    if dma_in then
      dma_valid := true;
      dma_line := 1;
    endif;
  end;
end;

rule "all done, restart"
  forall t: thread_t do
    issued[t] = op_limit(t) & credits[t] = size(t)
  endforall
  & !ex2_valid[0] & !ex2_valid[1] & !ex3_lane.valid & !ex4_lane.valid
  & !out_lane.valid & !dma_valid
==>
  restart();
end;

invariant "credits match free entries, returning credits and accesses in flight"
  forall t: thread_t do
    credits[t] + back[t]
    + (ex2_valid[0] & ex2[0].thread = t ? 1 : 0)
    + (ex2_valid[1] & ex2[1].thread = t ? 1 : 0)
    + held(t)
    = size(t)
  endforall;

invariant "every queue holds exactly the entries that need its bank, once"
  forall l: line_t do forall g: global_t do
    occurs(queue[l], g) = (active(g) & entries[g].pending[l] ? 1 : 0)
  endforall endforall;

invariant "the lane queue holds exactly the entries that wait for a lane, once"
  forall g: global_t do
    occurs(lane_queue, g) = (entries[g].valid & entries[g].lane_wait ? 1 : 0)
  endforall;

invariant "memory holds each thread's program-order image when idle"
  forall t: thread_t do
    (credits[t] = size(t))
    -> forall l: line_t do forall hf: half_t do
         mem[t][l][hf] = reference[t][l][hf]
       endforall endforall
  endforall;
