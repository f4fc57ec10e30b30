-- LSU pick, EX2 to EX4 pipeline and replay buffers, cycle by cycle

const
  NumThreads: 2;
  NumEntries: 2;
  NumGlobal: 3;
  NumLines: 2;
  NumOps: 3;
  NumLanes: 1;
  DmaBound: 3;
  StallBound: 6;

type
  thread_t: 0..NumThreads-1;
  entry_t: 0..NumEntries-1;
  global_t: 0..NumGlobal-1;
  bundle_t: 0..42;
  single_t: 0..4;
  line_t: 0..NumLines-1;
  half_t: 0..1;
  slot_t: 0..1;
  value_t: 0..NumOps;
  op_t: 1..NumOps;
  kind_t: enum { LOAD, STORE };
  shape_t: enum { L0, U10, H10 };
  dma_choice_t: enum { DMA_IDLE, DMA_LINE0, DMA_LINE1 };

  image_t: array [line_t] of array [half_t] of value_t;

  access_t: record
    thread: thread_t;
    enc_m1: boolean;
    kind: kind_t;
    shape: shape_t;
    op: op_t;
    expect: image_t;
  end;

  entry_rec_t: record
    valid: boolean;
    acc: access_t;
    pending: array [line_t] of boolean;
    drain: 0..2;
    data: image_t;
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

  -- Replay chosen for a bank one cycle ahead
  pick_rec_t: record
    valid: boolean;
    entry: global_t;
  end;

  -- First line of a split load, written into its entry from EX4
  part_rec_t: record
    valid: boolean;
    entry: global_t;
    line: line_t;
    data: image_t;
  end;

var
  issued: array [thread_t] of 0..NumOps;
  credits: array [thread_t] of 0..NumEntries;
  freed: array [thread_t] of 0..NumEntries;
  reference: array [thread_t] of image_t;
  mem: array [thread_t] of image_t;
  ex2_valid: array [slot_t] of boolean;
  ex2: array [slot_t] of access_t;
  entries: array [global_t] of entry_rec_t;
  payload: array [global_t] of value_t;
  pick: array [line_t] of pick_rec_t;
  older: array [global_t] of array [global_t] of boolean;
  ex3_lane: lane_rec_t;
  ex4_lane: lane_rec_t;
  out_lane: lane_rec_t;
  ex3_part: array [line_t] of part_rec_t;
  ex4_part: array [line_t] of part_rec_t;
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

function size(t: thread_t): 1..NumEntries;
begin
  if t = 0 then
    return NumEntries;
  else
    return 1;
  endif;
end;

-- Thread 0 owns entries 0 and 1, thread 1 owns entry 2
function owner(g: global_t): thread_t;
begin
  if g < NumEntries then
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

procedure free_entry(g: global_t);
begin
  entries[g].valid := false;
  undefine entries[g].acc;
  undefine entries[g].pending;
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
    freed[t] := 0;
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
    pick[l].valid := false;
    undefine pick[l].entry;
  endfor;
  clear_lane(ex3_lane);
  clear_lane(ex4_lane);
  clear_lane(out_lane);
  for l: line_t do
    clear_part(ex3_part[l]);
    clear_part(ex4_part[l]);
  endfor;
  dma_valid := false;
  undefine dma_line;
  dma_lost := 0;
  stalled := 0;
end;

-- Build an issued access and step the thread's sequential image
procedure make_access(var a: access_t; t: thread_t; m1: boolean; k: kind_t;
                      s: shape_t);
begin
  a.thread := t;
  a.enc_m1 := m1;
  a.kind := k;
  a.shape := s;
  a.op := issued[t] + 1;
  clear_image(a.expect);
  for l: line_t do
    for h: half_t do
      if covers(s, l, h) then
        if k = LOAD then
          a.expect[l][h] := reference[t][l][h];
        else
          reference[t][l][h] := a.op;
        endif;
      endif;
    endfor;
  endfor;
  issued[t] := issued[t] + 1;
  credits[t] := credits[t] - 1;
