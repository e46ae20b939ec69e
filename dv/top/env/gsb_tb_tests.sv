// ============================================================================
// gsb_tb_tests.sv : top-level traffic patterns and scenarios
// ============================================================================

class gsb_top_test;
  gsb_env        env;
  gsb_model      model;
  gsb_scoreboard sb;

  function new(gsb_env env);
    this.env = env;
    model    = new(env);
    sb       = new(env, model);
  endfunction

  // --------------------------------------------------------------------------
  // Traffic patterns
  // --------------------------------------------------------------------------

  string tick_names [$] = '{"tick_v4", "tick_v4_vlan", "tick_v4_qinq", "tick_v6", "tick_v6_long"};
  string order_names[$] = '{"order_v4", "order_v4_vlan", "order_v4_opts", "order_v6"};

  // A feed tick with its A and B copies, orders for it on the order ports
  typedef struct {
    int      number;
    int      group;
    realtime when;
  } issued_t;
  issued_t issued[$];

  task automatic mixed_traffic(int pairs, realtime spacing, bit group2_only = 0);
    realtime t0 = $realtime + 200.0;
    for (int i = 0; i < pairs; i++) begin
      int group = (group2_only || $urandom_range(0, 2) == 0) ? 2 : 1;
      int number = env.next_number++;
      realtime at = t0 + i * spacing;
      int a_port = (group == 1) ? 0 : 2;
      string tname = (group == 1) ? tick_names[$urandom_range(
          0, tick_names.size()-1
      )] : (($urandom_range(
          0, 1
      ) == 0) ? "tick_all_v4" : "tick_all_v6");
      err_e a_err = ($urandom_range(0, 9) == 0) ? ERR_FCS : ERR_NONE;
      err_e b_err = ($urandom_range(0, 9) == 0) ? ERR_FCS : ERR_NONE;
      realtime b_delay = real'($urandom_range(40, 200));
      int orders = $urandom_range(0, 3);
      if ($urandom_range(0, 15) == 0) a_err = ERR_CODE;
      if ($urandom_range(0, 15) == 0) b_err = ERR_RUNT;
      if (b_err == ERR_RUNT && tname != "tick_v4" && tname != "tick_all_v4") b_err = ERR_FCS;
      env.send(a_port, env.make_frame(tname, number, a_err), at);
      env.send(a_port + 1, env.make_frame(tname, number, b_err), at + b_delay);
      for (int k = 0; k < orders; k++) begin
        int oport = group2_only ? 5 + $urandom_range(0, 2) : 4 + $urandom_range(0, 3);
        string oname = (group == 1) ? order_names[$urandom_range(
            0, order_names.size()-1
        )] : (($urandom_range(
            0, 1
        ) == 0) ? "order_all_v4" : "order_all_v6");
        err_e oerr = ($urandom_range(0, 11) == 0) ? ERR_FCS : ERR_NONE;
        realtime odelay = b_delay + 300.0 + real'($urandom_range(0, 2500));
        env.send(oport, env.make_frame(oname, number, oerr), at + odelay);
      end
      if ($urandom_range(0, 5) == 0)
        env.send(5 + $urandom_range(0, 2), env.make_frame("order_v4", env.next_number + 50000),
                 at + 100.0);
      if ($urandom_range(0, 7) == 0 && !group2_only)
        env.send($urandom_range(0, 7), env.make_frame(
                 ($urandom_range(0, 1) == 0) ? "other_arp" : "other_udp", 0), at + 20.0);
    end
  endtask

  // Line rate on every port: 64-byte ticks on 0 to 3 (A and B copies of
  // two feeds), 64-byte orders on 4 to 7 for ticks at least 300 ns old
  task automatic line_rate(realtime duration, int order_miss_pct = 10);
    realtime t0 = $realtime + 100.0;
    realtime frame_ns = 84.0 * 0.32;
    int      count = int'(duration / frame_ns);
    int      numbers                           [4][$];
    bit      distinct = 0;
    void'($value$plusargs("distinct=%d", distinct));
    for (int f = 0; f < 4; f++) numbers[f].delete();

    // Feeds 0 and 1 (first-match) and 2 and 3 (all-match) carry A and B
    // copies of one tick stream, or four streams of their own with +distinct=1
    for (int i = 0; i < count; i++) begin
      for (int f = 0; f < 4; f++) begin
        if (f % 2 == 0 || distinct) numbers[f].push_back(env.next_number++);
        else numbers[f].push_back(numbers[f-1][i]);
      end
      env.send(0, env.make_frame("tick_v4", numbers[0][i]), t0);
      env.send(1, env.make_frame("tick_v4", numbers[1][i]), t0 + 120.0);
      env.send(2, env.make_frame("tick_all_v4", numbers[2][i]), t0);
      env.send(3, env.make_frame("tick_all_v4", numbers[3][i]), t0 + 60.0);
    end

    // Orders answer a tick 1 to 40 frames back, from either feed of their policy
    for (int p = 4; p < 8; p++) begin
      for (int i = 0; i < count; i++) begin
        realtime at = t0 + 400.0 + i * frame_ns;
        int      back = $urandom_range(1, 40);
        int      index = i - back;
        bit      all = (p >= 6);
        int      feed = (all ? 2 : 0) + (distinct ? $urandom_range(0, 1) : 0);
        int      number = 0;
        if (index < 0 || $urandom_range(0, 99) < order_miss_pct)
          number = 900000 + env.next_number++;
        else number = numbers[feed][index];
        env.send(p, env.make_frame(all ? "order_all_v4" : "order_v4", number), at);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------

  task automatic scenario_basic();
    env.bring_up();
    env.clear_counters();
    mixed_traffic(120, 400.0);
    env.drain();
    sb.check_all();
  endtask

  // Worst case: line rate on all eight ports for longer than the age limit
  task automatic scenario_worst();
    logic         [31:0] v = '0;
    logic         [63:0] ops                [4];
    logic         [63:0] cycles = '0;
    int                  peak               [4];
    corr_counts_t        c = '{default: 0};
    logic         [63:0] ops0               [4];
    logic         [63:0] cycles0 = '0;
    int                  age = 156;
    int                  traffic_ns = 14000;
    void'($value$plusargs("age=%d", age));
    void'($value$plusargs("traffic_ns=%d", traffic_ns));
    env.bring_up(age);
    env.clear_counters();
    line_rate(real'(traffic_ns));
    repeat (400) @(posedge env.ctl.clk_core);
    env.bus.rd64(reg_addr(GSB_BLK_CORR, GSB_CORR_CYCLES_LO), cycles0);
    for (int b = 0; b < 4; b++)
      env.bus.rd64(reg_addr(GSB_BLK_CORR, GSB_CORR_BANK_OPS_LO(b)), ops0[b]);
    env.wait_sent();
    env.bus.rd64(reg_addr(GSB_BLK_CORR, GSB_CORR_CYCLES_LO), cycles);
    for (int b = 0; b < 4; b++)
      env.bus.rd64(reg_addr(GSB_BLK_CORR, GSB_CORR_BANK_OPS_LO(b)), ops[b]);
    cycles -= cycles0;
    for (int b = 0; b < 4; b++) ops[b] -= ops0[b];
    env.drain(6000);
    for (int b = 0; b < 4; b++) begin
      env.bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_STASH_PEAK(b)), v);
      peak[b] = int'(GSB_CORR_STASH_PEAK_VALUE(v));
      if (peak[b] != 0) env.cov.sample_corr(CORR_STASH, 0);
    end
    sb.check_all();
    env.read_corr(c);
    begin
      logic [31:0] port_overruns = '0;
      int          total_overruns = 0;
      for (int p = 0; p < env.num_ports; p++) begin
        env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_INGRESS_OVERRUNS), port_overruns);
        total_overruns += port_overruns;
      end
      if (total_overruns != 0)
        env.fail($sformatf("%0d ingress overruns at line rate", total_overruns));
      $display(
          "worst case: %0d frames in %.1f us, %0d samples, table full %0d, ingress overruns %0d",
          env.frames.size(), real'(traffic_ns) / 1000.0, env.mon.samples.size(), c.table_full,
          total_overruns);
    end
    begin
      bit distinct = 0;
      int per_feed;
      void'($value$plusargs("distinct=%d", distinct));
      per_feed = int'(real'(age) * 64.0 / (84.0 * 0.32));
      if (per_feed > int'(real'(traffic_ns) / (84.0 * 0.32)))
        per_feed = int'(real'(traffic_ns) / (84.0 * 0.32));
      $display("distinct ticks within one age limit (stimulus): %0d", per_feed * (distinct ? 4 : 2));
    end
    $display("stash peak per bank: %0d %0d %0d %0d", peak[0], peak[1], peak[2], peak[3]);
    for (int b = 0; b < 4; b++)
      $display(
          "bank %0d utilization %.3f (%0d operations in %0d cycles)",
          b,
          real'(ops[b]) / real'(cycles),
          ops[b],
          cycles
      );
  endtask

  // Commits under full load, one and back to back, and shadow writes at once
  task automatic scenario_commit(bit back_to_back);
    logic    [31:0] v = '0;
    logic    [31:0] latency = '0;
    logic    [31:0] latency_max = '0;
    realtime        t_start = 0;
    env.bring_up(156);
    env.clear_counters();
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONTROL), GSB_CTRL_CONTROL_CLEAR);
    line_rate(9000.0);
    t_start = $realtime;
    repeat (1500) @(posedge env.ctl.clk_core);

    // Single commit, then a shadow write right after its response
    env.commit();
    env.set_group(1, 200, 1'b0);
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY), latency);
    repeat (600) @(posedge env.ctl.clk_core);

    if (back_to_back) begin
      // Two commits back to back
      env.commit();
      env.commit();
      repeat (600) @(posedge env.ctl.clk_core);

      // Three back to back
      env.commit();
      env.commit();
      env.commit();
      env.set_hmap(0, 1'b0, 4, 16);
      repeat (400) @(posedge env.ctl.clk_core);
    end else begin
      env.commit();
      repeat (600) @(posedge env.ctl.clk_core);
    end
    env.drain(6000);

    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY_MAX), latency_max);
    $display("commit latency: last %0d, largest %0d core cycles (limit 64)", latency, latency_max);
    if (latency_max[15:0] > 64)
      env.fail($sformatf("commit latency %0d cycles over 64", latency_max[15:0]));

    // The age limit written after the first commit is in no slot before
    // the second commit
    for (int n = 0; n < 4; n++) begin
      int gen_in_slot = -1;
      for (int g = env.generation; g > env.generation - 4; g--) if ((g & 3) == n) gen_in_slot = g;
      env.bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP_ACTIVE(n, 1)), v);
      if (gen_in_slot >= 0 && int'(v[14:0]) != env.active[gen_in_slot].groups[1].age)
        env.fail($sformatf(
                 "slot %0d (generation %0d): group 1 age %0d, expected %0d",
                 n,
                 gen_in_slot,
                 v[14:0],
                 env.active[gen_in_slot].groups[1].age
                 ));
    end
    sb.check_all();
    sb.measure_boundaries();
  endtask

  // --------------------------------------------------------------------------
  // More scenarios
  // --------------------------------------------------------------------------

  // Orders around the deadline and around the reclaim of their ticks
  task automatic scenario_expiry();
    real          u_now = 0;
    real          w_now = 0;
    int           age = 156;
    gsb_frame     ticks             [$];
    corr_counts_t c = '{default: 0};
    env.bring_up(age);
    env.clear_counters();
    env.snapshot_time(u_now, w_now);
    for (int i = 0; i < 40; i++) begin
      gsb_frame t = env.make_frame((i % 2 == 0) ? "tick_v4" : "tick_all_v4", env.next_number++);
      env.send((i % 2 == 0) ? 0 : 2, t, $realtime + 300.0 + i * 150.0);
      ticks.push_back(t);
    end
    env.wait_sent();
    foreach (ticks[i]) begin
      gsb_frame t = ticks[i];
      real      u_tick = env.model_u_est(t);
      real      u_expire = real'((longint'($floor(u_tick / 64.0)) + age + 1)) * 64.0;
      real      delta = 0;
      gsb_frame o = null;
      if (i < 24) delta = -48.0 + real'(i) * 4.0;
      else delta = 4096.0 - 32.0 + real'(i - 24) * 4.0;
      o = env.make_frame((t.template_name == "tick_v4") ? "order_v4" : "order_all_v4", t.number);
      env.send(4 + (i % 4), o, env.time_of_u(u_expire + delta));
    end
    env.wait_sent();
    env.drain();
    // Let the sweeper visit every bucket once
    repeat (20000) @(posedge env.ctl.clk_core);
    sb.check_all();
    env.read_corr(c);
    $display("expiry: EXPIRED %0d, unmatched clusters %0d", c.expired, model.exp_expired_max);
    if (c.expired != model.exp_expired_max)
      env.fail("EXPIRED differs from the model's unmatched ticks");
  endtask

  // A same-bin burst on all eight ports with a command swap inside it
  task automatic scenario_swap();
    gsb_frame ticks    [$];
    realtime  t0 = 0;
    int       half = 0;
    env.bring_up();
    env.set_hmap(1, 1'b1, 14, 0);
    env.commit();
    env.wait_barrier();
    env.base_gen_of_run = env.generation;
    env.clear_counters();
    // The burst must meet an idle scanner, or the command swap waits past it
    begin
      logic [31:0] hist_status;
      logic [31:0] router_status;
      for (int i = 0; i < 3000; i++) begin
        env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), hist_status);
        env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_STATUS), router_status);
        if (!hist_status[3] && !router_status[2] && !router_status[1]) break;
        repeat (50) @(posedge env.ctl.clk_core);
      end
      repeat (100) @(posedge env.ctl.clk_core);
    end
    t0 = $realtime + 200.0;
    for (int p = 0; p < NUM_PORTS_TB; p++)
      for (int i = 0; i < 24; i++) begin
        gsb_frame t = env.make_frame("tick_all_v4", env.next_number++);
        env.send(p, t, t0);
        ticks.push_back(t);
      end
    for (int p = 0; p < NUM_PORTS_TB; p++)
      for (int i = 0; i < 24; i++)
        env.send(p, env.make_frame("order_all_v4", ticks[p*24+i].number), t0 + 1000.0);
    half = NUM_PORTS_TB * 12;
    while (env.mon.samples.size() < half) @(posedge env.ctl.clk_core);
    env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL), GSB_ROUTER_CONTROL_SWAP);
    env.drain();
    sb.check_hist_stream();
    // The swap tokens must land inside the burst, between same-bin samples
    begin
      int ahead = 0;
      int behind = 0;
      int token = -1;
      foreach (env.mon.hist_reqs[i])
      if (env.mon.hist_reqs[i].h.kind == HIST_FREEZE && env.mon.hist_reqs[i].t > env.mon.samples[0].t && token < 0)
        token = i;
      foreach (env.mon.hist_reqs[i])
      if (env.mon.hist_reqs[i].h.kind == HIST_SAMPLE && env.mon.hist_reqs[i].h.hist == 1) begin
        if (token >= 0 && i < token) ahead++;
        else if (token >= 0) behind++;
      end
      $display("swap inside the burst: %0d samples before the freeze, %0d after", ahead, behind);
      if (token >= 0 && ahead != 0 && behind != 0) env.cov.sample_swap_split();
      if (token < 0 || ahead == 0 || behind == 0)
        env.fail("command swap did not land inside the same-bin burst");
      else begin
        realtime gap_ahead = env.mon.hist_reqs[token].t - env.mon.hist_reqs[token-1].t;
        realtime gap_behind = 1.0e9;
        for (int i = token + 1; i < env.mon.hist_reqs.size(); i++)
        if (env.mon.hist_reqs[i].h.kind == HIST_SAMPLE) begin
          gap_behind = env.mon.hist_reqs[i].t - env.mon.hist_reqs[token].t;
          break;
        end
        $display("freeze %.0f core cycles after the last sample and %.0f before the next",
                 gap_ahead / CORE_PERIOD, gap_behind / CORE_PERIOD);
        if (gap_ahead > 16 * CORE_PERIOD || gap_behind > 16 * CORE_PERIOD)
          env.fail("no same-bin sample within 16 cycles of the freeze");
      end
    end
    begin
      logic [31:0] status = '0;
      for (int i = 0; i < 3000; i++) begin
        env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
        if (status[1] && status[5] && !status[3]) break;
        repeat (50) @(posedge env.ctl.clk_core);
      end
      sb.check_frozen(1);
    end
    sb.check_all();
  endtask

  // Steps while ticks are in flight, and a backward step right after a commit
  task automatic scenario_step();
    real           u_now = 0;
    real           w_now = 0;
    real           offset = 0.0;
    logic   [31:0] latency = '0;
    logic   [31:0] v = '0;
    longint        delta = 0;
    env.bring_up();
    env.clear_counters();
    mixed_traffic(70, 400.0);
    repeat (3000) @(posedge env.ctl.clk_core);
    for (int k = 0; k < 2; k++) begin
      real w_step = 0;
      delta = (k == 0) ? 64'sd1000000 : -64'sd500000;
      env.snapshot_time(u_now, w_now);
      w_step = $floor(w_now) + 3000.0;
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_FRAC), 32'h0);
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_LO), delta[31:0]);
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_HI), delta[63:32]);
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_TIME_LO), 32'(longint'(w_step)));
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_TIME_HI), 32'(longint'(w_step) >> 32));
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_ARM), GSB_TIME_ARM);
      env.steps.push_back('{w_step - offset, (env.base_epoch + k + 1) & 3});
      offset += real'(delta);
      repeat (2500) @(posedge env.ctl.clk_core);
    end

    // Backward step armed to land just after a commit's T_c
    env.snapshot_time(u_now, w_now);
    delta = -64'sd200000;
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_FRAC), 32'h0);
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_LO), delta[31:0]);
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_HI), delta[63:32]);
    begin
      real w_step = $floor(w_now) + 400.0;
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_TIME_LO), 32'(longint'(w_step)));
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_TIME_HI), 32'(longint'(w_step) >> 32));
      env.commit();
      env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_ARM), GSB_TIME_ARM);
      env.steps.push_back('{w_step - offset, (env.base_epoch + 3) & 3});
      offset += real'(delta);
    end
    env.set_group(2, 180, 1'b1);
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY), latency);
    $display("commit latency with a backward step after T_c: %0d core cycles", latency[15:0]);
    if (latency[15:0] > 64) env.fail("commit latency over 64 cycles with a backward step");
    env.wait_barrier();
    env.drain();
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_STATUS), v);
    if (v[3:2] != 2'((env.base_epoch + 3) & 3))
      env.fail($sformatf("epoch %0d after three steps", v[3:2]));
    begin
      longint expected[4] = '{0, 1000000, 500000, 300000};
      for (int e = 1; e < 4; e++) begin
        logic [31:0] lo;
        logic [31:0] hi;
        env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_OFFSET_LO(e)), lo);
        env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_OFFSET_HI(e)), hi);
        if (longint'({hi, lo}) != expected[e])
          env.fail($sformatf(
                   "OFFSET[%0d] = %0d ns, expected %0d", e, longint'({hi, lo}), expected[e]));
      end
    end
    sb.check_all();
    sb.measure_boundaries();
  endtask

  realtime  release_at [NUM_PORTS_TB];
  gsb_frame first_after[NUM_PORTS_TB];

  // Reset each port alone in mid-traffic, with an access right after
  task automatic scenario_port_reset();
    logic [31:0] v = '0;
    logic [ 1:0] resp = '0;
    env.bring_up();
    env.clear_counters();
    mixed_traffic(20 * NUM_PORTS_TB + 20, 300.0);
    repeat (1200) @(posedge env.ctl.clk_core);
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      realtime  start = 0;
      realtime  stop = 0;
      gsb_frame first = null;
      // Reset in the middle of a frame where the port has one
      for (int i = 0; i < 400 && !env.pcs[p].in_frame(); i++) @(posedge env.pcs[p].vif.clk);
      repeat (10) @(posedge env.pcs[p].vif.clk);
      start = $realtime;
      env.ctl.rst_port_n[p] = 1'b0;
      env.cov.sample_reset(p);
      repeat (100) @(posedge env.pcs[p].vif.clk);
      env.pcs[p].hold = 1;
      repeat (50) @(posedge env.pcs[p].vif.clk);
      // A start character in the first cycle after the reset ends
      first = env.make_frame("order_v4", 800000 + p);
      first.port = p;
      first.gap = 12;
      first.arrival = 1.0;
      env.pcs[p].queue.push_front(first);
      env.frames.push_back(first);
      env.ctl.rst_port_n[p] = 1'b1;
      env.pcs[p].hold = 0;
      release_at[p] = $realtime;
      first_after[p] = first;
      @(posedge env.ctl.clk_core);
      env.bus.read(reg_addr(GSB_PORT_BASE(p), GSB_PORT_STATUS), v, resp);
      if (resp != RESP_OKAY)
        env.fail($sformatf("port %0d STATUS right after its reset: response %0d", p, resp));
      repeat (1500) @(posedge env.ctl.clk_core);
      stop = $realtime;
      env.reset_windows.push_back('{p, start, stop});
    end
    env.drain(8000);
    env.wait_locked();
    sb.check_all();
    foreach (env.mon.descs[d])
      if (real'(env.mon.descs[d].d.ts.u) / 65536.0 < 1000.0)
        env.fail($sformatf(
                 "port %0d: frame accepted before SYNC (descriptor tag %0d, SOF U %.3f ns)",
                 env.mon.descs[d].d.port,
                 env.mon.descs[d].d.tag,
                 real'(env.mon.descs[d].d.ts.u) / 65536.0
                 ));
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      gsb_frame f = first_after[p];
      $display("port %0d: frame in the first cycles after reset started %.2f ns after the release",
               p, f.sof_edge - release_at[p]);
      if (f.sof_edge - release_at[p] < 3.0 * env.port_period[p] && f.desc_seen)
        env.fail($sformatf("port %0d: frame starting right after its reset was not ignored", p));
    end
    begin
      corr_counts_t c = '{default: 0};
      env.read_corr(c);
      if (c.stale != 0) env.fail("stale PENDING entries after port resets");
    end
  endtask

  // Port reset in the middle of a long tick that an order already waits on
  task automatic scenario_flush();
    gsb_frame a = null;
    gsb_frame b = null;
    gsb_frame o = null;
    realtime  t0 = 0;
    env.bring_up();
    env.clear_counters();
    mixed_traffic(30, 400.0, 1'b1);
    repeat (2000) @(posedge env.ctl.clk_core);
    t0 = $realtime + 200.0;
    a  = env.make_frame("tick_v4_long", 700001);
    b  = env.make_frame("tick_v4", 700001);
    o  = env.make_frame("order_v4", 700001);
    env.send(0, a, t0);
    env.send(1, b, t0 + 60.0);
    env.send(4, o, t0 + 380.0);
    sb.expect_pair(o, b);
    while (!o.sent || $realtime < o.sof_edge + 60.0) @(posedge env.ctl.clk_core);
    if ($realtime > a.sof_edge + 450.0) env.fail("flush: long tick ended before the port reset");
    env.ctl.rst_port_n[0] = 1'b0;
    env.reset_windows.push_back('{0, t0 - 100.0, t0 + 3000.0});
    repeat (100) @(posedge env.pcs[0].vif.clk);
    env.ctl.rst_port_n[0] = 1'b1;
    env.drain(6000);
    env.wait_locked();
    sb.check_all();
    sb.check_directed();
  endtask

  // Core reset alone in mid-traffic, with a read in the first cycle after it
  task automatic scenario_core_reset();
    logic     [31:0] v = '0;
    logic     [ 1:0] resp = '0;
    gsb_frame        first;
    realtime         release_time;
    env.bring_up();
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_SCRATCH), 32'h5A5A_0001);
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_SCRATCH), v);
    if (v != 32'h5A5A_0001) env.fail($sformatf("SCRATCH reads 0x%08h before the core reset", v));
    mixed_traffic(40, 400.0);
    repeat (4000) @(posedge env.ctl.clk_core);
    env.pcs[4].hold = 1;
    env.ctl.rst_core_n = 1'b0;
    env.cov.sample_reset(8);
    repeat (60) @(posedge env.ctl.clk_core);

    // A register read and a start character right after the release
    first = env.make_frame("order_v4", 800100);
    first.port = 4;
    first.arrival = 1.0;
    fork
      begin
        env.ctl.rst_core_n = 1'b1;
        release_time = $realtime;
        env.pcs[4].queue.push_front(first);
        env.pcs[4].hold = 0;
        while (!first.sent) @(posedge env.pcs[4].vif.clk);
        env.pcs[4].hold = 1;
      end
      begin
        env.bus.read(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_ID), v, resp);
      end
    join
    if (resp != RESP_OKAY || v != GSB_CTRL_ID_VALUE)
      env.fail($sformatf("ID read right after the core reset: 0x%08h response %0d", v, resp));

    // Counters and settings back at their reset values
    begin
      corr_counts_t c = '{default: 0};
      logic [19:0] reset_regs[$] = '{
          reg_addr(GSB_BLK_CONTROL, GSB_CTRL_GENERATION),
          reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_COUNT),
          reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY_MAX),
          reg_addr(GSB_BLK_CONTROL, GSB_CTRL_SCRATCH),
          reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP(1)),
          reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP(2)),
          reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP_ACTIVE(0, 1)),
          reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP_ACTIVE(1, 1)),
          reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP_ACTIVE(2, 2)),
          reg_addr(GSB_BLK_CORR, GSB_CORR_GROUP_ACTIVE(3, 2))
      };
      foreach (reset_regs[i]) begin
        env.bus.read(reset_regs[i], v, resp);
        if (resp != RESP_OKAY || v != 0)
          env.fail(
              $sformatf(
              "register 0x%05h after the core reset: 0x%08h response %0d", reset_regs[i], v, resp));
      end
      env.read_corr(c);
      if (c.unmatched != 0 || c.expired != 0 || c.duplicates != 0 || c.retracts != 0 ||
          c.repeats != 0 || c.samples != 0 || c.table_full != 0 || c.stale != 0)
        env.fail("correlator counters not at zero after the core reset");
    end
    $display("core reset: frame started %.2f ns after the release", first.sof_edge - release_time);
    repeat (300) @(posedge env.ctl.clk_core);
    foreach (env.mon.descs[d])
      if (env.mon.descs[d].d.port == 4 && env.mon.descs[d].t >= release_time)
        env.fail("port 4: a frame started right after the core reset was classified");
    env.pcs[4].hold = 0;
    env.wait_sent();
    repeat (200) @(posedge env.ctl.clk_core);

    // Start again from the reset state
    env.mon.monitor_on = 0;
    env.frames.delete();
    env.mon.descs.delete();
    env.mon.verdicts.delete();
    env.mon.samples.delete();
    env.mon.hist_reqs.delete();
    env.mon.commits.delete();
    env.gen_windows.delete();
    env.commit_writes.delete();
    env.shadow = new();
    env.active[0] = new();
    env.generation = 0;
    env.mon.monitor_on = 1;
    env.pps_captures = 0;
    env.wait_ready();
    env.anchor_time();
    env.configure();
    env.wait_locked();
    env.base_gen_of_run = env.generation;
    env.clear_counters();
    mixed_traffic(60, 400.0);
    env.drain();
    sb.check_all();
  endtask

  // A commit while an order port is in reset
  task automatic scenario_commit_reset();
    realtime start = 0;
    env.bring_up();
    env.clear_counters();
    mixed_traffic(60, 300.0);
    repeat (3000) @(posedge env.ctl.clk_core);
    start = $realtime;
    env.ctl.rst_port_n[5] = 1'b0;
    repeat (100) @(posedge env.ctl.clk_core);
    env.set_group(1, 170, 1'b0);
    env.commit();
    repeat (300) @(posedge env.ctl.clk_core);
    env.ctl.rst_port_n[5] = 1'b1;
    env.wait_barrier();
    // A port reset released in the middle of a barrier
    env.ctl.rst_port_n[6] = 1'b0;
    env.commit();
    repeat (20) @(posedge env.ctl.clk_core);
    env.ctl.rst_port_n[6] = 1'b1;
    env.wait_barrier();
    repeat (1500) @(posedge env.ctl.clk_core);
    env.reset_windows.push_back('{5, start, $realtime});
    env.reset_windows.push_back('{6, start, $realtime});
    env.drain(6000);
    sb.check_all();
    sb.measure_boundaries();
  endtask

  // Commits around a port release, before the port has its SYNC
  task automatic scenario_release_commit();
    int      p = 0;
    realtime start = 0;
    env.bring_up();
    env.clear_counters();
    mixed_traffic(80, 300.0);
    repeat (2000) @(posedge env.ctl.clk_core);

    // One commit swept across the first core cycles after the release, so
    // that one of them lands between the end of the reset and the SYNC
    for (int offset = -8; offset <= 15; offset++) begin
      p = 4 + ((offset + 8) % 4);
      start = $realtime;
      env.ctl.rst_port_n[p] = 1'b0;
      repeat (100) @(posedge env.pcs[p].vif.clk);
      fork
        begin
          repeat (8) @(posedge env.ctl.clk_core);
          env.ctl.rst_port_n[p] = 1'b1;
        end
        begin
          repeat (8 + offset) @(posedge env.ctl.clk_core);
          env.commit();
        end
      join
      env.wait_barrier();
      repeat (200) @(posedge env.ctl.clk_core);
      env.reset_windows.push_back('{p, start, $realtime});
      if (env.errors != 0) break;
    end

    // A commit issued during the reset keeps its barrier pending past the
    // release, which holds the SYNC back while a second commit arrives
    for (int delay = 0; delay <= 32 && env.errors == 0; delay += 4) begin
      p = 4 + ((delay / 4) % 4);
      start = $realtime;
      env.ctl.rst_port_n[p] = 1'b0;
      repeat (100) @(posedge env.pcs[p].vif.clk);
      env.commit();
      env.ctl.rst_port_n[p] = 1'b1;
      repeat (delay) @(posedge env.ctl.clk_core);
      env.commit();
      env.wait_barrier();
      repeat (200) @(posedge env.ctl.clk_core);
      env.reset_windows.push_back('{p, start, $realtime});
    end

    env.drain(6000);
    env.wait_locked();
    sb.check_all();
    sb.measure_boundaries();
  endtask

  // Restart generation, waiting on a retracted copy, and a
  // fresh tick after an expired one
  task automatic scenario_review();
    gsb_frame t = null;
    gsb_frame t2 = null;
    gsb_frame o = null;
    realtime  t0 = 0;
    int       age = 156;
    env.bring_up(age);
    env.clear_counters();

    // Bad long copy A, good short copy B, order between B and the end of A
    t0 = $realtime + 200.0;
    t  = env.make_frame("tick_v4_long", 600001, ERR_FCS);
    t2 = env.make_frame("tick_v4", 600001);
    o  = env.make_frame("order_v4", 600001);
    env.send(0, t, t0);
    env.send(1, t2, t0 + 100.0);
    env.send(4, o, t0 + 420.0);
    sb.expect_pair(o, t2);

    // Expired tick still in the table, fresh tick of the same key
    t = env.make_frame("tick_v4", 600002);
    env.send(0, t, t0 + 1000.0);
    t2 = env.make_frame("tick_v4", 600002);
    env.send(1, t2, t0 + 1000.0 + real'(age) * 64.0 + 700.0);
    o = env.make_frame("order_v4", 600002);
    env.send(5, o, t0 + 1000.0 + real'(age) * 64.0 + 1500.0);
    sb.expect_pair(o, t2);

    // Ticks of the old generation are not matched after a restart
    t = env.make_frame("tick_v4", 600003);
    env.send(2, env.make_frame("tick_all_v4", 600004), t0 + 2000.0);
    env.send(0, t, t0 + 2000.0);
    env.wait_sent();
    repeat (500) @(posedge env.ctl.clk_core);
    env.set_group(1, age, 1'b0, 1'b1);
    env.commit();
    env.wait_barrier();
    o = env.make_frame("order_v4", 600003);
    env.send(4, o, $realtime + 100.0);
    sb.never_order.push_back(o);
    o = env.make_frame("order_all_v4", 600004);
    env.send(6, o, $realtime + 100.0);
    t2 = env.make_frame("tick_v4", 600003);
    env.send(1, t2, $realtime + 600.0);
    o = env.make_frame("order_v4", 600003);
    env.send(5, o, $realtime + 1200.0);
    sb.expect_pair(o, t2);
    env.wait_sent();
    env.drain();
    sb.check_all();
    sb.check_directed();
  endtask

  // Commit that changes a histogram map in the middle of an interval
  task automatic scenario_map_commit();
    logic [31:0] status = '0;
    env.bring_up();
    env.clear_counters();
    mixed_traffic(50, 300.0);
    repeat (5000) @(posedge env.ctl.clk_core);
    env.set_hmap(0, 1'b0, 5, 0);
    env.set_hmap(1, 1'b1, 7, 0);
    env.commit();
    env.wait_barrier();
    repeat (3000) @(posedge env.ctl.clk_core);
    // The old bank freezes once the older generations drained
    env.drain();
    sb.check_hist_stream();
    for (int i = 0; i < 3000; i++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
      if (status[1] && status[5] && !status[3]) break;
      repeat (50) @(posedge env.ctl.clk_core);
    end
    for (int h = 0; h < 2; h++) sb.check_frozen(h);
    sb.check_all();
  endtask


  // ----------------------------------------------------------------------------
  // Constrained-random traffic
  // ----------------------------------------------------------------------------

  gsb_frame_item item;

  // Rules: two overlapping ignore rules ahead of one tick and one order rule
  // per group, each group with its own profile
  task automatic configure_random(gsb_config_item cfg);
    logic [159:0] value;
    logic [159:0] mask;
    for (int p = 0; p < NUM_PORTS_TB; p++) begin
      env.bus.wr(reg_addr(GSB_PORT_BASE(p), GSB_PORT_CONTROL), GSB_PORT_CONTROL_TX_ENABLE);
      env.bus.wr(reg_addr(GSB_PORT_BASE(p), GSB_PORT_MAX_LENGTH), 32'd9216);
      env.bus.wr(reg_addr(GSB_PORT_BASE(p), GSB_PORT_CONTROL),
                 GSB_PORT_CONTROL_TX_ENABLE | GSB_PORT_CONTROL_RX_ENABLE);
    end

    // Tagged ticks and IPv6 orders of one group are ignored
    mask = '0;
    value = '0;
    mask[95:80] = '1;
    mask[119:112] = '1;
    mask[144] = 1'b1;
    value[95:80] = 16'(TICK_PORT_BASE + cfg.overlap_group);
    value[119:112] = 8'd17;
    value[144] = 1'b1;
    if (cfg.overlap_vlan) env.set_rule(0, value, mask, int'(ROLE_IGNORE), 0, 0);
    mask = '0;
    value = '0;
    mask[95:80] = '1;
    mask[121:120] = '1;
    value[95:80] = 16'(ORDER_PORT_BASE + cfg.overlap_group);
    value[121:120] = 2'd2;
    if (cfg.overlap_v6) env.set_rule(1, value, mask, int'(ROLE_IGNORE), 0, 0);

    for (int g = 1; g <= RANDOM_GROUPS; g++) begin
      gsb_group_item gi = cfg.groups[g-1];
      mask = '0;
      value = '0;
      mask[95:80] = '1;
      mask[119:112] = '1;
      mask[122] = 1'b1;
      value[122] = 1'b1;
      value[95:80] = 16'(TICK_PORT_BASE + g);
      value[119:112] = 8'd17;
      env.set_rule(2 * g, value, mask, int'(ROLE_TICK), g, g);
      value[95:80]   = 16'(ORDER_PORT_BASE + g);
      value[119:112] = 8'd6;
      env.set_rule(2 * g + 1, value, mask, int'(ROLE_ORDER), g, g);
      for (int k = 0; k < 4; k++)
      env.set_field(g, k, gi.offset[k], (k < gi.fields) ? gi.size[k] : 0, gi.mask[k]);
      env.set_group(g, gi.age, gi.all_match);
      env.set_map(g, gi.hist, 1'b1);
      env.set_hmap(gi.hist, gi.linear, gi.shift, gi.hist_offset);
    end
    env.commit();
    env.wait_barrier();
  endtask

  function automatic gsb_frame random_frame(int role, int group, int port, int number);
    item.want_role  = role;
    item.want_group = group;
    item.want_port  = port;
    item.number     = number;
    if (item.randomize() == 0) env.fail("frame item did not randomize");
    return build_frame(item);
  endfunction

  // Counts of a weighted bag, and a kind with a weight that was never drawn
  function automatic void check_bag(string run, gsb_bag bag);
    string missing = bag.missing();
    $display("%s: %s", run, bag.counts());
    if (missing != "") env.fail($sformatf("%s: %s never drawn:%s", run, bag.name, missing));
  endfunction

  // Arrival with the item's start lane on the port's nominal lane grid
  function automatic realtime lane_arrival(realtime t, int port);
    return t + real'(item.start_lane) * env.port_period[port] / 8.0;
  endfunction

  task automatic scenario_random();
    gsb_config_item   cfg = new();
    gsb_scenario_item sc = new();
    realtime          t0;
    realtime          t = 0;
    realtime          t_end = 0;
    realtime          commit_time;
    realtime          swap_time;
    int               frames_sent;
    item = new();

    // Item generators follow the run's seed
    sc.srandom($urandom());
    cfg.srandom($urandom());
    item.srandom($urandom());
    foreach (cfg.groups[g]) cfg.groups[g].srandom($urandom());
    if (sc.randomize() == 0) env.fail("scenario item did not randomize");
    if (cfg.randomize() == 0) env.fail("settings item did not randomize");
    $display(
        "random: %0d ticks, orders up to %0d, %0d%% without a tick, duplicates %0d skew %0d ns",
        sc.ticks, sc.orders_max, sc.no_tick_pct, sc.duplicate_feeds, sc.duplicate_skew);
    foreach (cfg.groups[g])
      $display(
          "random: group %0d %s age %0d, %0d fields, histogram %0d %s shift %0d offset %0d",
          g + 1,
          cfg.groups[g].all_match ? "all-match" : "first-match",
          cfg.groups[g].age,
          cfg.groups[g].fields,
          cfg.groups[g].hist,
          cfg.groups[g].linear ? "linear" : "log",
          cfg.groups[g].shift,
          cfg.groups[g].hist_offset
      );

    env.reset_all();
    env.wait_ready();
    env.anchor_time();
    configure_random(cfg);
    env.wait_locked();
    env.base_gen_of_run = env.generation;
    env.clear_counters();
    sb.hists_checked = 4;

    // Ticks on feed ports 0 to 3, their copies on the partner feed, orders on 4 to 7
    t0 = $realtime + 300.0;
    t = t0;
    for (int i = 0; i < sc.ticks; i++) begin
      int       group = $urandom_range(1, RANDOM_GROUPS);
      int       port = $urandom_range(0, 3);
      int       number = env.next_number++;
      int       orders = $urandom_range(0, sc.orders_max);
      gsb_frame f = random_frame(int'(ROLE_TICK), group, port, number);
      env.send(port, f, lane_arrival(t, port), f.gap);
      if (sc.duplicate_feeds) begin
        realtime  skew = real'($urandom_range(0, sc.duplicate_skew));
        gsb_frame copy = random_frame(int'(ROLE_TICK), group, port ^ 1, number);
        env.send(port ^ 1, copy, lane_arrival(t + skew, port ^ 1), copy.gap);
      end
      for (int k = 0; k < orders; k++) begin
        int       oport = $urandom_range(4, 7);
        realtime  delay = real'($urandom_range(sc.order_delay_min, sc.order_delay_max));
        gsb_frame o = random_frame(int'(ROLE_ORDER), group, oport, number);
        env.send(oport, o, lane_arrival(t + delay, oport), o.gap);
        if (t + delay > t_end) t_end = t + delay;
      end
      if ($urandom_range(0, 99) < sc.no_tick_pct) begin
        int       oport = $urandom_range(4, 7);
        gsb_frame o = random_frame(int'(ROLE_ORDER), group, oport, 900000 + env.next_number++);
        env.send(oport, o, lane_arrival(t + 150.0, oport), o.gap);
      end
      if ($urandom_range(0, 99) < sc.other_pct) begin
        int       oport = $urandom_range(0, 7);
        gsb_frame o = random_frame(int'(ROLE_IGNORE), 0, oport, 0);
        env.send(oport, o, lane_arrival(t + 60.0, oport), o.gap);
      end
      t += real'($urandom_range(60, 600)) * 100.0 / real'(sc.load_pct[port]);
    end
    if (t > t_end) t_end = t;

    // A settings change and a bank swap while the traffic runs
    commit_time = t0 + (t_end - t0) * real'(sc.commit_at_pct) / 100.0;
    swap_time   = t0 + (t_end - t0) * real'(sc.swap_at_pct) / 100.0;
    fork
      begin
        gsb_group_item gi = cfg.groups[0];
        while ($realtime < commit_time) @(posedge env.ctl.clk_core);
        env.set_group(1, gi.age + 20, !gi.all_match);
        env.commit();
        $display("random: commit of generation %0d at %.1f ns", env.generation, $realtime);
      end
      begin
        while ($realtime < swap_time) @(posedge env.ctl.clk_core);
        env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL), GSB_ROUTER_CONTROL_SWAP);
        $display("random: bank swap at %.1f ns", $realtime);
      end
    join
    env.wait_barrier();
    env.drain(6000);
    frames_sent = env.frames.size();
    sb.check_all();
    check_bag("random", item.length_bag);
    check_bag("random", item.vlan_bag);
    check_bag("random", item.l3_bag);
    check_bag("random", item.gap_bag);
    check_bag("random", item.err_bag);
    check_bag("random", cfg.mask_bag);
    $display("random: %0d frames", frames_sent);
  endtask

  // ----------------------------------------------------------------------------
  // PPS at the top level
  // ----------------------------------------------------------------------------

  realtime pps_rises[$];
  realtime pps_falls[$];

  task automatic watch_pps();
    forever begin
      @(env.ctl.pps_out);
      if (env.ctl.pps_out === 1'b1) pps_rises.push_back($realtime);
      else if (env.ctl.pps_out === 1'b0) pps_falls.push_back($realtime);
    end
  endtask

  // First core edge at or after a simulation time
  function automatic realtime next_core_edge(realtime t);
    realtime cycles = (t - env.anchor_edge) / CORE_PERIOD;
    return env.anchor_edge + real'(longint'($ceil(cycles - 1.0e-6))) * CORE_PERIOD;
  endfunction

  task automatic arm_step(real w_step, longint delta);
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_FRAC), 32'h0);
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_LO), delta[31:0]);
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_DELTA_HI), delta[63:32]);
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_TIME_LO), 32'(longint'(w_step)));
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_TIME_HI), 32'(longint'(w_step) >> 32));
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_STEP_ARM), GSB_TIME_ARM);
  endtask

  // pps_out at a whole second reached by a step, and pps_in captured in the
  // cycle in which a second step is applied
  task automatic scenario_pps();
    real            u_now;
    real            w_now;
    real            offset = 0.0;
    real            w_step;
    real            u_second;
    realtime        t_second;
    realtime        t_apply;
    realtime        edge_time;
    longint         delta;
    logic    [31:0] value;
    int             width = 50;
    real            cap_u;
    real            cap_w;
    int             cap_epoch;
    env.bring_up();
    fork
      watch_pps();
    join_none
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_PPS_WIDTH), 32'(width));

    // Step W to 3 us before a whole second
    env.snapshot_time(u_now, w_now);
    w_step = $floor(w_now) + 2000.0;
    delta  = longint'(1.0e9 - 3000.0 - w_step);
    arm_step(w_step, delta);
    offset   = real'(delta);
    u_second = 1.0e9 - offset;
    t_second = next_core_edge(env.time_of_u(u_second));
    while ($realtime < t_second + 2000.0) @(posedge env.ctl.clk_core);
    if (pps_rises.size() != 1 || pps_falls.size() != 1)
      env.fail($sformatf(
               "pps_out: %0d rises and %0d falls around one whole second",
               pps_rises.size(),
               pps_falls.size()
               ));
    else begin
      real rise_cycles = (pps_rises[0] - t_second) / CORE_PERIOD;
      real width_cycles = (pps_falls[0] - pps_rises[0]) / CORE_PERIOD;
      $display("pps_out rose %.2f core cycles after the second, high for %.2f cycles", rise_cycles,
               width_cycles);
      if (rise_cycles < 4.5 || rise_cycles > 5.5)
        env.fail($sformatf(
                 "pps_out rose %.2f core cycles after the whole second, expected 5", rise_cycles));
      if (width_cycles < real'(width) - 0.5 || width_cycles > real'(width) + 0.5)
        env.fail($sformatf("pps_out high for %.2f cycles, PPS_WIDTH %0d", width_cycles, width));
    end
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_EVENT), value);
    if ((value & GSB_TIME_EVENT_PPS_OUT) == 0) env.fail("EVENT.PPS_OUT not set by a pulse");
    if ((value & GSB_TIME_EVENT_STEP_APPLIED) == 0) env.fail("EVENT.STEP_APPLIED not set");
    env.bus.wr(reg_addr(GSB_BLK_TIME, GSB_TIME_EVENT), value);

    // Second step with a pps_in edge detected in its apply cycle: the
    // detecting cycle is two cycles after the edge before the input edge
    env.snapshot_time(u_now, w_now);
    w_step = $floor(w_now) + 3000.0;
    delta  = -64'sd250000;
    arm_step(w_step, delta);
    t_apply = next_core_edge(env.time_of_u(w_step - offset));
    while ($realtime < t_apply - 3.5 * CORE_PERIOD) @(posedge env.ctl.clk_core);
    env.pps_pulse(edge_time);
    offset += real'(delta);
    env.check_capture(cap_u, cap_w, cap_epoch);
    $display("pps_in edge after %.1f ns, step applied at %.1f ns: captured U %.4f, epoch %0d",
             edge_time, t_apply, cap_u, cap_epoch);
    if (edge_time + 2.0 * CORE_PERIOD < t_apply - 0.1 || edge_time + 2.0 * CORE_PERIOD > t_apply + 0.1)
      env.fail("pps_in edge not placed in the step's apply cycle");
    if (cap_u - env.u_at(edge_time) > 0.01 || env.u_at(edge_time) - cap_u > 0.01)
      env.fail($sformatf(
               "CAP_U %.4f, U of the core edge before pps_in %.4f", cap_u, env.u_at(edge_time)));
    env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_STATUS), value);
    if (GSB_TIME_STATUS_EPOCH(value) != 2) env.fail("epoch after two steps");
    if (cap_epoch != 1)
      env.fail($sformatf("CAP_EPOCH %0d for an edge before the step to epoch 2", cap_epoch));
    env.cov.sample_pps_step(cap_epoch == 2);
  endtask

  // pps_in detected from one cycle before a step's apply cycle to two cycles
  // after it, over forward and backward steps. A capture detected before the
  // apply cycle must take the old epoch, and one whose captured U is at or
  // after U_apply the new epoch. The captured U trails detection by two
  // cycles, so detections in the apply cycle and the one after it still
  // take the old epoch.
  task automatic scenario_pps_epoch();
    real            u_now;
    real            w_now;
    real            w_step;
    real            offset = 0.0;
    real            cap_u;
    real            cap_w;
    realtime        t_apply;
    realtime        target;
    realtime        edge_time;
    longint         delta;
    logic    [31:0] value;
    int             cap_epoch;
    int             epoch = 0;
    int             trials = 8;
    env.bring_up();

    for (int trial = 0; trial < trials; trial++) begin
      int  detect = trial % 4 - 1;
      int  new_epoch = (epoch + 1) % 4;
      int  status_epoch;
      real old_offset = offset;
      real u_edge;
      real w_expected;
      delta = (trial < 4) ? 64'sd120000 : -64'sd70000;

      // Step 3 us ahead, pps_in detected in the apply cycle plus detect
      env.snapshot_time(u_now, w_now);
      w_step = $floor(w_now) + 3000.0;
      arm_step(w_step, delta);
      t_apply = next_core_edge(env.time_of_u(w_step - offset));
      target  = t_apply + real'(detect - 2) * CORE_PERIOD;
      while ($realtime < target - 1.5 * CORE_PERIOD) @(posedge env.ctl.clk_core);
      env.pps_pulse(edge_time);
      offset += real'(delta);
      if (edge_time - target > 0.1 || target - edge_time > 0.1)
        env.fail($sformatf("trial %0d: pps_in edge %.3f ns off", trial, edge_time - target));

      // Capture against the testbench's own time and offsets
      env.check_capture(cap_u, cap_w, cap_epoch);
      $display("pps_epoch %0d: detected at apply cycle %0d, epoch %0d to %0d, CAP_EPOCH %0d",
               trial, detect, epoch, new_epoch, cap_epoch);
      u_edge = env.u_at(edge_time);
      if (cap_u - u_edge > 0.01 || u_edge - cap_u > 0.01)
        env.fail($sformatf("trial %0d: CAP_U %.4f, U before pps_in %.4f", trial, cap_u, u_edge));
      if (cap_epoch != ((cap_u < w_step - old_offset) ? epoch : new_epoch))
        env.fail($sformatf("trial %0d: CAP_EPOCH %0d, CAP_U %.4f, U_apply %.4f, step %0d to %0d",
                           trial, cap_epoch, cap_u, w_step - old_offset, epoch, new_epoch));
      if ((detect < 2) != (cap_u < w_step - old_offset))
        env.fail($sformatf("trial %0d: detected in apply cycle %0d, CAP_U %.4f, U_apply %.4f",
                           trial, detect, cap_u, w_step - old_offset));
      w_expected = cap_u + ((cap_epoch == new_epoch) ? offset : old_offset);
      if (cap_w - w_expected > 1.0e-4 || w_expected - cap_w > 1.0e-4)
        env.fail($sformatf("trial %0d: CAP_W %.4f, expected %.4f", trial, cap_w, w_expected));
      env.bus.rd(reg_addr(GSB_BLK_TIME, GSB_TIME_STATUS), value);
      status_epoch = int'(GSB_TIME_STATUS_EPOCH(value));
      if (status_epoch != new_epoch)
        env.fail($sformatf("trial %0d: epoch %0d after the step", trial, status_epoch));
      if (detect >= 0) env.cov.sample_pps_step(cap_epoch == new_epoch);
      epoch = new_epoch;

      // The next step may be armed only once the arming guard after this apply has passed
      while ($realtime < t_apply + real'(gsb_pkg::ARM_GUARD_NS) + 100.0)
        @(posedge env.ctl.clk_core);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sweep race and commits under load
  // --------------------------------------------------------------------------

  typedef struct {
    int       number;
    int       bank;
    int       bucket;
    realtime  visit;
    gsb_frame tick;
  } race_t;

  // Descriptor latency of a 64-byte order on each order port. The orders
  // are sent 200 ns apart, because orders arriving together queue for the
  // classifier and the wait would be counted as the latency of the port.
  task automatic measure_order_latency(input string frame_name, input string label,
                                       ref realtime latency[NUM_PORTS_TB]);
    for (int p = 4; p < 8; p++) begin
      gsb_frame f = env.make_frame(frame_name, 990000 + p);
      env.send(p, f, $realtime + 100.0 + 200.0 * real'(p - 4));
    end
    env.wait_sent();
    repeat (200) @(posedge env.ctl.clk_core);
    for (int p = 4; p < 8; p++) begin
      latency[p] = 0;
      foreach (env.frames[i])
      if (env.frames[i].port == p && env.frames[i].number == 990000 + p)
        foreach (env.mon.descs[d])
        if (env.mon.descs[d].d.port == p && env.mon.descs[d].t > env.frames[i].arrival)
          latency[p] = env.mon.descs[d].t - env.frames[i].arrival;
      if (latency[p] == 0) env.fail($sformatf("port %0d: no descriptor for the latency order", p));
      if (label != "")
        $display("%s: port %0d descriptor %.2f ns after arrival", label, p, latency[p]);
    end
  endtask

  // Bank, bucket pair and first sweep visit at least 7 us after the
  // snapshot of a scouted tick
  function automatic race_t sweep_visit(gsb_frame scout, int number, realtime snapshot);
    real   core_period = 2.0 * real'(CORE_HALF_FS) * 1.0e-6;
    int    cycles = 0;
    race_t r;
    classify(env.active[env.generation], scout);
    r.number = number;
    r.bank = int'(scout.key[1:0]);
    r.bucket = int'(scout.key[2+:16]) % env.sweep_buckets;
    cycles = ((r.bucket - env.sweep_bucket[r.bank] + env.sweep_buckets) % env.sweep_buckets) * 64
        + (63 - env.sweep_timer[r.bank]);
    r.visit = snapshot + real'(cycles) * core_period;
    while (r.visit < snapshot + 7000.0) r.visit += real'(env.sweep_buckets * 64) * core_period;
    return r;
  endfunction

  // Set when a trial shares its pair with a placed one or is visited within
  // 300 ns of it
  function automatic bit sweep_clash(race_t r, const ref race_t races[$]);
    foreach (races[i])
    if ((races[i].bank == r.bank && races[i].bucket == r.bucket) ||
          (r.visit > races[i].visit - 300.0 && r.visit < races[i].visit + 300.0))
      return 1;
    return 0;
  endfunction

  // Orders that reach the table in the cycle the sweeper frees their tick.
  // Each tick is placed so that it becomes reclaimable 1 to 6.5 ns before the
  // sweeper stands on its bucket pair, and four orders are aimed at that
  // cycle, 2 ns apart or, with spread set, at offsets of -4 to +3 core
  // cycles. Every order starts after the deadline, so each trial must give
  // four unmatched orders, one expired tick and no sample.
  task automatic sweep_races(input string label, input int trials, input int first_number,
                             input int attempts, input bit spread);
    int           age = 16;
    real          core_period = 2.0 * real'(CORE_HALF_FS) * 1.0e-6;
    realtime      latency                                          [NUM_PORTS_TB];
    realtime      snapshot = 0;
    race_t        races                                            [           $];
    corr_counts_t c = '{default: 0};
    env.bring_up(age);
    env.clear_counters();
    measure_order_latency("order_v4", label, latency);

    // Ticks whose bucket pair is swept just after a 64 ns boundary. Visits
    // 64 cycles apart move U by 5.33 ns modulo 64 ns, so the window must be
    // wider than that to hold a visit whatever the sweeper's phase against U.
    @(posedge env.ctl.clk_core);
    #0.1ns;
    snapshot = $realtime - 0.1;
    for (int n = 0; n < attempts && races.size() < trials; n++) begin
      int    number = first_number + n;
      race_t r = sweep_visit(env.make_frame("tick_v4", number), number, snapshot);
      real   fraction = env.u_at(r.visit) - 64.0 * $floor(env.u_at(r.visit) / 64.0);
      if (fraction < 1.0 || fraction > 6.5 || sweep_clash(r, races)) continue;
      races.push_back(r);
    end
    if (races.size() < trials)
      env.fail($sformatf("only %0d sweep race trials placed", races.size()));

    // Tick one deadline plus guard before the visit, orders aimed at it.
    // Spread offsets are used twice in every four trials.
    foreach (races[i]) begin
      real d64 = $floor(env.u_at(races[i].visit) / 64.0) - real'(age) - 65.0;
      races[i].tick = env.make_frame("tick_v4", races[i].number);
      env.send(0, races[i].tick, env.time_of_u(d64 * 64.0 + 30.0));
      for (int p = 4; p < 8; p++) begin
        real aim = spread ? real'((4 * i + p - 4) % 8 - 4) * core_period : real'(2 * (p - 6));
        env.send(p, env.make_frame("order_v4", races[i].number), races[i].visit - latency[p] + aim);
      end
    end
    env.wait_sent();
    foreach (races[i]) begin
      real    u_tick = env.model_u_est(races[i].tick);
      real    u_visit = env.u_at(races[i].visit);
      longint reclaim = longint'($floor(u_tick / 64.0)) + age + 1 + 64;
      if (real'(reclaim) * 64.0 > u_visit || real'(reclaim) * 64.0 < u_visit - 64.0)
        env.fail($sformatf(
                 "sweep race %0d: reclaim at U %.1f is not in the unit before the visit at %.1f",
                 i,
                 real'(reclaim) * 64.0,
                 u_visit
                 ));
    end

    // Let the sweeper visit every bucket once more
    env.drain();
    repeat (env.sweep_buckets * 64 + 1000) @(posedge env.ctl.clk_core);
    sb.check_all();
    env.read_corr(c);
    $display("%s: %0d trials, EXPIRED %0d, UNMATCHED %0d, SAMPLES %0d", label, races.size(),
             c.expired, c.unmatched, c.samples);
    if (c.expired != races.size() || c.expired != model.exp_expired_max)
      env.fail($sformatf("EXPIRED %0d, expected %0d", c.expired, races.size()));
    if (c.unmatched != 4 * races.size() + 4)
      env.fail($sformatf("UNMATCHED %0d, expected %0d", c.unmatched, 4 * races.size() + 4));
    if (c.samples != 0) env.fail($sformatf("SAMPLES %0d, expected none", c.samples));
  endtask

  task automatic scenario_sweep_race();
    sweep_races("sweep race", 12, 600000, 20000, 0);
  endtask

  // Commits under full load, each followed at once by a shadow write, each
  // measured in COMMIT_LATENCY against 64 core cycles
  task automatic scenario_commit_busy();
    logic [31:0] latency = '0;
    logic [31:0] status = '0;
    logic [31:0] count = '0;
    int          commits = 8;
    env.bring_up(156);
    env.clear_counters();
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONTROL), GSB_CTRL_CONTROL_CLEAR);
    line_rate(real'(commits * 1400 + 4000));
    repeat (1500) @(posedge env.ctl.clk_core);

    for (int i = 0; i < commits; i++) begin
      env.commit();
      env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_STATUS), status);
      env.set_group(1, 150 + i, 1'b0);
      env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY), latency);
      $display("commit %0d under load: latency %0d core cycles%s", i, latency[15:0],
               status[2:1] != 0 ? ", held" : "");

      // The 64-cycle bound holds only for a commit whose slot was free
      if (status[2:1] == 0 && (latency[15:0] > 64 || latency[15:0] == 0))
        env.fail($sformatf("commit %0d: COMMIT_LATENCY %0d, limit 64", i, latency[15:0]));
      repeat (600) @(posedge env.ctl.clk_core);
    end
    env.drain(6000);

    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_COUNT), count);
    if (count != commits) env.fail($sformatf("COMMIT_COUNT %0d, expected %0d", count, commits));
    sb.check_all();
    sb.measure_boundaries();
  endtask

  task run(string name);
    case (name)
      "basic":        scenario_basic();
      "worst":        scenario_worst();
      "commit":       scenario_commit(1'b0);
      "commit_b2b":   scenario_commit(1'b1);
      "expiry":       scenario_expiry();
      "swap":         scenario_swap();
      "step":         scenario_step();
      "port_reset":   scenario_port_reset();
      "flush":        scenario_flush();
      "core_reset":   scenario_core_reset();
      "commit_reset": scenario_commit_reset();
      "release_commit": scenario_release_commit();
      "review":       scenario_review();
      "map_commit":   scenario_map_commit();
      "random":       scenario_random();
      "pps":          scenario_pps();
      "sweep_race":   scenario_sweep_race();
      "commit_busy":  scenario_commit_busy();
      "pps_epoch":    scenario_pps_epoch();
      default:        $fatal(1, "unknown test %s", name);
    endcase
  endtask

  // Run-wide checks and the verdict
  task finish(string dump_path);
    logic [31:0] config0 = '0;

    // Read last, so that the stimulus timing does not depend on it
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONFIG0), config0);
    if (int'(GSB_CTRL_CONFIG0_NUM_PORTS(config0)) != env.num_ports)
      env.fail($sformatf("CONFIG0 reports %0d ports, the testbench drives %0d",
                         GSB_CTRL_CONFIG0_NUM_PORTS(config0), env.num_ports));

    for (int p = 0; p < NUM_PORTS_TB; p++)
      if (env.pcs[p].tx_errors != 0)
        env.fail($sformatf("port %0d transmitted %0d non-idle words", p, env.pcs[p].tx_errors));
    if (env.ctl.master_activity != 0)
      env.fail($sformatf("AXI4 master active in %0d cycles", env.ctl.master_activity));
    if (env.bus.errors != 0)
      env.fail($sformatf("%0d AXI4-Lite accesses with an error response", env.bus.errors));
    if (env.dump_fd != 0) begin
      int rc;
      sb.dump_requests();
      $fclose(env.dump_fd);
      rc = $system({"python3 dv/scripts/hist_check.py ", dump_path});
      if (rc != 0) env.fail("NumPy histogram recomputation disagrees");
    end
    if (env.errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", env.errors);
  endtask
endclass
