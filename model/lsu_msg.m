-- LSU replay protocol, message level

const
  NumThreads: 2;
  NumEntries: 2;
  NumLines: 2;
  NumOps: 3;

type
  thread_t: 0..NumThreads-1;
  entry_t: 0..NumEntries-1;
  line_t: 0..NumLines-1;
  half_t: 0..1;
  slot_t: 0..1;
  value_t: 0..NumOps;
  op_t: 1..NumOps;
  credit_t: 0..NumEntries;
  requester_t: 0..NumThreads*NumEntries;
  kind_t: enum { LOAD, STORE };

  -- L0 is line 0, U10 is unaligned and wraps from the top line into line 0,
  -- H10 is a scalar in the low half of line 1
  shape_t: enum { L0, U10, H10 };

  image_t: array [line_t] of array [half_t] of value_t;

  access_t: record
    kind: kind_t;
    shape: shape_t;
    op: op_t;
    expect: image_t;
  end;

  entry_rec_t: record
    valid: boolean;
    acc: access_t;
    pending: array [line_t] of boolean;
    request: array [line_t] of boolean;
    data: image_t;
  end;

  grant_t: record
    valid: boolean;
    who: requester_t;
  end;

var
  issued: array [thread_t] of 0..NumOps;
  credits: array [thread_t] of credit_t;
  reference: array [thread_t] of image_t;
  ex2_valid: array [thread_t] of array [slot_t] of boolean;
  ex2: array [thread_t] of array [slot_t] of access_t;
  entries: array [thread_t] of array [entry_t] of entry_rec_t;
  mem: array [thread_t] of image_t;
  grants: array [line_t] of grant_t;
  dma_step: 0..2;
  dma_request: boolean;
  dma_mem: image_t;

-- Footprint of a shape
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

-- A pair orders only when one of them writes
function hazard(a: access_t; b: access_t): boolean;
begin
  return overlap(a.shape, b.shape) & (a.kind = STORE | b.kind = STORE);
end;

function dma_line(step: 0..2): line_t;
begin
  return 1;
end;

function op_limit(t: thread_t): 0..NumOps;
begin
  if t = 0 then
    return NumOps;
  else
    return 1;
  endif;
end;

procedure return_credit(t: thread_t);
begin
  if credits[t] = NumEntries then
    error "credit returned above the thread's total";
  endif;
  credits[t] := credits[t] + 1;
end;

procedure check_load(a: access_t; d: image_t);
begin
  for l: line_t do
    for h: half_t do
      if covers(a.shape, l, h) & d[l][h] != a.expect[l][h] then
        error "load returned data out of program order";
      endif;
    endfor;
  endfor;
end;

procedure free_entry(t: thread_t; e: entry_t);
begin
  entries[t][e].valid := false;
  undefine entries[t][e].acc;
  undefine entries[t][e].pending;
  undefine entries[t][e].request;
  undefine entries[t][e].data;
end;

-- Place an access into a free replay entry of its thread
procedure allocate(t: thread_t; a: access_t; done: array [line_t] of boolean;
                   d: image_t);
var
  found: boolean;
begin
  found := false;
  for e: entry_t do
    if !found & !entries[t][e].valid then
      found := true;
      entries[t][e].valid := true;
      entries[t][e].acc := a;
      entries[t][e].data := d;
      for l: line_t do
        entries[t][e].pending[l] := touches(a.shape, l) & !done[l];
        entries[t][e].request[l] := false;
      endfor;
    endif;
  endfor;
  if !found then
    error "access lost: replay buffer full";
  endif;
end;

-- Older entries of the thread that the entry must wait for
function blocked(t: thread_t; e: entry_t): boolean;
begin
  for o: entry_t do
    if o != e & entries[t][o].valid
       & entries[t][o].acc.op < entries[t][e].acc.op
       & hazard(entries[t][o].acc, entries[t][e].acc) then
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

procedure restart();
begin
  for t: thread_t do
    issued[t] := 0;
    credits[t] := NumEntries;
    clear_image(reference[t]);
    clear_image(mem[t]);
    for s: slot_t do
      ex2_valid[t][s] := false;
      undefine ex2[t][s];
    endfor;
    for e: entry_t do
      free_entry(t, e);
    endfor;
  endfor;
  for l: line_t do
    grants[l].valid := false;
    undefine grants[l].who;
  endfor;
  dma_step := 0;
  dma_request := false;
  clear_image(dma_mem);
