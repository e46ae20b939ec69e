// ============================================================================
// corr_line.svh : line-rate rounds on one bucket pair
// ============================================================================

// --------------------------------------------------------------------------
// Items
// --------------------------------------------------------------------------

typedef enum bit [1:0] {
  ROUND_BAD,
  ROUND_MIXED,
  ROUND_COPY,
  ROUND_FULL
} line_round_e;

// One round of the random run. The kind sets the pattern, and each pattern
// keeps every outcome independent of how soon the core applies either lane.
class line_round_item;
  rand line_round_e kind;
  rand bit [ 1:0] feeds;
  rand bit [ 1:0] order_ports;
  rand bit [ 1:0] keys;
  rand bit [ 1:0] key_first;
  rand bit [ 8:0] offset16;
  rand bit [ 5:0] per_port;
  rand bit [ 6:0] bad_percent;
  rand bit [ 9:0] cross16;
  rand bit [ 3:0] long_extra;
  rand bit [ 1:0] close;
  rand bit [ 1:0] long_roll;

  constraint c_shape {
    feeds inside {[1 : 2]};
    order_ports inside {[1 : 2]};
    keys inside {[1 : 3]};
    key_first < 3;
    offset16 < 430;
    per_port inside {[8 : 31]};
    bad_percent <= 100;
  }
  constraint c_kind {
    (kind == ROUND_BAD) -> bad_percent == 100;
    (kind == ROUND_MIXED) -> bad_percent inside {[10 : 60]};
    (kind == ROUND_FULL) -> bad_percent <= 30;
    (kind == ROUND_COPY) -> keys == 1;
  }

  // An order within 1 ns after a tick of either feed port is looked up
  // before the tick's verdict, so it waits for a bad tick up to its retract
  constraint c_close {(close == 0) -> offset16 inside {[0 : 15], [215 : 230]};}
endclass

// Key and FCS verdict of one tick, or the key of one order
class line_frame_item;
  int unsigned    keys;
  int unsigned    bad_percent;

  rand bit [ 1:0] key_index;
  rand bit [ 6:0] good_roll;

  bit             good;

  constraint c_key {key_index < keys;}
  constraint c_roll {good_roll < 100;}

  function void post_randomize();
    good = good_roll >= bad_percent;
  endfunction
endclass

// --------------------------------------------------------------------------
// Schedule
// --------------------------------------------------------------------------

localparam longint unsigned UNIT16 = 1024;  // 64 ns, one deadline unit
localparam longint unsigned FEED16 = 215;  // half a frame time, 13.44 ns
localparam int LINE_BANK = 1;
localparam int LINE_LONG = 1005;  // long tick of a copy round, bytes

// Groups of the line-rate runs, all all-match: age limits of 0 (full pair),
// 3 (copy rounds) and 16 units (ticks and orders)
localparam int GROUP_FULL = 6;
localparam int GROUP_COPY = 7;
localparam int GROUP_LINE = 8;

line_frame_item  line_item;
bit       [63:0] line_pool      [3];
int              line_good_ticks;
int              line_bad_ticks;
int              line_orders;
int              line_burst_good;

function automatic void line_clear();
  sched.delete();
  earlier_ticks.delete();
  for (int p = 0; p < NP; p++) begin
    free16[p] = 0;
    last_verdict16[p] = 0;
    port_frames[p].delete();
    next_desc[p] = 0;
    next_verdict[p] = 0;
  end
endfunction

