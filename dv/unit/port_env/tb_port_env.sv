// ============================================================================
// tb_port_env.sv : port front end test top
// ============================================================================

module tb_port_env;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  port_bench u_bench ();

  // --------------------------------------------------------------------------
  // Marker skew
  // --------------------------------------------------------------------------
  // A port may hold its marker behind one header window at most, and the
  // marker is offered only after the classifier has taken that window, at
  // the earliest one cycle after its first offer. The marker thus leaves at
  // most 23 + 1 core cycles later than it would from an idle port. The idle
  // delay is the shortest one seen in the run. One core cycle is added
  // because the record crossing rounds each delay up to a core edge.
  // The marker leaves the port at its first offer on the window lane, so the
  // delay is timed there and not at the classifier's take.
  localparam real CORE_PERIOD = 2.083;
  localparam real SKEW_LIMIT = 25 * CORE_PERIOD;
  localparam int GEN_COUNT = 2 ** GEN_W;

  // With no barrier pending the classifier takes an offer 1 to 8 core cycles
  // after its first offer
  localparam int TAKE_MIN_CYCLES = 1;
  localparam int TAKE_MAX_CYCLES = 8;

  bit        skew_check;
  gsb_time_t commit_time        [GEN_COUNT];
  bit        commit_seen        [GEN_COUNT];
  realtime   reach_time         [GEN_COUNT];
  bit        reach_seen         [GEN_COUNT];
  realtime   marker_delay       [GEN_COUNT];
  bit        marker_seen        [GEN_COUNT];
  bit        skew_reported      [GEN_COUNT];
  realtime   shortest_delay;
  realtime   longest_delay;
  int        markers_timed;
  bit        offer_pending;
  int        offer_cycles;
  int        takes_timed;
  int        marker_takes_timed;
  int        take_shortest;
  int        take_longest;
  int        last_take_wait;
  int        cycles_since_take;

  initial begin
    skew_check = $test$plusargs("marker_skew");
    foreach (commit_seen[g]) begin
      commit_seen[g]   = 0;
      reach_seen[g]    = 0;
      marker_seen[g]   = 0;
      skew_reported[g] = 0;
    end
    markers_timed      = 0;
    offer_pending      = 0;
    offer_cycles       = 0;
    takes_timed        = 0;
    marker_takes_timed = 0;
    last_take_wait     = 0;
    cycles_since_take  = 0;
  end

  // Commit times as announced to the port
  always @(posedge u_bench.clk_core) begin
    if (skew_check && u_bench.rst_core_n && u_bench.tc_valid && u_bench.tc_ready &&
        u_bench.tc_msg.kind == TC_COMMIT) begin
      commit_time[u_bench.tc_msg.gen] = u_bench.tc_msg.u;
      commit_seen[u_bench.tc_msg.gen] = 1;
      reach_seen[u_bench.tc_msg.gen]  = 0;
      marker_seen[u_bench.tc_msg.gen] = 0;
    end
  end

  // First port cycle whose replica time is at or past T_c, sampled mid-cycle
  always @(negedge u_bench.clk_port) begin
    if (skew_check) begin
      foreach (commit_seen[g]) begin
        if (commit_seen[g] && !reach_seen[g] && u_bench.replica_now.u >= commit_time[g]) begin
          reach_time[g] = $realtime;
          reach_seen[g] = 1;
        end
      end
    end
  end

  // Marker departure at its first offer. Every delay is checked again
  // whenever a shorter one lowers the baseline.
  function automatic void time_marker(int g);
    if (!reach_seen[g]) begin
      u_bench.fail($sformatf("marker %0d offered before its T_c was reached", g));
      return;
    end

    marker_delay[g] = $realtime - reach_time[g];
    marker_seen[g]  = 1;
    commit_seen[g]  = 0;
    if (markers_timed == 0 || marker_delay[g] < shortest_delay) begin
      shortest_delay = marker_delay[g];
    end
    if (markers_timed == 0 || marker_delay[g] > longest_delay) begin
      longest_delay = marker_delay[g];
    end
    markers_timed++;

    foreach (marker_seen[k]) begin
      if (marker_seen[k] && !skew_reported[k] &&
          marker_delay[k] > shortest_delay + SKEW_LIMIT) begin
        skew_reported[k] = 1;
        u_bench.fail($sformatf(
                     "marker %0d offered %.1f ns after T_c, idle delay %.1f ns, limit %.1f ns",
                     k,
                     marker_delay[k],
                     shortest_delay,
                     SKEW_LIMIT
                     ));
        if (k == g) begin
          $display(
              "marker %0d: the offer ahead was taken %0d core cycles after its first offer and %0d core cycles before this one",
              g, last_take_wait, cycles_since_take);
        end
      end
    end
  endfunction

  // Classifier take of every offer, counted from its first offer
  function automatic void time_take();
    if (offer_cycles < TAKE_MIN_CYCLES || offer_cycles > TAKE_MAX_CYCLES) begin
      u_bench.fail($sformatf(
                   "%s of generation %0d taken %0d core cycles after its first offer",
                   u_bench.win.marker ? "marker" : "window",
                   u_bench.win.gen,
                   offer_cycles
                   ));
    end
    if (takes_timed == 0 || offer_cycles < take_shortest) take_shortest = offer_cycles;
    if (takes_timed == 0 || offer_cycles > take_longest) take_longest = offer_cycles;
    takes_timed++;
    if (u_bench.win.marker) marker_takes_timed++;
    last_take_wait    = offer_cycles;
    cycles_since_take = 0;
  endfunction

  // A refused offer stays unchanged until it is taken (a_offer_held), so an
  // offer is new when none was refused in the cycle before. A port reset may
  // drop an offer, and its hold refuses offers for longer than the take wait,
  // so no offer is timed across one.
  always @(posedge u_bench.clk_core) begin
    if (skew_check) cycles_since_take++;

    if (!skew_check) begin
      offer_pending = 0;
    end else if (!u_bench.rst_core_n || u_bench.port_in_reset || u_bench.u_cls.flush_hold_q) begin
      offer_pending = 0;
    end else if (u_bench.win_valid) begin
      if (offer_pending) begin
        offer_cycles++;
      end else begin
        offer_cycles = 0;
        if (u_bench.win.marker) time_marker(int'(u_bench.win.gen));
      end

      if (u_bench.win_ready) begin
        time_take();
        offer_pending = 0;
      end else begin
        offer_pending = 1;
      end
    end
  end

  final begin
    if (skew_check && markers_timed == 0) begin
      $display("TEST FAILED: the marker skew check timed no marker");
    end else if (skew_check && marker_takes_timed == 0) begin
      $display("TEST FAILED: the take check timed no marker");
    end else if (skew_check) begin
      $display(
          "marker skew: %0d markers, offered %.1f to %.1f ns after T_c, limit %.1f ns above the shortest",
          markers_timed, shortest_delay, longest_delay, SKEW_LIMIT);
      $display(
          "classifier take: %0d offers (%0d markers), %0d to %0d core cycles after first offer, limit %0d to %0d",
          takes_timed, marker_takes_timed, take_shortest, take_longest, TAKE_MIN_CYCLES,
          TAKE_MAX_CYCLES);
    end
  end

endmodule
