// ============================================================================
// tb_cls_barrier_queue.sv : queued commit barriers completed in order
// ============================================================================

module tb_cls_barrier_queue (
    input bit enable
);
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

  localparam int QUEUE_DEPTH = 4;

  task automatic new_rule_set(input int c);
    for (int i = 0; i < u_env.NR; i++) u_env.write_rule(i, u_env.random_rule(c % 2 == 0));
    for (int i = 0; i < PROFILES; i++) u_env.write_profile(i, u_env.random_profile());
  endtask

  // --------------------------------------------------------------------------
  // Coverage of the queue cases
  // --------------------------------------------------------------------------
  int max_queued = 0;
  int early_offer_cycles = 0;  // marker of a later barrier offered behind the head
  int early_marker_taken = 0;  // such a marker taken once its barrier became the head
  int reset_between = 0;  // port reset while two or more barriers were pending
  int close_done = 0;  // barrier_done pulses at most four cycles apart
  int windows_between = 0;  // windows taken between two markers of one port
  bit early_offered[MAX_PORTS];
  bit marker_seen[MAX_PORTS];
  bit window_after_marker[MAX_PORTS];
  bit reset_q[MAX_PORTS];
  longint last_done = -100;

  always @(posedge u_env.clk iff enable) begin
    if (u_env.rst_n) begin
      if (u_env.pend_gen.size() > max_queued) max_queued = u_env.pend_gen.size();
      if (u_env.barrier_done) begin
        if (u_env.cycle - last_done <= 4) close_done++;
        last_done = u_env.cycle;
      end
      for (int p = 0; p < u_env.NP; p++) begin
        if (u_env.win_valid[p] && u_env.win[p].marker && u_env.pend_gen.size() > 1 &&
            int'(u_env.win[p].gen) != u_env.pend_gen[0]) begin
          early_offer_cycles++;
          early_offered[p] = 1;
        end
        if (u_env.win_valid[p] && u_env.win_ready[p]) begin
          if (u_env.win[p].marker) begin
            if (early_offered[p]) early_marker_taken++;
            if (marker_seen[p] && window_after_marker[p]) windows_between++;
            marker_seen[p] = 1;
            window_after_marker[p] = 0;
            early_offered[p] = 0;
          end else begin
            window_after_marker[p] = 1;
          end
        end
        if (u_env.port_in_reset[p] && !reset_q[p]) begin
          if (u_env.pend_gen.size() > 1) reset_between++;
          marker_seen[p]   = 0;
          early_offered[p] = 0;
        end
        reset_q[p] = u_env.port_in_reset[p];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic queue_commits(input int count, input int gap_max);
    for (int n = 0; n < count; n++) begin
      u_env.queue_commit();
      repeat ($urandom % (gap_max + 1)) @(negedge u_env.clk);
    end
  endtask

  task automatic check_status(input int expected_count);
    int status;
    u_env.reg_read('h4, status);
    if (status[0] != 1'b1 || int'(status[6:4]) != expected_count ||
        int'(status[23:16]) != u_env.pend_gen[0] || int'(status[31:24]) != u_env.active_gen)
      u_env.fail($sformatf(
                 "status 0x%08h with %0d barriers pending from generation %0d, active %0d",
                 status,
                 expected_count,
                 u_env.pend_gen[0],
                 u_env.active_gen
                 ));
  endtask

  initial begin
    int rounds;
    wait (enable);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
    begin
      int seed;
      if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    end
    u_env.start();
    u_env.traffic_pct = 25;
    new_rule_set(0);
    u_env.commit_and_wait();
    u_env.traffic_on = 1;
    repeat (300) @(negedge u_env.clk);

    for (int c = 1; c <= rounds; c++) begin
      int victim;
      new_rule_set(c);
      victim = $urandom % u_env.NP;
      u_env.marker_min = 0;
      u_env.marker_delay = (c % 3 == 0) ? 20 : (c % 3 == 1) ? 80 : 250;
      case (c % 6)
        // Three back to back, as the control unit allows
        0: queue_commits(3, 0);
        // Three spread over the first barrier
        1: queue_commits(3, 40);
        // Port reset between two pending barriers
        2: begin
          u_env.marker_delay = 250;
          queue_commits(2, 10);
          repeat ($urandom % 60) @(negedge u_env.clk);
          u_env.port_reset(victim, 10 + $urandom % 40);
          queue_commits(1, 0);
        end
        // Full queue, status while every barrier waits
        3: begin
          u_env.marker_min = 100;
          queue_commits(QUEUE_DEPTH, 0);
          check_status(QUEUE_DEPTH);
        end
        // Every port in reset across three commits, barriers complete back to back
        4: begin
          for (int p = 0; p < u_env.NP; p++) begin
            automatic int q = p;
            fork
              u_env.port_reset(q, 30 + $urandom % 20);
            join_none
          end
          repeat (3) @(negedge u_env.clk);
          queue_commits(3, 2);
        end
        // Port reset after its first marker, two barriers still pending
        default: begin
          u_env.marker_delay = 20;
          u_env.marker_min   = 0;
          queue_commits(2, 0);
          repeat (25 + $urandom % 10) @(negedge u_env.clk);
          u_env.port_reset(victim, 5 + $urandom % 20);
        end
      endcase
      u_env.wait_barrier();
      if (u_env.max_barrier_wait > 16)
        u_env.fail($sformatf(
                   "barrier completed %0d cycles after the last arrival", u_env.max_barrier_wait));
      repeat (100 + $urandom % 300) @(negedge u_env.clk);
    end
    u_env.drain();
    u_env.check_counters();

    $display(
        "queued %0d, early offers %0d, early taken %0d, resets between %0d, close dones %0d, windows between markers %0d",
        max_queued, early_offer_cycles, early_marker_taken, reset_between, close_done,
        windows_between);
    if (u_env.count_barrier != u_env.commit_count)
      u_env.fail($sformatf(
                 "%0d barriers completed for %0d commits", u_env.count_barrier, u_env.commit_count
                 ));
    if (max_queued != QUEUE_DEPTH) u_env.fail("queue never full");
    if (early_marker_taken == 0) u_env.fail("no marker of a later barrier waited behind the head");
    if (reset_between == 0) u_env.fail("no port reset between two pending barriers");
    if (close_done == 0) u_env.fail("no barriers completed back to back");
    if (windows_between == 0) u_env.fail("no windows between two markers of a port");
    u_env.finish();
  end

  initial begin
    wait (enable);
    repeat (600000) @(posedge u_env.clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