end;

startstate "reset"
  restart();
end;

-- One clock cycle. The parameters are the issue and DMA inputs of the cycle:
-- b0 is thread 0's bundle (none, one of six accesses or one of 36 pairs), b1
-- thread 1's access (none, or a wrapping load or store). To stay inside five
-- minutes, thread 1 issues only the wrapping shape and the DMA stream writes
-- only line 1.
ruleset b0: bundle_t; b1: single_t; swap: boolean; dma_in: dma_choice_t do
  rule "clock"
    (swap -> (count0(b0) = 1 & b1 != 0))
    & (count0(b0) = 2 -> b1 = 0)
    & issued[0] + count0(b0) <= op_limit(0) & count0(b0) <= credits[0]
    & (b1 != 0 -> (issued[1] + 1 <= op_limit(1) & credits[1] >= 1))
    & b1 % 2 = 0
    & ((dma_valid | issued[0] = op_limit(0)) -> dma_in = DMA_IDLE)
    & dma_in != DMA_LINE0
  ==>
  var
    bank_busy: array [line_t] of boolean;
    replay_grant: array [global_t] of array [line_t] of boolean;
    new_grant: array [slot_t] of array [line_t] of boolean;
    finishing: array [global_t] of boolean;
    lanes_used: 0..NumLanes;
    effective: array [slot_t] of boolean;
    behind: boolean;
    forward: boolean;
    forward_data: image_t;
    youngest: global_t;
    pg: global_t;
    found: boolean;
    complete: boolean;
    all_granted: boolean;
    done: array [line_t] of boolean;
    d: image_t;
    returned: array [thread_t] of 0..NumEntries*2;
    freeing: array [thread_t] of 0..NumEntries;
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
    forward_store: boolean;
  begin
    for th: thread_t do
      returned[th] := 0;
      freeing[th] := 0;
    endfor;

    -- Lane write port, g+3
    if out_lane.valid then
      check_load(out_lane.acc, out_lane.data);
    endif;

    -- EX4: merge the data the entry already holds, then free drained loads.
    -- A load entry freed here stands for one freed at the end of the last cycle, so its
    -- credit comes back at this cycle's edge.
    clear_lane(out_lane);
    if ex4_lane.valid then
      out_lane := ex4_lane;
      if ex4_lane.from_entry then
        for l: line_t do
          if !ex4_lane.have[l] then
            for h: half_t do
              out_lane.data[l][h] := entries[ex4_lane.entry].data[l][h];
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
        for h: half_t do
          if covers(entries[ex4_part[l].entry].acc.shape, l, h) then
            entries[ex4_part[l].entry].data[l][h] := ex4_part[l].data[l][h];
          endif;
        endfor;
      endif;
    endfor;
    for g: global_t do
      if entries[g].valid & !active(g) then
        if entries[g].drain = 0 then
          error "drained entry still held";
        endif;
        entries[g].drain := entries[g].drain - 1;
        if entries[g].drain = 0 then
          returned[owner(g)] := returned[owner(g)] + 1;
          free_entry(g);
        endif;
      endif;
    endfor;

    -- EX3: a load forwarded from a store entry reads its data now. The entry
    -- may have been freed at its grant, but it is not taken again before this.
    if ex3_lane.valid & ex3_lane.from_store then
      for l: line_t do
        for h: half_t do
          if covers(ex3_lane.acc.shape, l, h) then
            ex3_lane.data[l][h] := payload[ex3_lane.store];
          endif;
        endfor;
      endfor;
      ex3_lane.from_store := false;
      undefine ex3_lane.store;
    endif;

    -- EX3 to EX4
    ex4_lane := ex3_lane;
    ex4_part := ex3_part;
    clear_lane(next_lane);
    for l: line_t do
      clear_part(next_part[l]);
    endfor;

    -- EX2: a starving DMA stream, then replays oldest first
    dma_starving := dma_valid & dma_lost = DmaBound;
    for l: line_t do
      bank_busy[l] := dma_starving & dma_line = l;
    endfor;
    for g: global_t do
      for l: line_t do
        replay_grant[g][l] := false;
      endfor;
    endfor;
    for l: line_t do
      if pick[l].valid then
        pg := pick[l].entry;
        if !active(pg) | !entries[pg].pending[l] | blocked(pg) then
          error "bank pick names an entry that is not ready";
        endif;
        if !bank_busy[l] then
          replay_grant[pg][l] := true;
          bank_busy[l] := true;
        endif;
      endif;
    endfor;

    -- Lanes go to finishing replayed loads, oldest first; no lane voids the grants
    lanes_used := 0;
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
    endfor;
    for g: global_t do
      if finishing[g] & entries[g].acc.kind = LOAD then
        found := false;
        for o: global_t do
          if o != g & finishing[o] & entries[o].acc.kind = LOAD & older[o][g] then
            found := true;
          endif;
        endfor;
        if lanes_used = NumLanes | (found & NumLanes = 1) then
          finishing[g] := false;
          for l: line_t do
            replay_grant[g][l] := false;
          endfor;
        else
          lanes_used := lanes_used + 1;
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
            for h: half_t do
              if covers(entries[g].acc.shape, l, h) then
                mem[t][l][h] := entries[g].acc.op;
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
            for h: half_t do
              next_lane.data[l][h] := mem[t][l][h];
            endfor;
          else
            next_part[l].valid := true;
            next_part[l].entry := g;
            next_part[l].line := l;
            clear_image(next_part[l].data);
            for h: half_t do
              next_part[l].data[l][h] := mem[t][l][h];
            endfor;
          endif;
        endif;
      endfor;
      if finishing[g] then
        if entries[g].acc.kind = STORE then
          freeing[owner(g)] := freeing[owner(g)] + 1;
          free_entry(g);
        else
          entries[g].drain := 2;
        endif;
      endif;
    endfor;

    -- New accesses take the banks left, physical M0 first
    for s2: slot_t do
      for l: line_t do
        new_grant[s2][l] := false;
        if ex2_valid[s2] & touches(ex2[s2].shape, l) & !bank_busy[l] then
          new_grant[s2][l] := true;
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
    for s: slot_t do
      effective[s] := false;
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
        behind := false;
        forward := false;
        forward_store := false;
        clear_image(forward_data);

        -- Same-bundle older access first, then the thread's active entries
        if step = 1 & ex2_valid[first] & ex2[first].thread = t
           & hazard(ex2[first], a) then
          if ex2[first].kind = STORE & a.kind = LOAD
             & contains(ex2[first].shape, a.shape) then
            forward := true;
            for l: line_t do
              for h: half_t do
                forward_data[l][h] := ex2[first].op;
              endfor;
            endfor;
          elsif !effective[first] then
            behind := true;
          endif;
        else
          found := false;
          youngest := 0;
          for g: global_t do
            if owner(g) = t & active(g) & entries[g].acc.kind = STORE
               & overlap(entries[g].acc.shape, a.shape) then
              if !found | older[youngest][g] then
                youngest := g;
              endif;
              found := true;
            endif;
          endfor;
          if a.kind = LOAD & found & contains(entries[youngest].acc.shape, a.shape) then
            forward := true;
            forward_store := true;
          else
            for g: global_t do
              if owner(g) = t & active(g) & hazard(entries[g].acc, a) then
                behind := true;
              endif;
            endfor;
          endif;
        endif;

        -- A load that completes here also needs a lane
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
            forward := false;
            forward_store := false;
            for l: line_t do
              new_grant[s][l] := false;
            endfor;
          else
            lanes_used := lanes_used + 1;
          endif;
        endif;

        for l: line_t do
          done[l] := false;
        endfor;
        clear_image(d);
        if !behind & !forward then
          for l: line_t do
            if new_grant[s][l] then
              done[l] := true;
              for h: half_t do
                if covers(a.shape, l, h) then
                  if a.kind = STORE then
                    mem[t][l][h] := a.op;
                  else
                    d[l][h] := mem[t][l][h];
                  endif;
                endif;
              endfor;
            endif;
          endfor;
        endif;

        if complete then
          effective[s] := true;
          returned[t] := returned[t] + 1;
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
          -- Take a free entry, younger than every entry held
          found := false;
          for g: global_t do
            if !found & owner(g) = t & !entries[g].valid then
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
          for l: line_t do
            entries[free_slot].pending[l] := touches(a.shape, l) & !done[l];
            if done[l] & a.kind = LOAD then
              next_part[l].valid := true;
              next_part[l].entry := free_slot;
              next_part[l].line := l;
              next_part[l].data := d;
            endif;
          endfor;
          for o: global_t do
            older[free_slot][o] := false;
            older[o][free_slot] := entries[o].valid & o != free_slot;
          endfor;
        endif;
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

    -- Store data is kept only while an entry or an EX3 read needs it
    for g2: global_t do
      if !entries[g2].valid & !(ex3_lane.valid & ex3_lane.from_store & ex3_lane.store = g2) then
        undefine payload[g2];
      endif;
    endfor;

    -- Pick each bank's oldest ready entry for the next cycle
    for l: line_t do
      pick[l].valid := false;
      undefine pick[l].entry;
      for g2: global_t do
        if active(g2) & entries[g2].pending[l] & !blocked(g2) then
          found := false;
          for o: global_t do
            if o != g2 & active(o) & entries[o].pending[l] & !blocked(o) & older[o][g2] then
              found := true;
            endif;
          endfor;
          if !found then
            pick[l].valid := true;
            pick[l].entry := g2;
          endif;
        endif;
      endfor;
    endfor;

    -- Issue for the next cycle; credits come back at the edge
    for s2: slot_t do
      ex2_valid[s2] := false;
      undefine ex2[s2];
    endfor;
    if b1 >= 3 then
      k2 := STORE;
    else
      k2 := LOAD;
    endif;
    if b1 % 2 = 1 then
      s2 := L0;
    else
      s2 := U10;
    endif;
    if count0(b0) = 2 then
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

    -- Count cycles with entries held and none completing
    found := false;
    for g: global_t do
      if entries[g].valid then
        found := true;
      endif;
    endfor;
    if !found | returned[0] + returned[1] + freeing[0] + freeing[1] > 0 then
      stalled := 0;
    elsif stalled = StallBound then
      error "replay entries made no progress within the bound";
    else
      stalled := stalled + 1;
    endif;

    -- Credits of new accesses come back at the edge, those of freed entries a cycle later
    for th: thread_t do
      if credits[th] + returned[th] + freed[th] > size(th) then
        error "credit returned above the thread's total";
      endif;
      credits[th] := credits[th] + returned[th] + freed[th];
      freed[th] := freeing[th];
    endfor;
    if dma_in = DMA_LINE0 then
      dma_valid := true;
      dma_line := 0;
    elsif dma_in = DMA_LINE1 then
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

invariant "credits match free entries, freed entries and accesses in flight"
  forall t: thread_t do
    credits[t] + freed[t]
    + (ex2_valid[0] & ex2[0].thread = t ? 1 : 0)
    + (ex2_valid[1] & ex2[1].thread = t ? 1 : 0)
    + (entries[0].valid & owner(0) = t ? 1 : 0)
    + (entries[1].valid & owner(1) = t ? 1 : 0)
    + (entries[2].valid & owner(2) = t ? 1 : 0)
    = size(t)
  endforall;

invariant "memory holds each thread's program-order image when idle"
  forall t: thread_t do
    (credits[t] = size(t))
    -> forall l: line_t do forall h: half_t do
         mem[t][l][h] = reference[t][l][h]
       endforall endforall
  endforall;
