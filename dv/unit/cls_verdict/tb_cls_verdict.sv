// ============================================================================
// tb_cls_verdict.sv : verdict order under backpressure and port resets
// ============================================================================

module tb_cls_verdict (
    input bit enable
);
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

  initial begin
    int cycles;
    int resets;
    int seed;
    wait (enable);

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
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
