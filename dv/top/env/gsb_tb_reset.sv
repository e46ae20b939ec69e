// ============================================================================
// gsb_tb_reset.sv : constrained-random port resets under traffic
// ============================================================================

typedef enum int {
  ANCHOR_IN_WINDOW,
  ANCHOR_PAST_WINDOW,
  ANCHOR_AT_END,
  ANCHOR_IDLE,
  ANCHOR_COMMIT,
  ANCHOR_SWEEP
} reset_anchor_e;

typedef enum int {
  FATE_DROPPED,
  FATE_FLUSHED,
  FATE_VERDICT
} reset_fate_e;

// ----------------------------------------------------------------------------
// Reset item
// ----------------------------------------------------------------------------

// Weights of the anchor kinds above, and of the reset lengths of one port
// cycle, 2 to 8, 9 to 100 and 101 to 400
localparam int BAG_ANCHOR = 0;
localparam int BAG_DURATION = 1;
localparam int RESET_WEIGHTS[2][6] = '{'{3, 3, 3, 1, 2, 1}, '{2, 2, 3, 1, 0, 0}};
localparam string DURATION_NAMES[4] = '{"1 cycle", "2-8", "9-100", "101-400"};

class gsb_reset_item;
  // Each kind is drawn in post_randomize from a bag that holds it as often as
  // its weight. The bag is refilled when empty, so 13 resets take each anchor
  // kind exactly as often as its weight, which independent draws would not
  // give in one run.
  // The picks range over the kinds left, so the constraint set differs from
  // one call to the next. With an unchanged set the solver handed out a batch
  // of nearly equal solutions, and most fields hardly changed between resets.
  int                 left           [2][6];
  int                 anchors_left;
  int                 durations_left;

  rand int            anchor_pick;
  rand int            duration_pick;
  rand int            port;
  rand int            window_offset;
  rand int            past_length;
  rand int            past_percent;
  rand int            end_offset;
  rand int            idle_offset;
  rand int            commit_anchor_offset;
  rand int            short_kind;
  rand int            short_any;
  rand int            short_small;
  rand int            phase_ps;
  rand int            duration_short;
  rand int            duration_mid;
  rand int            duration_long;
  rand bit            traffic_during;
  rand bit            first_cycle_frame;
  rand bit            read_after;
  rand int            commit_pick;
  rand int            commit_offset;
  rand int            commit_age;
  rand int            flip_pick;
  rand int            swap_pick;
  rand int            second_pick;
  rand int            second_port_step;
  rand int            second_delay;
  rand int            second_duration;
  rand int            sweep_bank;
  rand int            sweep_timer;
  rand int            pairs;

  // Derived in post_randomize. Verilator also mishandles a range tied to
  // another field, so every weighted choice is a uniform pick mapped here.
  reset_anchor_e      anchor;
  int                 duration_kind;
  int                 offset;
  int                 victim_length;
  int                 duration;
  bit                 commit;
  bit                 commit_flip;
  bit                 swap;
  bit                 second;
  int                 second_port;

  constraint c_pick {
    anchor_pick inside {[0 : anchors_left - 1]};
    duration_pick inside {[0 : durations_left - 1]};
    port inside {[0 : 7]};
  }

  // Offsets are frame bytes inside or past the window, port cycles from the
  // terminate or after the frame, and core cycles from the commit write
  // (negative when the reset comes first)
  constraint c_offset {
    window_offset inside {[8 : 120]};
    past_length inside {[600 : 1500]};
    past_percent inside {[0 : 100]};
    end_offset inside {[-3 : 3]};
    idle_offset inside {[1 : 8]};
    commit_anchor_offset inside {[-40 : 80]};
    short_kind inside {[0 : 3]};
    short_small inside {[65 : 127]};
    short_any inside {[128 : 600]};
    phase_ps inside {[100 : 2400]};
  }

  constraint c_duration {
    duration_short inside {[2 : 8]};
    duration_mid inside {[9 : 100]};
    duration_long inside {[101 : 400]};
    second_duration inside {[1 : 200]};
  }

  constraint c_alongside {
    commit_pick inside {[0 : 2]};
    commit_offset inside {[0 : 300]};
    commit_age inside {[80 : 120]};
    flip_pick inside {[0 : 3]};
    swap_pick inside {[0 : 3]};
    second_pick inside {[0 : 3]};
    second_port_step inside {[1 : 7]};
    second_delay inside {[0 : 40]};
    sweep_bank inside {[0 : 3]};
    sweep_timer inside {[0 : 63]};
    pairs inside {[4 : 10]};
  }

  function new();
    refill();
  endfunction

  // Empty bags take their weights again
  function void refill();
    int total[2];
    for (int bag = 0; bag < 2; bag++) begin
      total[bag] = 0;
      for (int k = 0; k < 6; k++) total[bag] += left[bag][k];
      if (total[bag] == 0)
        for (int k = 0; k < 6; k++) begin
          left[bag][k] = RESET_WEIGHTS[bag][k];
          total[bag] += left[bag][k];
        end
    end
    anchors_left   = total[BAG_ANCHOR];
    durations_left = total[BAG_DURATION];
  endfunction

  // Kind at a pick among the kinds left in a bag, taken out of it
  function int draw(int bag, int pick);
    int at = pick;
    for (int k = 0; k < 6; k++) begin
      if (at < left[bag][k]) begin
        left[bag][k]--;
        return k;
      end
      at -= left[bag][k];
    end
    return -1;
  endfunction

  function void post_randomize();
    int short_length;
    int window_end;
    anchor = reset_anchor_e'(draw(BAG_ANCHOR, anchor_pick));
    duration_kind = draw(BAG_DURATION, duration_pick);
    refill();
    short_length = (short_kind < 2) ? 64 : (short_kind == 2) ? short_small : short_any;
    victim_length = (anchor == ANCHOR_PAST_WINDOW) ? past_length : short_length;
    case (duration_kind)
      0:       duration = 1;
      1:       duration = duration_short;
      2:       duration = duration_mid;
      default: duration = duration_long;
    endcase
    commit = (commit_pick == 0) || (anchor == ANCHOR_COMMIT);
    commit_flip = (flip_pick == 0);
    swap = (swap_pick == 0);
    second = (second_pick == 0);
    second_port = (port + second_port_step) % 8;

    // The byte aimed at lies inside the frame as well as the window
    window_end = (victim_length < 128) ? victim_length : 128;
    case (anchor)
      ANCHOR_IN_WINDOW:   offset = 8 + (window_offset - 8) * (window_end - 16) / 112;
      ANCHOR_PAST_WINDOW: offset = 136 + (past_length - 152) * past_percent / 100;
      ANCHOR_AT_END:      offset = end_offset;
      ANCHOR_IDLE:        offset = idle_offset;
      ANCHOR_COMMIT:      offset = commit_anchor_offset;
      default:            offset = 0;
    endcase
  endfunction
