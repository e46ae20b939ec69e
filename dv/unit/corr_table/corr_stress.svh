// ============================================================================
// corr_stress.svh : constrained-random traffic on a few keys of one bank
// ============================================================================

// --------------------------------------------------------------------------
// Items
// --------------------------------------------------------------------------

// One burst: a pool of one to three keys in one bank, sharing a bucket or
// both, the tick and order ports it uses and the match policy of its group.
// Only narrow fields are constrained. The solver returns clustered values for
// a constrained wide field, so keys and buckets are drawn unconstrained and
// made to share in post_randomize.
class stress_burst_item;
  int unsigned    buckets;

  rand bit [ 1:0] extra_keys;
  rand bit [ 1:0] sharing;  // 0 bank only, 1 left bucket, 2 right bucket, 3 both
  rand bit        all;
  rand bit [ 1:0] bank;
  rand bit [ 2:0] tick_ports;
  rand bit [ 2:0] order_ports;
  rand bit [ 1:0] tick_first;
  rand bit [ 1:0] order_first;
  rand bit [ 6:0] frames;
  rand bit [ 5:0] bad_percent;
  rand bit [10:0] gap_ns;
  rand bit [41:0] high       [3];
  rand bit [31:0] left_roll  [3];
  rand bit [31:0] right_roll [3];

  int unsigned    left       [3];
  int unsigned    right      [3];

  constraint c_pool {extra_keys <= 2;}
  constraint c_ports {
    tick_ports inside {[1 : 4]};
    order_ports inside {[1 : 4]};
  }
  constraint c_size {
    frames inside {[24 : 120]};
    bad_percent <= 35;
    gap_ns <= 1500;
  }

  // Buckets of one half: all equal, or all different
  function void spread(bit same, bit [31:0] roll[3], output int unsigned bucket[3]);
    bucket[0] = roll[0] % buckets;
    for (int i = 1; i < 3; i++) begin
      bucket[i] = same ? bucket[0] : roll[i] % buckets;
      if (!same) while (bucket[i] == bucket[0] || (i == 2 && bucket[2] == bucket[1]))
        bucket[i] = (bucket[i] + 1) % buckets;
    end
  endfunction

  function void post_randomize();
    spread(sharing == 1 || sharing == 3, left_roll, left);
    spread(sharing == 2 || sharing == 3, right_roll, right);
    if (high[1] == high[0]) high[1] = ~high[0];
    while (high[2] == high[0] || high[2] == high[1]) high[2] = high[2] + 1;
  endfunction
endclass

// One frame of a burst. Weighted fields are drawn from unconstrained rolls.
class stress_frame_item;
  localparam int ORDER_PERCENT = 45;

  int unsigned    keys;
  int unsigned    tick_ports;
  int unsigned    order_ports;
  int unsigned    bad_percent;

  rand bit [ 6:0] role_roll;
  rand bit [ 1:0] key_index;
  rand bit [ 1:0] port_index;
  rand bit [31:0] step_roll;
  rand bit [31:0] length_roll;
  rand bit [31:0] good_roll;
  rand bit [31:0] delay_roll;
  rand bit [31:0] copy_roll;
  rand bit [31:0] copy_delay_roll;

  bit             is_order;
  int             sof_step16;
  int             length;
  bit             good;
  int             verdict_delay16;
  bit             copy;
  bit             copy_good;
  int             copy_delay16;

  constraint c_role {role_roll < 100;}
  constraint c_key {key_index < keys;}
  constraint c_port {
    (role_roll < ORDER_PERCENT) -> port_index < order_ports;
    (role_roll >= ORDER_PERCENT) -> port_index < tick_ports;
  }

  // SOF step: equal SOF, up to 3 ns, or up to 10 ns. Length: mostly 64
  // bytes, some ending inside the header window, some longer. Verdict delay
  // after the frame end: up to 10 ns, 60 ns or 300 ns. Some ticks get a feed
  // copy with the same SOF on another port.
  function void post_randomize();
    int roll;
    is_order = role_roll < ORDER_PERCENT;
    roll = int'(step_roll % 100);
    if (roll < 35) sof_step16 = 0;
    else if (roll < 75) sof_step16 = int'(step_roll[31:8] % 48) + 1;
    else sof_step16 = int'(step_roll[31:8] % 160) + 1;
    roll = int'(length_roll % 100);
    if (roll < 80) length = 64;
    else if (roll < 90) length = 65 + int'(length_roll[31:8] % 64);
    else length = 129 + int'(length_roll[31:8] % 1390);
    good = (good_roll % 100) >= (is_order ? bad_percent / 3 : bad_percent);
    verdict_delay16 = delay_of(delay_roll);
    copy = !is_order && copy_roll % 100 < 30;
    copy_good = copy_roll[31:8] % 100 >= bad_percent;
    copy_delay16 = delay_of(copy_delay_roll);
  endfunction

  function int delay_of(bit [31:0] delay_roll);
    int roll;
    roll = int'(delay_roll % 100);
    if (roll < 55) return int'(delay_roll[31:8] % 160);
    if (roll < 90) return 160 + int'(delay_roll[31:8] % 800);
    return int'(delay_roll[31:8] % 4800);
  endfunction
