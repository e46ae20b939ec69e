-- ============================================================================
-- corr_protocol.m : correlator operations between port rings and bank
-- ============================================================================

-- Frames are numbered in global SOF order, so a frame number is also its
-- abstract SOF time. Every frame carries the same key and group. A tick
-- deadline is recorded as the number of SOFs seen when it passed.

const
  FRAMES : 3;
  PORTS  : 3;
  SLOTS  : 3;

type
  frame_t  : 0..FRAMES-1;
  count_t  : 0..FRAMES;
  port_t   : scalarset(PORTS);
  slot_t   : scalarset(SLOTS);
  gen_t    : 0..1;
  kind_t   : enum { TICK, ORDER };
  stage_t  : enum { IDLE, STARTED, RING, VERDICT, RETIRED, DROPPED };
  state_t  : enum { FREE, PENDING, VALID };
  policy_t : enum { FIRST_MATCH, ALL_MATCH };

  frame_r : record
    port     : port_t;
    kind     : kind_t;
    gen      : gen_t;
    stage    : stage_t;
    good     : boolean;
    desc     : frame_t;
    wait     : frame_t;
    deadline : count_t;
    sampled  : frame_t;
  end;

  entry_r : record
    state   : state_t;
    matched : boolean;
    tick    : frame_t;
  end;

var
  policy    : policy_t;
  frame     : array [frame_t] of frame_r;
  entry     : array [slot_t] of entry_r;
  sofs      : count_t;
  descs     : count_t;
  gen       : gen_t;
  fvg       : array [gen_t] of gen_t;
  restarted : boolean;
  resets    : 0..1;

-- ----------------------------------------------------------------------------
-- Time, generation and candidate rules
-- ----------------------------------------------------------------------------

function unexpired(t : frame_t; at : frame_t) : boolean;
begin
  return isundefined(frame[t].deadline) | at < frame[t].deadline;
end;

function eligible(t : frame_t; other : frame_t) : boolean;
begin
  return frame[t].gen >= fvg[frame[other].gen];
end;

function candidate(t : frame_t; o : frame_t) : boolean;
begin
  return t < o & eligible(t, o) & unexpired(t, o);
end;

-- earlier copy still live at the later SOF and eligible under its generation
function copies(a : frame_t; b : frame_t) : boolean;
begin
  if a < b then
    return eligible(a, b) & unexpired(a, b);
  else
    return eligible(b, a) & unexpired(b, a);
  end;
end;

-- a tick that reached VALID stays RETIRED, every other frame that left its ring is DROPPED
function committed(t : frame_t) : boolean;
begin
  return frame[t].stage = RETIRED & frame[t].kind = TICK;
end;

function gone(i : frame_t) : boolean;
begin
  return frame[i].stage = RETIRED | frame[i].stage = DROPPED;
end;

function in_table(t : frame_t) : boolean;
begin
  return exists s : slot_t do entry[s].state != FREE & entry[s].tick = t end;
end;

function relevant(t : frame_t) : boolean;
begin
  if frame[t].stage = IDLE | frame[t].stage = DROPPED then
    return false;
  end;
  if frame[t].kind != TICK then
    return false;
  end;
  switch frame[t].stage
    case RING, VERDICT: return in_table(t);
    else                return true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reference outcome
-- ----------------------------------------------------------------------------

-- a tick is primary when it is not a later copy of a committed tick
function primary(t : frame_t) : boolean;
begin
  return !exists u : frame_t do
    u < t & committed(u) & copies(u, t)
  end;
end;

-- the pairs that must give a sample, outside the order-free interval
function must_match(t : frame_t; o : frame_t) : boolean;
begin
  return committed(t) & candidate(t, o) & frame[t].desc < frame[o].desc
         & primary(t);
end;

function sampled_before(o : frame_t; t : frame_t) : boolean;
begin
  return exists q : frame_t do
    q != o & frame[q].stage = RETIRED & frame[q].kind = ORDER
    & (frame[q].sampled = t | copies(frame[q].sampled, t))
  end;
end;

-- ----------------------------------------------------------------------------
-- Table search
-- ----------------------------------------------------------------------------

-- earliest PENDING or VALID candidate, returns FRAMES for none
function earliest(o : frame_t) : count_t;
var best : count_t;
begin
  best := FRAMES;
  for s : slot_t do
    if entry[s].state != FREE then
      if candidate(entry[s].tick, o) & entry[s].tick < best then
        best := entry[s].tick;
      end;
    end;
  end;
  return best;
