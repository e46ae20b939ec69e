-- ============================================================================
-- corr_pipeline.m : bank issue, forwarding and write-back by cycle
-- ============================================================================

-- Ways 0 and 1 form the left row, ways 2 and 3 the right row, way 4 is the
-- stash. Every key maps to this bucket pair. Tick numbers follow SOF order.
-- The pipeline has the stages of a one-level selection tree: stage 0 holds
-- the rows read at issue, stage 1 takes the flag time, stage DECIDE decides
-- and stage WRITE writes back.

const
  OPS    : 4;
  TICKS  : 3;
  KEYS   : 2;
  TIMES  : 3;
  DEPTH  : 5;
  DECIDE : 3;
  WRITE  : 4;

type
  way_t    : 0..4;
  row_t    : 0..1;
  stage_t  : 0..DEPTH-1;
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

  -- now is the SOF time, at the flag time (stage 1) of the operation
  op_r : record
    kind : kind_t;
    key  : key_t;
    tick : tick_t;
    now  : time_t;
    at   : time_t;
  end;

  -- Conditional stash write: applied only while the entry still holds the
  -- expected state and tick
  stash_write_r : record
    valid   : boolean;
    expect  : state_t;
    tick    : tick_t;
    state   : state_t;
    matched : boolean;
  end;

  -- Result of one operation: whole rows, stash writes, allocation and answer
  write_r : record
    rows    : table_t;
    row_we  : array [row_t] of boolean;
    stash   : array [0..1] of stash_write_r;
    alloc   : boolean;
    entry   : entry_r;
    answer  : answer_t;
    tick    : tick_t;
    expired : 0..4;
  end;

  stage_r : record
    op      : op_r;
    view    : table_t;
    forward : array [row_t] of boolean;
    matched : boolean;
    result  : write_r;
  end;

var
  queue   : op_r;
  stage   : array [stage_t] of stage_r;
  mem     : table_t;
  shadow  : table_t;
  expired : 0..8;
  counted : 0..8;
  issued  : count_t;
  life    : array [new_t] of life_t;
  next    : 0..TICKS;
  now     : time_t;

-- ----------------------------------------------------------------------------
-- Table functions
-- ----------------------------------------------------------------------------

function row_of(x : way_t) : row_t;
begin
  return (x < 2) ? 0 : 1;
end;

function reclaimable(e : entry_r; at : time_t) : boolean;
begin
  return e.state = VALID & e.deadline < at;
end;

function present(e : entry_r; at : time_t) : boolean;
begin
  return e.state = PENDING | (e.state = VALID & !reclaimable(e, at));
end;

function live(e : entry_r; o : op_r) : boolean;
begin
  return present(e, o.at) & e.deadline >= o.now;
end;

function find_tick(t : table_t; k : tick_t) : 0..5;
begin
  for x : way_t do
    if t[x].state = PENDING & t[x].tick = k then
      return x;
    end;
  end;
  return 5;
end;

-- Earliest candidate of an order, or earliest live VALID copy of a tick
function earliest(t : table_t; o : op_r; key : key_t; valid_only : boolean) : 0..5;
var x : 0..5;
begin
  x := 5;
  for y : way_t do
    if live(t[y], o) & t[y].key = key & (!valid_only | t[y].state = VALID) then
      if x = 5 then
        x := y;
      elsif t[y].tick < t[x].tick then
        x := y;
      end;
    end;
  end;
  return x;
end;

function fresh(o : op_r) : entry_r;
var e : entry_r;
begin
  e.state    := PENDING;
  e.key      := o.key;
  e.tick     := o.tick;
  e.matched  := false;
  e.deadline := (o.now + 1 < TIMES) ? o.now + 1 : TIMES - 1;
  return e;
end;

function free_entry() : entry_r;
var e : entry_r;
begin
  undefine e;
  e.state := FREE;
  return e;
end;

-- ----------------------------------------------------------------------------
-- Serial semantics: the shadow table, one operation at a time
-- ----------------------------------------------------------------------------

-- The stash allocates only into an entry that it has freed, so the shadow
-- takes the stash's own free state for an insert that reaches it
procedure serial(o : op_r; stash_free : boolean; var t : table_t; var w : write_r);
var cl, cr : 0..2;
    x, p   : 0..5;
    e      : entry_r;
