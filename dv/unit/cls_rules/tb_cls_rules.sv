// ============================================================================
// tb_cls_rules.sv : 256 ternary rules, priority across the tree levels
// ============================================================================

module tb_cls_rules;
  import gsb_pkg::*;
  import tb_cls_model_pkg::*;

  tb_cls_env u_env ();

  rule_t none = '{value: '0, mask: '0, valid: 0, role: 0, group: 0, profile: 0};

  // Layouts: every rule, only the last leaf, one rule per leaf at its last
  // position, and overlapping broad rules
  task automatic load_layout(input int layout);
    for (int i = 0; i < u_env.NR; i++) begin
      rule_t r;
      r = u_env.random_rule(1'b1);
      case (layout)
        1: if (i < u_env.NR - 16) r = none;
        2: begin
          if (i % 16 != 15) begin
            r = none;
          end else begin
            // Leaf g wins the frames of port g mod 8 with L3 type g / 8
            r.value = '0;
            r.mask = '0;
            r.value[130:128] = 3'((i / 16) % 8);
            r.mask[130:128] = '1;
            r.value[121:120] = 2'((i / 16) / 8);
            r.mask[121:120] = '1;
            r.valid = 1;
          end
        end
        3: begin
          r.mask &= u_env.field_mask($urandom % 10);
          r.valid = 1;
        end
        default: ;
      endcase
      if (i == u_env.NR - 1 && layout != 2) begin
        r.mask  = '0;
        r.valid = ($urandom % 2);
      end
      u_env.write_rule(i, r);
    end
    for (int i = 0; i < PROFILES; i++) u_env.write_profile(i, u_env.random_profile());
  endtask

  initial begin
    int cycles;
    int leaves_hit;
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 3000;
    u_env.start();
    u_env.traffic_pct = 20;
    for (int layout = 0; layout < 4; layout++) begin
      load_layout(layout);
      u_env.commit_and_wait();
      u_env.traffic_on = 1;
      repeat (cycles) @(negedge u_env.clk);
      u_env.traffic_on = 0;
      u_env.drain();
    end
    leaves_hit = 0;
    for (int g = 0; g < u_env.NR / 16; g++) begin
      int sum;
      sum = 0;
      for (int i = 0; i < 16; i++) sum += u_env.count_hit_rule[16*g+i];
      if (sum != 0) leaves_hit++;
    end
    $display("leaves with hits: %0d of %0d", leaves_hit, u_env.NR / 16);
    if (leaves_hit < u_env.NR / 16) u_env.fail("some leaves of the priority tree never won");
    u_env.check_counters();
    u_env.finish();
  end

  initial begin
    repeat (2000000) @(posedge u_env.clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
