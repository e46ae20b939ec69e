-- ============================================================================
-- corr_pipeline.m : bank read, decide, write-back pipeline by cycle
-- ============================================================================

-- Ways 0 and 1 form the left bucket, ways 2 and 3 the right bucket, way 4 is
-- the stash. Tick numbers follow SOF order. Every deadline compare uses the
-- time the operation was issued.

const
  OPS   : 5;
  TICKS : 3;
  KEYS  : 2;
  TIMES : 3;

type
  way_t    : 0..4;
  tick_t   : 0..TICKS;
  new_t    : 0..TICKS-1;
  key_t    : 0..KEYS-1;
  time_t   : 0..TIMES-1;
  count_t  : 0..OPS;
  state_t  : enum { FREE, PENDING, VALID };
  kind_t   : enum { INSERT, COMMIT, RETRACT, ORDER, LOOKUP, SWEEP };
  answer_t : enum { DONE, FULL, SAMPLE, REPEAT, UNMATCHED, WAIT, NONE };
  life_t   : enum { UNUSED, INSERTED, CLOSED };

  entry_r : record
    state    : state_t;
    key      : key_t;
    tick     : tick_t;
    matched  : boolean;
    deadline : time_t;
  end;

  table_t : array [way_t] of entry_r;

  op_r : record
    kind : kind_t;
    key  : key_t;
    tick : tick_t;
    now  : time_t;
  end;

  write_r : record
    count  : 0..2;
    way    : array [0..1] of way_t;
    value  : array [0..1] of entry_r;
    answer : answer_t;
    tick   : tick_t;
  end;

var
  queue   : op_r;
  read    : op_r;
  decide  : op_r;
  snap    : table_t;
  write   : op_r;
  wb      : write_r;
  mem     : table_t;
  shadow  : table_t;
  issued  : count_t;
  life    : array [new_t] of life_t;
  next    : 0..TICKS;
  now     : time_t;

-- ----------------------------------------------------------------------------
-- Serial semantics of one operation
-- ----------------------------------------------------------------------------

function reclaimable(e : entry_r; at : time_t) : boolean;
begin
  return e.state = VALID & e.deadline < at;
end;

function live(e : entry_r; at : time_t) : boolean;
begin
  return e.state != FREE & !reclaimable(e, at) & e.deadline >= at;
end;

function written(w : write_r; x : way_t) : boolean;
begin
  for i := 0 to 1 do
    if i < w.count then
      if w.way[i] = x then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure store(var w : write_r; x : way_t; e : entry_r);
begin
  assert w.count < 2 "more than two ways written";
  w.way[w.count]   := x;
  w.value[w.count] := e;
  w.count          := w.count + 1;
end;

procedure free_way(var w : write_r; x : way_t);
var e : entry_r;
begin
  undefine e;
  e.state := FREE;
  store(w, x, e);
end;

function usable(e : entry_r; at : time_t) : boolean;
begin
  return e.state = FREE | reclaimable(e, at);
end;

function find_tick(t : table_t; k : tick_t) : 0..5;
begin
  for x : way_t do
    if t[x].state = PENDING then
      if t[x].tick = k then
        return x;
      end;
    end;
  end;
  return 5;
end;

procedure serial(o : op_r; t : table_t; var w : write_r);
var cl, cr  : 0..2;
    x, p    : 0..5;
    e       : entry_r;
    best    : 0..TICKS;
    pending : boolean;