end;

startstate "reset"
  restart();
end;

-- Issue a bundle of one or two accesses in program order. Thread 1 issues only the
-- wrapping shape, to stay inside five minutes.
ruleset t: thread_t; n: 1..2; k0: kind_t; s0: shape_t; k1: kind_t; s1: shape_t do
  rule "issue bundle"
    !ex2_valid[t][0] & !ex2_valid[t][1]
    & issued[t] + n <= op_limit(t) & credits[t] >= n
    & (n = 2 | (k1 = LOAD & s1 = L0))
    & (t = 1 -> s0 = U10)
  ==>
  var
    a: access_t;
  begin
    for s: slot_t do
      if s < n then
        if s = 0 then
          a.kind := k0;
          a.shape := s0;
        else
          a.kind := k1;
          a.shape := s1;
        endif;
        a.op := issued[t] + 1;
        clear_image(a.expect);
        for l: line_t do
          for h: half_t do
            if covers(a.shape, l, h) then
              if a.kind = LOAD then
                a.expect[l][h] := reference[t][l][h];
              else
                reference[t][l][h] := a.op;
              endif;
            endif;
          endfor;
        endfor;
        if a.kind = STORE then
          clear_image(a.expect);
        endif;
        ex2[t][s] := a;
        ex2_valid[t][s] := true;
        issued[t] := issued[t] + 1;
        credits[t] := credits[t] - 1;
      endif;
    endfor;
  end;
end;

-- Resolve the bundle in EX2; the g parameters are the bank outcomes per line
ruleset t: thread_t; g00: boolean; g01: boolean; g10: boolean; g11: boolean do
  rule "bundle in EX2"
    (ex2_valid[t][0] | ex2_valid[t][1])
    & (g00 -> (ex2_valid[t][0] & touches(ex2[t][0].shape, 0) & !grants[0].valid))
    & (g01 -> (ex2_valid[t][0] & touches(ex2[t][0].shape, 1) & !grants[1].valid))
    & (g10 -> (ex2_valid[t][1] & touches(ex2[t][1].shape, 0) & !grants[0].valid
               & !(ex2_valid[t][0] & touches(ex2[t][0].shape, 0))))
    & (g11 -> (ex2_valid[t][1] & touches(ex2[t][1].shape, 1) & !grants[1].valid
               & !(ex2_valid[t][0] & touches(ex2[t][0].shape, 1))))
  ==>
  var
    granted: array [slot_t] of array [line_t] of boolean;
    effective: array [slot_t] of boolean;
    a: access_t;
    behind: boolean;
    forward: boolean;
    forward_value: value_t;
    youngest: 0..NumOps;
    complete: boolean;
    done: array [line_t] of boolean;
    d: image_t;
  begin
    granted[0][0] := g00;
    granted[0][1] := g01;
    granted[1][0] := g10;
    granted[1][1] := g11;
    for s: slot_t do
      effective[s] := false;
      if ex2_valid[t][s] then
        a := ex2[t][s];
        behind := false;
        forward := false;
        forward_value := 0;

        -- Same-bundle M0 is the youngest older access
        if s = 1 & ex2_valid[t][0] & hazard(ex2[t][0], a) then
          if ex2[t][0].kind = STORE & a.kind = LOAD
             & contains(ex2[t][0].shape, a.shape) then
            forward := true;
            forward_value := ex2[t][0].op;
          elsif !effective[0] then
            behind := true;
          endif;
        else
          -- Otherwise the youngest overlapping store entry may forward
          youngest := 0;
          for e: entry_t do
            if entries[t][e].valid & entries[t][e].acc.kind = STORE
               & overlap(entries[t][e].acc.shape, a.shape)
               & entries[t][e].acc.op > youngest then
              youngest := entries[t][e].acc.op;
            endif;
          endfor;
          for e: entry_t do
            if entries[t][e].valid & hazard(entries[t][e].acc, a) then
              if a.kind = LOAD & entries[t][e].acc.op = youngest
                 & contains(entries[t][e].acc.shape, a.shape) then
                forward := true;
                forward_value := youngest;
              else
                behind := true;
              endif;
            endif;
          endfor;
          if forward & behind then
            forward := false;
          endif;
        endif;

        clear_image(d);
        for l: line_t do
          done[l] := false;
        endfor;
        if forward then
          for l: line_t do
            for h: half_t do
              if covers(a.shape, l, h) then
                d[l][h] := forward_value;
              endif;
            endfor;
          endfor;
          check_load(a, d);
          effective[s] := true;
          return_credit(t);
        elsif behind then
          allocate(t, a, done, d);
        else
          complete := true;
          for l: line_t do
            if touches(a.shape, l) then
              if granted[s][l] then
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
              else
                complete := false;
              endif;
            endif;
          endfor;
          if complete then
            if a.kind = LOAD then
              check_load(a, d);
            endif;
            effective[s] := true;
            return_credit(t);
          else
            allocate(t, a, done, d);
          endif;
        endif;
      endif;
      ex2_valid[t][s] := false;
      undefine ex2[t][s];
    endfor;
  end;
