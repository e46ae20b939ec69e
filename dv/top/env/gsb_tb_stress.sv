// ============================================================================
// gsb_tb_stress.sv : table overflow, sweep and header shape runs
// ============================================================================

class gsb_stress_test extends gsb_ingress_test;

  localparam int WAYS_PER_PAIR = 8;
  localparam int STASH_ENTRIES = 4;  // reduced size
  localparam int GUARD_UNITS = 64;
  localparam int SWEEP_STEP_CYCLES = 64;
  localparam int FILL_TICKS = 40;
  localparam int REFILL_TICKS = 30;
  localparam int FULL_AGE = 300;
  localparam int SHAPE_GROUP = 3;

  localparam logic [15:0] TYPE_TICK = 16'h88B5;
  localparam logic [15:0] TYPE_ORDER = 16'h88B6;
  localparam logic [15:0] TYPE_FAR_FIELD = 16'h88B7;
  localparam logic [15:0] TYPE_OTHER = 16'h88B8;

  function new(gsb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Colliding keys
  // --------------------------------------------------------------------------

  // The key hash is linear over GF(2), so numbers that differ from base by a
  // kernel vector of the map number -> key[21:0] share the bank and both
  // buckets at any table size. The kernel is found by elimination on the
  // hash of each single bit.
  function automatic void colliding_numbers(int base, int count, ref int numbers[$]);
    logic [21:0] image  [31];
    int          combo  [31];
    int          pivot  [22];
    int          kernel [ $];
    logic [63:0] target;

    foreach (pivot[b]) pivot[b] = -1;
    for (int i = 0; i < 31; i++) begin
      logic [63:0] k = key_hash(64'(1) << i, '0, '0, '0);
      image[i] = k[21:0];
      combo[i] = 1 << i;
      for (int b = 21; b >= 0; b--) begin
        if (!image[i][b]) continue;
        if (pivot[b] < 0) begin
          pivot[b] = i;
          break;
        end
        image[i] ^= image[pivot[b]];
        combo[i] ^= combo[pivot[b]];
      end
      if (image[i] == '0) kernel.push_back(combo[i]);
    end
    if ((1 << kernel.size()) < count)
      $fatal(1, "only %0d kernel vectors for %0d colliding numbers", kernel.size(), count);

    numbers.delete();
    target = key_hash(64'(base), '0, '0, '0);
    for (int j = 0; j < count; j++) begin
      int          n = base;
      logic [63:0] k;
      for (int t = 0; t < kernel.size(); t++) if (j[t]) n ^= kernel[t];
      k = key_hash(64'(n), '0, '0, '0);
      if (k[21:0] != target[21:0])
        env.fail($sformatf("number %0h: key %016h misses the pair", n, k));
      numbers.push_back(n);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Table full and stash
  // --------------------------------------------------------------------------

  // Every good tick of one colliding set is expected to take a way of its
  // bucket pair, then a stash entry, and to fail after that while the bank is
  // otherwise empty. The failures are handed to the model as table-full ticks.
  function automatic int predict_fill(gsb_frame ticks[$], int stored_before);
    int stored = stored_before;
    foreach (ticks[i]) begin
      if (!ticks[i].expected_good()) continue;
      if (stored < WAYS_PER_PAIR + STASH_ENTRIES) stored++;
      else model.table_full_ids[ticks[i].id] = 1;
    end
    return stored;
  endfunction

  task automatic send_fill(const ref int numbers[$], input int first, input int count,
                           input int bad_from, ref gsb_frame ticks[$]);
    realtime t0 = $realtime + 200.0;
    ticks.delete();
    for (int i = 0; i < count; i++) begin
      err_e     err = (i >= bad_from && i % 5 == 0) ? ERR_FCS : ERR_NONE;
      gsb_frame f = env.make_frame("tick_v4", numbers[first+i], err);
      env.send(0, f, t0);
      ticks.push_back(f);
    end
  endtask

  // One order per tick, except the skipped ones, then repeats of a few
  task automatic send_orders(const ref int numbers[$], input int first, input int count,
                             input int skip[$], input int repeats[$]);
    realtime t0 = $realtime + 1000.0;
    int      sent = 0;
    for (int i = 0; i < count; i++) begin
      bit skipped = 0;
      foreach (skip[s]) if (skip[s] == i) skipped = 1;
      if (skipped) continue;
      env.send(4, env.make_frame("order_v4", numbers[first+i]), t0 + 100.0 * sent);
      sent++;
    end
    foreach (repeats[r])
      env.send(5, env.make_frame("order_v4", numbers[first+repeats[r]]),
               t0 + 100.0 * sent + 1000.0 * (r + 1));
  endtask

  task automatic check_stash_peak(int bank, int expected);
    logic [31:0] v = '0;
    for (int b = 0; b < 4; b++) begin
      int peak;
      env.bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_STASH_PEAK(b)), v);
      peak = int'(GSB_CORR_STASH_PEAK_VALUE(v));
      if (peak != ((b == bank) ? expected : 0))
        env.fail($sformatf(
                 "bank %0d: STASH_PEAK %0d, expected %0d", b, peak, (b == bank) ? expected : 0));
      if (peak != 0) env.cov.sample_corr(CORR_STASH, 0);
    end
  endtask

  task automatic scenario_table_full();
    int                  numbers              [$];
    gsb_frame            fill                 [$];
    gsb_frame            refill               [$];
    int                  skip                 [$] = '{5, 6, 15, 16};
    int                  repeats              [$] = '{2, 12, 20};
    int                  none                 [$];
    int                  stored = 0;
    int                  bank = 0;
    int                  expired_expected = 0;
    int                  wait_cycles = 0;
    logic         [63:0] key = '0;
    logic         [31:0] v = '0;
    corr_counts_t        c = '{default: 0};

    env.bring_up(FULL_AGE);
    env.clear_counters();
    colliding_numbers(40000, FILL_TICKS + REFILL_TICKS, numbers);
    key  = key_hash(64'(numbers[0]), '0, '0, '0);
    bank = int'(key[1:0]);
    $display("table_full: %0d numbers share key[21:0] = %06h, bank %0d", numbers.size(), key[21:0],
             bank);

    // Fill the pair and the stash, with bad ticks only past the point of
    // overflow so that no retract frees an entry the model counts
    send_fill(numbers, 0, FILL_TICKS, WAYS_PER_PAIR + STASH_ENTRIES + 2, fill);
    stored = predict_fill(fill, 0);
    send_orders(numbers, 0, FILL_TICKS, skip, repeats);
    env.wait_sent();
    foreach (skip[s]) if (skip[s] < WAYS_PER_PAIR + STASH_ENTRIES) expired_expected++;
    check_stash_peak(bank, STASH_ENTRIES);

    // Reclaim of every entry: deadline and guard, then one whole sweep
    wait_cycles = int'(real'((FULL_AGE + 1 + GUARD_UNITS) * 64) / CORE_PERIOD) +
        env.sweep_buckets * SWEEP_STEP_CYCLES + 2000;
    repeat (wait_cycles) @(posedge env.ctl.clk_core);
    env.read_corr(c);
    if (c.expired != expired_expected)
      env.fail($sformatf("EXPIRED %0d after the sweep, expected %0d", c.expired, expired_expected));
    $display("table_full: %0d stored, %0d table full, %0d expired after the sweep", stored,
             c.table_full, c.expired);

    // Refill after the sweep: the pair and the stash hold exactly as many again
    send_fill(numbers, FILL_TICKS, REFILL_TICKS, REFILL_TICKS, refill);
    void'(predict_fill(refill, 0));
    send_orders(numbers, FILL_TICKS, REFILL_TICKS, none, none);
    env.drain(6000);
    check_stash_peak(bank, STASH_ENTRIES);
    sb.check_all();

    // The premise, from the model's own keys
    foreach (fill[i]) if (fill[i].key[21:0] != key[21:0]) env.fail("fill tick outside the pair");
    foreach (refill[i])
      if (refill[i].key[21:0] != key[21:0]) env.fail("refill tick outside the pair");
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_IRQ_STATUS), v);
    if ((v & GSB_IRQ_TABLE_FULL) == 0) env.fail("IRQ_STATUS.table_full not set");
    $display("table_full: model expects %0d table-full ticks", model.exp_table_full);
  endtask

  // --------------------------------------------------------------------------
  // Header shapes
  // --------------------------------------------------------------------------

  // l3_kind 0 for a non-IP EtherType, 1 for IPv4, 2 for IPv6. The number is
  // placed at the start of the parser's payload offset.
  function automatic gsb_frame shape_frame(int vlan_depth, logic [15:0] ethertype, int l3_kind,
                                           int proto, bit fragment, int number);
    gsb_frame f = new();
    bytes_t   d = new[96];
    int       at = 12;
    int       l3 = 0;
    int       payload = 0;

    foreach (d[i]) d[i] = 8'h00;
    for (int i = 0; i < 6; i++) begin
      d[i]   = 8'h02 + 8'(i);
      d[6+i] = 8'h30 + 8'(i);
    end
    for (int t = 0; t < vlan_depth; t++) begin
      d[at]   = (t == 0) ? 8'h88 : 8'h81;
      d[at+1] = (t == 0) ? 8'hA8 : 8'h00;
      d[at+3] = 8'(100 + t);
      at += 4;
    end
    d[at]   = ethertype[15:8];
    d[at+1] = ethertype[7:0];
    l3      = at + 2;
    payload = l3;

    if (l3_kind == 1) begin
      d[l3]   = 8'h45;
      d[l3+3] = 8'(d.size() - 4 - l3);
      d[l3+6] = fragment ? 8'h00 : 8'h40;
      d[l3+7] = fragment ? 8'h10 : 8'h00;
      d[l3+8] = 8'd64;
      d[l3+9] = 8'(proto);
      for (int i = 0; i < 8; i++) d[l3+12+i] = 8'h0A + 8'(i);
      payload = l3 + 20;
    end else if (l3_kind == 2) begin
      d[l3]   = 8'h60;
      d[l3+5] = 8'(d.size() - 4 - l3 - 40);
      d[l3+6] = 8'(proto);
      d[l3+7] = 8'd64;
      for (int i = 0; i < 32; i++) d[l3+8+i] = 8'h20 + 8'(i);
      payload = l3 + 40;
    end

    for (int i = 0; i < 4; i++) d[payload+i] = 8'(number >> (24 - 8 * i));
    set_fcs(d);
    f.data          = d;
    f.length        = d.size();
    f.number        = number;
    f.template_name = "shape";
    return f;
  endfunction

  // Group 3 takes non-IP ticks and orders by EtherType and ICMP ticks by
  // protocol, and a far profile field demotes short non-IP ticks
  task automatic configure_shapes();
    logic [159:0] value = '0;
    logic [159:0] mask = '0;

    mask[111:96]  = '1;
    mask[121:120] = '1;
    value[111:96] = TYPE_TICK;
    env.set_rule(4, value, mask, int'(ROLE_TICK), SHAPE_GROUP, 3);
    value[111:96] = TYPE_ORDER;
    env.set_rule(5, value, mask, int'(ROLE_ORDER), SHAPE_GROUP, 3);
    value[111:96] = TYPE_FAR_FIELD;
    env.set_rule(6, value, mask, int'(ROLE_TICK), SHAPE_GROUP, 4);

    mask = '0;
    value = '0;
    mask[119:112] = '1;
    mask[121:120] = '1;
    value[119:112] = 8'd1;
    value[121:120] = 2'd1;
    env.set_rule(7, value, mask, int'(ROLE_TICK), SHAPE_GROUP, 3);

    env.set_field(3, 0, 0, 4, 64'hFFFF_FFFF);
    env.set_field(4, 0, 100, 8, '1);
    env.set_group(SHAPE_GROUP, 156, 1'b0);
    env.set_map(SHAPE_GROUP, 0, 1'b1);
    env.commit();
    env.wait_barrier();
  endtask

  task automatic scenario_shapes();
    realtime t0;
    env.bring_up();
    configure_shapes();
    env.clear_counters();

    t0 = $realtime + 200.0;
    for (int depth = 0; depth <= 2; depth++) begin
      realtime at = t0 + 4000.0 * depth;
      int      n_plain = env.next_number++;
      int      n_icmp = env.next_number++;

      // Non-IP tick and ICMP tick, each answered by a non-IP order
      env.send(0, shape_frame(depth, TYPE_TICK, 0, 0, 0, n_plain), at);
      env.send(3, shape_frame(depth, 16'h0800, 1, 1, 0, n_icmp), at);
      env.send(4, shape_frame(depth, TYPE_ORDER, 0, 0, 0, n_plain), at + 800.0);
      env.send(5, shape_frame(depth, TYPE_ORDER, 0, 0, 0, n_icmp), at + 900.0);
      env.send(6, shape_frame(depth, TYPE_ORDER, 0, 0, 0, 900000 + env.next_number++), at + 1000.0);

      // Demoted, ignored and L4-less shapes
      env.send(1, shape_frame(depth, TYPE_FAR_FIELD, 0, 0, 0, env.next_number++), at);
      env.send(2, shape_frame(depth, TYPE_OTHER, 0, 0, 0, 0), at);
      env.send(6, shape_frame(depth, 16'h0800, 1, 17, 1, 0), at + 100.0);
      env.send(7, shape_frame(depth, 16'h0800, 1, 47, 0, 0), at);
      env.send(7, shape_frame(depth, 16'h86DD, 2, 58, 0, 0), at + 200.0);
      env.send(2, shape_frame(depth, 16'h86DD, 2, 1, 0, env.next_number++), at + 300.0);
    end
    env.drain(6000);
    sb.check_all();
  endtask

  // IPv4 with options and no UDP or TCP header, at every tag depth. ICMP
  // ticks join group 1 through profile 1, so an order gives a sample only
  // when the payload offset was found behind the options.
  task automatic scenario_ip_options();
    string names[3] = '{"tick_icmp_opts", "tick_icmp_opts_vlan", "tick_icmp_opts_qinq"};
    logic [159:0] value = '0;
    logic [159:0] mask = '0;
    realtime t0;
    corr_counts_t c = '{default: 0};

    env.bring_up();
    mask[119:112]  = '1;
    mask[122:120]  = '1;
    value[119:112] = 8'd1;
    value[121:120] = 2'd1;
    env.set_rule(4, value, mask, int'(ROLE_TICK), 1, 1);
    env.commit();
    env.wait_barrier();
    env.clear_counters();

    // One order per tick, a bad tick in every four, a repeat in every six
    t0 = $realtime + 200.0;
    for (int i = 0; i < 18; i++) begin
      int      number = env.next_number++;
      realtime at = t0 + 1200.0 * i;
      err_e    err = (i % 4 == 3) ? ERR_FCS : ERR_NONE;
      env.send(i % 4, env.make_frame(names[i%3], number, err), at);
      env.send(4 + i % 4, env.make_frame("order_v4", number), at + 500.0);
      if (i % 6 == 5) env.send(4 + (i + 1) % 4, env.make_frame("order_v4", number), at + 900.0);
    end
    env.drain();
    sb.check_all();
    env.read_corr(c);
    $display("ip_options: SAMPLES %0d, UNMATCHED %0d, REPEATS %0d", c.samples, c.unmatched,
             c.repeats);
    if (c.samples == 0) env.fail("no sample from an ICMP tick with options");
  endtask

  // --------------------------------------------------------------------------
  // Sweep race, orders spread around the sweep cycle
  // --------------------------------------------------------------------------

  // The placement of the sweep race, with the four orders of each trial
  // aimed from four cycles before the sweep cycle to three after it. Every
  // order starts long after its tick's deadline, so the outcome is the same
  // at every offset: four unmatched orders, one expired tick, no sample.
  task automatic scenario_sweep_wide();
    sweep_races("sweep_wide", 16, 700000, 40000, 1);
  endtask

  // --------------------------------------------------------------------------
  // Sweep issue held by operations on its pair
  // --------------------------------------------------------------------------

  typedef struct {
    int      bank;
    int      bucket;
    realtime t;
    int      timer;
  } sweep_move_t;

  sweep_move_t sweep_moves [$];
  bit          sweep_watch;

  // Each move of a sweeper to its next pair, with the timer of its last cycle
  // on the old pair. Printed only, never checked.
  task automatic watch_sweeper();
    int bucket[4];
    int timer [4];
    @(posedge env.ctl.clk_core);
    #0.1ns;
    foreach (bucket[b]) begin
      bucket[b] = env.sweep_bucket[b];
      timer[b]  = env.sweep_timer[b];
    end
    while (sweep_watch) begin
      @(posedge env.ctl.clk_core);
      #0.1ns;
      foreach (bucket[b]) begin
        if (env.sweep_bucket[b] != bucket[b])
          sweep_moves.push_back('{b, bucket[b], $realtime, timer[b]});
        bucket[b] = env.sweep_bucket[b];
        timer[b]  = env.sweep_timer[b];
      end
    end
  endtask

  // A sweep is issued only when no insert, tick commit or retract on its
  // bucket pair is in the bank pipeline short of its write-back (P = 6 at the
  // reduced size). Each trial sends a holding tick of the same bank and left
  // bucket on port 4, whose insert at the descriptor and whose tick commit or
  // retract after the verdict can each hold the sweep. Their issue delays are
  // not specified, so the holding tick's descriptor is aimed at one of the 22
  // cycles before the sweep cycle, once with a good FCS and once with a bad
  // one. Three orders on the pair reach the intake 1, 2 and 3 cycles after
  // the sweep cycle, where the cover point sees whether the sweeper still
  // stands on the pair.
  //
  // Every order matches a live all-match tick sent 600 ns earlier and gives
  // one sample. The lone tick, never ordered, becomes reclaimable 2 to 3
  // units before the sweep cycle and must count as exactly one expired tick,
  // whichever operation frees it. A good holding tick expires at the next
  // visit of its pair, and a bad one is retracted.
  task automatic scenario_sweep_hold();
    int                  age = 16;
    int                  first_offset = -22;
    int                  last_offset = -1;
    int                  repeats = 2;
    int                  holder_port = 4;
    int                  good_holders = 0;
    int                  bad_holders = 0;
    real                 core_period = 2.0 * real'(CORE_HALF_FS) * 1.0e-6;
    realtime             latency                                          [NUM_PORTS_TB];
    realtime             snapshot = 0;
    race_t               races                                            [           $];
    gsb_frame            lone                                             [           $];
    gsb_frame            holders                                          [           $];
    int                  offsets                                          [           $];
    bit                  retracted                                        [           $];
    int                  lone_number                                      [int];
    int                  holder_number                                    [int];
    int                  held                                             [int];
    int                  desc_offsets                                     [int];
    realtime             round = 0;
    realtime             last_visit = 0;
    logic         [31:0] first_expired = '0;
    logic         [31:0] word = '0;
    corr_counts_t        c = '{default: 0};
    env.bring_up(age);
    env.clear_counters();
    round = real'(env.sweep_buckets * 64) * core_period;

    measure_order_latency("order_all_v4", "sweep_hold", latency);

    // Every offset once with a good holding tick and once with a bad one
    for (int k = 0; k < repeats; k++) begin
      for (int h = first_offset; h <= last_offset; h++) begin
        offsets.push_back(h);
        retracted.push_back(k % 2 == 1);
      end
    end

    // Lone and holding tick numbers, the first two seen in each bank and bucket
    for (int n = 0; n < 8000; n++) begin
      gsb_frame scout = env.make_frame("tick_all_v4", 850000 + n);
      int       slot;
      classify(env.active[env.generation], scout);
      slot = int'(scout.key[1:0]) * 65536 + int'(scout.key[2+:16]) % env.sweep_buckets;
      if (!lone_number.exists(slot)) lone_number[slot] = 850000 + n;
      else if (!holder_number.exists(slot)) holder_number[slot] = 850000 + n;
    end

    // Trial pairs from the sweep position, at least 300 ns apart
    @(posedge env.ctl.clk_core);
    #0.1ns;
    snapshot = $realtime - 0.1;
    for (int n = 0; n < 40000 && races.size() < offsets.size(); n++) begin
      race_t r = sweep_visit(env.make_frame("tick_all_v4", 800000 + n), 800000 + n, snapshot);
      if (!holder_number.exists(r.bank * 65536 + r.bucket)) continue;
      if (r.visit > snapshot + 7000.0 + round - 2000.0 || sweep_clash(r, races)) continue;
      races.push_back(r);
      if (r.visit > last_visit) last_visit = r.visit;
    end
    if (races.size() < offsets.size())
      env.fail($sformatf("only %0d of %0d sweep hold trials placed", races.size(), offsets.size()));

    // Lone tick, live tick, holding tick and three late orders
    sweep_moves.delete();
    sweep_watch = 1;
    fork
      watch_sweeper();
    join_none
    foreach (races[i]) begin
      real      d64 = $floor(env.u_at(races[i].visit) / 64.0) - real'(age) - 1.0 - 64.0 - 3.0;
      int       slot = races[i].bank * 65536 + races[i].bucket;
      gsb_frame single = env.make_frame("tick_all_v4", lone_number[slot]);
      err_e     err = retracted[i] ? ERR_FCS : ERR_NONE;
      gsb_frame holder = env.make_frame("tick_all_v4", holder_number[slot], err);
      env.send((i + 2) % 4, single, env.time_of_u(d64 * 64.0 + 30.0));
      lone.push_back(single);
      races[i].tick = env.make_frame("tick_all_v4", races[i].number);
      env.send(i % 4, races[i].tick, races[i].visit - 600.0);
      env.send(holder_port, holder,
               races[i].visit - latency[holder_port] + real'(offsets[i]) * core_period);
      holders.push_back(holder);
      if (retracted[i]) bad_holders++;
      else good_holders++;
      for (int p = 5; p < 8; p++)
      env.send(p, env.make_frame("order_all_v4", races[i].number),
               races[i].visit - latency[p] + real'(p - 4) * core_period);
    end
    env.wait_sent();

    // Every lone tick reclaimable before the first visit of its pair, and
    // every good holding tick before the second
    foreach (races[i]) begin
      real    u_tick = env.model_u_est(lone[i]);
      real    u_visit = env.u_at(races[i].visit);
      real    u_holder = env.model_u_est(holders[i]);
      longint reclaim = longint'($floor(u_tick / 64.0)) + age + 1 + GUARD_UNITS;
      if (real'(reclaim) * 64.0 > u_visit)
        env.fail($sformatf(
                 "sweep hold %0d: lone tick reclaimable at U %.1f, after the visit at %.1f",
                 i,
                 real'(reclaim) * 64.0,
                 u_visit
                 ));
      reclaim = longint'($floor(u_holder / 64.0)) + age + 1 + GUARD_UNITS;
      if (!retracted[i] && real'(reclaim) * 64.0 > env.u_at(races[i].visit + round - 1000.0))
        env.fail($sformatf(
                 "sweep hold %0d: holding tick reclaimable at U %.1f, after the next visit",
                 i,
                 real'(reclaim) * 64.0
                 ));
    end

    // Counted by the first visit of each pair, before any pair is swept again
    while ($realtime < last_visit + 200.0) @(posedge env.ctl.clk_core);
    env.bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_EXPIRED), first_expired);
    if ($realtime > snapshot + 7000.0 + round)
      env.fail("EXPIRED read after the second visit of a trial pair");
    if (int'(first_expired) != races.size())
      env.fail($sformatf(
               "EXPIRED %0d after the first visits, expected %0d", first_expired, races.size()));

    env.drain();
    repeat (env.sweep_buckets * 64 + 1000) @(posedge env.ctl.clk_core);
    sweep_watch = 0;

    // Where each holding tick's descriptor was taken, and where each sweeper
    // left its trial pair
    foreach (holders[i]) begin
      int timer = -1;
      int offset = 0;
      bit found = 0;
      foreach (env.mon.descs[d])
      if (!found && int'(env.mon.descs[d].d.port) == holder_port &&
            env.mon.descs[d].t > holders[i].arrival) begin
        offset = int'((env.mon.descs[d].t - races[i].visit) / core_period);
        found  = 1;
      end
      if (found) desc_offsets[offset] = desc_offsets.exists(offset) ? desc_offsets[offset] + 1 : 1;
      foreach (sweep_moves[m])
      if (timer < 0 && sweep_moves[m].bank == races[i].bank &&
            sweep_moves[m].bucket == races[i].bucket && sweep_moves[m].t > races[i].visit - 20.0)
        timer = sweep_moves[m].timer;
      held[timer] = held.exists(timer) ? held[timer] + 1 : 1;
    end
    for (int o = first_offset - 2; o <= 2; o++)
      if (desc_offsets.exists(o))
        $display("sweep_hold: %0d holding ticks taken at cycle %0d", desc_offsets[o], o);
    foreach (held[t]) $display("sweep_hold: %0d trials left the pair at timer %0d", held[t], t);

    sb.check_all();

    // The premise, from the model's own keys
    foreach (holders[i])
      if (int'(holders[i].key[1:0]) != races[i].bank ||
          int'(holders[i].key[2+:16]) % env.sweep_buckets != races[i].bucket)
        env.fail($sformatf("sweep hold %0d: holding tick outside the trial pair", i));

    env.read_corr(c);
    $display("sweep_hold: %0d trials, EXPIRED %0d, UNMATCHED %0d, SAMPLES %0d, RETRACTS %0d",
             races.size(), c.expired, c.unmatched, c.samples, c.retracts);
    if (c.samples != 3 * races.size())
      env.fail($sformatf("SAMPLES %0d, expected %0d", c.samples, 3 * races.size()));
    if (c.unmatched != 4) env.fail($sformatf("UNMATCHED %0d, expected 4", c.unmatched));
    if (c.expired != races.size() + good_holders || c.expired != model.exp_expired_max)
      env.fail($sformatf(
               "EXPIRED %0d, expected %0d (model %0d)",
               c.expired,
               races.size() + good_holders,
               model.exp_expired_max
               ));
    if (c.retracts != bad_holders)
      env.fail($sformatf("RETRACTS %0d, expected %0d", c.retracts, bad_holders));
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      int expected = (p == holder_port) ? bad_holders : 0;
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_FCS_ERRORS), word);
      if (int'(word) != expected)
        env.fail($sformatf("port %0d: FCS_ERRORS %0d, expected %0d", p, word, expected));
    end
  endtask

  task run(string name);
    case (name)
      "table_full": scenario_table_full();
      "shapes":     scenario_shapes();
      "ip_options": scenario_ip_options();
      "sweep_wide": scenario_sweep_wide();
      "sweep_hold": scenario_sweep_hold();
      default:      super.run(name);
    endcase
  endtask
endclass