begin
  undefine w;
  w.count  := 0;
  w.answer := DONE;

  switch o.kind
  case INSERT:
    -- emptier bucket, ties to the left, then the stash
    cl := 0;
    cr := 0;
    for y : way_t do
      if usable(t[y], o.now) then
        if y < 2 then cl := cl + 1; elsif y < 4 then cr := cr + 1; end;
      end;
    end;
    x := 5;
    for y : way_t do
      if x = 5 & usable(t[y], o.now) then
        if (y < 2 & cl > 0 & cl >= cr) | (y >= 2 & y < 4 & cr > cl)
           | (y = 4 & cl = 0 & cr = 0) then
          x := y;
        end;
      end;
    end;
    if x = 5 then
      w.answer := FULL;
    else
      e.state    := PENDING;
      e.key      := o.key;
      e.tick     := o.tick;
      e.matched  := false;
      e.deadline := (o.now + 1 < TIMES) ? o.now + 1 : TIMES - 1;
      store(w, x, e);
    end;

  case COMMIT:
    x := find_tick(t, o.tick);
    if x = 5 then
      w.answer := FULL;
    else
      -- earliest live VALID copy of the same key
      p := 5;
      for y : way_t do
        if t[y].state = VALID & live(t[y], o.now) then
          if t[y].key = t[x].key then
            if p = 5 then p := y; elsif t[y].tick < t[p].tick then p := y; end;
          end;
        end;
      end;
      if p = 5 then
        e := t[x];
        e.state := VALID;
        store(w, x, e);
      elsif t[p].tick < o.tick then
        free_way(w, x);
      else
        e := t[x];
        e.state   := VALID;
        e.matched := t[p].matched;
        store(w, x, e);
        free_way(w, p);
      end;
    end;

  case RETRACT:
    x := find_tick(t, o.tick);
    if x = 5 then
      w.answer := FULL;
    else
      free_way(w, x);
    end;

  case ORDER, LOOKUP:
    -- earliest candidate, and whether it is PENDING
    best    := TICKS;
    pending := false;
    x       := 5;
    for y : way_t do
      if live(t[y], o.now) then
        if t[y].key = o.key & t[y].tick < best then
          best    := t[y].tick;
          pending := t[y].state = PENDING;
          x       := y;
        end;
      end;
    end;
    if best = TICKS then
      w.answer := (o.kind = ORDER) ? UNMATCHED : NONE;
    elsif pending then
      w.answer := WAIT;
      w.tick   := best;
    elsif o.kind = LOOKUP then
      w.answer := NONE;
    elsif t[x].matched then
      w.answer := REPEAT;
      w.tick   := best;
    else
      w.answer := SAMPLE;
      w.tick   := best;
      e := t[x];
      e.matched := true;
      store(w, x, e);
    end;

  case SWEEP:
  end;

  -- leftover write slots free reclaimable ways, lowest first
  for y : way_t do
    if w.count < 2 & reclaimable(t[y], o.now) & !written(w, y) then
      free_way(w, y);
    end;
  end;
end;

procedure apply(var t : table_t; w : write_r);
begin
  for i := 0 to 1 do
    if i < w.count then
      t[w.way[i]] := w.value[i];
    end;
  end;
end;

function same_entry(a : entry_r; b : entry_r) : boolean;
begin
  if a.state != b.state then
    return false;
  end;
  if a.state = FREE then
    return true;
  end;
  return a.key = b.key & a.tick = b.tick & a.matched = b.matched
         & a.deadline = b.deadline;
end;

function same_answer(a : write_r; b : write_r) : boolean;
begin
  if a.answer != b.answer then
    return false;
  end;
  if a.answer = WAIT | a.answer = SAMPLE | a.answer = REPEAT then
    return a.tick = b.tick;
  end;
  return true;
end;

-- a bucket write-back occupies the sub-arrays that a new read needs
function bucket_write(w : write_r) : boolean;
begin
  for i := 0 to 1 do
    if i < w.count then
      if w.way[i] < 4 then
        return true;
      end;
    end;
  end;
  return false;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

-- One way of each bucket holds an older tick, one of each key, that becomes
-- reclaimable after the first time step, so that the third insert reaches
-- the stash.
procedure prefill();
begin
  for x : way_t do
    undefine mem[x];
    mem[x].state := FREE;
  end;
  for x := 1 to 3 by 2 do
    mem[x].state    := VALID;
    mem[x].key      := (x = 1) ? 0 : KEYS - 1;
    mem[x].tick     := TICKS;
    mem[x].matched  := true;
    mem[x].deadline := 0;
  end;
  shadow := mem;