end;

function slot_of(t : frame_t) : slot_t;
var found : slot_t;
begin
  for s : slot_t do
    if entry[s].state != FREE then
      if entry[s].tick = t then
        found := s;
      end;
    end;
  end;
  return found;
end;

procedure free_entry(s : slot_t);
begin
  entry[s].state := FREE;
  undefine entry[s].matched;
  undefine entry[s].tick;
end;

-- ----------------------------------------------------------------------------
-- Port ring order
-- ----------------------------------------------------------------------------

function ahead(j : frame_t; i : frame_t) : boolean;
begin
  return j < i & !gone(j) & frame[j].port = frame[i].port;
end;

function is_head(i : frame_t) : boolean;
begin
  return !exists j : frame_t do ahead(j, i) end;
end;

function next_descriptor(i : frame_t) : boolean;
begin
  return !exists j : frame_t do ahead(j, i) & frame[j].stage = STARTED end;
end;

function next_verdict(i : frame_t) : boolean;
begin
  return !exists j : frame_t do ahead(j, i) & frame[j].stage = RING end;
end;

procedure drop(i : frame_t);
begin
  undefine frame[i];
  frame[i].stage := DROPPED;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

procedure reset_all();
begin
  for i : frame_t do
    undefine frame[i];
    frame[i].stage := IDLE;
  end;
  for s : slot_t do
    undefine entry[s];
    entry[s].state := FREE;
  end;
  sofs      := 0;
  descs     := 0;
  gen       := 0;
  fvg[0]    := 0;
  undefine fvg[1];
  restarted := false;
  resets    := 0;
end;

ruleset p : policy_t do
  startstate "start"
  begin
    policy := p;
    reset_all();
  end;
end;

-- ----------------------------------------------------------------------------
-- Environment: frame starts, commit, port reset, time
-- ----------------------------------------------------------------------------

ruleset p : port_t; k : kind_t do
  rule "sof"
    sofs < FRAMES
  ==>
  begin
    frame[sofs].port  := p;
    frame[sofs].kind  := k;
    frame[sofs].gen   := gen;
    frame[sofs].stage := STARTED;
    sofs := sofs + 1;
  end;
end;

rule "restart commit"
  !restarted & sofs > 0 & sofs < FRAMES
==>
begin
  restarted := true;
  gen       := 1;
  fvg[1]    := 1;
end;

-- The flush token follows the last delivered record, so frames whose window
-- was still in the port FIFO vanish and delivered ones get a bad verdict.
ruleset p : port_t do
  rule "port reset"
    resets = 0 & exists i : frame_t do
      !gone(i) & frame[i].stage != IDLE & frame[i].port = p
      & (frame[i].stage = STARTED | frame[i].stage = RING)
    end
  ==>
  begin
    resets := 1;
    for i : frame_t do
      if !gone(i) & frame[i].stage != IDLE then
        if frame[i].port = p then
          if frame[i].stage = STARTED then
            drop(i);
          elsif frame[i].stage = RING then
            frame[i].stage := VERDICT;
            frame[i].good  := false;
          end;
        end;
      end;
    end;
  end;
end;

-- deadlines pass in SOF order (one age limit)
ruleset t : frame_t do
  rule "deadline"
    relevant(t) & isundefined(frame[t].deadline)
    & forall u : frame_t do
        (u < t & relevant(u)) -> !isundefined(frame[u].deadline)
      end
  ==>
  begin
    frame[t].deadline := sofs;
  end;
end;

-- ----------------------------------------------------------------------------
-- Descriptors: insert and lookup
-- ----------------------------------------------------------------------------

ruleset i : frame_t; s : slot_t do
  rule "insert"
    frame[i].stage = STARTED & frame[i].kind = TICK & next_descriptor(i)
    & entry[s].state = FREE
  ==>
  begin
    frame[i].stage := RING;
    frame[i].desc  := descs;
    descs := descs + 1;
    entry[s].state   := PENDING;
    entry[s].matched := false;
    entry[s].tick    := i;
  end;
end;