// Keys of one bucket pair of the line bank, differing in their high bits
function automatic void line_new_pool();
  int left, right;
  left  = $urandom_range(BPH - 1);
  right = $urandom_range(BPH - 1);
  for (int k = 0; k < 3; k++)
    line_pool[k] = {42'({$urandom, $urandom}) ^ 42'(k << 20), 10'(right), 10'(left), 2'(LINE_BANK)};
endfunction

function automatic void line_add(bit is_order, int port, bit [63:0] key, int group,
                                 longint unsigned sof16, int length, bit good);
  if (sof16 < free16[port]) fail_now($sformatf("line schedule: frames of port %0d overlap", port));
  add_stress_frame(is_order, port, key, group, sof16, length, good, NS16);
  if (is_order) line_orders++;
  else if (good) line_good_ticks++;
  else line_bad_ticks++;
endfunction

function automatic longint unsigned unit_after(longint unsigned t16);
  return ((t16 >> 10) + 2) << 10;
endfunction

// 64-byte ticks on the first feeds ports, half a frame time apart, and
// 64-byte orders from offset16 after them on ports 4 and up, all back to
// back. Every tick and order has a SOF not after the order's lookup, so the
// descriptor lane keeps them in SOF order.
function automatic longint unsigned ticks_round(int keys, int key_first, int group, int feeds,
                                                int order_ports, longint unsigned offset16,
                                                int per_port, int bad_percent,
                                                longint unsigned base);
  line_item.keys = keys;
  line_item.bad_percent = bad_percent;
  for (int i = 0; i < per_port; i++) begin
    for (int f = 0; f < feeds; f++) begin
      if (line_item.randomize() == 0) fail_now("frame item did not randomize");
      line_add(0, f, line_pool[(key_first+line_item.key_index)%3], group,
               base + longint'(i) * FRAME16 + longint'(f) * FEED16, 64, line_item.good);
    end
    for (int o = 0; o < order_ports; o++) begin
      if (line_item.randomize() == 0) fail_now("frame item did not randomize");
      line_add(1, 4 + o, line_pool[(key_first+line_item.key_index)%3], group,
               base + offset16 + longint'(i) * FRAME16 + longint'(o) * FEED16, 64, 1);
    end
  end
  return base + longint'(per_port + 1) * FRAME16 + offset16;
endfunction

// The pair's ways and the bank's stash are filled with ticks of the first
// key, one per deadline unit so that none is a copy of another, and with an
// age limit of 0 they are no candidate a unit later. The burst behind them
// ends three units before the first filler can be reclaimed, so every
// insert of the burst fails whatever the issue delay.
function automatic longint unsigned full_round(int keys, int key_first, int feeds,
                                               int order_ports, longint unsigned offset16,
                                               int bad_percent, longint unsigned base);
  longint unsigned first, burst, last;
  int fillers;
  fillers = 2 * WAYS + NS;
  first = unit_after(base);
  for (int j = 0; j < fillers; j++)
    line_add(0, 0, line_pool[key_first], GROUP_FULL, first + longint'(j) * UNIT16 + 160, 64, 1);

  burst = first + longint'(fillers + 2) * UNIT16;
  last = first + 62 * UNIT16 - 2 * FRAME16;
  line_item.keys = keys;
  line_item.bad_percent = bad_percent;
  for (longint unsigned t = burst; t < last; t += FRAME16) begin
    for (int f = 0; f < feeds; f++) begin
      if (line_item.randomize() == 0) fail_now("frame item did not randomize");
      line_add(0, f, line_pool[(key_first+line_item.key_index)%3], GROUP_FULL,
               t + longint'(f) * FEED16, 64, line_item.good);
      if (line_item.good) line_burst_good++;
    end
    for (int o = 0; o < order_ports; o++) begin
      if (line_item.randomize() == 0) fail_now("frame item did not randomize");
      line_add(1, 4 + o, line_pool[(key_first+line_item.key_index)%3], GROUP_FULL,
               t + offset16 + longint'(o) * FEED16, 64, 1);
    end
  end
  return last + 2 * FRAME16;
endfunction

// A long tick L of port 0 late in unit u, and five 64-byte copies S1 to S5
// of port 1 from unit u + 2, whose verdicts all come before L's, so L frees
// S1 as its later copy and the others free themselves against S1. With an
// age limit of 3 units, L is a candidate up to unit u + 3 and S1 up to
// u + 5. Orders of port 4 up to unit u + 3 wait for L and take its sample,
// two orders of port 6 early in unit u + 4 take S1's, a long order of port 5
// in unit u + 5 is looked up around L's commit and counts as unmatched, and
// orders of port 4 from unit u + 6 find nothing. Every order verdict lies at
// least 32 core cycles from L's, so each outcome is fixed. A bad L frees
// nothing, and the orders waiting for it are released by its retract.
function automatic longint unsigned copy_round(int key_index, int long_length, bit long_good,
                                               longint unsigned offset16,
                                               longint unsigned cross16,
                                               longint unsigned base);
  longint unsigned u, s0, t;
  bit [63:0] key;
  key = line_pool[key_index];
  u = unit_after(base);
  s0 = u + UNIT16 - 64;
  line_add(0, 0, key, GROUP_COPY, s0, long_length, long_good);
  for (t = u + 2 * UNIT16 + 16; t < u + 3 * UNIT16 + 800; t += FRAME16)
    line_add(0, 1, key, GROUP_COPY, t, 64, 1);

  // Orders behind L's descriptor, which comes after 128 bytes
  for (t = s0 + 336 + offset16; t < u + 4 * UNIT16; t += FRAME16)
    line_add(1, 4, key, GROUP_COPY, t, 64, 1);
  line_add(1, 6, key, GROUP_COPY, u + 4 * UNIT16 + 16, 64, 1);
  line_add(1, 6, key, GROUP_COPY, u + 4 * UNIT16 + 16 + FRAME16, 64, 1);
  line_add(1, 5, key, GROUP_COPY, u + 5 * UNIT16 + cross16, 1024, 1);
  for (t = u + 6 * UNIT16 + offset16; t < u + 10 * UNIT16; t += FRAME16)
    line_add(1, 4, key, GROUP_COPY, t, 64, 1);
  return u + 12 * UNIT16;
endfunction

// --------------------------------------------------------------------------
// Corner cases
// --------------------------------------------------------------------------

// Core cycles within which a lookup counts as beside a verdict
localparam int LINE_NEAR = 8;

longint          bad_verdict_at [bit [63:0]];
longint unsigned bad_sof16      [bit [63:0]];
int              failed_desc_at [bit [63:0]];
longint          long_verdict_at = -1000;
longint          long_desc_at = -1000;

int unsigned     cover_retract_lookup;  // lookup just after a bad verdict of its key
int unsigned     cover_full_lookup;  // lookup at most 4 descriptors behind a failed insert
int unsigned     cover_cross;  // long order looked up beside the late-copy commit

function automatic void line_note_desc(int i, m_frame_t f);
  stress_frame_t e;
  e = sched[i];
  if (!e.is_order) begin
    if (m_own(f) < 0) failed_desc_at[e.key] = desc_number;
    return;
  end
  free_lookups++;
  if (bad_verdict_at.exists(e.key) && longint'(cycle) - bad_verdict_at[e.key] <= LINE_NEAR &&
      bad_sof16[e.key] <= e.sof16)
    cover_retract_lookup++;
  if (failed_desc_at.exists(e.key) && desc_number - failed_desc_at[e.key] <= 4)
    cover_full_lookup++;
  if (e.length > 128) begin
    long_desc_at = longint'(cycle);
    if (long_desc_at - long_verdict_at <= LINE_NEAR) cover_cross++;
  end
endfunction

function automatic void line_note_verdict(int i);
  stress_frame_t e;
  e = sched[i];
  if (e.is_order) return;
  if (!e.good) begin
    bad_verdict_at[e.key] = longint'(cycle);
    bad_sof16[e.key] = e.sof16;
  end
  if (e.length > 128 && e.good) begin
    long_verdict_at = longint'(cycle);
    if (long_verdict_at - long_desc_at <= LINE_NEAR) cover_cross++;
  end
endfunction

// --------------------------------------------------------------------------
// Driver and checks
// --------------------------------------------------------------------------

int line_desc_wait;
int line_vrd_wait;
int line_over_rounds;
bit [1:0] line_over;

// The first wait of a round past the intake budget fails at once, ahead of
// the mismatches that a late intake brings
function automatic void line_note_wait(int lane, int waited);
  if (waited <= INTAKE_WAIT_MAX || line_over[lane]) return;
  line_over[lane] = 1;
  fail_now($sformatf("%0d core cycles: a %s waited %0d cycles at the intake, budget %0d", cycle,
                     lane == 0 ? "descriptor" : "verdict", waited, INTAKE_WAIT_MAX));
endfunction

task automatic line_start();
  line_item = new;
  set_group(GROUP_FULL, 1, 0, 0);
  set_group(GROUP_COPY, 1, 3, 0);
  set_group(GROUP_LINE, 1, 16, 0);
  do_commit();
  repeat (64) @(posedge clk);
  reg_write(R_CONTROL, 32'd1);
  zero_counts();
  {line_good_ticks, line_bad_ticks, line_orders, line_burst_good} = '0;
  {line_desc_wait, line_vrd_wait, line_over_rounds} = '0;
  {cover_retract_lookup, cover_full_lookup, cover_cross} = '0;
  {cover_retract_release, cover_dup_order, cover_late_copy, cover_insert_lookup} = '0;
  free_lookups = 0;
  free_bank = LINE_BANK;
  line_late_max = 0;
  line_free = 1;
  stress_on = 1;
endtask

// One round at its times. The model applies each descriptor and verdict
// when the intake takes it.
task automatic line_round(string where, int round);
  int stalls;
  longint unsigned start_cycle;
  start_cycle = cycle;
  line_over = '0;
  stress_drive(stalls);
  $display(
      "%s: round %0d, %0d frames in %0d cycles, %0d descriptor stall cycles, longest waits %0d (descriptor) and %0d (verdict) cycles",
      where, round, sched.size(), cycle - start_cycle, stalls, desc_wait_max, vrd_wait_max);
  if (desc_wait_max > line_desc_wait) line_desc_wait = desc_wait_max;
  if (vrd_wait_max > line_vrd_wait) line_vrd_wait = vrd_wait_max;
  if (desc_wait_max > INTAKE_WAIT_MAX || vrd_wait_max > INTAKE_WAIT_MAX) line_over_rounds++;
  line_clear();
endtask

// Time moves past the reclaim of every entry the round left. An insert
// treats a reclaimable way as empty, so only a round that fills the pair
// waits for a sweep pass, which also frees the stash.
task automatic line_idle(bit sweep_pass);
  if (sweep_pass) begin
    idle_time(12 * US16);
  end else begin
    settle();
    advance_to(now16 + 12 * US16);
    m_reclaim();
    repeat (200) @(posedge clk);
  end
endtask

task automatic line_finish(string where, int rounds);
  bit [31:0] peak;
  line_free = 0;
  stress_on = 0;
  reg_read(R_PEAK + 16'(4 * LINE_BANK), peak);
  $display(
      "%s: %0d ticks (%0d bad) and %0d orders in %0d rounds, stash peak %0d, %0d rounds past the intake budget",
      where, line_good_ticks + line_bad_ticks, line_bad_ticks, line_orders, rounds, peak,
      line_over_rounds);
  $display(
      "%s: longest intake waits %0d (descriptor) and %0d (verdict) cycles, latest descriptor %0d ns late",
      where, line_desc_wait, line_vrd_wait, line_late_max / NS16);
  if (line_late_max > FRAME16)
    fail($sformatf("%s: descriptors fell %0d ns behind the line rate", where,
                   line_late_max / NS16));
endtask

// --------------------------------------------------------------------------
// Runs
// --------------------------------------------------------------------------

// Bad ticks and orders of one key, all at line rate. Each round takes a new
// key of the line bank, and its orders start at its own offset across the
// tick period, the first 4 ns after the first tick.
task automatic bad_ticks_run(int per_port, int feeds, int order_ports, int rounds);
  longint unsigned t;
  line_start();
  waits_free = 1;
  t = now16 + 200 * NS16;
  for (int r = 0; r < rounds; r++) begin
    line_new_pool();
    t = ticks_round(1, 0, 0, feeds, order_ports, (64 + longint'(r) * FRAME16 / longint'(rounds)) %
                    FRAME16, per_port, 100, t);
    line_round("bad ticks", r);
    t = now16 + 200 * NS16;
  end
  line_finish("bad ticks", rounds);
  if (c_retract != 32'(line_bad_ticks) || c_unmatched != 32'(line_orders) || c_samples != 0)
    fail("bad ticks: the model does not retract every tick and leave every order unmatched");
  if (cover_retract_lookup == 0) fail("bad ticks: no lookup just after a bad verdict of its key");
endtask

// Pair and stash full of the key's expired ticks, then ticks of the key
// from two feed ports and orders of the key at line rate
task automatic full_pair_run(int feeds, int order_ports, int rounds);
  longint unsigned t;
  line_start();
  for (int r = 0; r < rounds; r++) begin
    line_new_pool();
    t = full_round(1, 0, feeds, order_ports, (64 + longint'(r) * FRAME16 / longint'(rounds)) %
                   FRAME16, 0, now16 + 200 * NS16);
    line_round("full pair", r);
    line_idle(1);
  end
  line_finish("full pair", rounds);
  if (c_full != 32'(line_burst_good))
    fail($sformatf("full pair: the model counts %0d failed inserts of %0d burst ticks", c_full,
                   line_burst_good));
  if (cover_full_lookup == 0) fail("full pair: no lookup behind a failed insert");
endtask

// Copy rounds with the later copies committed first
task automatic late_copy_run(int rounds);
  line_start();
  for (int r = 0; r < rounds; r++) begin
    line_new_pool();
    void'(copy_round(0, LINE_LONG, 1, longint'(r) * 53 % FRAME16,
                     longint'(r) * UNIT16 / longint'(rounds), now16 + 200 * NS16));
    line_round("late copy", r);
    line_idle(0);
  end
  line_finish("late copy", rounds);
  if (cover_late_copy != 32'(rounds))
    fail($sformatf("late copy: %0d late copies in %0d rounds", cover_late_copy, rounds));
  if (cover_cross == 0) fail("late copy: no order looked up beside a late-copy commit");
endtask

// Random rounds on one bucket pair, each of a kind drawn by the round item
task automatic line_random_run(int rounds);
  line_round_item round;
  int kinds[4];
  string names[4] = '{"bad", "mixed", "copy", "full"};
  line_start();
  waits_free = 1;
  round = new;
  kinds = '{0, 0, 0, 0};
  line_new_pool();
  for (int r = 0; r < rounds; r++) begin
    longint unsigned t;
    if (round.randomize() == 0) fail_now("round item did not randomize");
    kinds[round.kind]++;
    if (round.kind == ROUND_FULL) line_idle(1);
    t = now16 + 200 * NS16;
    case (round.kind)
      ROUND_BAD, ROUND_MIXED:
      void'(ticks_round(int'(round.keys), int'(round.key_first), GROUP_LINE, int'(round.feeds),
                        int'(round.order_ports), longint'(round.offset16), int'(round.per_port),
                        int'(round.bad_percent), t));
      ROUND_COPY:
      void'(copy_round(int'(round.key_first), LINE_LONG + int'(round.long_extra),
                       round.long_roll != 0, longint'(round.offset16), longint'(round.cross16),
                       t));
      default:
      void'(full_round(int'(round.keys), int'(round.key_first), int'(round.feeds),
                       int'(round.order_ports), longint'(round.offset16),
                       int'(round.bad_percent), t));
    endcase
    line_round($sformatf("line random %s", names[round.kind]), r);
    if (round.kind != ROUND_BAD) line_idle(0);
  end
  line_finish("line random", rounds);
  $display("line random: %0d bad, %0d mixed, %0d copy and %0d full rounds", kinds[0], kinds[1],
           kinds[2], kinds[3]);
  $display(
      "line random: reached %0d lookups behind a bad verdict, %0d orders behind a retract, %0d lookups behind a failed insert, %0d failed inserts, %0d late copies, %0d lookups beside a late copy, %0d duplicates in SOF order",
      cover_retract_lookup, cover_retract_release, cover_full_lookup, c_full, cover_late_copy,
      cover_cross, c_dup - cover_late_copy);
  if (cover_retract_lookup == 0 || cover_retract_release == 0 || cover_full_lookup == 0 ||
      c_full == 0 || cover_late_copy == 0 || cover_cross == 0 || c_dup <= cover_late_copy)
    fail("line random: a corner case was never reached");
endtask