end;

startstate "start"
begin
  undefine queue;
  undefine read;
  undefine decide;
  undefine snap;
  undefine write;
  undefine wb;
  prefill();
  issued := 0;
  for k : new_t do
    life[k] := UNUSED;
  end;
  next := 0;
  now  := 0;
end;

-- ----------------------------------------------------------------------------
-- Bank queue: operations in classifier order
-- ----------------------------------------------------------------------------

procedure issue(k : kind_t);
begin
  queue.kind := k;
  queue.now  := now;
  issued := issued + 1;
end;

function can_issue() : boolean;
begin
  return isundefined(queue.kind) & issued < OPS;
end;

ruleset k : key_t do
  rule "issue insert"
    can_issue() & next < TICKS
  ==>
  begin
    issue(INSERT);
    queue.key  := k;
    queue.tick := next;
    life[next] := INSERTED;
    next := next + 1;
  end;

  rule "issue order commit"
    can_issue()
  ==>
  begin
    issue(ORDER);
    queue.key := k;
  end;

  rule "issue lookup"
    can_issue()
  ==>
  begin
    issue(LOOKUP);
    queue.key := k;
  end;
end;

ruleset t : new_t do
  rule "issue tick commit"
    can_issue() & life[t] = INSERTED
  ==>
  begin
    issue(COMMIT);
    queue.tick := t;
    life[t] := CLOSED;
  end;

  rule "issue retract"
    can_issue() & life[t] = INSERTED
  ==>
  begin
    issue(RETRACT);
    queue.tick := t;
    life[t] := CLOSED;
  end;
end;

rule "issue sweep"
  can_issue()
==>
begin
  issue(SWEEP);
end;

rule "time passes"
  now < TIMES - 1
==>
begin
  now := now + 1;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

rule "cycle"
  !isundefined(queue.kind) | !isundefined(read.kind)
  | !isundefined(decide.kind) | !isundefined(write.kind)
==>
var view    : table_t;
    before  : table_t;
    next_wb : write_r;
    check   : write_r;
    stall   : boolean;
begin
  before := mem;

  -- stage D: stash from the flops, forward the write-back in flight, decide
  -- The stash is read here and not in stage R because a stash-only write-back
  -- does not stall the read and would otherwise be missed.
  undefine next_wb;
  if !isundefined(decide.kind) then
    view    := snap;
    view[4] := before[4];
    if !isundefined(write.kind) then
      apply(view, wb);
    end;
    serial(decide, view, next_wb);
  end;

  -- stage R: the read waits while a write-back uses the same sub-arrays
  stall := !isundefined(read.kind) & !isundefined(write.kind)
           & bucket_write(wb);

  -- stage W: write-back, then retire against the serial shadow
  if !isundefined(write.kind) then
    apply(mem, wb);
    serial(write, shadow, check);
    assert same_answer(check, wb) "answer differs from serial execution";
    apply(shadow, check);
    for x : way_t do
      assert same_entry(mem[x], shadow[x]) "table differs from serial execution";
    end;
  end;

  -- advance
  write := decide;
  wb    := next_wb;
  if stall then
    undefine decide;
    undefine snap;
  else
    decide := read;
    if isundefined(read.kind) then
      undefine snap;
    else
      snap := before;
      undefine snap[4];
    end;
    read := queue;
    undefine queue;
  end;
end;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

invariant "no two live VALID copies of one key"
  forall a : way_t do forall b : way_t do
    (a < b & mem[a].state = VALID & mem[b].state = VALID)
      -> (mem[a].key != mem[b].key | !live(mem[a], now) | !live(mem[b], now))
  end end;

rule "drained"
  isundefined(queue.kind) & isundefined(read.kind)
  & isundefined(decide.kind) & isundefined(write.kind) & issued = OPS
==>
begin
  issued := 0;
  for k : new_t do
    life[k] := UNUSED;
  end;
  next := 0;
  now  := 0;
  prefill();
end;