endclass

// ----------------------------------------------------------------------------
// Cover points of the reset runs
// ----------------------------------------------------------------------------

class gsb_reset_coverage;
  int anchor;
  int fate;
  int commit_phase;
  int duration_kind;
  int ports_in_reset;

  covergroup cg_reset_storm;
    cp_anchor: coverpoint anchor {bins kind[] = {[0 : 5]};}
    cp_fate: coverpoint fate {bins kind[] = {[0 : 2]};}
    cp_commit: coverpoint commit_phase {bins in_reset = {0}; bins before_ready = {1};}
    cp_length: coverpoint duration_kind {bins one_cycle = {0}; bins longer = {1};}
    cp_ports: coverpoint ports_in_reset {bins one = {1}; bins two = {2};}
  endgroup

  function new();
    cg_reset_storm = new();
  endfunction

  function void sample_reset(reset_anchor_e kind, int cycles, int ports);
    anchor         = int'(kind);
    duration_kind  = (cycles == 1) ? 0 : 1;
    ports_in_reset = ports;
    fate           = -1;
    commit_phase   = -1;
    cg_reset_storm.sample();
  endfunction

  function void sample_fate(reset_fate_e kind);
    anchor         = -1;
    duration_kind  = -1;
    ports_in_reset = 0;
    fate           = int'(kind);
    commit_phase   = -1;
    cg_reset_storm.sample();
  endfunction

  function void sample_commit(bit before_ready);
    anchor         = -1;
    duration_kind  = -1;
    ports_in_reset = 0;
    fate           = -1;
    commit_phase   = before_ready ? 1 : 0;
    cg_reset_storm.sample();
  endfunction
endclass

// ----------------------------------------------------------------------------
// Reset storm
// ----------------------------------------------------------------------------

