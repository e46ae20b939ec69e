// ============================================================================
// gsb_tb_settings.sv : map commit waits and port settings in a frame
// ============================================================================

class gsb_settings_test extends gsb_bad_tick_test;

  // Scan and commit figures
  localparam int HIST_BINS               = 512;
  localparam int SCAN_CYCLES_PER_BIN_ROW = 19;
  localparam int SCAN_SLACK_CYCLES       = 64;
  localparam int FREE_SLOT_CYCLES        = 35;

  // Testbench margins
  localparam int BARRIER_ALLOWANCE       = 200;
  localparam int LATE_COMMIT_SCANS       = 5;
  localparam int SCAN_START_LIMIT        = 400;

  // Port settings run
  localparam int JUMBO_LIMIT             = 9216;
  localparam int STANDARD_LIMIT          = 1518;
  localparam int LONG_TICK_BYTES         = 3356;
  localparam int OVER_LIMIT_BYTES        = 1600;
  localparam realtime HOST_DELAY_NS      = 150.0;

  int      scan_cycles;
  int      frozen_seen;
  int      odd_frozen_reads;
  int      latency_bound;
  longint  commit_write_cycle;
  longint  accept_seen_cycle;
  bit      accepted;

  function new(gsb_env env);
    super.new(env);
  endfunction

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------

  // One scan of the build and the latency bound of a map commit held by it
  task automatic read_scan_length();
    logic [31:0] config0;
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONFIG0), config0);
    scan_cycles = int'(GSB_CTRL_CONFIG0_NUM_HISTS(config0)) * (HIST_BINS + SCAN_CYCLES_PER_BIN_ROW);
    latency_bound = scan_cycles + SCAN_SLACK_CYCLES + FREE_SLOT_CYCLES;
    $display("one scan %0d core cycles, map commit latency bound %0d", scan_cycles, latency_bound);
  endtask

  task automatic wait_scan_busy(string what);
    logic [31:0] status = '0;
    for (int i = 0; i < SCAN_START_LIMIT; i++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
      if ((status & GSB_HIST_STATUS_SCAN_BUSY) != 0) return;
    end
    env.fail($sformatf("%s: no scan started", what));
  endtask

  // Polls GENERATION until the last commit shows, for at most limit cycles
  // after its write
  task automatic wait_accepted(int limit);
    logic [31:0] value = '0;
    accepted = 0;
    while (core_cycle() - commit_write_cycle <= limit) begin
      env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_GENERATION), value);
      if (int'(GSB_CTRL_GEN_CURRENT(value)) == env.generation) begin
        accepted = 1;
        accept_seen_cycle = core_cycle();
        return;
      end
    end
  endtask

  task automatic check_latency(string what);
    logic [31:0] latency = '0;
    logic [31:0] latency_max = '0;
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY), latency);
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_LATENCY_MAX), latency_max);
    $display("%s: COMMIT_LATENCY %0d, COMMIT_LATENCY_MAX %0d core cycles (bound %0d)", what,
             latency[15:0], latency_max[15:0], latency_bound);
    if (latency[15:0] == 0 || int'(latency[15:0]) > latency_bound)
      env.fail($sformatf("%s: COMMIT_LATENCY %0d, bound %0d", what, latency[15:0], latency_bound));
    if (int'(latency_max[15:0]) > latency_bound)
      env.fail($sformatf("%s: COMMIT_LATENCY_MAX %0d, bound %0d", what, latency_max[15:0],
                         latency_bound));
  endtask

  // A late commit is still waited for, so that its latency is reported
  task automatic expect_accepted(string what);
    wait_accepted(latency_bound);
    if (accepted) begin
      $display("%s: generation %0d seen %0d cycles after the COMMIT write", what, env.generation,
               accept_seen_cycle - commit_write_cycle);
      return;
    end
    env.fail($sformatf("%s: commit not accepted %0d cycles after its write", what,
                       latency_bound));
    wait_accepted(LATE_COMMIT_SCANS * scan_cycles);
    if (accepted)
      $display("%s: generation %0d seen only %0d cycles after the COMMIT write", what,
               env.generation, accept_seen_cycle - commit_write_cycle);
    else
      $display("%s: commit still not accepted %0d cycles after its write", what,
               LATE_COMMIT_SCANS * scan_cycles);
  endtask

  // Right after acceptance the map swap must have taken the waiting swap
  // with it. The read is placed well inside one interval period.
  task automatic expect_swap_served(string what);
    logic [31:0] status;
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_STATUS), status);
    if ((status & GSB_ROUTER_STATUS_SWAP_PENDING) != 0)
      env.fail($sformatf("%s: SWAP_PENDING still set after the map swap", what));
    if (int'(GSB_ROUTER_STATUS_SPLIT_GEN(status)) != env.generation)
      env.fail($sformatf("%s: SPLIT_GEN %0d, expected %0d", what,
                         GSB_ROUTER_STATUS_SPLIT_GEN(status), env.generation));
  endtask

  task automatic start_intervals();
    logic [31:0] value;
    foreach (interval_totals[h]) interval_totals[h] = 0;
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_STATUS), value);
    last_interval    = int'((GSB_ROUTER_STATUS_INTERVAL(value) - 1) & 16'hFFFF);
    frozen_seen      = 0;
    odd_frozen_reads = 0;
  endtask

  // A newly frozen interval must be the one after the last, and its counts
  // are added to the totals at once. A read of any other number is counted
  // and reported, and the poll goes on waiting for the next interval.
  task automatic poll_interval();
    logic [31:0] status;
    logic [31:0] interval;
    logic [31:0] bank0;
    logic [31:0] bank1;
    logic [31:0] lo;
    logic [31:0] hi;
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
    env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_FROZEN_INTERVAL), interval);
    if ((status & GSB_HIST_STATUS_FROZEN_VALID) == 0 || int'(interval[15:0]) == last_interval)
      return;

    // FROZEN_INTERVAL reads 0 while no bank is frozen, which a swap issued
    // between the two reads brings about
    if (interval[15:0] == 16'h0 && ((last_interval + 1) & 16'hFFFF) != 0) return;
    if (int'(interval[15:0]) != ((last_interval + 1) & 16'hFFFF)) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_BANK0_INTERVAL), bank0);
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_BANK1_INTERVAL), bank1);
      odd_frozen_reads++;
      if (odd_frozen_reads <= 8)
        $display({"cycle %0d: FROZEN_INTERVAL %0d after interval %0d, STATUS 0x%02h, ",
                  "BANK0_INTERVAL %0d, BANK1_INTERVAL %0d"}, core_cycle(), interval[15:0],
                 last_interval, status[7:0], bank0[15:0], bank1[15:0]);
      return;
    end
    for (int h = 0; h < CFG_HISTS_TB; h++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_LO(h)), lo);
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STAT_COUNT_HI(h)), hi);
      interval_totals[h] += longint'({hi[15:0], lo});
    end
    $display("interval %0d frozen at cycle %0d", interval[15:0], core_cycle());
    last_interval = int'(interval[15:0]);
    frozen_seen++;
  endtask

  // Every sample in exactly one frozen interval, and in the histogram that
  // the map of its own generation names
  task automatic check_interval_totals(string what, int swaps_before);
    corr_counts_t c = '{default: 0};
    logic  [31:0] value;
    longint       total = 0;
    longint       expected              [CFG_HISTS_TB];
    foreach (expected[h]) expected[h] = 0;
    foreach (env.mon.samples[s]) begin
      map_t m = env.active[env.mon.samples[s].s.gen].maps[env.mon.samples[s].s.source];
      if (m.hist_en && m.hist < CFG_HISTS_TB) expected[m.hist]++;
    end
    env.read_corr(c);
    for (int h = 0; h < CFG_HISTS_TB; h++) begin
      compare($sformatf("%s: histogram %0d count over the intervals", what, h),
              interval_totals[h], expected[h]);
      total += interval_totals[h];
    end
    compare({what, ": histogram counts over the intervals"}, total, c.samples);
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_HIST_SAMPLES), value);
    compare({what, ": router HIST_SAMPLES"}, 64'(value), total);
    if (total < sb.model.exp_samples_min || total > sb.model.exp_samples_max)
      env.fail($sformatf("%s: histogram counts %0d, model %0d to %0d", what, total,
                         sb.model.exp_samples_min, sb.model.exp_samples_max));
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_SWAPS), value);
    compare({what, ": router SWAPS against the frozen intervals"}, 64'(value - swaps_before),
            64'(frozen_seen));
    if (odd_frozen_reads != 0)
      env.fail($sformatf("%s: %0d reads of FROZEN_INTERVAL out of sequence", what,
                         odd_frozen_reads));
    env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_SWAP_CONFLICTS), value);
    compare({what, ": router SWAP_CONFLICTS"}, 64'(value), 0);
  endtask

  task automatic wait_frozen_scanned();
    logic [31:0] status = '0;
    for (int i = 0; i < 3000; i++) begin
      env.bus.rd(reg_addr(GSB_BLK_HIST, GSB_HIST_STATUS), status);
      if (status[1] && status[5] && !status[3]) return;
      repeat (50) @(posedge env.ctl.clk_core);
    end
    env.fail("frozen bank scan did not finish");
  endtask

  // --------------------------------------------------------------------------
  // Map commit behind a waiting command swap
  // --------------------------------------------------------------------------

  task automatic scenario_map_commit_queued();
    bank_state_t start;
    bank_state_t now;
    logic [31:0] status;
    bit          polling = 1;
    int          overruns;

    env.bring_up();
    read_scan_length();
    wait_banks_idle();
    env.clear_counters();
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONTROL), GSB_CTRL_CONTROL_CLEAR);
    read_bank_state(start);
    start_intervals();
    sb.hists_checked = 3;
    mixed_traffic(70, 300.0);

    fork
      while (polling) begin
        poll_interval();
        repeat (POLL_CYCLES) @(posedge env.ctl.clk_core);
      end
      begin
        longint first_swap_cycle;
        repeat (1500) @(posedge env.ctl.clk_core);

        // First command swap meets an idle scanner
        env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL), GSB_ROUTER_CONTROL_SWAP);
        first_swap_cycle = core_cycle();
        wait_scan_busy("first command swap");

        // Second command swap a quarter scan later waits for the scanner
        while (core_cycle() - first_swap_cycle < scan_cycles / 4) @(posedge env.ctl.clk_core);
        env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL), GSB_ROUTER_CONTROL_SWAP);
        env.bus.rd(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_STATUS), status);
        if ((status & GSB_ROUTER_STATUS_SWAP_PENDING) == 0)
          env.fail("second command swap is not waiting for the scanner");

        // Map change and its commit behind the waiting swap
        overruns = env.overruns;
        env.set_map(1, 2, 1'b1);
        env.commit();
        commit_write_cycle = longint'(env.bus.last_write_done / CORE_PERIOD);
        if (env.overruns != overruns) env.fail("COMMIT write answered SLVERR");
        $display("COMMIT written %0d cycles after the first command swap",
                 commit_write_cycle - first_swap_cycle);
        expect_accepted("map commit behind a command swap");
        if (accepted) begin
          expect_swap_served("map commit behind a command swap");
          check_latency("map commit behind a command swap");
        end

        // The old interval freezes once generation G has drained
        env.drain();
        wait_banks_idle();
        polling = 0;
      end
    join
    poll_interval();

    // Command swap and map swap, the second command swap served by the map swap
    read_bank_state(now);
    compare("router SWAPS", 64'(now.swaps), 64'(start.swaps + 2));
    compare("router INTERVAL", 64'(now.interval), 64'((start.interval + 2) & 16'hFFFF));
    compare("FROZEN_INTERVAL", 64'(now.frozen_interval), 64'((start.interval + 1) & 16'hFFFF));
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_COUNT), status);
    compare("COMMIT_COUNT", 64'(status), 1);

    // Old interval against the model, then the new one
    sb.check_hist_stream();
    wait_frozen_scanned();
    for (int h = 0; h < sb.hists_checked; h++) sb.check_frozen(h);
    env.swap_and_scan();
    poll_interval();
    sb.check_all(0);
    for (int h = 0; h < sb.hists_checked; h++) sb.check_frozen(h);
    check_interval_totals("map_commit_queued", start.swaps);
  endtask

  // --------------------------------------------------------------------------
  // Map commit under an interval timer of half a scan
  // --------------------------------------------------------------------------

  task automatic scenario_map_commit_interval();
    bank_state_t start;
    logic [31:0] value;
    logic [ 1:0] resp = '0;
    bit          polling = 1;
    bit          shadow_done = 0;
    longint      shadow_start = 0;
    int          period;
    int          overruns;

    env.bring_up();
    read_scan_length();
    period = scan_cycles / 2;
    wait_banks_idle();
    env.clear_counters();
    env.bus.wr(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_CONTROL), GSB_CTRL_CONTROL_CLEAR);
    read_bank_state(start);
    start_intervals();
    sb.hists_checked = 3;
    mixed_traffic(70, 300.0);
    repeat (1500) @(posedge env.ctl.clk_core);

    // The running interval is already past the period, so a timer swap and
    // its scan start at once
    env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_INTERVAL_PERIOD), 32'(period));
    $display("INTERVAL_PERIOD %0d core cycles", period);
    wait_scan_busy("interval timer");

    fork
      while (polling) begin
        poll_interval();
        repeat (POLL_CYCLES) @(posedge env.ctl.clk_core);
      end
      begin
        repeat (scan_cycles / 8) @(posedge env.ctl.clk_core);
        overruns = env.overruns;
        env.set_map(1, 2, 1'b1);
        env.commit();
        commit_write_cycle = longint'(env.bus.last_write_done / CORE_PERIOD);
        if (env.overruns != overruns) env.fail("COMMIT write answered SLVERR");

        // A shadow write right behind the COMMIT is held until the commit's
        // classifier copy. It is issued on its own thread, because a write
        // that is never answered blocks the write channel for good.
        shadow_start = core_cycle();
        fork
          begin
            env.bus.write(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_THRESHOLD(0)), 32'h0, resp);
            shadow_done = 1;
          end
        join_none
        expect_accepted("map commit under the interval timer");
        if (accepted) begin
          expect_swap_served("map commit under the interval timer");
          check_latency("map commit under the interval timer");
        end
        while (!shadow_done && core_cycle() - shadow_start <= latency_bound + BARRIER_ALLOWANCE)
          @(posedge env.ctl.clk_core);
        if (!shadow_done) begin
          env.fail($sformatf("shadow write not answered %0d cycles after the COMMIT write",
                             core_cycle() - commit_write_cycle));
        end else begin
          $display("shadow write answered %0d cycles after the COMMIT write",
                   core_cycle() - commit_write_cycle);
          if (resp != RESP_OKAY) env.fail($sformatf("shadow write: response %0d", resp));

          // Timer off once the traffic has drained
          env.drain();
          env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_INTERVAL_PERIOD), 32'h0);
          wait_banks_idle();
        end
        polling = 0;
      end
    join

    // A hung write channel leaves nothing more to check
    if (!shadow_done) return;

    poll_interval();
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_COUNT), value);
    compare("COMMIT_COUNT", 64'(value), 1);
    if (frozen_seen < 3) env.fail($sformatf("only %0d intervals frozen in the run", frozen_seen));
    env.swap_and_scan();
    poll_interval();
    sb.check_all(0);
    for (int h = 0; h < sb.hists_checked; h++) sb.check_frozen(h);
    check_interval_totals("map_commit_interval", start.swaps);
    $display("map_commit_interval: %0d intervals frozen, %0d core cycles", frozen_seen,
             core_cycle());
  endtask

  // --------------------------------------------------------------------------
  // MAX_LENGTH changed while a frame arrives
  // --------------------------------------------------------------------------

  task automatic set_max_length(int port, int limit);
    env.bus.wr(reg_addr(GSB_PORT_BASE(port), GSB_PORT_CONTROL), GSB_PORT_CONTROL_TX_ENABLE);
    env.bus.wr(reg_addr(GSB_PORT_BASE(port), GSB_PORT_MAX_LENGTH), 32'(limit));
    env.bus.wr(reg_addr(GSB_PORT_BASE(port), GSB_PORT_CONTROL),
               GSB_PORT_CONTROL_TX_ENABLE | GSB_PORT_CONTROL_RX_ENABLE);
  endtask

  task automatic scenario_max_length_in_frame();
    gsb_frame       tick;
    gsb_frame       order;
    gsb_frame       short_tick;
    gsb_frame       short_order;
    gsb_frame       at_limit;
    gsb_frame       over_limit;
    logic    [31:0] word;
    logic    [63:0] value;
    realtime        host_done;
    int             number;
    int             cut;

    env.bring_up();
    for (int p = 0; p < env.num_ports; p++) set_max_length(p, JUMBO_LIMIT);
    env.clear_counters();

    // Long tick on port 0 and its order on port 4 after the tick has ended
    number = env.next_number++;
    tick   = env.make_frame("tick_v4", number, ERR_NONE, LONG_TICK_BYTES);
    order  = env.make_frame("order_v4", number);
    env.send(0, tick, $realtime + 200.0);
    env.send(4, order, $realtime + 200.0 + real'(LONG_TICK_BYTES) * LANE_NS + 600.0);
    sb.expect_pair(order, tick);

    // Host procedure for a static setting while the tick still arrives
    while (tick.sof_edge == 0) @(posedge env.ctl.clk_core);
    while ($realtime < tick.sof_edge + HOST_DELAY_NS) @(posedge env.ctl.clk_core);
    set_max_length(0, STANDARD_LIMIT);
    host_done = env.bus.last_write_response;
    $display("MAX_LENGTH %0d written from %.1f to %.1f ns after the tick SOF", STANDARD_LIMIT,
             HOST_DELAY_NS, host_done - tick.sof_edge);
    if (env.pcs[0].on_wire() != tick)
      env.fail("the tick ended before RX_ENABLE was set again");
    env.bus.rd(reg_addr(GSB_PORT_BASE(0), GSB_PORT_MAX_LENGTH), word);
    compare("port 0 MAX_LENGTH", 64'(word), STANDARD_LIMIT);

    // Frames that start after the write are judged by the new limit
    while (env.pcs[0].in_frame()) @(posedge env.ctl.clk_core);
    repeat (100) @(posedge env.ctl.clk_core);
    at_limit   = env.make_frame("other_udp", 0, ERR_NONE, STANDARD_LIMIT);
    over_limit = env.make_frame("other_udp", 0, ERR_NONE, OVER_LIMIT_BYTES);
    env.send(0, at_limit);
    env.send(0, over_limit);
    number      = env.next_number++;
    short_tick  = env.make_frame("tick_v4", number);
    short_order = env.make_frame("order_v4", number);
    env.send(0, short_tick);
    env.send(5, short_order, $realtime + 200.0 + real'(STANDARD_LIMIT + OVER_LIMIT_BYTES) *
             LANE_NS + 600.0);
    sb.expect_pair(short_order, short_tick);
    env.drain();

    sb.check_all();
    sb.check_directed();

    // Port counters: the long tick counts as good, the 1,600-byte frame is cut
    // at the end of the word in which it passed 1,518 bytes
    cut = 8 * (STANDARD_LIMIT / 8 + 1);
    env.bus.rd64(reg_addr(GSB_PORT_BASE(0), GSB_PORT_FRAMES_LO), value);
    compare("port 0 FRAMES", value, 4);
    env.bus.rd64(reg_addr(GSB_PORT_BASE(0), GSB_PORT_GOOD_FRAMES_LO), value);
    compare("port 0 GOOD_FRAMES", value, 3);
    env.bus.rd64(reg_addr(GSB_PORT_BASE(0), GSB_PORT_BYTES_LO), value);
    compare("port 0 BYTES", value, 64'(LONG_TICK_BYTES + STANDARD_LIMIT + cut + short_tick.length));
    env.bus.rd(reg_addr(GSB_PORT_BASE(0), GSB_PORT_OVERSIZE), word);
    compare("port 0 OVERSIZE", 64'(word), 1);
    env.bus.rd(reg_addr(GSB_PORT_BASE(0), GSB_PORT_FCS_ERRORS), word);
    compare("port 0 FCS_ERRORS", 64'(word), 0);
    env.bus.rd(reg_addr(GSB_PORT_BASE(0), GSB_PORT_CODE_ERRORS), word);
    compare("port 0 CODE_ERRORS", 64'(word), 0);
    env.bus.rd(reg_addr(GSB_PORT_BASE(0), GSB_PORT_GAP_ERRORS), word);
    compare("port 0 GAP_ERRORS", 64'(word), 0);
    for (int p = 4; p < 6; p++) begin
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_GOOD_FRAMES_LO), value);
      compare($sformatf("port %0d GOOD_FRAMES", p), value, 1);
    end
  endtask

  task run(string name);
    case (name)
      "map_commit_queued":   scenario_map_commit_queued();
      "map_commit_interval": scenario_map_commit_interval();
      "max_length_in_frame": scenario_max_length_in_frame();
      default:               super.run(name);
    endcase
  endtask
endclass
