// ============================================================================
// tb_cls_random.sv : random frames, rules, commits and backpressure
// ============================================================================

module tb_cls_random (
    input bit enable
);
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

  initial begin
    int frames;
    int commits;
    int seed;
    wait (enable);

    if (!$value$plusargs("commits=%d", commits)) commits = 4;
    if (!$value$plusargs("cycles=%d", frames)) frames = 4000;
    if (!$value$plusargs("bp=%d", u_env.cdesc_pct)) u_env.cdesc_pct = 100;
    u_env.cvrd_pct  = u_env.cdesc_pct;
    u_env.pdesc_pct = u_env.cdesc_pct;
    u_env.pvrd_pct  = u_env.cdesc_pct;
    if (!$value$plusargs("traffic=%d", u_env.traffic_pct)) u_env.traffic_pct = 12;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    u_env.start();
    for (int c = 0; c < commits; c++) begin
      for (int i = 0; i < u_env.NR; i++) u_env.write_rule(i, u_env.random_rule(c % 2 == 1));
      for (int i = 0; i < PROFILES; i++) u_env.write_profile(i, u_env.random_profile());
      u_env.commit_and_wait();
      u_env.traffic_on = 1;
      repeat (frames) @(negedge u_env.clk);
    end
    u_env.drain();
    u_env.check_counters();
    u_env.finish();
  end

  initial begin
    wait (enable);
    repeat (400000) @(posedge u_env.clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