begin
  undefine w;
  w.answer  := DONE;
  w.expired := 0;

  -- reclaim of the bucket ways at the flag time
  for y : way_t do
    if y < 4 & reclaimable(t[y], o.at) then
      if !t[y].matched then w.expired := w.expired + 1; end;
      t[y] := free_entry();
    end;
  end;

  switch o.kind
  case INSERT:
    cl := 0;
    cr := 0;
    for y : way_t do
      if y < 4 & t[y].state = FREE then
        if y < 2 then cl := cl + 1; else cr := cr + 1; end;
      end;
    end;
    x := 5;
    for y : way_t do
      if x = 5 & y < 4 & t[y].state = FREE then
        if (y < 2 & cl > 0 & cl >= cr) | (y >= 2 & cr > cl) then
          x := y;
        end;
      end;
    end;
    if x = 5 & cl = 0 & cr = 0 & stash_free then
      x := 4;
    end;
    if x = 5 then
      w.answer := FULL;
    else
      t[x] := fresh(o);
    end;

  case COMMIT:
    x := find_tick(t, o.tick);
    if x = 5 then
      w.answer := FULL;
    else
      p := earliest(t, o, t[x].key, true);
      if p = 5 then
        t[x].state := VALID;
      elsif t[p].tick < o.tick then
        t[x] := free_entry();
      else
        t[x].state   := VALID;
        t[x].matched := t[p].matched;
        t[p] := free_entry();
      end;
    end;

  case RETRACT:
    x := find_tick(t, o.tick);
    if x = 5 then
      w.answer := FULL;
    else
      t[x] := free_entry();
    end;

  case ORDER, LOOKUP:
    x := earliest(t, o, o.key, false);
    if x = 5 then
      w.answer := (o.kind = ORDER) ? UNMATCHED : NONE;
    elsif t[x].state = PENDING then
      w.answer := WAIT;
      w.tick   := t[x].tick;
    elsif o.kind = LOOKUP then
      w.answer := NONE;
    elsif t[x].matched then
      w.answer := REPEAT;
      w.tick   := t[x].tick;
    else
      w.answer := SAMPLE;
      w.tick   := t[x].tick;
      t[x].matched := true;
    end;

  case SWEEP:
  end;
end;

-- ----------------------------------------------------------------------------
-- Bank decision as built
-- ----------------------------------------------------------------------------

-- view: rows and stash as read; rows: view with state and matched of every
-- forwarded row replaced by the written values; stash_matched: a matched flag
-- set in the stash after the read.
procedure slot_write(var w : write_r; var s : 0..2; x : way_t; expect : state_t;
                     tick : tick_t; state : state_t; matched : boolean);
begin
  if x < 4 then
    w.rows[x].state   := state;
    w.rows[x].matched := matched;
    if state = FREE then
      w.rows[x] := free_entry();
    end;
    w.row_we[row_of(x)] := true;
  else
    w.stash[s].valid   := true;
    w.stash[s].expect  := expect;
    w.stash[s].tick    := tick;
    w.stash[s].state   := state;
    w.stash[s].matched := matched;
    s := s + 1;
  end;
end;

procedure bank_decide(o : op_r; view : table_t; rows : table_t;
                      stash_matched : boolean; var w : write_r);
var cl, cr  : 0..2;
    x, p    : 0..5;
    s       : 0..2;
    matched : boolean;
begin
  undefine w;
  w.rows := rows;
  for r : row_t do w.row_we[r] := false; end;
  for i := 0 to 1 do w.stash[i].valid := false; end;
  w.alloc   := false;
  w.answer  := DONE;
  w.expired := 0;
  s := 0;

  -- reclaim flags of the read view, applied only to ways still VALID
  for y : way_t do
    if y < 4 & reclaimable(view[y], o.at) & rows[y].state = VALID then
      if !rows[y].matched then w.expired := w.expired + 1; end;
      w.rows[y] := free_entry();
      w.row_we[row_of(y)] := true;
    end;
  end;

  switch o.kind
  case INSERT:
    cl := 0;
    cr := 0;
    for y : way_t do
      if y < 4 & !present(view[y], o.at) then
        if y < 2 then cl := cl + 1; else cr := cr + 1; end;
      end;
    end;
    x := 5;
    for y : way_t do
      if x = 5 & y < 4 & !present(view[y], o.at) then
        if (y < 2 & cl > 0 & cl >= cr) | (y >= 2 & cr > cl) then
          x := y;
        end;
      end;
    end;
    if x = 5 then
      w.alloc := true;
      w.entry := fresh(o);
    else
      w.rows[x] := fresh(o);
      w.row_we[row_of(x)] := true;
    end;

  case COMMIT:
    x := find_tick(view, o.tick);
    if x = 5 then
      w.answer := FULL;
    else
      p := earliest(view, o, view[x].key, true);
      if p = 5 then
        slot_write(w, s, x, PENDING, o.tick, VALID, false);
      else
        matched := view[p].matched;
        if p < 4 then
          matched := matched | rows[p].matched;
        else
          matched := matched | stash_matched;
        end;
        if view[p].tick < o.tick then
          slot_write(w, s, x, PENDING, o.tick, FREE, false);
        else
          slot_write(w, s, x, PENDING, o.tick, VALID, matched);
          slot_write(w, s, p, VALID, view[p].tick, FREE, matched);
        end;
      end;
    end;

  case RETRACT:
    x := find_tick(view, o.tick);
    if x = 5 then
      w.answer := FULL;
    else
      slot_write(w, s, x, PENDING, o.tick, FREE, false);
    end;

  case ORDER, LOOKUP:
    x := earliest(view, o, o.key, false);
    if x = 5 then
      w.answer := (o.kind = ORDER) ? UNMATCHED : NONE;
    elsif view[x].state = PENDING then
      w.answer := WAIT;
      w.tick   := view[x].tick;
    elsif o.kind = LOOKUP then
      w.answer := NONE;
    else
      matched := view[x].matched;
      if x < 4 then
        matched := matched | rows[x].matched;
      else
        matched := matched | stash_matched;
      end;
      w.tick := view[x].tick;
      if matched then
        w.answer := REPEAT;
      else
        w.answer := SAMPLE;
        slot_write(w, s, x, VALID, view[x].tick, VALID, true);
      end;
    end;

  case SWEEP:
  end;
