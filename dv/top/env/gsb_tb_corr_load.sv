// ============================================================================
// gsb_tb_corr_load.sv : age limit and one-key load scenarios
// ============================================================================

class gsb_corr_load_test extends gsb_backstep_test;

  localparam int LOAD_GROUP = 0;
  localparam int LOAD_AGE = 3000;
  localparam int LOAD_HIST = 0;
  localparam int LOAD_SHIFT = 11;
  localparam real LOAD_START_NS = 500.0;
  localparam real ROUND_GAP_NS = 1000.0;
  localparam real TICK_STAGGER_NS = 3.0;

  // A histogram bin is held to the latency of the model within the latency
  // tolerance of the scoreboard plus one unit of the sample
  localparam real BIN_SLACK_NS = 1.0 + 1.0 / 16.0;

  typedef struct {
    gsb_frame tick;
    gsb_frame order;
    int       group;
    int       gen;
  } load_pair_t;

  typedef gsb_frame frame_queue_t[$];

  load_pair_t   load_pairs[$];
  frame_queue_t load_ticks;

  function new(gsb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  function automatic void add_pair(gsb_frame tick, gsb_frame order, int group);
    load_pairs.push_back('{tick, order, group, env.generation});
  endfunction

  // Ticks of UDP port 30002 and orders of TCP port 9002 in one all-match
  // group, mapped to a linear histogram of 128 ns bins that spans 65 us
  task automatic load_bring_up(int group, int age);
    logic [ 31:0] config1 = '0;
    logic [159:0] mask = '0;
    logic [159:0] value = '0;
    env.reset_all();
    env.wait_ready();
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONFIG1), config1);
    env.sweep_buckets = int'(config1[31:16]);
    env.anchor_time();

    mask[95:80]    = '1;
    mask[119:112]  = '1;
    mask[122]      = 1'b1;
    value[122]     = 1'b1;
    value[119:112] = 8'd17;
    value[95:80]   = 16'd30002;
    env.set_rule(0, value, mask, int'(ROLE_TICK), group, 1);
    value[119:112] = 8'd6;
    value[95:80]   = 16'd9002;
    env.set_rule(1, value, mask, int'(ROLE_ORDER), group, 2);
    env.set_field(1, 0, 4, 4, 64'hFFFF_FFFF);
    env.set_field(2, 0, 2, 4, 64'hFFFF_FFFF);
    env.set_group(group, age, 1'b1);
    env.set_map(group, LOAD_HIST, 1'b1);
    env.set_hmap(LOAD_HIST, 1'b1, LOAD_SHIFT, 0);
    env.commit();
    env.wait_barrier();
    env.wait_locked();
    env.base_gen_of_run = env.generation;
  endtask

  // Frames of one key back to back at line rate (64 bytes, terminate and 11
  // idles) on every listed port, each port starting stagger ns after the one
  // listed before it
  function automatic frame_queue_t key_burst(string name, int number, int ports[$], int per_port,
                                             realtime at, real stagger = 0.0,
                                             err_e err = ERR_NONE);
    frame_queue_t sent;
    foreach (ports[i])
      for (int k = 0; k < per_port; k++) begin
        gsb_frame f = env.make_frame(name, number, err);
        env.send(ports[i], f, at + real'(i) * stagger);
        sent.push_back(f);
      end
    return sent;
  endfunction

  // One tick on port 0, then orders with its key on every listed port from
  // the same instant
  task automatic one_key_burst(int ports[$], int per_port);
    int           number = env.next_number++;
    realtime      t0 = $realtime + 300.0;
    gsb_frame     tick = env.make_frame("tick_all_v4", number);
    frame_queue_t orders;
    env.send(0, tick, t0);
    orders = key_burst("order_all_v4", number, ports, per_port, t0 + LOAD_START_NS);
    foreach (orders[i]) add_pair(tick, orders[i], LOAD_GROUP);
  endtask

  // A round of ticks of one key, started 1 us after the ports fall idle
  task automatic tick_round(int number, int ports[$], int per_port, real stagger = 0.0);
    env.wait_sent();
    load_ticks = {
      load_ticks,
      key_burst("tick_all_v4", number, ports, per_port, $realtime + ROUND_GAP_NS, stagger)
    };
  endtask

  // One order on port 4, 1 us after the last tick. It is paired with the
  // tick of earliest SOF, the copy that survives.
  task automatic tick_order(int number);
    gsb_frame order = env.make_frame("order_all_v4", number);
    gsb_frame first;
    env.wait_sent();
    env.send(4, order, $realtime + ROUND_GAP_NS);
    first = load_ticks[0];
    foreach (load_ticks[i])
      if (model.sof_u(load_ticks[i]) < model.sof_u(first)) first = load_ticks[i];
    add_pair(first, order, LOAD_GROUP);
  endtask

  // --------------------------------------------------------------------------
  // Checks at the ports
  // --------------------------------------------------------------------------

  // Correlator counters against the pairs sent: one sample per order, the
  // given duplicates and nothing else
  task automatic check_pair_counters(string label, int duplicates = 0);
    corr_counts_t c = '{default: 0};
    env.read_corr(c);
    $display(
        "%s: %0d orders sent, SAMPLES %0d, UNMATCHED %0d, REPEATS %0d, EXPIRED %0d, TABLE_FULL %0d, DUPLICATES %0d",
        label, load_pairs.size(), c.samples, c.unmatched, c.repeats, c.expired, c.table_full,
        c.duplicates);
    if (c.samples != longint'(load_pairs.size()))
      env.fail($sformatf("%s: SAMPLES %0d, %0d orders sent", label, c.samples, load_pairs.size()));
    if (c.unmatched != 0) env.fail($sformatf("%s: UNMATCHED %0d, expected 0", label, c.unmatched));
    if (c.repeats != 0) env.fail($sformatf("%s: REPEATS %0d, expected 0", label, c.repeats));
    if (c.expired != 0) env.fail($sformatf("%s: EXPIRED %0d, expected 0", label, c.expired));
    if (c.table_full != 0)
      env.fail($sformatf("%s: TABLE_FULL %0d, expected 0", label, c.table_full));
    if (c.duplicates != duplicates)
      env.fail($sformatf("%s: DUPLICATES %0d, expected %0d", label, c.duplicates, duplicates));
    if (c.retracts != 0) env.fail($sformatf("%s: RETRACTS %0d, expected 0", label, c.retracts));
  endtask

  // Frozen bank of every mapped histogram against the latencies of the model.
  // A latency near a bin edge may land in either bin, so each bin must hold
  // at least the samples certain to fall in it and at most those that may.
  task automatic check_pair_histograms(string label);
    int          certain [MAX_HISTS][512];
    int          possible[MAX_HISTS][512];
    int          count   [MAX_HISTS];
    real         lat_min [MAX_HISTS];
    real         lat_max [MAX_HISTS];
    logic [31:0] lo = '0;
    logic [31:0] hi = '0;
    logic [31:0] word = '0;
    longint      read_count = 0;
    longint      bin_count = 0;

    foreach (count[h]) begin
      count[h] = 0;
      for (int b = 0; b < 512; b++) begin
        certain[h][b]  = 0;
        possible[h][b] = 0;
      end
    end

    // Expected bins
    foreach (load_pairs[i]) begin
      load_pair_t p = load_pairs[i];
      map_t       m = env.active[p.gen].maps[p.group];
      hmap_t      hm;
      real        latency = model.sof_u(p.order) - model.sof_u(p.tick);
      int         low;
      int         high;
      if (!m.hist_en) continue;
      hm   = env.active[p.gen].hmaps[m.hist];
      low  = hist_bin(hm, int'($floor((latency - BIN_SLACK_NS) * 16.0)));
      high = hist_bin(hm, int'($ceil((latency + BIN_SLACK_NS) * 16.0)));
      if (low == high) certain[m.hist][low]++;
      for (int b = low; b <= high; b++) possible[m.hist][b]++;
      if (count[m.hist] == 0 || latency < lat_min[m.hist]) lat_min[m.hist] = latency;
      if (count[m.hist] == 0 || latency > lat_max[m.hist]) lat_max[m.hist] = latency;
      count[m.hist]++;
    end

    // Register read-back
    for (int h = 0; h < sb.hists_checked; h++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO(h)), lo);
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_HI(h)), hi);
      read_count = longint'({hi[15:0], lo});
      $display("%s: histogram %0d count %0d, %0d samples expected", label, h, read_count, count[h]);
      if (read_count != longint'(count[h]))
        env.fail($sformatf(
                 "%s: histogram %0d count %0d, %0d samples expected", label, h, read_count, count[h]
                 ));
      if (count[h] != 0) begin
        env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_MIN(h)), word);
        if (real'(word) / 16.0 < lat_min[h] - BIN_SLACK_NS ||
            real'(word) / 16.0 > lat_min[h] + BIN_SLACK_NS)
          env.fail($sformatf(
                   "%s: histogram %0d min %.3f ns, model %.3f ns",
                   label,
                   h,
                   real'(word) / 16.0,
                   lat_min[h]
                   ));
        env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_MAX(h)), word);
        if (real'(word) / 16.0 < lat_max[h] - BIN_SLACK_NS ||
            real'(word) / 16.0 > lat_max[h] + BIN_SLACK_NS)
          env.fail($sformatf(
                   "%s: histogram %0d max %.3f ns, model %.3f ns",
                   label,
                   h,
                   real'(word) / 16.0,
                   lat_max[h]
                   ));
      end
      for (int b = 0; b < 512; b++) begin
        env.bus.rd(reg_addr(GSB_HIST_BIN_LO(h, b), 0), lo);
        env.bus.rd(reg_addr(GSB_HIST_BIN_HI(h, b), 0), hi);
        bin_count = longint'({hi[15:0], lo});
        if (bin_count < longint'(certain[h][b]) || bin_count > longint'(possible[h][b]))
          env.fail($sformatf(
                   "%s: histogram %0d bin %0d holds %0d, model %0d to %0d",
                   label,
                   h,
                   b,
                   bin_count,
                   certain[h][b],
                   possible[h][b]
                   ));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------

  // Ticks at the largest age limits, each answered once 1.0, 1.3 or 1.6 us
  // later
  task automatic scenario_age_max();
    int      ages  [3] = '{32767, 32740, 32704};
    real     delays[3] = '{1000.0, 1300.0, 1600.0};
    realtime t0;
    load_pairs.delete();
    env.bring_up();
    start_counting();

    foreach (ages[a]) begin
      logic [31:0] active = '0;
      env.set_group(1, ages[a], 1'b0);
      env.set_group(2, ages[a], 1'b1);
      env.commit();
      env.wait_barrier();
      for (int g = 1; g <= 2; g++) begin
        env.bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP_ACTIVE(env.generation & 3, g)), active);
        if (int'(active[14:0]) != ages[a])
          env.fail($sformatf("group %0d: active AGE_LIMIT %0d, written %0d", g, active[14:0],
                             ages[a]));
      end

      // First-match and all-match pairs, 2.5 us apart
      t0 = $realtime + 300.0;
      foreach (delays[d])
        for (int g = 1; g <= 2; g++) begin
          int       number = env.next_number++;
          realtime  at = t0 + real'(2 * d + g - 1) * 2500.0;
          gsb_frame tick = env.make_frame((g == 1) ? "tick_v4" : "tick_all_v4", number);
          gsb_frame order = env.make_frame((g == 1) ? "order_v4" : "order_all_v4", number);
          env.send(0, tick, at);
          env.send(4, order, at + delays[d]);
          add_pair(tick, order, g);
          sb.expect_pair(order, tick);
        end
      env.wait_sent();
      repeat (500) @(posedge env.ctl.clk_core);
    end
    env.drain();

    foreach (load_pairs[i])
      $display(
          "age_max: AGE_LIMIT %0d group %0d, order %.1f ns after the tick, model latency %.3f ns",
          env.active[load_pairs[i].gen].groups[load_pairs[i].group].age, load_pairs[i].group,
          load_pairs[i].order.arrival - load_pairs[i].tick.arrival,
          model.sof_u(load_pairs[i].order) - model.sof_u(load_pairs[i].tick));
    sb.check_all();
    sb.check_directed();
    check_pair_counters("age_max");
    check_pair_histograms("age_max");
  endtask

  // Checks after the traffic of a load run has drained
  task automatic finish_load(string label, int duplicates = 0);
    env.wait_sent();
    env.drain(6000);
    sb.hists_checked = LOAD_HIST + 1;
    sb.check_all();
    check_ports(label);
    check_pair_counters(label, duplicates);
    check_pair_histograms(label);
  endtask

  // Orders of one key at line rate on the given ports, every one answered
  // by the same tick of an all-match group
  task automatic scenario_one_key(string label, int ports[$], int per_port);
    void'($value$plusargs("orders=%d", per_port));
    load_pairs.delete();
    load_bring_up(LOAD_GROUP, LOAD_AGE);
    start_counting();
    one_key_burst(ports, per_port);
    $display("%s: %0d orders of one key, %0d on each of %0d ports", label, per_port * ports.size(),
             per_port, ports.size());
    finish_load(label);
  endtask

  // Ticks of one key at line rate, every one after the first a copy of it,
  // then a single order of the key
  task automatic scenario_one_tick(string label);
    int number;
    int ports   [$];
    int per_port = (label == "one_tick_four") ? 500 : 2000;
    void'($value$plusargs("ticks=%d", per_port));
    load_pairs.delete();
    load_ticks.delete();
    load_bring_up(LOAD_GROUP, LOAD_AGE);
    start_counting();
    number = env.next_number++;

    if (label == "one_tick_four") begin
      ports = {0, 1, 2, 3};
      tick_round(number, ports, per_port, TICK_STAGGER_NS);
    end else begin
      ports = {0};
      tick_round(number, ports, per_port);
      ports = {1, 2};
      tick_round(number, ports, 64);
    end
    tick_order(number);

    $display("%s: %0d ticks of one key, DUPLICATES %0d expected", label, load_ticks.size(),
             load_ticks.size() - 1);
    finish_load(label, load_ticks.size() - 1);
  endtask

  task run(string name);
    int ports[$];
    case (name)
      "age_max": scenario_age_max();
      "one_key_rate": begin
        ports = {1};
        scenario_one_key(name, ports, 2000);
      end
      "one_key_ports": begin
        ports = {1, 2};
        scenario_one_key(name, ports, 64);
      end
      "one_key_four": begin
        ports = {4, 5, 6, 7};
        scenario_one_key(name, ports, 64);
      end
      "one_tick_rate", "one_tick_four": scenario_one_tick(name);
      default: super.run(name);
    endcase
  endtask
endclass
