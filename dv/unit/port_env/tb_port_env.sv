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
  // A port may hold its marker behind one header window at most, so the
  // marker leaves at most 23 core cycles later than it would from an idle
  // port. The idle delay is the shortest one seen in the run. One core cycle
  // is added because the record crossing rounds each delay up to a core edge.
  localparam real CORE_PERIOD = 2.083;
  localparam real SKEW_LIMIT = 24 * CORE_PERIOD;
  localparam int GEN_COUNT = 2 ** GEN_W;

  bit        skew_check;
  gsb_time_t commit_time    [GEN_COUNT];
  bit        commit_seen    [GEN_COUNT];
  realtime   reach_time     [GEN_COUNT];
  bit        reach_seen     [GEN_COUNT];
  realtime   marker_delay   [GEN_COUNT];
  bit        marker_seen    [GEN_COUNT];
  bit        skew_reported  [GEN_COUNT];
  realtime   shortest_delay;
  realtime   longest_delay;
  int        markers_timed;

  initial begin
    skew_check = $test$plusargs("marker_skew");
    foreach (commit_seen[g]) begin
      commit_seen[g]   = 0;
      reach_seen[g]    = 0;
      marker_seen[g]   = 0;
      skew_reported[g] = 0;
    end
    markers_timed = 0;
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

  // Every delay is checked again whenever a shorter one lowers the baseline
  always @(posedge u_bench.clk_core) begin
    if (skew_check && u_bench.rst_core_n && u_bench.win_valid && u_bench.win_ready &&
        u_bench.win.marker) begin
      int g;
      g = int'(u_bench.win.gen);
      if (!reach_seen[g]) begin
        u_bench.fail($sformatf("marker %0d before its T_c was reached", g));
      end else begin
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
                         "marker %0d left %.1f ns after T_c, idle delay %.1f ns, limit %.1f ns",
                         k,
                         marker_delay[k],
                         shortest_delay,
                         SKEW_LIMIT
                         ));
          end
        end
      end
    end
  end

  final begin
    if (skew_check && markers_timed == 0) begin
      $display("TEST FAILED: the marker skew check timed no marker");
    end else if (skew_check) begin
      $display(
          "marker skew: %0d markers, delay after T_c %.1f to %.1f ns, limit %.1f ns above the shortest",
          markers_timed, shortest_delay, longest_delay, SKEW_LIMIT);
    end
  end

endmodule
