// ============================================================================
// tb_cls_verdict.sv : verdict order under backpressure and port resets
// ============================================================================

module tb_cls_verdict (
    input bit enable
);
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

  // --------------------------------------------------------------------------
  // Flush token held over a second port reset
  // --------------------------------------------------------------------------
  // The port keeps a presented token up when a new reset begins. Taken while
  // the port is still in reset, it leaves the port owing a token for the new
  // reset, which it sends after the reset ends, and no window of the port may
  // be taken before that token has left. The bench plays the port's side.
  localparam int HELD_PORT = 2;

  bit held_armed = 0;
  int held_taken = 0;
  bit second_owed = 0;
  int tokens_owed = 1;

  always @(posedge u_env.clk iff enable) begin
    if (held_armed && u_env.vrd_valid[HELD_PORT] && u_env.vrd_ready[HELD_PORT] &&
        u_env.vrd[HELD_PORT].kind == VERDICT_FLUSH) begin
      held_taken++;
      if (held_taken == 1) begin
        if (u_env.port_in_reset[HELD_PORT]) begin
          u_env.vrd_q[HELD_PORT][$].due = u_env.cycle + 100;
          second_owed = 1;
          tokens_owed = 2;
        end else begin
          void'(u_env.vrd_q[HELD_PORT].pop_back());
        end
      end
    end
  end

  task automatic held_flush_case();
    rule_t r;
    u_env.start();
    r = '{value: '0, mask: '0, valid: 1, role: ROLE_TICK, group: 1, profile: 0};
    u_env.write_rule(0, r);
    u_env.commit_and_wait();
    u_env.vrd_delay_max = 0;

    // Two verdicts wait for their descriptors and fill the port's verdict input
    u_env.cdesc_pct = 0;
    repeat (2) u_env.push_random_frame(HELD_PORT);
    repeat (40) @(negedge u_env.clk);

    // First reset, its token stays offered
    u_env.port_reset(HELD_PORT, 3);
    repeat (10) @(negedge u_env.clk);
    if (!(u_env.vrd_valid[HELD_PORT] && !u_env.vrd_ready[HELD_PORT] &&
          u_env.vrd[HELD_PORT].kind == VERDICT_FLUSH))
      u_env.fail("first flush token not held at the classifier");

    // Second reset while the token is held. The token the bench queues for it
    // is held back, and sent or dropped by the port's rule above.
    fork
      u_env.port_reset(HELD_PORT, 40);
    join_none
    @(negedge u_env.clk);
    @(negedge u_env.clk);
    if (u_env.vrd_q[HELD_PORT].size() != 2 || u_env.vrd_q[HELD_PORT][$].v.kind != VERDICT_FLUSH)
      u_env.fail("second token not queued by the bench");
    u_env.vrd_q[HELD_PORT][$].due = 64'h7FFF_FFFF_FFFF;
    held_armed = 1;
    repeat (5) @(negedge u_env.clk);
    u_env.cdesc_pct = 100;
    wait (!u_env.port_in_reset[HELD_PORT]);
    repeat (2) @(negedge u_env.clk);

    // The verdict consumers stall, as the correlator may after a port reset,
    // and the port offers a window once its last token has been taken
    u_env.cvrd_pct = 0;
    u_env.pvrd_pct = 0;
    wait (held_taken == tokens_owed);
    @(negedge u_env.clk);
    u_env.push_random_frame(HELD_PORT);
    repeat (80) @(negedge u_env.clk);
    u_env.cvrd_pct = 100;
    u_env.pvrd_pct = 100;
    u_env.drain();
    u_env.check_counters();
    $display("flush tokens taken %0d, second token owed %0d", held_taken, second_owed);
    u_env.finish();
  endtask

  initial begin
    int cycles;
    int resets;
    int seed;
    wait (enable);

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    if ($test$plusargs("held_flush")) held_flush_case();
    u_env.start();
    for (int i = 0; i < u_env.NR; i++) u_env.write_rule(i, u_env.random_rule(1'b0));
    // A broad last rule keeps most frames in the tick, order and probe lanes
    begin
      rule_t r;
      r = '{value: '0, mask: '0, valid: 1, role: ROLE_PROBE, group: 3, profile: 0};
      u_env.write_rule(u_env.NR - 1, r);
    end
    for (int i = 0; i < PROFILES; i++) u_env.write_profile(i, u_env.random_profile());
    u_env.commit_and_wait();

    u_env.traffic_pct   = 25;
    u_env.vrd_delay_max = 3;
    u_env.traffic_on    = 1;
    resets              = 0;
    for (int t = 0; t < cycles; t += 100) begin
      // Backpressure phases: free, one lane stalled, all lanes choppy
      case ((t / 2000) % 5)
        0: begin
          u_env.cdesc_pct = 100;
          u_env.cvrd_pct  = 100;
          u_env.pdesc_pct = 100;
          u_env.pvrd_pct  = 100;
        end
        1: begin
          u_env.cdesc_pct = 100;
          u_env.cvrd_pct  = 5;
          u_env.pdesc_pct = 100;
          u_env.pvrd_pct  = 50;
        end
        2: begin
          u_env.cdesc_pct = 10;
          u_env.cvrd_pct  = 100;
          u_env.pdesc_pct = 30;
          u_env.pvrd_pct  = 100;
        end
        3: begin
          u_env.cdesc_pct = 100;
          u_env.cvrd_pct  = 100;
          u_env.pdesc_pct = 100;
          u_env.pvrd_pct  = 3;
        end
        default: begin
          u_env.cdesc_pct = 50;
          u_env.cvrd_pct  = 50;
          u_env.pdesc_pct = 50;
          u_env.pvrd_pct  = 50;
        end
      endcase
      if ($urandom % 4 == 0) begin
        automatic int victim = $urandom % u_env.NP;
        fork
          u_env.port_reset(victim, 1 + $urandom % 30);
        join_none
        resets++;
      end
      if ($urandom % 40 == 0) begin
        for (int i = 0; i < u_env.NR - 1; i++) u_env.write_rule(i, u_env.random_rule(1'b0));
        u_env.request_commit();
      end
      repeat (100) @(negedge u_env.clk);
    end
    u_env.cdesc_pct = 100;
    u_env.cvrd_pct  = 100;
    u_env.pdesc_pct = 100;
    u_env.pvrd_pct  = 100;
    u_env.drain();
    u_env.check_counters();
    if (u_env.count_flush == 0 || u_env.count_cvrd == 0 || u_env.count_pvrd == 0)
      u_env.fail("lanes not exercised");
    $display("resets %0d, cvrd %0d, pvrd %0d", resets, u_env.count_cvrd, u_env.count_pvrd);
    u_env.finish();
  end

  initial begin
    wait (enable);
    repeat (600000) @(posedge u_env.clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