ruleset i : frame_t do
  -- the ring entry keeps the frame, the commit then counts table full
  rule "insert full"
    frame[i].stage = STARTED & frame[i].kind = TICK & next_descriptor(i)
    & forall s : slot_t do entry[s].state != FREE end
  ==>
  begin
    frame[i].stage := RING;
    frame[i].desc  := descs;
    descs := descs + 1;
    undefine frame[i].deadline;
  end;

  rule "lookup"
    frame[i].stage = STARTED & frame[i].kind = ORDER & next_descriptor(i)
  ==>
  var best : count_t;
  begin
    frame[i].stage := RING;
    frame[i].desc  := descs;
    descs := descs + 1;
    best := earliest(i);
    if best != FRAMES then
      if entry[slot_of(best)].state = PENDING then
        frame[i].wait := best;
      end;
    end;
  end;

  rule "verdict"
    frame[i].stage = RING & next_verdict(i)
  ==>
  begin
    frame[i].stage := VERDICT;
    frame[i].good  := true;
  end;

  rule "bad verdict"
    frame[i].stage = RING & next_verdict(i)
  ==>
  begin
    frame[i].stage := VERDICT;
    frame[i].good  := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- Retirement at the ring head
-- ----------------------------------------------------------------------------

ruleset i : frame_t do
  rule "tick retire"
    frame[i].stage = VERDICT & frame[i].kind = TICK & is_head(i)
  ==>
  var s       : slot_t;
      partner : count_t;
      p       : slot_t;
  begin
    if !in_table(i) then
      -- table full at insert
      drop(i);
    else
      s := slot_of(i);
      if entry[s].state != PENDING then
        error "tick verdict for an entry that is not PENDING";
      end;

      if !frame[i].good then
        free_entry(s);
        drop(i);
      else
        -- earliest VALID copy, compared at the later of the two SOFs
        partner := FRAMES;
        for q : slot_t do
          if entry[q].state = VALID then
            if copies(entry[q].tick, i) & entry[q].tick < partner then
              partner := entry[q].tick;
              p := q;
            end;
          end;
        end;

        if partner = FRAMES then
          entry[s].state := VALID;
        elsif partner < i then
          free_entry(s);
        else
          entry[s].state   := VALID;
          entry[s].matched := entry[p].matched;
          free_entry(p);
        end;

        frame[i].stage := RETIRED;
        undefine frame[i].port;
        undefine frame[i].good;
      end;
    end;
  end;

  rule "order retire"
    frame[i].stage = VERDICT & frame[i].kind = ORDER & is_head(i)
    & (isundefined(frame[i].wait) | gone(frame[i].wait))
  ==>
  var best : count_t;
      s    : slot_t;
  begin
    undefine frame[i].wait;
    if !frame[i].good then
      drop(i);
    else
      best := earliest(i);

      if best = FRAMES then
        -- no candidate
        assert !exists t : frame_t do must_match(t, i) end
          "committed pair left unmatched";
        drop(i);

      elsif entry[slot_of(best)].state = PENDING then
        -- wait for the earliest candidate, then issue again
        frame[i].wait := best;

      else
        s := slot_of(best);
        assert committed(best) & candidate(best, i)
          "sample from a tick that is not a candidate";
        if policy = ALL_MATCH | !entry[s].matched then
          if policy = FIRST_MATCH then
            assert !sampled_before(i, best) "second sample for one tick";
          end;
          entry[s].matched := true;
          frame[i].stage   := RETIRED;
          frame[i].sampled := best;
          undefine frame[i].port;
          undefine frame[i].gen;
          undefine frame[i].desc;
          undefine frame[i].good;
        else
          assert exists t : frame_t do must_match(t, i) end
                 -> sampled_before(i, best)
            "repeat without an earlier sample";
          drop(i);
        end;
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reclaim and recycle
-- ----------------------------------------------------------------------------

-- The guard covers the longest frame plus pipeline delay, so every frame
-- that started before the deadline has retired when a way is reclaimed.
ruleset s : slot_t do
  rule "reclaim"
    entry[s].state = VALID & !isundefined(frame[entry[s].tick].deadline)
    & forall j : frame_t do
        j < frame[entry[s].tick].deadline -> gone(j)
      end
  ==>
  begin
    free_entry(s);
  end;
end;

rule "recycle"
  sofs = FRAMES & forall i : frame_t do gone(i) end
==>
begin
  reset_all();
end;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

invariant "no two VALID copies of one tick"
  forall a : slot_t do forall b : slot_t do
    (a != b & entry[a].state = VALID & entry[b].state = VALID)
      -> !copies(entry[a].tick, entry[b].tick)
  end end;
