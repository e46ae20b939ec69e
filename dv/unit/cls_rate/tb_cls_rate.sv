// ============================================================================
// tb_cls_rate.sv : classifier throughput, arbitration and verdict waits
// ============================================================================

module tb_cls_rate (
    input bit enable
);
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

`ifdef CLS_FULL
  localparam int NP = GSB_CFG_FULL.num_ports;
`else
  localparam int NP = GSB_CFG_SMALL.num_ports;
`endif

  // Limits of the classification chapter, in core cycles
  int     window_wait_max;
  int     barrier_done_max;

  // --------------------------------------------------------------------------
  // Measurements
  // --------------------------------------------------------------------------
  longint offered_since               [NP];
  bit     barrier_seen                [NP];
  longint taken_at                    [NP] [256];
  longint arrived_at                  [NP] [256];
  bit     after_dropped               [NP] [256];
  bit     last_dropped                [NP];
  longint last_out                    [NP];
  longint quiet_since = 0;
  int     max_window_wait = 0;
  int     max_barrier_window_wait = 0;
  int     max_verdict_wait = 0;
  int     max_lane_wait = 0;
  longint windows_taken = 0;
  longint busy_cycles = 0;
  longint lost_cycles = 0;

  function automatic void verdict_out(input gsb_verdict_t v);
    int     waited;
    longint ready_at;
    if (v.kind != VERDICT_END) return;
    // The later of arrival, descriptor acceptance and the departure of the
    // port's previous verdict. A dropped verdict leaves unseen, so the
    // verdict behind it is not checked.
    ready_at = u_env.desc_cycle[v.port][v.tag];
    if (arrived_at[v.port][v.tag] > ready_at) ready_at = arrived_at[v.port][v.tag];
    if (last_out[v.port] > ready_at) ready_at = last_out[v.port];
    last_out[v.port] = u_env.cycle;
    waited = int'(u_env.cycle - ready_at);
    if (!after_dropped[v.port][v.tag]) begin
      if (waited > max_lane_wait) max_lane_wait = waited;
      if (waited > 10)
        u_env.fail(
            $sformatf(
            "verdict of port %0d tag %0d left %0d cycles after it could", v.port, v.tag, waited));
    end
    waited = int'(u_env.cycle - taken_at[v.port][v.tag]);
    if (waited > max_verdict_wait) max_verdict_wait = waited;
  endfunction

  always @(posedge u_env.clk iff enable) begin
    if (u_env.rst_n) begin
      bit offered;
      bit taken;

      // A barrier in progress, or one that ended within the pipeline depth,
      // may hold windows back
      if (u_env.tb_pending || u_env.barrier_done) quiet_since = u_env.cycle + 3;

      offered = 1'b0;
      taken   = 1'b0;
      for (int p = 0; p < NP; p++) begin
        if (u_env.win_valid[p] && !u_env.win[p].marker) begin
          if (offered_since[p] < 0) begin
            offered_since[p] = u_env.cycle;
            barrier_seen[p]  = 1'b0;
          end
          if (u_env.cycle < quiet_since) barrier_seen[p] = 1'b1;
          if (offered_since[p] < u_env.cycle) offered = 1'b1;
          if (u_env.win_ready[p]) begin
            automatic int waited = int'(u_env.cycle - offered_since[p]);
            taken = 1'b1;
            windows_taken++;
            taken_at[p][u_env.win[p].tag] = u_env.cycle;
            if (barrier_seen[p]) begin
              if (waited > max_barrier_window_wait) max_barrier_window_wait = waited;
            end else begin
              if (waited > max_window_wait) max_window_wait = waited;
              if (waited > window_wait_max)
                u_env.fail($sformatf("window of port %0d waited %0d cycles", p, waited));
            end
            offered_since[p] = -1;
          end
        end
      end

      // Outside barriers a window is taken in every cycle in which one has
      // been offered since the cycle before
      if (offered && u_env.cycle >= quiet_since) begin
        busy_cycles++;
        if (!taken) begin
          lost_cycles++;
          u_env.fail("a window was offered and none was taken");
        end
      end

      for (int p = 0; p < NP; p++) begin
        if (u_env.vrd_valid[p] && u_env.vrd_ready[p] && u_env.vrd[p].kind == VERDICT_END) begin
          automatic int tag = int'(u_env.vrd[p].tag);
          arrived_at[p][tag] = u_env.cycle;
          after_dropped[p][tag] = last_dropped[p];
          last_dropped[p] = (u_env.frame_role[p][tag] == ROLE_IGNORE);
        end
      end
      if (u_env.cvrd_valid && u_env.cvrd_ready) verdict_out(u_env.cvrd);
      if (u_env.pvrd_valid && u_env.pvrd_ready) verdict_out(u_env.pvrd);
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  initial begin
    int cycles;
    int commits;
    int seed;
    wait (enable);

    window_wait_max  = NP;
    barrier_done_max = 16;
    for (int p = 0; p < NP; p++) begin
      offered_since[p] = -1;
      last_out[p]      = -1;
      last_dropped[p]  = 1'b0;
    end
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 6000;
    if (!$value$plusargs("commits=%d", commits)) commits = 3;
    if (!$value$plusargs("present=%d", u_env.present_pct)) u_env.present_pct = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    u_env.traffic_pct = 100;
    if (!$value$plusargs("vdelay=%d", u_env.vrd_delay_max)) u_env.vrd_delay_max = 0;
    u_env.start();
    u_env.exact_latency = 1;

    for (int c = 0; c < commits; c++) begin
      for (int i = 0; i < u_env.NR; i++) u_env.write_rule(i, u_env.random_rule(c % 2 == 1));
      for (int i = 0; i < PROFILES; i++) u_env.write_profile(i, u_env.random_profile());
      u_env.commit_and_wait();
      if (u_env.max_barrier_wait > barrier_done_max)
        u_env.fail($sformatf(
                   "barrier completed %0d cycles after the last arrival", u_env.max_barrier_wait));
      u_env.traffic_on = 1;
      repeat (cycles) @(negedge u_env.clk);
    end
    u_env.drain();
    u_env.check_counters();

    $display("windows %0d in %0d busy cycles, %0d cycles lost", windows_taken, busy_cycles,
             lost_cycles);
    $display("longest window wait %0d (limit %0d), %0d across a barrier", max_window_wait,
             window_wait_max, max_barrier_window_wait);
    $display("longest verdict wait after its window %0d, inside the lane %0d (limit 10)",
             max_verdict_wait, max_lane_wait);
    if (u_env.present_pct == 100 && windows_taken < longint'(commits) * cycles / 2)
      u_env.fail("the ports were not kept busy");
    u_env.finish();
  end

  initial begin
    wait (enable);
    repeat (400000) @(posedge u_env.clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