end;

-- Write-back into the table: whole rows, then the stash
procedure write_back(var t : table_t; var w : write_r);
var e : entry_r;
begin
  for x : way_t do
    if x < 4 & w.row_we[row_of(x)] then
      t[x] := w.rows[x];
    end;
  end;
  for i := 0 to 1 do
    if w.stash[i].valid then
      if t[4].state = w.stash[i].expect & t[4].tick = w.stash[i].tick then
        if w.stash[i].state = FREE then
          t[4] := free_entry();
        else
          t[4].state   := w.stash[i].state;
          t[4].matched := w.stash[i].matched;
        end;
      end;
    end;
  end;
  if w.alloc then
    if t[4].state = FREE then
      t[4] := w.entry;
    else
      w.answer := FULL;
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

-- The stash frees its reclaimable entry on its own, so an entry that is
-- reclaimable now counts as free in either table
function same_stash(a : entry_r; b : entry_r; at : time_t) : boolean;
begin
  if (a.state = FREE | reclaimable(a, at)) & (b.state = FREE | reclaimable(b, at)) then
    return true;
  end;
  return same_entry(a, b);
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

function holds(k : kind_t) : boolean;
begin
  return k = INSERT | k = COMMIT | k = RETRACT;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

-- Every way holds an older tick, so that an insert before the first time
-- step reaches the stash. Ways 1 and 3 become reclaimable after the first
-- step and ways 0 and 2 after the second. Way 1 is matched.
procedure prefill();
begin
  mem[4] := free_entry();
  for x : way_t do
    if x < 4 then
      mem[x].state    := VALID;
      mem[x].key      := (x < 2) ? 0 : KEYS - 1;
      mem[x].tick     := TICKS;
      mem[x].matched  := (x = 1);
      mem[x].deadline := (x = 1 | x = 3) ? 0 : 1;
    end;
  end;
  shadow := mem;
end;

procedure clear_stage(k : stage_t);
begin
  undefine stage[k];
end;

startstate "start"
begin
  undefine queue;
  for k : stage_t do
    clear_stage(k);
  end;
  prefill();
  expired := 0;
  counted := 0;
  issued  := 0;
  for k : new_t do
    life[k] := UNUSED;
  end;
  next := 0;
  now  := 0;
end;

-- ----------------------------------------------------------------------------
-- Bank queue: operations in classifier order
-- ----------------------------------------------------------------------------

procedure enqueue(k : kind_t);
begin
  queue.kind := k;
  queue.now  := now;
  issued := issued + 1;
end;

function can_enqueue() : boolean;
begin
  return isundefined(queue.kind) & issued < OPS;
end;

ruleset k : key_t do
  rule "queue insert"
    can_enqueue() & next < TICKS
  ==>
  begin
    enqueue(INSERT);
    queue.key  := k;
    queue.tick := next;
    life[next] := INSERTED;
    next := next + 1;
  end;

  rule "queue order commit"
    can_enqueue()
  ==>
  begin
    enqueue(ORDER);
    queue.key := k;
  end;

  rule "queue lookup"
    can_enqueue()
  ==>
  begin
    enqueue(LOOKUP);
    queue.key := k;
  end;
end;