class gsb_reset_test extends gsb_regmap_test;

  // A frame that ended this long before a reset began has left the port,
  // the assembler and the verdict lane, whatever barriers were pending
  localparam real AFFECT_NS = 1500.0;
  localparam int READY_CYCLES = 6000;
  localparam int FLUSH_CYCLES = 4000;
  localparam int ANCHOR_PORT_CYCLES = 20000;
  localparam int SYNC_SETTLE_CYCLES = 24;
  localparam int STORM_AGE = 100;

  typedef struct {
    int            port;
    realtime       start;
    realtime       release_time;
    realtime       ready;
    int            cycles;
    reset_anchor_e anchor;
    int            ports;
  } storm_reset_t;

  gsb_reset_item     reset_item;
  int                drawn          [2][6];
  gsb_reset_coverage reset_cov;
  storm_reset_t      storm_resets   [$];
  int                longest_ready;
  int                longest_flush;
  int                missed_anchors;
  int                first_cycle_frames;
  int                storm_commits;
  bit                commit_written;

  function new(gsb_env env);
    super.new(env);
    reset_cov = new();
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  function automatic bit all_match_port(int port);
    return (port == 2 || port == 3);
  endfunction

  // The frame aimed at, on the target port, with its partners elsewhere so
  // that its fate shows in the correlator
  function automatic gsb_frame send_victim(int port, int length);
    realtime  at = $realtime + 300.0;
    int       number = env.next_number++;
    gsb_frame victim;
    if (port < 4) begin
      bit all = all_match_port(port);
      victim = env.make_frame(all ? "tick_all_v4" : "tick_v4", number, ERR_NONE, length);
      env.send(port, victim, at);
      for (int k = 0; k < 2; k++)
      env.send(4 + $urandom_range(0, 3), env.make_frame(all ? "order_all_v4" : "order_v4", number),
               at + real'(length) * LANE_NS + 500.0 + 400.0 * k);
    end else begin
      bit all = ($urandom_range(0, 1) == 1);
      env.send(all ? 2 : 0, env.make_frame(all ? "tick_all_v4" : "tick_v4", number), at - 100.0);
      victim = env.make_frame(all ? "order_all_v4" : "order_v4", number, ERR_NONE, length);
      env.send(port, victim, at + 400.0);
    end
    return victim;
  endfunction

  task automatic wait_port_cycles(int port, int cycles);
    repeat (cycles) @(posedge env.pcs[port].vif.clk);
  endtask

  // Wait for the anchor point of the item, false when it was not reached
  task automatic wait_anchor(gsb_reset_item it, gsb_frame victim, output bit reached);
    gsb_pcs pcs = env.pcs[it.port];
    int     cycles = 0;
    reached = 0;
    case (it.anchor)
      ANCHOR_IN_WINDOW, ANCHOR_PAST_WINDOW: begin
        while (cycles++ < ANCHOR_PORT_CYCLES && !reached) begin
          @(posedge pcs.vif.clk);
          if (pcs.on_wire() == victim && victim.length + 1 - pcs.bytes_left() >= it.offset)
            reached = 1;
        end
      end
      ANCHOR_AT_END: begin
        while (cycles++ < ANCHOR_PORT_CYCLES && !reached) begin
          @(posedge pcs.vif.clk);
          if (it.offset < 0) reached = (pcs.on_wire() == victim && pcs.bytes_left() <= -8 * it.offset);
          else reached = (victim.sent && pcs.on_wire() != victim);
        end
        if (reached && it.offset > 0) wait_port_cycles(it.port, it.offset);
      end
      ANCHOR_IDLE: begin
        while (cycles++ < ANCHOR_PORT_CYCLES && !reached) begin
          @(posedge pcs.vif.clk);
          reached = (victim.sent && !pcs.in_frame());
        end
        if (reached) wait_port_cycles(it.port, it.offset);
      end
      ANCHOR_SWEEP: begin
        while (cycles++ < 400 && !reached) begin
          @(posedge env.ctl.clk_core);
          reached = (env.sweep_timer[it.sweep_bank] == it.sweep_timer);
        end
      end
      default: reached = 1;
    endcase
    if (!reached) missed_anchors++;
  endtask

  // Settings change for the commit. A shadow write waits out any barrier.
  task automatic storm_settings(gsb_reset_item it);
    bit all = env.shadow.groups[1].all_match;
    env.set_group(1, it.commit_age, it.commit_flip ? !all : all);
  endtask

  task automatic storm_commit();
    env.commit();
    storm_commits++;
    commit_written = 1;
  endtask

  // One port through reset: assertion, release, a start character in the
  // first cycle after it and a register read in the first core cycle after it
  task automatic pulse_port(int port, int cycles, bit traffic_during, bit first_frame,
                            bit read_after, int phase_ps, output realtime start,
                            output realtime release_time);
    gsb_pcs      pcs = env.pcs[port];
    gsb_frame    first = null;
    logic [31:0] value = '0;
    logic [ 1:0] resp = '0;
    #(real'(phase_ps) * 1ps);
    env.ctl.rst_port_n[port] = 1'b0;
    start = $realtime;
    env.cov.sample_reset(port);
    pcs.hold = !traffic_during;
    wait_port_cycles(port, cycles);
    #(real'(phase_ps) * 1ps);

    // A frame still on the wire at the release would put the start late
    if (first_frame && !pcs.in_frame()) begin
      first = env.make_frame("order_v4", 850000 + env.next_number++);
      first.port = port;
      first.arrival = 1.0;
      pcs.queue.push_front(first);
      env.frames.push_back(first);
      pcs.hold = 0;
      first_cycle_frames++;
    end else pcs.hold = 1;
    env.ctl.rst_port_n[port] = 1'b1;
    release_time = $realtime;
    fork
      begin
        if (first != null) begin
          while (!first.sent) @(posedge pcs.vif.clk);
          pcs.hold = 1;
          if (first.sof_edge - release_time > 2.0 * env.port_period[port])
            env.fail($sformatf(
                     "port %0d: first-cycle frame started %.2f ns after the release",
                     port,
                     first.sof_edge - release_time
                     ));
        end
      end
      begin
        if (read_after) begin
          @(posedge env.ctl.clk_core);
          env.bus.read(reg_addr(GSB_PORT_BASE(port), GSB_PORT_STATUS), value, resp);
          if (resp != RESP_OKAY)
            env.fail($sformatf("port %0d STATUS right after its reset: response %0d", port, resp));
        end
      end
    join
  endtask

  // The port leaves reset, takes its SYNC and waits the replica's 20 cycles
  task automatic wait_port_ready(int port, realtime release_time, output realtime ready);
    logic [31:0] value = '0;
    bit          done = 0;
    int          cycles = 0;
    while (!done) begin
      env.bus.rd(reg_addr(GSB_PORT_BASE(port), GSB_PORT_STATUS), value);
      done = ((value & GSB_PORT_STATUS_IN_RESET) == 0) && ((value & GSB_PORT_STATUS_SYNCED) != 0);
      cycles = int'(($realtime - release_time) / CORE_PERIOD);
      if (!done && cycles > READY_CYCLES) begin
        env.fail($sformatf(
                 "port %0d: STATUS 0x%08h %0d core cycles after its reset ended", port, value, cycles
                 ));
        break;
      end
      if (!done) repeat (4) @(posedge env.ctl.clk_core);
    end
    if (cycles > longest_ready) longest_ready = cycles;
    wait_port_cycles(port, SYNC_SETTLE_CYCLES);
    ready = $realtime;
  endtask

  // Exactly one flush token per port reset, within the bound
  task automatic wait_flush(int port, realtime start);
    int cycles = 0;
    bit seen = 0;
    while (!seen && cycles <= FLUSH_CYCLES) begin
      for (int v = env.mon.verdicts.size() - 1; v >= 0 && env.mon.verdicts[v].t >= start; v--)
      if (env.mon.verdicts[v].v.kind == VERDICT_FLUSH && int'(env.mon.verdicts[v].v.port) == port) begin
        seen = 1;
        if (int'((env.mon.verdicts[v].t - start) / CORE_PERIOD) > longest_flush)
          longest_flush = int'((env.mon.verdicts[v].t - start) / CORE_PERIOD);
      end
      if (!seen) @(posedge env.ctl.clk_core);
      cycles = int'(($realtime - start) / CORE_PERIOD);
    end
    if (!seen)
      env.fail($sformatf("port %0d: no flush token %0d core cycles after its reset", port, cycles));
  endtask

  // Traffic on the port right after it is ready must be accepted and pair
  task automatic send_witness(int port);
    int       number = env.next_number++;
    bit       all = (port < 4) ? all_match_port(port) : ($urandom_range(0, 1) == 1);
    int       tick_port = (port < 4) ? port : (all ? 2 : 0);
    int       order_port = (port < 4) ? 4 + $urandom_range(0, 3) : port;
    gsb_frame tick = env.make_frame(all ? "tick_all_v4" : "tick_v4", number);
    gsb_frame order = env.make_frame(all ? "order_all_v4" : "order_v4", number);
    int       cycles = 0;
    env.send(tick_port, tick, $realtime + 50.0);
    while (!tick.sent && cycles++ < ANCHOR_PORT_CYCLES) @(posedge env.pcs[tick_port].vif.clk);
    env.send(order_port, order, $realtime + 800.0);
    cycles = 0;
    while (!(order.sent && order.eof_time != 0) && cycles++ < ANCHOR_PORT_CYCLES)
      @(posedge env.pcs[order_port].vif.clk);
    if (!order.sent) env.fail($sformatf("witness order on port %0d was never sent", order_port));
    sb.expect_pair(order, tick);
  endtask

  task automatic reset_event(int index);
    gsb_reset_item it = reset_item;
    gsb_frame      victim = null;
    bit            reached = 0;
    realtime       start[2];
    realtime       release_time[2];
    realtime       ready[2];
    int            ports[2];
    int            cycles[2];
    int            count = 1;
    string         note;

    if (it.randomize() == 0) env.fail("reset item did not randomize");
    drawn[BAG_ANCHOR][it.anchor]++;
    drawn[BAG_DURATION][it.duration_kind]++;
    ports[0]  = it.port;
    cycles[0] = it.duration;
    if (it.second) begin
      ports[1]  = it.second_port;
      cycles[1] = it.second_duration;
      count     = 2;
    end

    // Traffic, the frame aimed at, and the anchor
    mixed_traffic(it.pairs, 300.0);
    if (it.anchor != ANCHOR_COMMIT && it.anchor != ANCHOR_SWEEP)
      victim = send_victim(it.port, it.victim_length);
    else repeat (400 + $urandom_range(0, 800)) @(posedge env.ctl.clk_core);
    commit_written = 0;
    if (it.commit) storm_settings(it);
    if (it.anchor == ANCHOR_COMMIT && it.offset >= 0) begin
      fork
        storm_commit();
      join_none
      repeat (it.offset) @(posedge env.ctl.clk_core);
    end else wait_anchor(it, victim, reached);
    @(posedge env.pcs[it.port].vif.clk);
    note = $sformatf("port %0d %s offset %0d, %0d port cycles", it.port, it.anchor.name(),
                     it.offset, it.duration);
    if (it.second) note = {note, $sformatf(", port %0d alongside", it.second_port)};
    if (it.commit && it.anchor != ANCHOR_COMMIT)
      note = {note, $sformatf(", commit at +%0d", it.commit_offset)};
    if (it.swap) note = {note, ", swap"};
    if (it.traffic_during) note = {note, ", traffic in reset"};
    $display("[%0t] reset %0d: %s", $realtime, index, note);

    // Resets, and what else lands with them
    fork
      pulse_port(it.port, it.duration, it.traffic_during, it.first_cycle_frame, it.read_after,
                 it.phase_ps, start[0], release_time[0]);
      begin
        if (it.second) begin
          wait_port_cycles(it.second_port, it.second_delay);
          pulse_port(it.second_port, it.second_duration, !it.traffic_during, 1'b0, 1'b0,
                     2500 - it.phase_ps, start[1], release_time[1]);
        end
      end
      begin
        if (it.anchor == ANCHOR_COMMIT && it.offset < 0) begin
          repeat (-it.offset) @(posedge env.ctl.clk_core);
          storm_commit();
        end else if (it.commit && it.anchor != ANCHOR_COMMIT) begin
          repeat (it.commit_offset) @(posedge env.ctl.clk_core);
          storm_commit();
        end
      end
      begin
        if (it.swap) env.bus.wr(reg_addr(GSB_BLK_ROUTER, GSB_ROUTER_CONTROL), GSB_ROUTER_CONTROL_SWAP);
      end
    join
    if (it.commit) begin
      while (!commit_written) @(posedge env.ctl.clk_core);
      env.wait_barrier();
    end

    // Every port back, every flush token seen, then traffic again
    for (int k = 0; k < count; k++) begin
      wait_port_ready(ports[k], release_time[k], ready[k]);
      wait_flush(ports[k], start[k]);
    end
    for (int k = 0; k < count; k++) begin
      storm_resets.push_back('{ports[k], start[k], release_time[k], ready[k], cycles[k], it.anchor, count});
      env.reset_windows.push_back('{ports[k], start[k], ready[k]});
      env.pcs[ports[k]].hold = 0;
    end
    for (int k = 0; k < count; k++) send_witness(ports[k]);

    // The witnesses leave the ports before the next reset can reach them
    repeat (800) @(posedge env.ctl.clk_core);
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  // First reset of the frame's port that can have touched it, or -1
  function automatic int reset_of(gsb_frame f);
    foreach (storm_resets[r])
    if (storm_resets[r].port == f.port && f.sof_edge <= storm_resets[r].ready &&
        f.eof_time + AFFECT_NS >= storm_resets[r].start)
      return r;
    return -1;
  endfunction

  int normal_frames  [NUM_PORTS_TB];
  int affected_frames[NUM_PORTS_TB];
  int ignored_frames [NUM_PORTS_TB];
  int fates          [3];

  // Decide each frame's fate from the channels where the specification lets
  // a reset decide it, check that it is one the specification allows, and
  // hand the model the outcome
  function automatic void resolve_resets();
    foreach (normal_frames[p]) begin
      normal_frames[p]   = 0;
      affected_frames[p] = 0;
      ignored_frames[p]  = 0;
    end
    foreach (fates[k]) fates[k] = 0;
    foreach (env.frames[i]) begin
      gsb_frame     f = env.frames[i];
      int           r = 0;
      bit           real_verdict = 0;
      bit           cut = 0;
      bit           complete = 0;
      storm_reset_t rs;
      if (!f.sent) continue;
      f.resolved = 1;
      real_verdict = f.desc_seen && !f.flushed && f.verdicts == 1;
      r = reset_of(f);
      if (r < 0) begin
        normal_frames[f.port]++;
        if (f.flushed)
          env.fail($sformatf("frame %0d port %0d retracted by a flush, no reset near it", f.id, f.port));
        if (!f.desc_seen && (f.role == int'(ROLE_TICK) || f.role == int'(ROLE_ORDER)))
          env.fail($sformatf("frame %0d port %0d away from every reset: no descriptor", f.id, f.port));
        if (real_verdict && f.hw_good != f.expected_good())
          env.fail($sformatf(
                   "frame %0d port %0d away from every reset: verdict good=%0d", f.id, f.port, f.hw_good));
        if (f.desc_seen && (f.hw_ts - f.sof_u > env.tol_of(f) || f.sof_u - f.hw_ts > env.tol_of(f)))
          env.fail($sformatf(
                   "frame %0d port %0d: SOF %.3f ns, model %.3f ns", f.id, f.port, f.hw_ts, f.sof_u));
        continue;
      end
      rs = storm_resets[r];

      // Started in reset or before the port took its SYNC, so ignored
      if (f.sof_edge >= rs.start) begin
        ignored_frames[f.port]++;
        if (f.desc_seen)
          env.fail($sformatf(
                   "frame %0d port %0d started %.2f ns after its reset began (released at %.2f ns) and was classified",
                   f.id,
                   f.port,
                   f.sof_edge - rs.start,
                   rs.release_time - rs.start
                   ));
        continue;
      end

      // In progress or just ended, so dropped, flushed or given its verdict
      affected_frames[f.port]++;
      cut = (f.eof_time > rs.start + env.port_period[f.port]);
      complete = (f.eof_time + env.port_period[f.port] < rs.start);
      if (!f.desc_seen) begin
        fates[FATE_DROPPED]++;
        reset_cov.sample_fate(FATE_DROPPED);
      end else if (f.flushed) begin
        fates[FATE_FLUSHED]++;
        reset_cov.sample_fate(FATE_FLUSHED);
      end else if (real_verdict) begin
        fates[FATE_VERDICT]++;
        reset_cov.sample_fate(FATE_VERDICT);
        if (cut && f.hw_good)
          env.fail($sformatf(
                   "frame %0d port %0d cut by the reset %.2f ns before its end: good verdict",
                   f.id,
                   f.port,
                   f.eof_time - rs.start
                   ));
        if (complete && f.hw_good != f.expected_good())
          env.fail($sformatf(
                   "frame %0d port %0d complete before the reset: verdict good=%0d, expected %0d",
                   f.id,
                   f.port,
                   f.hw_good,
                   f.expected_good()
                   ));
      end
      if (f.desc_seen && (f.hw_ts - f.sof_u > env.tol_of(f) || f.sof_u - f.hw_ts > env.tol_of(f)))
        env.fail($sformatf(
                 "frame %0d port %0d: SOF %.3f ns, model %.3f ns", f.id, f.port, f.hw_ts, f.sof_u));
      if (f.desc_seen && !(real_verdict && f.hw_good)) f.err = ERR_TRUNC;
      if (cut) f.eof_time = rs.start;
    end
    model.resets_resolved = 1;
  endfunction

  // One flush token for each reset of a port, after the reset and before the next
  function automatic void check_flush_tokens();
    foreach (storm_resets[r]) begin
      realtime next = 1.0e15;
      int      seen = 0;
      foreach (storm_resets[n])
      if (n != r && storm_resets[n].port == storm_resets[r].port &&
          storm_resets[n].start > storm_resets[r].start && storm_resets[n].start < next)
        next = storm_resets[n].start;
      foreach (env.mon.verdicts[v])
      if (env.mon.verdicts[v].v.kind == VERDICT_FLUSH &&
          int'(env.mon.verdicts[v].v.port) == storm_resets[r].port &&
          env.mon.verdicts[v].t >= storm_resets[r].start && env.mon.verdicts[v].t < next)
        seen++;
      if (seen != 1)
        env.fail($sformatf(
                 "reset of port %0d at %.1f ns: %0d flush tokens", storm_resets[r].port,
                 storm_resets[r].start, seen));
    end
    foreach (env.mon.verdicts[v])
    if (env.mon.verdicts[v].v.kind == VERDICT_FLUSH) begin
      bit owned = 0;
      foreach (storm_resets[r])
      if (storm_resets[r].port == int'(env.mon.verdicts[v].v.port) &&
          env.mon.verdicts[v].t >= storm_resets[r].start)
        owned = 1;
      if (!owned)
        env.fail($sformatf(
                 "flush token of port %0d at %.1f ns before any reset of the port",
                 env.mon.verdicts[v].v.port,
                 env.mon.verdicts[v].t
                 ));
    end
  endfunction

  // Commits accepted while a port was in reset or before it was ready
  function automatic void cover_commits();
    foreach (env.mon.commits[c])
    foreach (storm_resets[r]) begin
      if (env.mon.commits[c].t >= storm_resets[r].start &&
          env.mon.commits[c].t < storm_resets[r].release_time)
        reset_cov.sample_commit(1'b0);
      else if (env.mon.commits[c].t >= storm_resets[r].release_time &&
               env.mon.commits[c].t < storm_resets[r].ready)
        reset_cov.sample_commit(1'b1);
    end
  endfunction

  // Port counters: frames away from resets exactly, those in progress at a
  // reset at most once, those ignored never
  task automatic check_port_counters();
    for (int p = 0; p < env.num_ports; p++) begin
      logic   [63:0] frames = '0;
      logic   [63:0] good = '0;
      logic   [63:0] bytes = '0;
      logic   [31:0] overruns = '0;
      logic   [31:0] truncated = '0;
      longint        lo_frames = 0;
      longint        lo_good = 0;
      longint        lo_bytes = 0;
      longint        hi_frames = 0;
      longint        hi_good = 0;
      longint        hi_bytes = 0;
      foreach (env.frames[i]) begin
        gsb_frame f = env.frames[i];
        int       r = 0;
        if (!f.sent || f.port != p) continue;
        r = reset_of(f);
        if (r >= 0 && f.sof_edge >= storm_resets[r].start) continue;
        hi_frames++;
        hi_bytes += f.length;
        if (f.expected_good()) hi_good++;

        // A frame ended by an error character may count only its bytes so far
        if (r < 0) begin
          lo_frames++;
          if (f.err != ERR_CODE) lo_bytes += f.length;
          if (f.expected_good()) lo_good++;
        end
      end
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_FRAMES_LO), frames);
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_GOOD_FRAMES_LO), good);
      env.bus.rd64(reg_addr(GSB_PORT_BASE(p), GSB_PORT_BYTES_LO), bytes);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_INGRESS_OVERRUNS), overruns);
      env.bus.rd(reg_addr(GSB_PORT_BASE(p), GSB_PORT_INGRESS_TRUNCATED), truncated);
      $display("reset storm: port %0d FRAMES %0d [%0d..%0d] GOOD %0d [%0d..%0d] BYTES %0d [%0d..%0d]", p,
               frames, lo_frames, hi_frames, good, lo_good, hi_good, bytes, lo_bytes, hi_bytes);
      if (frames < 64'(lo_frames) || frames > 64'(hi_frames))
        env.fail($sformatf("port %0d: FRAMES %0d outside [%0d..%0d]", p, frames, lo_frames, hi_frames));
      if (good < 64'(lo_good) || good > 64'(hi_good))
        env.fail($sformatf("port %0d: GOOD_FRAMES %0d outside [%0d..%0d]", p, good, lo_good, hi_good));
      if (bytes < 64'(lo_bytes) || bytes > 64'(hi_bytes))
        env.fail($sformatf("port %0d: BYTES %0d outside [%0d..%0d]", p, bytes, lo_bytes, hi_bytes));
      if (overruns != 0) env.fail($sformatf("port %0d: INGRESS_OVERRUNS %0d", p, overruns));
      if (truncated != 0) env.fail($sformatf("port %0d: INGRESS_TRUNCATED %0d", p, truncated));
    end
  endtask

  // Four commits after the storm need every older generation drained
  task automatic check_generations();
    logic [31:0] value = '0;
    for (int i = 0; i < 4; i++) begin
      env.commit();
      env.wait_barrier();
    end
    repeat (200) @(posedge env.ctl.clk_core);
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_GENERATION), value);
    if (int'(value[7:0]) != env.generation)
      env.fail($sformatf("GENERATION %0d, %0d commits written", value[7:0], env.generation));
    if (value[15:8] != value[7:0])
      env.fail($sformatf("LIVE_FLOOR %0d with nothing in flight, generation %0d", value[15:8],
                         value[7:0]));
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_COUNT), value);
    if (int'(value) != env.generation)
      env.fail($sformatf("COMMIT_COUNT %0d, %0d commits written", value, env.generation));
    env.bus.rd(reg_addr(GSB_BLK_CONTROL, GSB_CTRL_COMMIT_STATUS), value);
    if (value[3:0] != 0) env.fail($sformatf("COMMIT_STATUS 0x%08h after the last barrier", value));
  endtask

  // Every kind with a weight drawn at least once
  function automatic void check_draws();
    string line;
    for (int k = 0; k < 6; k++) begin
      reset_anchor_e kind = reset_anchor_e'(k);
      line = {line, $sformatf(" %s %0d (weight %0d)", kind.name(), drawn[BAG_ANCHOR][k],
                              RESET_WEIGHTS[BAG_ANCHOR][k])};
    end
    $display("reset storm: anchors%s", line);
    line = "";
    for (int k = 0; k < 4; k++)
      line = {line, $sformatf(" %s %0d (weight %0d)", DURATION_NAMES[k], drawn[BAG_DURATION][k],
                              RESET_WEIGHTS[BAG_DURATION][k])};
    $display("reset storm: lengths%s", line);
    foreach (drawn[bag, k])
      if (RESET_WEIGHTS[bag][k] != 0 && drawn[bag][k] == 0)
        env.fail($sformatf("reset storm: %s kind %0d never drawn, weight %0d",
                           (bag == BAG_ANCHOR) ? "anchor" : "length", k, RESET_WEIGHTS[bag][k]));
  endfunction

  // --------------------------------------------------------------------------
  // Scenario
  // --------------------------------------------------------------------------

  task automatic scenario_reset_storm();
    int           events = 13;
    int           max_age = STORM_AGE;
    realtime      last_tick = 0;
    realtime      expiry_done = 0;
    corr_counts_t c = '{default: 0};
    void'($value$plusargs("resets=%d", events));
    reset_item = new();
    reset_item.srandom($urandom());
    foreach (drawn[bag, k]) drawn[bag][k] = 0;
    env.bring_up(STORM_AGE);
    env.clear_counters();
    storm_resets.delete();

    for (int n = 0; n < events; n++) reset_event(n);
    env.drain(3000);

    // Every tick passes its deadline and the guard, and then the sweeper
    // visits every bucket pair once, while the banks are checked
    foreach (env.active[g])
    if (env.active[g] != null && env.active[g].groups[1].age > max_age)
      max_age = env.active[g].groups[1].age;
    foreach (env.frames[i]) if (env.frames[i].sent && env.frames[i].sof_edge > last_tick)
      last_tick = env.frames[i].sof_edge;
    expiry_done = last_tick + real'(max_age + 64 + 2) * 64.0 / U_RATE +
        real'(env.sweep_buckets * 64 + 500) * CORE_PERIOD;
    env.swap_and_scan();
    sb.check_hist_stream();
    for (int h = 0; h < sb.hists_checked; h++) sb.check_frozen(h);
    env.wait_locked();
    check_generations();
    while ($realtime < expiry_done) @(posedge env.ctl.clk_core);

    model.close_windows();
    sb.check_descriptors();
    sb.check_verdicts();
    check_port_counters();
    resolve_resets();
    model.model_correlate();
    sb.check_samples();
    sb.check_counters();
    env.read_corr(c);
    if (c.expired != model.exp_expired_max)
      env.fail($sformatf("EXPIRED %0d, model %0d", c.expired, model.exp_expired_max));
    sb.check_directed();
    check_flush_tokens();
    cover_commits();
    foreach (storm_resets[r])
    reset_cov.sample_reset(storm_resets[r].anchor, storm_resets[r].cycles, storm_resets[r].ports);

    $display(
        "reset storm: %0d resets, %0d commits in the storm, %0d anchors not reached, %0d first-cycle frames",
        storm_resets.size(), storm_commits, missed_anchors, first_cycle_frames);
    $display("reset storm: frames in progress %0d dropped, %0d flushed, %0d given a verdict",
             fates[FATE_DROPPED], fates[FATE_FLUSHED], fates[FATE_VERDICT]);
    $display("reset storm: longest wait for SYNC %0d core cycles, for a flush token %0d",
             longest_ready, longest_flush);
    check_draws();
    $display("reset storm: EXPIRED %0d, model %0d", c.expired, model.exp_expired_max);
    $display(
        "checked: %0d frames, %0d descriptors, %0d verdicts, %0d samples, %0d histogram requests, %0d bins",
        env.frames.size(), sb.checked_descs, sb.checked_verdicts, sb.samples_checked,
        sb.hist_samples_checked, sb.bins_checked);
  endtask

  task run(string name);
    case (name)
      "reset_storm": scenario_reset_storm();
      default:       super.run(name);
    endcase
  endtask
endclass