endclass

// --------------------------------------------------------------------------
// Schedule
// --------------------------------------------------------------------------

typedef struct {
  bit              is_order;
  int              port;
  bit [63:0]       key;
  int              group;
  longint unsigned sof16;
  int              length;
  bit              good;
  longint unsigned desc16;
  longint unsigned verdict16;
  bit [7:0]        tag;
  bit              desc_sent;
  longint          desc_cycle;
  int              held;  // first reason the frame was held
} stress_frame_t;

stress_frame_t sched[$];
int port_frames[NP][$];
int next_desc[NP];
int next_verdict[NP];

// Ticks of an order's key with a SOF not after the order's
int earlier_ticks[int][$];

int stress_ticks, stress_bad_ticks, stress_orders, stress_bursts_all;

longint unsigned free16        [NP];
longint unsigned last_verdict16[NP];
int              ticks_of_burst[$];
int              orders_of_burst[$];

function automatic void add_stress_frame(bit is_order, int port, bit [63:0] key, int group,
                                         longint unsigned sof16, int length, bit good,
                                         int verdict_delay16);
  stress_frame_t e;
  int index;
  e = '{
      is_order: is_order,
      port: port,
      key: key,
      group: group,
      sof16: sof16,
      length: length,
      good: good,
      desc16: sof16 + BYTE16 * longint'(length < 128 ? length : 128),
      verdict16: sof16 + BYTE16 * longint'(length) + longint'(verdict_delay16),
      tag: 0,
      desc_sent: 0,
      desc_cycle: 0,
      held: 0
  };
  if (e.verdict16 <= last_verdict16[port]) e.verdict16 = last_verdict16[port] + 1;
  last_verdict16[port] = e.verdict16;
  free16[port] = sof16 + BYTE16 * longint'(length + 20);

  index = sched.size();
  sched.push_back(e);
  port_frames[port].push_back(index);
  if (is_order) begin
    stress_orders++;
    orders_of_burst.push_back(index);
  end else begin
    stress_ticks++;
    if (!good) stress_bad_ticks++;
    ticks_of_burst.push_back(index);
  end
endfunction