ruleset t : new_t do
  rule "queue tick commit"
    can_enqueue() & life[t] = INSERTED
  ==>
  begin
    enqueue(COMMIT);
    queue.tick := t;
    life[t] := CLOSED;
  end;

  rule "queue retract"
    can_enqueue() & life[t] = INSERTED
  ==>
  begin
    enqueue(RETRACT);
    queue.tick := t;
    life[t] := CLOSED;
  end;
end;

rule "queue sweep"
  can_enqueue()
==>
begin
  enqueue(SWEEP);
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

function busy() : boolean;
begin
  if !isundefined(queue.kind) then
    return true;
  end;
  for k : stage_t do
    if !isundefined(stage[k].op.kind) then
      return true;
    end;
  end;
  return false;
end;

rule "cycle"
  busy()
==>
var w       : write_r;
    check   : write_r;
    rows    : table_t;
    wrote   : array [row_t] of boolean;
    set     : boolean;
    hazard  : boolean;
    stash_written : boolean;
    stash_free    : boolean;
begin
  -- stage WRITE: write-back, then retire against the serial shadow
  for r : row_t do wrote[r] := false; end;
  set := false;
  stash_written := false;
  if !isundefined(stage[WRITE].op.kind) then
    w := stage[WRITE].result;
    for r : row_t do wrote[r] := w.row_we[r]; end;
    stash_written := w.alloc;
    for i := 0 to 1 do
      if w.stash[i].valid then
        stash_written := true;
        if w.stash[i].state = VALID & w.stash[i].matched then
          set := true;
        end;
      end;
    end;
    stash_free := mem[4].state = FREE;
    write_back(mem, w);
    expired := expired + w.expired;
    serial(stage[WRITE].op, stash_free, shadow, check);
    counted := counted + check.expired;
    assert same_answer(check, w) "answer differs from serial execution";
    assert expired = counted "expired count differs from serial execution";
    for x : way_t do
      if x < 4 then
        assert same_entry(mem[x], shadow[x]) "row differs from serial execution";
      else
        assert same_stash(mem[x], shadow[x], now) "stash differs from serial execution";
      end;
    end;
  end;

  -- stash reclaim on its own, in a cycle without a stash write
  if reclaimable(mem[4], now) & !stash_written then
    mem[4] := free_entry();
  end;

  -- forwarding into every operation from stage 0 to DECIDE
  for k : stage_t do
    if k <= DECIDE & !isundefined(stage[k].op.kind) then
      for r : row_t do
        if wrote[r] then stage[k].forward[r] := true; end;
      end;
      if set then stage[k].matched := true; end;
    end;
  end;

  -- stage DECIDE: rows as read with forwarded state and matched flags
  if !isundefined(stage[DECIDE].op.kind) then
    rows := stage[DECIDE].view;
    for x : way_t do
      if x < 4 & stage[DECIDE].forward[row_of(x)] then
        if mem[x].state = FREE then
          rows[x] := free_entry();
        else
          rows[x].state   := mem[x].state;
          rows[x].matched := mem[x].matched;
        end;
      end;
    end;
    bank_decide(stage[DECIDE].op, stage[DECIDE].view, rows, stage[DECIDE].matched,
                stage[DECIDE].result);
  end;

  -- stage 1 takes the flag time
  if !isundefined(stage[1].op.kind) then
    stage[1].op.at := now;
  end;

  -- issue: an insert, tick commit or retract holds the pair up to its
  -- write-back, and a read of a row being written takes the written row
  hazard := false;
  for k : stage_t do
    if k < WRITE & !isundefined(stage[k].op.kind) then
      if holds(stage[k].op.kind) then hazard := true; end;
    end;
  end;

  -- advance
  for k := WRITE to 1 by -1 do
    stage[k] := stage[k-1];
  end;
  undefine stage[WRITE].view;
  undefine stage[WRITE].forward;
  undefine stage[WRITE].matched;
  clear_stage(0);
  if !isundefined(queue.kind) & !hazard then
    stage[0].op   := queue;
    stage[0].view := mem;
    for r : row_t do stage[0].forward[r] := false; end;
    stage[0].matched := false;
    undefine queue;
  end;
end;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

-- The older ticks of the start state are no copies of each other
invariant "no two live VALID copies of one key"
  forall a : way_t do forall b : way_t do
    (a < b & mem[a].state = VALID & mem[b].state = VALID
       & mem[a].tick != TICKS & mem[b].tick != TICKS)
      -> (mem[a].key != mem[b].key | reclaimable(mem[a], now) | reclaimable(mem[b], now))
  end end;

rule "drained"
  !busy() & issued = OPS
==>
begin
  issued  := 0;
  expired := 0;
  counted := 0;
  for k : new_t do
    life[k] := UNUSED;
  end;
  next := 0;
  now  := 0;
  prefill();
end;
