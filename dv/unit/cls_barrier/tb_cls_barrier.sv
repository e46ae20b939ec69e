// ============================================================================
// tb_cls_barrier.sv : commit barrier, arrival orders and ports in reset
// ============================================================================

module tb_cls_barrier (
    input bit enable
);
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

  task automatic new_rule_set(input int c);
    for (int i = 0; i < u_env.NR; i++) u_env.write_rule(i, u_env.random_rule(c % 2 == 0));
    for (int i = 0; i < PROFILES; i++) u_env.write_profile(i, u_env.random_profile());
  endtask

  int status;

  initial begin
    int rounds;
    wait (enable);
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 18;
    begin
      int seed;
      if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    end
    u_env.start();
    u_env.traffic_pct = 15;
    new_rule_set(0);
    u_env.commit_and_wait();
    u_env.traffic_on = 1;
    repeat (300) @(negedge u_env.clk);

    for (int c = 1; c <= rounds; c++) begin
      int scenario;
      int victim;
      new_rule_set(c);
      scenario = c % 7;
      victim = $urandom % u_env.NP;
      u_env.marker_delay = (c % 3 == 0) ? 0 : (c % 3 == 1) ? 30 : 200;
      case (scenario)
        // Port in reset at the commit, released in mid-barrier
        1: begin
          fork
            u_env.port_reset(victim, 60);
          join_none
          repeat (10) @(negedge u_env.clk);
          u_env.request_commit();
        end
        // Port enters reset in mid-barrier
        2: begin
          u_env.request_commit();
          repeat ($urandom % 20) @(negedge u_env.clk);
          u_env.port_reset(victim, 10 + $urandom % 40);
        end
        // Every port in reset at the commit
        3: begin
          for (int p = 0; p < u_env.NP; p++) begin
            automatic int q = p;
            fork
              u_env.port_reset(q, 20 + $urandom % 30);
            join_none
          end
          repeat (5) @(negedge u_env.clk);
          u_env.request_commit();
        end
        // Stale marker before the commit, status while pending
        4: begin
          u_env.push_marker(victim, u_env.active_gen);
          repeat (20) @(negedge u_env.clk);
          u_env.marker_delay = 300;
          u_env.request_commit();
          u_env.reg_read('h4, status);
          if (status[0] != 1'b1 || status[23:16] != 8'(u_env.tb_gen))
            u_env.fail($sformatf("status 0x%08h while the barrier is pending", status));
        end
        // Marker of the next generation offered before the commit
        5: begin
          if (!u_env.port_in_reset[victim] && !u_env.resume_wait[victim]) begin
            u_env.push_marker(victim, u_env.tb_gen + 1);
            u_env.port_gen[victim] = u_env.tb_gen + 1;
            u_env.early_marker[victim] = 1;
          end
          repeat (30) @(negedge u_env.clk);
          u_env.request_commit();
        end
        default: u_env.request_commit();
      endcase
      u_env.wait_barrier();
      if (u_env.max_barrier_wait > 16)
        u_env.fail($sformatf(
                   "barrier completed %0d cycles after the last arrival", u_env.max_barrier_wait));
      repeat (200 + $urandom % 300) @(negedge u_env.clk);
    end
    u_env.drain();
    u_env.check_counters();
    if (u_env.count_stale == 0) u_env.fail("no stale marker was exercised");
    u_env.finish();
  end

  initial begin
    wait (enable);
    repeat (400000) @(posedge u_env.clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
