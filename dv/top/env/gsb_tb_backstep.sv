// ============================================================================
// gsb_tb_backstep.sv : ring waits across a backward replica set
// ============================================================================

class gsb_backstep_test extends gsb_status_test;

  typedef struct {
    gsb_frame frame;
    int       role;
    bit       after_set;
  } planned_t;

  typedef struct {
    int tick;
    int order;
  } pair_t;

  planned_t plan  [$];
  pair_t    pairs [$];
  realtime  start_time;
  real      held_u;

  function new(gsb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  function automatic int place(int port, string name, int number, realtime at, bit after_set,
                               int length = 0, err_e err = ERR_NONE);
    gsb_frame f = env.make_frame(name, number, err, length);
    env.send(port, f, start_time + at);
    plan.push_back('{f, (name == "tick_v4") ? int'(ROLE_TICK) : int'(ROLE_ORDER), after_set});
    return plan.size() - 1;
  endfunction

  // The core clock stops for whole periods while the port clocks run. Every
  // replica then leads U by the held time, and the first sample after the
  // clock returns finds an error far past 256 ns, so each replica is set back.
  task automatic hold_core(realtime hold_start, realtime hold_end);
    #(start_time + hold_start - $realtime);
    env.ctl.core_hold = 1'b1;
    #(start_time + hold_end - $realtime);
    env.ctl.core_hold = 1'b0;
    @(posedge env.ctl.clk_core);
    held_u = real'(env.ctl.core_held_cycles) * CORE_PERIOD * env.u_rate;
    $display("core clock held for %0d cycles, replicas lead U by %.3f ns",
             env.ctl.core_held_cycles, held_u);
  endtask

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  // SOF U of a planned frame. A replica runs on through the hold, so a frame
  // taken before the set keeps the line of U from before the hold.
  function automatic real expected_sof(planned_t p);
    return env.model_u_est(p.frame) - (p.after_set ? held_u : 0.0);
  endfunction

  function automatic real tolerance(planned_t p);
    return p.after_set ? 8.0 : env.latency_tol;
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  task automatic check_descriptors_and_verdicts();
    int planned_of_port[NUM_PORTS_TB][$];
    int desc_count     [NUM_PORTS_TB];
    int verdict_count  [NUM_PORTS_TB];
    foreach (desc_count[p]) begin
      desc_count[p]    = 0;
      verdict_count[p] = 0;
    end
    foreach (plan[i]) planned_of_port[plan[i].frame.port].push_back(i);
    foreach (planned_of_port[p]) planned_of_port[p].sort() with (plan[item].frame.sof_edge);

    // Descriptors in order per port
    foreach (env.mon.descs[d]) begin
      gsb_desc_t dd = env.mon.descs[d].d;
      int        p = int'(dd.port);
      int        k = desc_count[p]++;
      planned_t  q;
      real       ts = real'(dd.ts.u) / 65536.0;
      real       sof;
      if (k >= planned_of_port[p].size()) begin
        env.fail($sformatf("port %0d: descriptor %0d beyond the %0d frames sent", p, k,
                           planned_of_port[p].size()));
        continue;
      end
      q   = plan[planned_of_port[p][k]];
      sof = expected_sof(q);
      q.frame.desc_seen = 1;
      q.frame.hw_tag    = int'(dd.tag);
      q.frame.hw_ts     = ts;
      q.frame.hw_locked = dd.ts.locked;
      if (int'(dd.role) != q.role || int'(dd.group) != 1 || int'(dd.gen) != env.generation)
        env.fail($sformatf("port %0d frame %0d: role %0d group %0d gen %0d, expected %0d 1 %0d", p,
                           k, dd.role, dd.group, dd.gen, q.role, env.generation));
      if (ts - sof > tolerance(q) || sof - ts > tolerance(q))
        env.fail($sformatf("port %0d frame %0d: SOF %.3f ns, model %.3f ns", p, k, ts, sof));
      if (dd.ts.locked == q.after_set)
        env.fail($sformatf("port %0d frame %0d: locked flag %0d", p, k, dd.ts.locked));
    end

    // Verdicts in order per port, no flush token
    foreach (env.mon.verdicts[v]) begin
      gsb_verdict_t vv = env.mon.verdicts[v].v;
      int           p = int'(vv.port);
      int           k = verdict_count[p]++;
      planned_t     q;
      if (vv.kind != VERDICT_END) begin
        env.fail($sformatf("port %0d: flush token without a port reset", p));
        continue;
      end
      if (k >= planned_of_port[p].size()) begin
        env.fail($sformatf("port %0d: verdict %0d beyond the frames sent", p, k));
        continue;
      end
      q = plan[planned_of_port[p][k]];
      if (int'(vv.tag) != q.frame.hw_tag || vv.good != (q.frame.err == ERR_NONE))
        env.fail($sformatf("port %0d frame %0d: verdict tag %0d good %0d, expected %0d %0d", p, k,
                           vv.tag, vv.good, q.frame.hw_tag, q.frame.err == ERR_NONE));
    end

    foreach (planned_of_port[p])
    if (desc_count[p] != planned_of_port[p].size() ||
        verdict_count[p] != planned_of_port[p].size())
      env.fail($sformatf("port %0d: %0d frames, %0d descriptors, %0d verdicts", p,
                         planned_of_port[p].size(), desc_count[p], verdict_count[p]));
  endtask

  // Every predicted pair gives exactly one sample, and nothing else does
  function automatic void check_samples_of_pairs();
    bit used[int];
    foreach (pairs[i]) begin
      planned_t tick = plan[pairs[i].tick];
      planned_t order = plan[pairs[i].order];
      real      latency = expected_sof(order) - expected_sof(tick);
      real      tol = tolerance(order) + tolerance(tick);
      int       found = 0;
      foreach (env.mon.samples[s]) begin
        gsb_sample_t sm = env.mon.samples[s].s;
        if (int'(sm.end_port) != order.frame.port || int'(sm.end_tag) != order.frame.hw_tag)
          continue;
        found++;
        used[s] = 1;
        if (env.mon.samples[s].t < tick.frame.eof_time)
          env.fail($sformatf("order port %0d tag %0d: sample before the end of its tick",
                             order.frame.port, order.frame.hw_tag));
        if (int'(sm.start_port) != tick.frame.port || int'(sm.start_tag) != tick.frame.hw_tag)
          env.fail($sformatf("order port %0d tag %0d: sample from port %0d tag %0d, expected %0d %0d",
                             order.frame.port, order.frame.hw_tag, sm.start_port, sm.start_tag,
                             tick.frame.port, tick.frame.hw_tag));
        if (int'(sm.source) != 1)
          env.fail($sformatf("order port %0d: sample source %0d", order.frame.port, sm.source));
        if (real'(sm.latency) / 16.0 - latency > tol || latency - real'(sm.latency) / 16.0 > tol)
          env.fail($sformatf("order port %0d tag %0d: latency %.3f ns, model %.3f ns",
                             order.frame.port, order.frame.hw_tag, real'(sm.latency) / 16.0,
                             latency));
      end
      if (found != 1)
        env.fail($sformatf("order port %0d tag %0d: %0d samples, expected one", order.frame.port,
                           order.frame.hw_tag, found));
    end
    foreach (env.mon.samples[s])
    if (!used.exists(s))
      env.fail($sformatf("unexpected sample for order port %0d tag %0d",
                         env.mon.samples[s].s.end_port, env.mon.samples[s].s.end_tag));
  endfunction

  task automatic check_counts(int unmatched, int repeats, int retracts, int waits);
    corr_counts_t        c = '{default: 0};
    logic         [31:0] waits_read = '0;
    env.read_corr(c);
    env.bus.rd(reg_addr(GSB_BLK_CORR, GSB_CORR_WAITS), waits_read);
    if (waits_read != 32'(waits))
      env.fail($sformatf("WAITS %0d, model %0d", waits_read, waits));
    $display("correlator: samples %0d unmatched %0d repeats %0d retracts %0d duplicates %0d",
             c.samples, c.unmatched, c.repeats, c.retracts, c.duplicates);
    $display("correlator: stale %0d table full %0d expired %0d", c.stale, c.table_full,
             c.expired);
    if (c.samples != longint'(pairs.size()))
      env.fail($sformatf("SAMPLES %0d, model %0d", c.samples, pairs.size()));
    if (c.unmatched != unmatched)
      env.fail($sformatf("UNMATCHED %0d, model %0d", c.unmatched, unmatched));
    if (c.repeats != repeats) env.fail($sformatf("REPEATS %0d, model %0d", c.repeats, repeats));
    if (c.retracts != retracts)
      env.fail($sformatf("RETRACTS %0d, model %0d", c.retracts, retracts));
    if (c.duplicates != 0) env.fail("DUPLICATES moved");
    if (c.stale != 0) env.fail("STALE_PENDING moved");
    if (c.table_full != 0) env.fail("TABLE_FULL moved");
    if (c.expired != 0) env.fail("EXPIRED moved");
  endtask

  // --------------------------------------------------------------------------
  // Scenario
  // --------------------------------------------------------------------------

  // Time of the sample of a planned order, 0 when it has none
  function automatic realtime sample_time(int order);
    foreach (env.mon.samples[s])
    if (int'(env.mon.samples[s].s.end_port) == plan[order].frame.port &&
        int'(env.mon.samples[s].s.end_tag) == plan[order].frame.hw_tag)
      return env.mon.samples[s].t;
    return 0;
  endfunction

  // Orders of port 4 wait on long ticks of ports 0 and 1 while the core clock
  // is held, and every replica is then set back by the held time. O3, taken
  // during the hold, waits in a retry slot for T3, which is taken after the
  // set with an earlier SOF, and O4 behind it in the ring has an earlier SOF
  // than O3. Port 0 then holds its ring on a long tick of port 4.
  //
  // The order of port 5 takes the first-match tick of port 1 first, so the
  // second order of port 4 counts a repeat, and the order of port 7 has no
  // tick. Four lookups (the first two orders of port 4 and the orders of
  // ports 5 and 0) and the first commit of O3 find a PENDING candidate, which
  // makes five WAITS.
  task automatic scenario_backstep();
    int          t1;
    int          t2;
    int          t3;
    int          t4;
    int          t5;
    int          t6;
    int          o3;
    int          o4;
    int          n;
    logic [31:0] status = '0;
    logic [31:0] count_lo = '0;
    logic [31:0] count_hi = '0;

    env.bring_up();
    allow_jumbo(0);
    allow_jumbo(2);
    env.clear_counters();
    repeat (20) @(posedge env.ctl.clk_core);
    plan.delete();
    pairs.delete();
    held_u     = 0.0;
    n          = env.next_number;
    env.next_number += 10;
    start_time = $realtime + 300.0;

    // Before the hold
    t1 = place(0, "tick_v4", n + 1, 0.0, 0, 7500);
    t2 = place(1, "tick_v4", n + 2, 0.0, 0, 1500);
    pairs.push_back('{t1, place(4, "order_v4", n + 1, 300.0, 0)});
    pairs.push_back('{t2, place(5, "order_v4", n + 2, 300.0, 0)});
    void'(place(4, "order_v4", n + 2, 350.0, 0));

    // During the hold, one frame per port at most
    o3 = place(4, "order_v4", n + 3, 1400.0, 0);
    void'(place(7, "order_v4", n + 6, 1450.0, 0));

    // After the set
    t3 = place(2, "tick_v4", n + 3, 2050.0, 1, 4000);
    t4 = place(3, "tick_v4", n + 4, 2050.0, 1);
    o4 = place(4, "order_v4", n + 4, 2400.0, 1);
    pairs.push_back('{t3, o3});
    pairs.push_back('{t4, o4});
    t5 = place(4, "tick_v4", n + 5, 2460.0, 1, 1500);
    void'(place(3, "tick_v4", n + 8, 2600.0, 1, 0, ERR_FCS));
    pairs.push_back('{t5, place(0, "order_v4", n + 5, 2800.0, 1)});
    t6 = place(0, "tick_v4", n + 7, 2850.0, 1);
    pairs.push_back('{t6, place(6, "order_v4", n + 7, 3150.0, 1)});

    hold_core(550.0, 1800.0);
    env.drain();

    // Lock needs 160 samples after a coarse set, so no port has it back yet
    for (int p = 0; p < env.num_ports; p++) begin
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_STATUS), status);
      if (status[0]) env.fail($sformatf("port %0d locked again within 21 us of its coarse set", p));
    end

    check_descriptors_and_verdicts();
    check_samples_of_pairs();
    check_counts(1, 1, 1, 5);

    // O3 follows O4 out of SOF order and gives its sample after it
    $display("O3 SOF %.3f ns, O4 SOF %.3f ns, samples at %.1f and %.1f ns",
             plan[o3].frame.hw_ts, plan[o4].frame.hw_ts, sample_time(o3), sample_time(o4));
    if (plan[o3].frame.hw_ts <= plan[o4].frame.hw_ts)
      env.fail("the order taken during the hold does not carry the later SOF");
    if (sample_time(o3) <= sample_time(o4))
      env.fail("the order in the retry slot gave its sample before the next order of its ring");

    // Every sample reaches histogram 0, read back from the frozen bank
    sb.check_hist_stream();
    env.swap_and_scan();
    sb.check_frozen(0);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO(0)), count_lo);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_HI(0)), count_hi);
    if ({count_hi[15:0], count_lo} != 48'(pairs.size()))
      env.fail($sformatf("histogram 0 count %0d, model %0d", {count_hi[15:0], count_lo},
                         pairs.size()));
    $display("checked: %0d frames, %0d samples, %0d core cycles held", plan.size(), pairs.size(),
             env.ctl.core_held_cycles);
  endtask

  task run(string name);
    case (name)
      "backstep": scenario_backstep();
      default:    super.run(name);
    endcase
  endtask
endclass