// Ticks on ports 0 to 3 and orders on ports 4 to 7, so a tick never waits
// behind an order in its ring. A first-match key takes its orders on one port.
task automatic stress_build(int bursts);
  stress_burst_item burst;
  stress_frame_item item;
  longint unsigned t;

  burst = new;
  item = new;
  burst.buckets = BPH;
  t = now16 + 200 * NS16;
  for (int p = 0; p < NP; p++) begin
    free16[p] = t;
    last_verdict16[p] = 0;
    port_frames[p].delete();
    next_desc[p] = 0;
    next_verdict[p] = 0;
  end
  sched.delete();
  earlier_ticks.delete();
  {stress_ticks, stress_bad_ticks, stress_orders} = '0;

  for (int b = 0; b < bursts; b++) begin
    bit [63:0] keys[3];
    int group;

    if (burst.randomize() == 0) fail_now("burst item did not randomize");
    if (burst.all) stress_bursts_all++;
    for (int k = 0; k < 3; k++)
      keys[k] = {burst.high[k], 10'(burst.right[k]), 10'(burst.left[k]), 2'(burst.bank)};
    group = burst.all ? 2 : 1;
    item.keys = burst.extra_keys + 1;
    item.tick_ports = burst.tick_ports;
    item.order_ports = burst.all ? burst.order_ports : 1;
    item.bad_percent = burst.bad_percent;
    t += longint'(burst.gap_ns) * NS16;
    ticks_of_burst.delete();
    orders_of_burst.delete();

    for (int n = 0; n < int'(burst.frames); n++) begin
      int port;

      if (item.randomize() == 0) fail_now("frame item did not randomize");
      t += longint'(item.sof_step16);

      // The drawn port, or the role's port that is free first when it is busy
      if (!item.is_order) begin
        port = int'((burst.tick_first + item.port_index) % 4);
        for (int i = 0; i < int'(burst.tick_ports); i++) begin
          int other;
          other = int'((burst.tick_first + i) % 4);
          if (free16[port] > t && free16[other] < free16[port]) port = other;
        end
      end else if (burst.all) begin
        port = 4 + int'((burst.order_first + item.port_index) % 4);
        for (int i = 0; i < int'(burst.order_ports); i++) begin
          int other;
          other = 4 + int'((burst.order_first + i) % 4);
          if (free16[port] > t && free16[other] < free16[port]) port = other;
        end
      end else begin
        port = 4 + int'((burst.order_first + item.key_index) % 4);
      end
      if (free16[port] > t) t = free16[port];
      add_stress_frame(item.is_order, port, keys[item.key_index], group, t, item.length, item.good,
                       item.verdict_delay16);

      // A feed copy of the tick with the same SOF on the next free tick port
      if (item.copy) begin
        for (int i = 1; i < int'(burst.tick_ports); i++) begin
          int other;
          other = int'((port + i) % 4);
          if (free16[other] <= t &&
              (other - int'(burst.tick_first) + 4) % 4 < int'(burst.tick_ports)) begin
            add_stress_frame(0, other, keys[item.key_index], group, t, item.length, item.copy_good,
                             item.copy_delay16);
            break;
          end
        end
      end
    end

    // A tick drawn after an order can have the same SOF
    foreach (orders_of_burst[o]) begin
      foreach (ticks_of_burst[i]) begin
        stress_frame_t order, tick;
        order = sched[orders_of_burst[o]];
        tick  = sched[ticks_of_burst[i]];
        if (tick.key == order.key && tick.sof16 <= order.sof16)
          earlier_ticks[orders_of_burst[o]].push_back(ticks_of_burst[i]);
      end
    end
  end
endtask

// --------------------------------------------------------------------------
// What the model did, for the holds
// --------------------------------------------------------------------------

// The model applies a descriptor when the intake takes it and a verdict when
// the verdict lane takes it. The core issues both some cycles later, by paths
// of different length, and an order commit released by a wait later still.
// Where the outcome depends on which comes first, the two are held at least
// stress_guard cycles apart, and every other pair is sent as drawn.
int stress_guard = 32;

// A verdict is sent at least this many cycles after its descriptor, so its
// table operation is never held back by a descriptor still on its way to the
// ring
int stress_verdict_after = 16;

// Verdicts of one port are sent at least this many cycles apart. A port
// applies its verdicts more slowly than the lane delivers them, so a run of
// verdicts of one port would delay the last one's table operation by an
// amount the model does not know.
int stress_port_spacing = 4;
longint port_verdict_at[NP];

// Set by the line-rate runs, which send every frame at its time with no
// hold or spacing. The lag of the latest descriptor is kept for them.
bit line_free = 0;
longint unsigned line_late_max;

// Orders released together reach the table one after another, so each
// released order extends the hold on its key by this many cycles
localparam int RELEASE_SPACING = 8;

class stress_tick_note;
  longint   cycle;
  m_entry_t entries[$];
endclass

typedef struct {
  longint    cycle;
  bit        waits;
  bit [2:0]  port;
  bit [7:0]  tag;
  bit [31:0] t16;
} stress_wait_t;

typedef struct {
  longint cycle;
  int     bank;
  int     left;
  int     right;
} stress_free_t;

stress_tick_note tick_notes     [bit [63:0]][$];
stress_wait_t    wait_notes     [bit [63:0]][$];
longint          released_at    [bit [63:0]];
longint          equal_dup_at   [bit [63:0]];
longint          tick_verdict_at[bit [95:0]];
stress_free_t    free_notes     [$];

int              verdict_port = -1;
bit        [7:0] verdict_tag;
int              desc_in_flight = -1;
int              verdict_in_flight = -1;
longint          retract_cycle = -1;
bit       [63:0] retract_key;

// Corner cases reached, as the model saw them
int unsigned     cover_retract_release;  // order issued again behind the retract of its tick
int unsigned     cover_dup_order;  // order commit just behind an equal-time lower-port duplicate
int unsigned     cover_late_copy;  // copy committed after a later copy, which it frees
int unsigned     cover_insert_lookup;  // lookup waits on an insert at most 4 descriptors ahead
int unsigned     cover_released;  // order commits issued again after a wait
int              insert_number[bit [10:0]];
int              desc_number;

typedef enum int {
  HOLD_NONE,
  HOLD_LOOKUP_CHANGED,
  HOLD_LOOKUP_BESIDE_TICK,
  HOLD_INSERT_FULL,
  HOLD_AFTER_RELEASE,
  HOLD_TICK_BESIDE_LOOKUP,
  HOLD_TICK_WAITED_ON,
  HOLD_ORDER_BEFORE_INSERTS,
  HOLD_EQUAL_COPY,
  HOLD_ORDER_CHANGED,
  HOLD_KINDS
} hold_e;

int unsigned held_frames[HOLD_KINDS];
string hold_names[HOLD_KINDS] = '{
    "",
    "lookup against a recent tick commit or retract",
    "lookup while a tick verdict of its key is offered",
    "insert near a full bucket pair",
    "verdict after an order issued again",
    "tick verdict while an order descriptor of its key is offered",
    "tick verdict after a lookup or order commit that waits on it",
    "order verdict before its ticks' inserts have settled",
    "tick verdict near that of a copy with an equal SOF",
    "order verdict against a recent tick commit or retract"
};

function automatic void stress_note_free(bit [63:0] key);
  free_notes.push_back('{cycle: longint'(cycle), bank: int'(key[1:0]), left: lb(key),
                         right: rb(key)});
endfunction

function automatic void stress_note_tick_op(m_frame_t f, bit retract);
  stress_tick_note note;
  int locs[$];
  note = new;
  note.cycle = longint'(cycle);
  key_entries(f.key, locs, note.entries);
  tick_notes[f.key].push_back(note);
  if (retract) begin
    retract_cycle = longint'(cycle);
    retract_key   = f.key;
  end
endfunction

function automatic void stress_note_duplicate(m_frame_t f, m_entry_t partner);
  int signed rel;
  rel = int'(partner.t16 - f.t16);
  if (rel > 0) cover_late_copy++;
  if (rel == 0 && f.port < partner.port) equal_dup_at[f.key] = longint'(cycle);
endfunction

function automatic void stress_note_order_commit(m_frame_t f);
  if (equal_dup_at.exists(f.key) && longint'(cycle) - equal_dup_at[f.key] <= 8)
    cover_dup_order++;
  if (int'(f.port) == verdict_port && f.tag == verdict_tag) return;
  if (!released_at.exists(f.key) || released_at[f.key] < longint'(cycle))
    released_at[f.key] = longint'(cycle);
  released_at[f.key] += RELEASE_SPACING;
  cover_released++;
  if (retract_cycle == longint'(cycle) && retract_key == f.key) cover_retract_release++;
endfunction

function automatic void stress_note_wait(m_frame_t f, bit [2:0] port, bit [7:0] tag,
                                         bit [31:0] t16);
  wait_notes[f.key].push_back('{cycle: longint'(cycle), waits: 1, port: port, tag: tag, t16: t16});
endfunction

// Earliest candidate of an order commit, with its state, or 0 when it has none
function automatic bit [44:0] commit_target(m_frame_t f, m_entry_t list[$]);
  int i;
  bit tie;
  i = pick_earliest(f, 0, list, tie);
  if (i < 0) return '0;
  return {1'b1, list[i].state == M_VALID, list[i].port, list[i].tag, list[i].t16};
endfunction

// Tick an order's lookup would wait on, or 0 when it would not wait
function automatic bit [43:0] lookup_target(m_frame_t f, m_entry_t list[$]);
  int i;
  bit tie;
  i = pick_earliest(f, 0, list, tie);
  if (i < 0 || list[i].state != M_PENDING) return '0;
  return {1'b1, list[i].port, list[i].tag, list[i].t16};
endfunction

function automatic bit recent(longint at);
  return longint'(cycle) - at < longint'(stress_guard);
endfunction

function automatic void prune_notes(bit [63:0] key);
  if (tick_notes.exists(key))
    while (tick_notes[key].size() > 0 && !recent(tick_notes[key][0].cycle))
      void'(tick_notes[key].pop_front());
  if (wait_notes.exists(key))
    while (wait_notes[key].size() > 0 && !recent(wait_notes[key][0].cycle))
      void'(wait_notes[key].pop_front());
  while (free_notes.size() > 0 && !recent(free_notes[0].cycle)) void'(free_notes.pop_front());
endfunction

// --------------------------------------------------------------------------
// Holds
// --------------------------------------------------------------------------

function automatic hold_e desc_hold(int i);
  stress_frame_t e;
  e = sched[i];
  prune_notes(e.key);
  if (e.is_order) begin
    m_frame_t f;
    m_entry_t list[$];
    int locs[$];
    bit [43:0] target;
    if (verdict_in_flight >= 0 && !sched[verdict_in_flight].is_order &&
        sched[verdict_in_flight].key == e.key)
      return HOLD_LOOKUP_BESIDE_TICK;
    f = new_frame(1, e.port, 0, e.key, e.group, e.sof16, 0, 1);
    key_entries(e.key, locs, list);
    target = lookup_target(f, list);
    if (tick_notes.exists(e.key))
      foreach (tick_notes[e.key][n])
        if (lookup_target(f, tick_notes[e.key][n].entries) != target) return HOLD_LOOKUP_CHANGED;
  end else begin
    int bank, left, right, count;
    bank  = int'(e.key[1:0]);
    left  = lb(e.key);
    right = rb(e.key);
    count = 0;
    foreach (table_m[l]) begin
      bit [63:0] k;
      k = table_m[l].key;
      if (int'(k[1:0]) == bank && (lb(k) == left || rb(k) == right)) count++;
    end
    foreach (free_notes[n]) begin
      stress_free_t freed;
      freed = free_notes[n];
      if (freed.bank == bank && (freed.left == left || freed.right == right)) count++;
    end
    // Whatever the placement, one way of the pair stays free
    if (count >= 2 * WAYS) return HOLD_INSERT_FULL;
  end
  return HOLD_NONE;
endfunction

function automatic hold_e verdict_hold(int i);
  stress_frame_t e;
  e = sched[i];
  prune_notes(e.key);
  if (released_at.exists(e.key) && recent(released_at[e.key])) return HOLD_AFTER_RELEASE;
  if (!e.is_order) begin
    bit [95:0] copy_key;
    if (desc_in_flight >= 0 && sched[desc_in_flight].is_order &&
        sched[desc_in_flight].key == e.key)
      return HOLD_TICK_BESIDE_LOOKUP;
    if (wait_notes.exists(e.key)) begin
      foreach (wait_notes[e.key][n]) begin
        stress_wait_t note;
        note = wait_notes[e.key][n];
        if (note.waits && int'(note.port) == e.port && note.tag == e.tag &&
            note.t16 == 32'(e.sof16))
          return HOLD_TICK_WAITED_ON;
      end
    end
    // Copies of equal SOF commit in the order the lane takes them
    copy_key = {e.key, 32'(e.sof16)};
    if (tick_verdict_at.exists(copy_key) && recent(tick_verdict_at[copy_key]))
      return HOLD_EQUAL_COPY;
  end else begin
    m_frame_t f;
    m_entry_t list[$];
    int locs[$];
    bit [44:0] target;
    f = new_frame(1, e.port, e.tag, e.key, e.group, e.sof16, 0, 1);
    key_entries(e.key, locs, list);
    target = commit_target(f, list);
    if (tick_notes.exists(e.key))
      foreach (tick_notes[e.key][n])
        if (commit_target(f, tick_notes[e.key][n].entries) != target) return HOLD_ORDER_CHANGED;
    if (earlier_ticks.exists(i)) begin
      foreach (earlier_ticks[i][n]) begin
        stress_frame_t tick;
        tick = sched[earlier_ticks[i][n]];
        if (!tick.desc_sent || recent(tick.desc_cycle)) return HOLD_ORDER_BEFORE_INSERTS;
      end
    end
  end
  return HOLD_NONE;
endfunction

// Next descriptor to offer: per port in frame order, earliest due first
function automatic int pick_desc();
  int best;
  best = -1;
  for (int p = 0; p < NP; p++) begin
    int i;
    hold_e hold;
    if (next_desc[p] >= port_frames[p].size()) continue;
    i = port_frames[p][next_desc[p]];
    if (sched[i].desc16 > now16) continue;
    if (best >= 0 && sched[best].desc16 <= sched[i].desc16) continue;
    hold = line_free ? HOLD_NONE : desc_hold(i);
    if (hold != HOLD_NONE) begin
      if (sched[i].held == 0) begin
        sched[i].held = hold;
        held_frames[hold]++;
      end
      continue;
    end
    best = i;
  end
  return best;
endfunction

function automatic int pick_verdict();
  int best;
  best = -1;
  for (int p = 0; p < NP; p++) begin
    int i;
    hold_e hold;
    if (next_verdict[p] >= port_frames[p].size()) continue;
    i = port_frames[p][next_verdict[p]];
    if (!sched[i].desc_sent || sched[i].verdict16 > now16) continue;
    if (!line_free) begin
      if (longint'(cycle) - sched[i].desc_cycle < longint'(stress_verdict_after)) continue;
      if (longint'(cycle) - port_verdict_at[p] < longint'(stress_port_spacing)) continue;
    end
    if (best >= 0 && sched[best].verdict16 <= sched[i].verdict16) continue;
    hold = line_free ? HOLD_NONE : verdict_hold(i);
    if (hold != HOLD_NONE) begin
      if (sched[i].held == 0) begin
        sched[i].held = hold;
        held_frames[hold]++;
      end
      continue;
    end
    best = i;
  end
  return best;
endfunction

// --------------------------------------------------------------------------
// Driver
// --------------------------------------------------------------------------

localparam int STRESS_STUCK = 20_000;

// Next descriptor and verdict of every port, with what holds them
function automatic void report_stuck();
  fail_now($sformatf("same key random: no frame sent for %0d cycles", STRESS_STUCK));
  for (int p = 0; p < NP; p++) begin
    if (next_desc[p] < port_frames[p].size()) begin
      int i;
      i = port_frames[p][next_desc[p]];
      $display("port %0d: descriptor of frame %0d due at %0d, hold %0d", p, i, sched[i].desc16,
               desc_hold(i));
    end
    if (next_verdict[p] < port_frames[p].size()) begin
      int i;
      i = port_frames[p][next_verdict[p]];
      $display("port %0d: verdict of frame %0d due at %0d, descriptor sent %0d, hold %0d", p, i,
               sched[i].verdict16, sched[i].desc_sent, verdict_hold(i));
    end
  end
  $display("time %0d, cycle %0d", now16, cycle);
endfunction

longint stress_progress;

task automatic stress_drive(output int stalls);
  int descs_left;
  int verdicts_left;
  descs_left = sched.size();
  verdicts_left = sched.size();
  stalls = 0;
  desc_wait_max = 0;
  vrd_wait_max = 0;
  stress_progress = longint'(cycle);
  desc_number = 0;
  free_run = 1;
  fork
    begin : descriptors
      @(posedge clk);
      while (descs_left > 0) begin
        int i, waited;
        m_frame_t f;
        stress_frame_t e;
        i = pick_desc();
        if (i < 0) begin
          desc_valid <= 1'b0;
          @(posedge clk);
          continue;
        end
        e = sched[i];
        sched[i].tag = tag_next[e.port];
        tag_next[e.port]++;
        drive_desc(e.is_order, e.port, sched[i].tag, e.key, e.group, e.sof16, 0, 1);
        desc_in_flight = i;
        @(posedge clk);
        waited = 0;
        while (!desc_ready) begin
          stalls++;
          waited++;
          @(posedge clk);
        end
        if (waited > desc_wait_max) desc_wait_max = waited;
        if (line_free) line_note_wait(0, waited);
        f = model_desc(e.is_order, e.port, sched[i].tag, e.key, e.group, e.sof16, 0, 1);
        desc_in_flight = -1;
        sched[i].desc_sent = 1;
        sched[i].desc_cycle = longint'(cycle);
        desc_number++;
        if (now16 - e.desc16 > line_late_max) line_late_max = now16 - e.desc16;
        if (line_free) line_note_desc(i, f);
        if (e.is_order) begin
          wait_notes[e.key].push_back('{cycle: longint'(cycle), waits: f.lk_wait, port: f.lk_port,
                                          tag: f.lk_tag, t16: f.lk_t16});
          if (f.lk_wait && insert_number.exists({f.lk_port, f.lk_tag}) &&
              desc_number - insert_number[{f.lk_port, f.lk_tag}] <= 4)
            cover_insert_lookup++;
        end else begin
          insert_number[{3'(e.port), sched[i].tag}] = desc_number;
        end
        next_desc[e.port]++;
        descs_left--;
        stress_progress = longint'(cycle);
      end
      desc_valid <= 1'b0;
    end
    begin : verdicts
      @(posedge clk);
      while (verdicts_left > 0) begin
        int i, waited;
        stress_frame_t e;
        i = pick_verdict();
        if (i < 0) begin
          vrd_valid <= 1'b0;
          @(posedge clk);
          continue;
        end
        e = sched[i];
        vrd_valid <= 1'b1;
        vrd       <= '0;
        vrd.kind  <= VERDICT_END;
        vrd.port  <= 3'(e.port);
        vrd.tag   <= e.tag;
        vrd.good  <= e.good;
        verdict_in_flight = i;
        waited = -1;
        do begin
          @(posedge clk);
          waited++;
        end while (!vrd_ready);
        if (waited > vrd_wait_max) vrd_wait_max = waited;
        if (line_free) line_note_wait(1, waited);
        verdict_port = e.port;
        verdict_tag  = e.tag;
        model_verdict(e.port, e.tag, e.good);
        if (line_free) line_note_verdict(i);
        verdict_port = -1;
        verdict_in_flight = -1;
        if (!e.is_order) tick_verdict_at[{e.key, 32'(e.sof16)}] = longint'(cycle);
        port_verdict_at[e.port] = longint'(cycle);
        next_verdict[e.port]++;
        verdicts_left--;
        stress_progress = longint'(cycle);
      end
      vrd_valid <= 1'b0;
    end
    begin : watch
      while (descs_left + verdicts_left > 0) begin
        @(posedge clk);
        if (longint'(cycle) - stress_progress > STRESS_STUCK) begin
          report_stuck();
          $fatal(1, "TEST FAILED");
        end
      end
    end
  join
  settle();
  free_run = 0;
endtask

// --------------------------------------------------------------------------
// Run
// --------------------------------------------------------------------------

// Bursts of ticks and orders on a pool of keys of one bank at line rate.
// Samples, counters and BANK_OPS are checked against the model afterwards,
// and here every descriptor and verdict must be taken within the intake
// budget and every corner case must have been reached.
task automatic same_key_random(int bursts);
  longint unsigned start_cycle;
  int stalls;

  reg_write(R_CONTROL, 32'd1);
  zero_counts();
  {cover_retract_release, cover_dup_order, cover_late_copy, cover_insert_lookup} = '0;
  cover_released = 0;
  port_ties = 0;
  stress_bursts_all = 0;
  foreach (held_frames[k]) held_frames[k] = 0;
  void'($value$plusargs("guard=%d", stress_guard));
  void'($value$plusargs("verdict_after=%d", stress_verdict_after));
  void'($value$plusargs("port_spacing=%d", stress_port_spacing));
  foreach (port_verdict_at[p]) port_verdict_at[p] = -longint'(stress_port_spacing);

  stress_build(bursts);
  stress_on = 1;
  start_cycle = cycle;
  stress_drive(stalls);
  stress_on = 0;

  $display(
      "same key random: %0d bursts (%0d all-match), %0d ticks (%0d bad), %0d orders in %0d cycles",
      bursts, stress_bursts_all, stress_ticks, stress_bad_ticks, stress_orders,
      cycle - start_cycle);
  $display(
      "same key random: %0d descriptor stall cycles, longest waits %0d (descriptor) and %0d (verdict) cycles",
      stalls, desc_wait_max, vrd_wait_max);
  for (int k = 1; k < HOLD_KINDS; k++)
    $display("same key random: %0d frames held, %s", held_frames[k], hold_names[k]);
  $display(
      "same key random: reached %0d retract releases, %0d orders behind an equal-time duplicate, %0d late copies, %0d lookups behind their insert, %0d port ties, %0d orders issued again",
      cover_retract_release, cover_dup_order, cover_late_copy, cover_insert_lookup, port_ties,
      cover_released);

  if (desc_wait_max > INTAKE_WAIT_MAX)
    fail($sformatf("same key random: a descriptor waited %0d cycles, budget %0d", desc_wait_max,
                   INTAKE_WAIT_MAX));
  if (vrd_wait_max > INTAKE_WAIT_MAX)
    fail($sformatf("same key random: a verdict waited %0d cycles, budget %0d", vrd_wait_max,
                   INTAKE_WAIT_MAX));
  if (cover_retract_release == 0 || cover_dup_order == 0 || cover_late_copy == 0 ||
      cover_insert_lookup == 0 || port_ties == 0)
    fail("same key random: a corner case was never reached");
endtask