end;

-- A bank sends one grant at a time, to an entry with no older overlapping entry
ruleset t: thread_t; e: entry_t; l: line_t do
  rule "bank grants entry"
    !grants[l].valid & entries[t][e].valid & entries[t][e].pending[l]
    & !entries[t][e].request[l] & !blocked(t, e)
  ==>
    grants[l].valid := true;
    grants[l].who := t * NumEntries + e;
    entries[t][e].request[l] := true;
  end;
end;

ruleset l: line_t do
  rule "bank grants DMA"
    !grants[l].valid & dma_request & dma_line(dma_step) = l
  ==>
    grants[l].valid := true;
    grants[l].who := NumThreads * NumEntries;
    dma_request := false;
  end;
end;

-- The requester takes the grant, which must match a line it still needs
ruleset l: line_t do
  rule "grant arrives"
    grants[l].valid
  ==>
  var
    t: thread_t;
    e: entry_t;
    finished: boolean;
  begin
    if grants[l].who = NumThreads * NumEntries then
      if dma_step = 2 | dma_line(dma_step) != l then
        error "DMA grant that the stream does not expect";
      endif;
      if dma_step = 0 then
        dma_mem[l][0] := 1;
        dma_mem[l][1] := 1;
      elsif dma_mem[l][0] != 1 then
        error "DMA read returned the wrong line";
      endif;
      dma_step := dma_step + 1;
    else
      t := grants[l].who / NumEntries;
      e := grants[l].who % NumEntries;
      if !entries[t][e].valid then
        error "grant for a free replay entry";
      endif;
      if !entries[t][e].pending[l] then
        error "second grant for a line already done";
      endif;
      for h: half_t do
        if covers(entries[t][e].acc.shape, l, h) then
          if entries[t][e].acc.kind = STORE then
            mem[t][l][h] := entries[t][e].acc.op;
          else
            entries[t][e].data[l][h] := mem[t][l][h];
          endif;
        endif;
      endfor;
      entries[t][e].pending[l] := false;
      entries[t][e].request[l] := false;
      finished := true;
      for k: line_t do
        if entries[t][e].pending[k] then
          finished := false;
        endif;
      endfor;
      if finished then
        if entries[t][e].acc.kind = LOAD then
          check_load(entries[t][e].acc, entries[t][e].data);
        endif;
        free_entry(t, e);
        return_credit(t);
      endif;
    endif;
    grants[l].valid := false;
    undefine grants[l].who;
  end;
end;

-- The stream asks again only after its last grant has been taken
rule "DMA requests next line"
  !dma_request & dma_step < 2
  & forall l: line_t do
      !(grants[l].valid & grants[l].who = NumThreads * NumEntries)
    endforall
==>
  dma_request := true;
end;

-- Start over once every access has drained. Every other rule uses up an issue, a
-- bundle, a line or a DMA step, so a run that cannot finish stops in a state with no
-- rule enabled, and the checker reports that state as a deadlock.
rule "all done, restart"
  dma_step = 2
  & forall t: thread_t do
      issued[t] = op_limit(t) & credits[t] = NumEntries
    endforall
==>
  restart();
end;

invariant "credits match free entries and accesses in flight"
  forall t: thread_t do
    credits[t]
    + (ex2_valid[t][0] ? 1 : 0) + (ex2_valid[t][1] ? 1 : 0)
    + (entries[t][0].valid ? 1 : 0) + (entries[t][1].valid ? 1 : 0)
    = NumEntries
  endforall;

invariant "memory holds each thread's program-order image when idle"
  forall t: thread_t do
    (credits[t] = NumEntries)
    -> forall l: line_t do forall h: half_t do
         mem[t][l][h] = reference[t][l][h]
       endforall endforall
  endforall;

