-- ============================================================================
-- corr_pipeline.m : bank issue, masks, selection, check and replay by cycle
-- ============================================================================

-- Ways 0 and 1 form the left row, ways 2 and 3 the right row, way 4 is the
-- stash. Every key maps to this bucket pair. Tick numbers follow SOF order.
-- Tick number TICKS marks the older ticks of the start state, which sort
-- before every new tick. The stages are those of a one-level selection
-- tree: stage 1 takes the flags, stage DECIDE decides and stage WRITE writes
-- back. Sweeps are left out, because every operation reclaims the flagged
-- ways of its rows as a sweep does.

const
  OPS         : 4;
  TICKS       : 3;
  KEYS        : 2;
  TIMES       : 3;
  DEPTH       : 5;
  DECIDE      : 3;
  WRITE       : 4;
  AHEAD       : 3;
  STASH       : 4;
  FIRST_AHEAD : 5;
  NOWHERE     : 8;

type
  way_t        : 0..4;
  bucket_way_t : 0..3;
  row_t        : 0..1;
  stage_t      : 0..DEPTH-1;
  ahead_t      : 0..AHEAD-1;
  slot_t       : 0..AHEAD;
  place_t      : 0..NOWHERE;
  replay_t     : 0..DEPTH-1;
  tick_t       : 0..TICKS;
  new_t        : 0..TICKS-1;
  key_t        : 0..KEYS-1;
  time_t       : 0..TIMES-1;
  deadline_t   : 0..TIMES;
  count_t      : 0..OPS;
  state_t      : enum { FREE, PENDING, VALID };
  kind_t       : enum { INSERT, COMMIT, RETRACT, ORDER, LOOKUP };
  answer_t     : enum { DONE, FULL, SAMPLE, REPEAT, UNMATCHED, WAIT, NONE };
  life_t       : enum { UNUSED, INSERTED, CLOSED };
  start_t      : enum { OPEN, FULL_STASH, COPIES, COMMITTED_COPY };

  -- long: the tick's age limit is one time unit longer than the usual one
  entry_r : record
    state    : state_t;
    key      : key_t;
    tick     : tick_t;
    matched  : boolean;
    deadline : deadline_t;
    long     : boolean;
  end;

  table_t : array [way_t] of entry_r;

  -- now is the SOF time (the tick's own for a tick commit or retract), at
  -- the flag time, alone set when the operation issued into an empty
  -- pipeline and replayed when it issued from the replay buffer
  op_r : record
    kind     : kind_t;
    key      : key_t;
    tick     : tick_t;
    long     : boolean;
    now      : time_t;
    at       : time_t;
    alone    : boolean;
    replayed : boolean;
  end;

  -- Pending slot that precedes the stored winner, AHEAD in slot for none
  ranked_r : record
    slot  : slot_t;
    tick  : tick_t;
    valid : boolean;
  end;

  -- Places: ways 0 to 4 as read, FIRST_AHEAD + v for the pending slot of
  -- the operation v + 1 places ahead
  flags_r : record
    reclaim : array [bucket_way_t] of boolean;
    free    : array [bucket_way_t] of boolean;
    stored  : place_t;
    tick    : tick_t;
    ranked  : array [ahead_t] of ranked_r;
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

  write_r : record
    rows    : array [bucket_way_t] of entry_r;
    row_we  : array [row_t] of boolean;
    stash   : array [0..1] of stash_write_r;
    alloc   : boolean;
    entry   : entry_r;
    answer  : answer_t;
    tick    : tick_t;
    expired : 0..4;
    added   : boolean;
    slot    : way_t;
    fill    : boolean;
    freed   : way_t;
    partner : boolean;
  end;

  -- Written place of the tick that a write-back added (an insert's entry or
  -- a committed one), whether an insert filled a way, and the way of the
  -- later copy that a tick commit freed, its own entry or its partner
  written_r : record
    added   : boolean;
    slot    : way_t;
    fill    : boolean;
    freed   : way_t;
    partner : boolean;
  end;

  stage_r : record
    op     : op_r;
    flags  : flags_r;
    own    : place_t;
    result : write_r;
  end;

  born_r : record
    key  : key_t;
    now  : time_t;
    long : boolean;
  end;

var
  queue   : op_r;
  stage   : array [stage_t] of stage_r;
  replay  : array [replay_t] of op_r;
  replays : 0..DEPTH;
  flushed : boolean;
  written : array [ahead_t] of written_r;
  mem     : table_t;
  shadow  : table_t;
  expired : 0..8;
  counted : 0..8;
  issued  : count_t;
  retired : count_t;
  life    : array [new_t] of life_t;
  born    : array [new_t] of born_r;
  next    : 0..TICKS;
  now     : time_t;
  start   : start_t;

-- ----------------------------------------------------------------------------
-- Table functions
-- ----------------------------------------------------------------------------

function row_of(x : way_t) : row_t;
begin
  return (x < 2) ? 0 : 1;
end;

function rank(t : tick_t) : tick_t;
begin
  return (t = TICKS) ? 0 : t + 1;
end;

function earlier(a : tick_t; b : tick_t) : boolean;
begin
  return rank(a) < rank(b);
end;

function reclaimable(e : entry_r; at : time_t) : boolean;
begin
  return e.state = VALID & e.deadline < at;
end;

function present(e : entry_r; at : time_t) : boolean;
begin
  return e.state = PENDING | (e.state = VALID & !reclaimable(e, at));
end;

function deadline_of(sof : time_t; long : boolean) : deadline_t;
begin
  return long ? sof + 2 : sof + 1;
end;

-- Only new ticks are asked for their SOF
function sof_of(e : entry_r) : time_t;
begin
  return e.long ? e.deadline - 2 : e.deadline - 1;
end;

function takes_winner(k : kind_t) : boolean;
begin
  return k = ORDER | k = LOOKUP | k = COMMIT;
end;

-- A tick is a copy of the committing one when the earlier of the two has
-- not expired at the SOF of the later
function copies(e : entry_r; o : op_r) : boolean;
begin
  if earlier(e.tick, o.tick) then
    return o.now < e.deadline;
  else
    return sof_of(e) < deadline_of(o.now, o.long);
  end;
end;

-- Candidate of an order or lookup, or VALID copy for a tick commit
function candidate(e : entry_r; o : op_r; there : boolean) : boolean;
begin
  if !takes_winner(o.kind) | !there then
    return false;
  end;
  if e.key != o.key then
    return false;
  end;
  if o.kind = COMMIT then
    return e.state = VALID & copies(e, o);
  end;
  return o.now < e.deadline;
end;

function verdict(k : kind_t) : boolean;
begin
  return k = COMMIT | k = RETRACT;
end;

function own(e : entry_r; o : op_r) : boolean;
begin
  return verdict(o.kind) & e.state = PENDING & e.key = o.key & e.tick = o.tick;
end;

-- Earliest tick first, then VALID before PENDING
function before(a : entry_r; b : entry_r) : boolean;
begin
  if a.tick != b.tick then
    return earlier(a.tick, b.tick);
  end;
  return a.state = VALID & b.state = PENDING;
end;

function fresh(o : op_r) : entry_r;
var e : entry_r;
begin
  e.state    := PENDING;
  e.key      := o.key;
  e.tick     := o.tick;
  e.matched  := false;
  e.deadline := deadline_of(o.now, o.long);
  e.long     := o.long;
  return e;
end;

function free_entry() : entry_r;
var e : entry_r;
begin
  undefine e;
  e.state := FREE;
  return e;
end;

function matched_now(e : entry_r) : boolean;
begin
  return e.state = VALID & e.matched;
end;

-- ----------------------------------------------------------------------------
-- Serial semantics: the shadow table, one operation at a time
-- ----------------------------------------------------------------------------

function serial_earliest(t : table_t; o : op_r) : 0..5;
var x : 0..5;
begin
  x := 5;
  for y : way_t do
    if candidate(t[y], o, present(t[y], o.at)) then
      if x = 5 then
        x := y;
      elsif before(t[y], t[x]) then
        x := y;
      end;
    end;
  end;
  return x;
end;

procedure serial(o : op_r; var t : table_t; var w : write_r);
var cl, cr : 0..2;
    x, p   : 0..5;
begin
  undefine w;
  w.answer  := DONE;
  w.expired := 0;

  -- reclaim of the bucket ways at the flag time
  for y : bucket_way_t do
    if reclaimable(t[y], o.at) then
      if !t[y].matched then w.expired := w.expired + 1; end;
      t[y] := free_entry();
    end;
  end;

  switch o.kind
  case INSERT:
    cl := 0;
    cr := 0;
    for y : bucket_way_t do
      if t[y].state = FREE then
        if y < 2 then cl := cl + 1; else cr := cr + 1; end;
      end;
    end;
    x := 5;
    for y : bucket_way_t do
      if x = 5 & t[y].state = FREE then
        if (y < 2 & cl >= cr) | (y >= 2 & cr > cl) then
          x := y;
        end;
      end;
    end;
    if x = 5 & t[STASH].state = FREE then
      x := STASH;
    end;
    if x = 5 then
      w.answer := FULL;
    else
      t[x] := fresh(o);
    end;

  case COMMIT, RETRACT:
    x := 5;
    for y : way_t do
      if x = 5 & own(t[y], o) then x := y; end;
    end;
    if x = 5 then
      w.answer := FULL;
    elsif o.kind = RETRACT then
      t[x] := free_entry();
    else
      p := serial_earliest(t, o);
      if p = 5 then
        t[x].state := VALID;
      elsif earlier(t[p].tick, o.tick) then
        t[x] := free_entry();
      else
        t[x].state   := VALID;
        t[x].matched := t[p].matched;
        t[p] := free_entry();
      end;
    end;

  case ORDER, LOOKUP:
    x := serial_earliest(t, o);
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
  end;
end;

-- ----------------------------------------------------------------------------
-- Flags: masks, stored winner and pending slots
-- ----------------------------------------------------------------------------

-- The tick that an insert or tick commit ahead may write
function carried(o : op_r) : entry_r;
var e : entry_r;
begin
  e := fresh(o);
  if o.kind = COMMIT then
    e.state := VALID;
  end;
  return e;
end;

function adds(k : stage_t) : boolean;
begin
  return !isundefined(stage[k].op.kind)
         & (stage[k].op.kind = INSERT | stage[k].op.kind = COMMIT);
end;

-- Taken in stage 1 from the table at the start of the cycle, before the
-- write-back of that cycle, so written[0] still holds the operation four
-- places ahead. A pending slot is never reclaimable.
procedure take_flags(o : op_r; var f : flags_r; var own_place : place_t);
var e            : entry_r;
    best         : entry_r;
    masked_way   : array [way_t] of boolean;
    masked_slot  : array [ahead_t] of boolean;
    take         : array [ahead_t] of boolean;
    held         : array [ahead_t] of entry_r;
    a            : op_r;
    p            : place_t;
    u            : 0..2*AHEAD;
    y            : way_t;
    pick         : slot_t;
    hit_retract  : boolean;
    hit_commit   : boolean;
    hit_history  : boolean;
begin
  undefine f;
  undefine best;
  undefine held;
  own_place   := NOWHERE;
  hit_retract := false;
  hit_commit  := false;
  hit_history := false;

  -- masks for the own entries of verdicts ahead
  for x : way_t do masked_way[x] := false; end;
  for v : ahead_t do masked_slot[v] := false; end;
  for v : ahead_t do
    if !isundefined(stage[v + 2].op.kind) then
      a := stage[v + 2].op;
      p := stage[v + 2].own;
      if verdict(a.kind) & p != NOWHERE then
        if p < FIRST_AHEAD then
          y := p;
          masked_way[y] := true;
          if candidate(mem[y], o, present(mem[y], o.at)) then
            if a.kind = RETRACT then hit_retract := true; else hit_commit := true; end;
          end;
        else
          u := v + (p - FIRST_AHEAD) + 1;
          if u < AHEAD then
            masked_slot[u] := true;
            if candidate(carried(stage[u + 2].op), o, true) then
              if a.kind = RETRACT then hit_retract := true; else hit_commit := true; end;
            end;
          -- An insert further ahead than the pending slots wrote back
          -- before the read, so its place comes from the history.
          elsif written[u - AHEAD].added then
            y := written[u - AHEAD].slot;
            masked_way[y] := true;
            if candidate(mem[y], o, present(mem[y], o.at)) then
              hit_history := true;
              if a.kind = RETRACT then hit_retract := true; else hit_commit := true; end;
            end;
          end;
        end;
      end;
    end;
  end;
  cover "masked retract target" hit_retract;
  cover "masked tick-commit target" hit_commit;
  cover "mask from an insert already written" hit_history;

  -- stored slots: reclaim and free flags, own entry, tree winner
  f.stored := NOWHERE;
  for x : way_t do
    e := mem[x];
    if x < STASH then
      f.reclaim[x] := reclaimable(e, o.at);
      if o.kind = INSERT then
        f.free[x] := !present(e, o.at);
      end;
    end;
    if !masked_way[x] & candidate(e, o, present(e, o.at)) then
      if f.stored = NOWHERE then
        f.stored := x;
        best     := e;
      elsif before(e, best) then
        f.stored := x;
        best     := e;
      end;
    end;
    if own(e, o) & own_place = NOWHERE then
      own_place := x;
    end;
  end;
  if f.stored != NOWHERE then
    f.tick := best.tick;
  end;

  -- pending slots that precede the stored winner
  for v : ahead_t do
    take[v] := false;
    if adds(v + 2) then
      e := carried(stage[v + 2].op);
      if !masked_slot[v] & candidate(e, o, true) then
        if f.stored = NOWHERE then
          take[v] := true;
        elsif before(e, best) then
          take[v] := true;
        end;
        if take[v] then held[v] := e; end;
      end;
      if own(e, o) & own_place = NOWHERE then
        own_place := FIRST_AHEAD + v;
      end;
    end;
  end;

  -- order among them, earliest first
  for i : ahead_t do
    pick := AHEAD;
    for v : ahead_t do
      if take[v] then
        if pick = AHEAD then
          pick := v;
        elsif before(held[v], held[pick]) then
          pick := v;
        end;
      end;
    end;
    f.ranked[i].slot := pick;
    if pick != AHEAD then
      f.ranked[i].tick  := held[pick].tick;
      f.ranked[i].valid := held[pick].state = VALID;
      take[pick] := false;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Decision and write-back
-- ----------------------------------------------------------------------------

-- A pending slot counts once its tick is written in a place where its key
-- compares equal, which holds for every written place at this size
function counts(v : ahead_t) : boolean;
begin
  return written[v].added;
end;

-- Way of a place as it stands at the decision, or 5 when a pending slot's
-- tick was not written
function place_way(p : place_t) : 0..5;
begin
  if p < FIRST_AHEAD then
    return p;
  end;
  if written[p - FIRST_AHEAD].added then
    return written[p - FIRST_AHEAD].slot;
  end;
  return 5;
end;

function in_place(e : entry_r; o : op_r; t : tick_t) : boolean;
begin
  return (e.state = VALID | (e.state = PENDING & o.kind != COMMIT)) & e.tick = t;
end;

-- A failed check is expected only where a tick commit ahead has freed the
-- winner as the later copy of its own tick
function freed_partner(x : way_t) : boolean;
begin
  for v : ahead_t do
    if !isundefined(written[v].freed) then
      if written[v].partner & written[v].freed = x then return true; end;
    end;
  end;
  return false;
end;

procedure slot_write(var w : write_r; var s : 0..2; x : way_t; expect : state_t;
                     tick : tick_t; state : state_t; matched : boolean);
begin
  if x < STASH then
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

-- Rows and stash are taken as they stand after the write-back of the
-- operation just ahead. ok is false when the winner is no longer stored
-- where it was read or written.
procedure bank_decide(o : op_r; f : flags_r; own_place : place_t;
                      var w : write_r; var ok : boolean);
var filled  : array [bucket_way_t] of boolean;
    empty   : array [bucket_way_t] of boolean;
    cl, cr  : 0..2;
    x, y    : 0..5;
    own_x   : 0..5;
    s       : 0..2;
    e       : entry_r;
    found   : boolean;
    pending : boolean;
    tick    : tick_t;
begin
  undefine w;
  for r : row_t do w.row_we[r] := false; end;
  for i := 0 to 1 do w.stash[i].valid := false; end;
  w.alloc   := false;
  w.answer  := DONE;
  w.expired := 0;
  w.added   := false;
  w.fill    := false;
  s := 0;

  -- ways filled by an insert after the flags
  for z : bucket_way_t do filled[z] := false; end;
  for v : ahead_t do
    if written[v].added & written[v].fill then
      filled[written[v].slot] := true;
    end;
  end;

  -- earliest counted pending slot ahead of the stored winner
  found   := false;
  pending := false;
  x := 5;
  undefine tick;
  for i : ahead_t do
    if !found & f.ranked[i].slot != AHEAD then
      if counts(f.ranked[i].slot) then
        found   := true;
        pending := true;
        tick    := f.ranked[i].tick;
        x       := place_way(FIRST_AHEAD + f.ranked[i].slot);
      end;
    end;
  end;
  if f.ranked[0].slot != AHEAD then
    if !written[f.ranked[0].slot].added then
      cover "failed insert not counted" !f.ranked[0].valid;
      cover "duplicate tick commit not counted" f.ranked[0].valid
            & !isundefined(written[f.ranked[0].slot].freed);
    end;
  end;
  if !found & f.stored != NOWHERE then
    found := true;
    tick  := f.tick;
    x     := f.stored;
  end;
  cover "pending slot wins" pending;

  -- check
  ok := true;
  undefine e;
  if found then
    if x = 5 then
      ok := false;
    else
      e  := mem[x];
      ok := in_place(e, o, tick);
    end;
  end;
  if !ok then
    assert x != 5 & freed_partner(x) "check fails other than for a freed later copy";
    cover "stored winner freed as a later copy" !pending;
    cover "pending winner freed as a later copy" pending;
    undefine w;
    return;
  end;

  -- reclaim of flagged ways, except those filled after the flags
  for z : bucket_way_t do
    w.rows[z] := mem[z];
    if f.reclaim[z] & !filled[z] & mem[z].state = VALID then
      if !mem[z].matched then w.expired := w.expired + 1; end;
      w.rows[z] := free_entry();
      w.row_we[row_of(z)] := true;
    end;
  end;

  switch o.kind
  case INSERT:
    cl := 0;
    cr := 0;
    for z : bucket_way_t do
      empty[z] := mem[z].state = FREE | (f.free[z] & !filled[z]);
      if empty[z] then
        if z < 2 then cl := cl + 1; else cr := cr + 1; end;
      end;
    end;
    y := 5;
    for z : bucket_way_t do
      if y = 5 & empty[z] then
        if (z < 2 & cl >= cr) | (z >= 2 & cr > cl) then
          y := z;
        end;
      end;
    end;
    if y = 5 then
      w.alloc := true;
      w.entry := fresh(o);
    else
      w.rows[y] := fresh(o);
      w.row_we[row_of(y)] := true;
      w.added := true;
      w.slot  := y;
      w.fill  := true;
    end;

  case COMMIT, RETRACT:
    own_x := 5;
    if own_place != NOWHERE then
      own_x := place_way(own_place);
    end;
    if own_x = 5 then
      w.answer := FULL;
    elsif o.kind = RETRACT then
      slot_write(w, s, own_x, PENDING, o.tick, FREE, false);
    elsif !found then
      slot_write(w, s, own_x, PENDING, o.tick, VALID, false);
      w.added := true;
      w.slot  := own_x;
    elsif earlier(tick, o.tick) then
      slot_write(w, s, own_x, PENDING, o.tick, FREE, false);
      w.freed   := own_x;
      w.partner := false;
    else
      slot_write(w, s, own_x, PENDING, o.tick, VALID, e.matched);
      slot_write(w, s, x, VALID, tick, FREE, e.matched);
      w.added := true;
      w.slot    := own_x;
      w.freed   := x;
      w.partner := true;
    end;

  case ORDER, LOOKUP:
    if !found then
      w.answer := (o.kind = ORDER) ? UNMATCHED : NONE;
    elsif e.state = PENDING then
      w.answer := WAIT;
      w.tick   := tick;
    elsif o.kind = LOOKUP then
      w.answer := NONE;
    elsif matched_now(e) then
      w.answer := REPEAT;
      w.tick   := tick;
    else
      w.answer := SAMPLE;
      w.tick   := tick;
      slot_write(w, s, x, VALID, tick, VALID, true);
    end;
  end;
end;

-- Whole rows, then the stash. An insert into the stash takes a free entry
-- or fails here.
procedure write_back(var t : table_t; var w : write_r; var stash_written : boolean);
begin
  stash_written := false;
  for x : bucket_way_t do
    if w.row_we[row_of(x)] then
      t[x] := w.rows[x];
    end;
  end;
  for i := 0 to 1 do
    if w.stash[i].valid then
      if t[STASH].state = w.stash[i].expect & t[STASH].tick = w.stash[i].tick then
        stash_written := true;
        if w.stash[i].state = FREE then
          t[STASH] := free_entry();
        else
          t[STASH].state   := w.stash[i].state;
          t[STASH].matched := w.stash[i].matched;
        end;
      end;
    end;
  end;
  if w.alloc then
    if t[STASH].state = FREE then
      t[STASH] := w.entry;
      stash_written := true;
      w.added := true;
      w.slot  := STASH;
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
         & a.deadline = b.deadline & a.long = b.long;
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

-- ----------------------------------------------------------------------------
-- Start states
-- ----------------------------------------------------------------------------

-- Every way holds an older tick, so that an insert before the first time
-- step reaches the stash, or fails where the stash holds an older tick as
-- well. Ways 1 and 3 become reclaimable after the first step and ways 0 and
-- 2 after the second. Only key 0 has older candidates at time 0, so a new
-- tick of key 1 can be the earliest. Way 1 is matched.
--
-- The third start holds ticks 0 and 1 of key 0 PENDING in ways 0 and 2,
-- both with SOF 0 and without a verdict. Tick 1 has the longer age limit, so
-- it is a later copy of tick 0 and outlives it, which reaches the failed
-- check of an operation whose winner a tick commit ahead frees.
--
-- The fourth start is the third with tick 1 already committed and
-- unmatched. It saves an operation, so that a tick commit of a new tick can
-- fail its check on tick 1 and be replayed ahead of another operation.
procedure prefill();
begin
  for x : bucket_way_t do
    mem[x].state    := VALID;
    mem[x].key      := (x = 3) ? KEYS - 1 : 0;
    mem[x].tick     := TICKS;
    mem[x].matched  := (x = 1);
    mem[x].deadline := (x = 1 | x = 3) ? 0 : 1;
    mem[x].long     := false;
  end;
  mem[STASH] := free_entry();
  for k : new_t do
    life[k] := UNUSED;
  end;
  undefine born;
  next := 0;

  switch start
  case FULL_STASH:
    mem[STASH] := mem[0];
  case COPIES, COMMITTED_COPY:
    for k := 0 to 1 do
      life[k]      := INSERTED;
      born[k].key  := 0;
      born[k].now  := 0;
      born[k].long := (k = 1);
      mem[2 * k].state    := PENDING;
      mem[2 * k].tick     := k;
      mem[2 * k].matched  := false;
      mem[2 * k].deadline := (k = 1) ? 2 : 1;
      mem[2 * k].long     := (k = 1);
    end;
    next := 2;
    if start = COMMITTED_COPY then
      life[1]      := CLOSED;
      mem[2].state := VALID;
      undefine born[1];
    end;
  end;
  shadow := mem;
end;

procedure clear_history();
begin
  undefine written;
  for v : ahead_t do
    written[v].added := false;
  end;
end;

procedure begin_run();
begin
  issued  := 0;
  retired := 0;
  expired := 0;
  counted := 0;
  now     := 0;
  flushed := false;
  clear_history();
  prefill();
end;

ruleset first : start_t do
startstate "start"
begin
  start := first;
  undefine queue;
  undefine stage;
  undefine replay;
  replays := 0;
  begin_run();
end;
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
    queue.long := false;
    life[next] := INSERTED;
    born[next].key  := k;
    born[next].now  := now;
    born[next].long := false;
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
    queue.key  := born[t].key;
    queue.tick := t;
    queue.now  := born[t].now;
    queue.long := born[t].long;
    life[t] := CLOSED;
    undefine born[t];
  end;

  rule "queue retract"
    can_enqueue() & life[t] = INSERTED
  ==>
  begin
    enqueue(RETRACT);
    queue.key  := born[t].key;
    queue.tick := t;
    queue.now  := born[t].now;
    queue.long := born[t].long;
    life[t] := CLOSED;
    undefine born[t];
  end;
end;

-- The guard is modelled by letting time step only while every operation in
-- flight, and every tick without a verdict, started at the present time. No
-- operation then sees two time steps, so none finds its candidate, or a tick
-- that an operation ahead commits, reclaimable. A verdict can still come
-- after its tick's deadline.
function settled() : boolean;
begin
  if !isundefined(queue.kind) & queue.now != now then
    return false;
  end;
  for k : stage_t do
    if !isundefined(stage[k].op.kind) then
      if stage[k].op.now != now then return false; end;
    end;
  end;
  for i : replay_t do
    if !isundefined(replay[i].kind) then
      if replay[i].now != now then return false; end;
    end;
  end;
  for t : new_t do
    if life[t] = INSERTED then
      if born[t].now != now then return false; end;
    end;
  end;
  return true;
end;

rule "time passes"
  now < TIMES - 1 & settled()
==>
begin
  now := now + 1;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

function busy() : boolean;
begin
  if !isundefined(queue.kind) | replays > 0 then
    return true;
  end;
  for k : stage_t do
    if !isundefined(stage[k].op.kind) then
      return true;
    end;
  end;
  return false;
end;

procedure shift_replay();
begin
  for i := 0 to DEPTH - 2 do
    replay[i] := replay[i + 1];
  end;
  undefine replay[DEPTH - 1];
  replays := replays - 1;
end;

rule "cycle"
  busy()
==>
var w             : write_r;
    check         : write_r;
    ok            : boolean;
    flush         : boolean;
    held          : boolean;
    idle          : boolean;
    alone         : boolean;
    stash_written : boolean;
begin
  -- replay hold, judged on the stages before this cycle's write-back
  held := false;
  for k := 0 to DECIDE do
    if !isundefined(stage[k].op.kind) then
      if stage[k].op.kind = COMMIT then held := true; end;
    end;
  end;

  -- stage 1: flags and flag time
  if !isundefined(stage[1].op.kind) then
    stage[1].op.at := now;
    take_flags(stage[1].op, stage[1].flags, stage[1].own);
  end;

  -- write-back, then retire against the serial shadow
  for v := AHEAD - 1 to 1 by -1 do
    written[v] := written[v - 1];
  end;
  undefine written[0];
  written[0].added := false;
  stash_written := false;
  if !isundefined(stage[WRITE].op.kind) then
    w := stage[WRITE].result;
    write_back(mem, w, stash_written);
    written[0].added := w.added;
    if w.added then
      written[0].slot := w.slot;
      written[0].fill := w.fill;
    end;
    if !isundefined(w.freed) then
      written[0].freed   := w.freed;
      written[0].partner := w.partner;
    end;
    expired := expired + w.expired;
    retired := retired + 1;
    serial(stage[WRITE].op, shadow, check);
    counted := counted + check.expired;
    assert same_answer(check, w) "answer differs from serial execution";
    assert expired = counted "expired count differs from serial execution";
    for x : way_t do
      assert same_entry(mem[x], shadow[x]) "table differs from serial execution";
    end;
  end;

  -- stash reclaim on its own, in a cycle without a stash write
  if reclaimable(mem[STASH], now) & !stash_written then
    assert same_entry(mem[STASH], shadow[STASH]) "stash differs from serial execution";
    if !mem[STASH].matched then
      expired := expired + 1;
      counted := counted + 1;
    end;
    mem[STASH]    := free_entry();
    shadow[STASH] := free_entry();
  end;

  -- decision, or a failed check that drops the operation and those behind
  flush := false;
  if !isundefined(stage[DECIDE].op.kind) then
    bank_decide(stage[DECIDE].op, stage[DECIDE].flags, stage[DECIDE].own,
                stage[DECIDE].result, ok);
    undefine stage[DECIDE].flags;
    if !ok then
      assert !stage[DECIDE].op.alone "operation issued alone fails its check";
      assert !stage[DECIDE].op.replayed "replayed operation fails its check";
      assert replays = 0 "check fails while replay entries wait";
      flush := true;
      replays := 0;
      undefine replay;
      for j := 0 to DECIDE do
        if !isundefined(stage[DECIDE - j].op.kind) then
          replay[j] := stage[DECIDE - j].op;
          undefine replay[j].at;
          undefine replay[j].alone;
          undefine replay[j].replayed;
          replays := j + 1;
          undefine stage[DECIDE - j];
        end;
      end;

      -- The queue head issues in this cycle and is dropped with the rest,
      -- so it takes the last entry and every empty stage costs a cycle.
      if !isundefined(queue.kind) then
        replay[DEPTH - 1] := queue;
        replays := DEPTH;
        undefine queue;
      end;
    end;
  end;

  -- advance
  for k := WRITE to 1 by -1 do
    stage[k] := stage[k - 1];
  end;
  undefine stage[0];
  undefine stage[WRITE].op.alone;
  undefine stage[WRITE].op.replayed;
  alone := true;
  for k : stage_t do
    if !isundefined(stage[k].op.kind) then alone := false; end;
  end;

  -- issue, replayed operations first and one per cycle. A replayed
  -- operation waits while a tick commit is short of its write-back, because
  -- that commit could free its winner as a later copy.
  if !flush & !flushed then
    if replays > 0 then
      if isundefined(replay[0].kind) then
        shift_replay();
      elsif held then
        cover "replay held behind a tick commit" true;
      else
        cover "replayed operation issued" true;
        stage[0].op := replay[0];
        stage[0].op.replayed := true;
        shift_replay();
      end;
    elsif !isundefined(queue.kind) then
      stage[0].op := queue;
      stage[0].op.replayed := false;
      undefine queue;
    end;
    if !isundefined(stage[0].op.kind) then
      stage[0].op.alone := alone;
    end;
  end;
  flushed := flush;

  -- history matters only to operations short of their decision
  idle := true;
  for k : stage_t do
    if k <= DECIDE & !isundefined(stage[k].op.kind) then idle := false; end;
  end;
  if idle then
    clear_history();
  end;
end;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

-- b's SOF lies before a's deadline, a being the earlier tick
function copy_pair(a : entry_r; b : entry_r) : boolean;
begin
  return sof_of(b) < a.deadline;
end;

-- The older ticks of the start state are no copies of each other
invariant "no two VALID copies of one tick"
  forall a : way_t do forall b : way_t do
    (a < b & mem[a].state = VALID & mem[b].state = VALID & mem[a].key = mem[b].key
       & (mem[a].tick != TICKS | mem[b].tick != TICKS))
      -> (earlier(mem[a].tick, mem[b].tick) ? !copy_pair(mem[a], mem[b])
                                             : !copy_pair(mem[b], mem[a]))
  end end;

rule "drained"
  !busy() & issued = OPS
==>
begin
  assert retired = OPS "operation lost or retired twice";
  begin_run();
end;
