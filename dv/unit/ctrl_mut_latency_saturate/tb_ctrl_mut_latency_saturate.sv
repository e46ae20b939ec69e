// ============================================================================
// tb_ctrl_mut_latency_saturate.sv : commit latency registers near saturation
// ============================================================================

module tb_ctrl_mut_latency_saturate;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LATENCY_LIMIT = 32'hFFFF;
  localparam int BARRIER_DELAY = 40;

  // Holds around the point where the latency reaches LATENCY_LIMIT
  localparam int HOLD_CYCLES[5] = '{0, 65400, 65495, 65530, 80000};

  `include "ctrl_alone.svh"

  // --------------------------------------------------------------------------
  // Classifier barrier model
  // --------------------------------------------------------------------------

  // Every accepted commit completes its barrier a fixed time after T_c
  int accepted_cycle[$];
  int barrier_due[$];

  always @(negedge clk) begin
    barrier_done <= 1'b0;
    if (rst_n) begin
      if (commit.valid) begin
        accepted_cycle.push_back(cycle);
        barrier_due.push_back(cycle + COMMIT_LEAD + BARRIER_DELAY);
      end
      if (barrier_due.size() > 0 && cycle >= barrier_due[0]) begin
        void'(barrier_due.pop_front());
        barrier_done <= 1'b1;
      end
    end
  end

  // Commit held by busy slots for hold cycles; returns the measured latency
  task automatic held_commit(int hold, output int measured);
    logic [1:0] resp;
    int         handshake_cycle;
    int         accepted_before;
    accepted_before = accepted_cycle.size();
    slot_busy = (hold > 0) ? '1 : '0;
    axi_write(REG_COMMIT, 32'h1, resp);
    handshake_cycle = write_handshake_cycle;
    check(resp == OKAY, "commit write failed");
    repeat (hold) @(negedge clk);
    if (hold > 0) begin
      check(accepted_cycle.size() == accepted_before, "commit accepted with every slot busy");
    end
    slot_busy = '0;
    while (!(accepted_cycle.size() > accepted_before)) @(negedge clk);
    measured = accepted_cycle[accepted_before] - handshake_cycle + COMMIT_LEAD;
    while (barrier_due.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    int          measured;
    int          expected;
    int          expected_max;
    logic [31:0] data;

    expected_max = 0;
    release_reset();

    // Latency and maximum against the saturating model
    foreach (HOLD_CYCLES[i]) begin
      held_commit(HOLD_CYCLES[i], measured);
      expected = (measured > LATENCY_LIMIT) ? LATENCY_LIMIT : measured;
      if (expected > expected_max) expected_max = expected;
      read_reg(REG_LATENCY, data);
      check(data == 32'(expected), $sformatf(
            "hold %0d: latency %0d, measured %0d, expected %0d",
            HOLD_CYCLES[i],
            data,
            measured,
            expected
            ));
      read_reg(REG_LATENCY_MAX, data);
      check(data == 32'(expected_max), $sformatf(
            "hold %0d: latency max %0d, expected %0d", HOLD_CYCLES[i], data, expected_max));
      $display("hold %0d: measured latency %0d, register %0d", HOLD_CYCLES[i], measured, expected);
    end
    check(expected_max == LATENCY_LIMIT, "no commit reached saturation");

    // Clear, then a short commit sets a fresh maximum
    read_reg(REG_COMMIT_COUNT, data);
    check(data == 32'(accepted_cycle.size()), $sformatf("commit count %0d", data));
    write_ok(REG_CONTROL, 32'h1);
    read_reg(REG_LATENCY_MAX, data);
    check(data == 32'h0, $sformatf("latency max %0d after clear", data));
    held_commit(0, measured);
    read_reg(REG_LATENCY_MAX, data);
    check(data == 32'(measured), $sformatf(
          "latency max %0d after clear, measured %0d", data, measured));
    read_reg(REG_LATENCY, data);
    check(data == 32'(measured), $sformatf("latency %0d after clear, measured %0d", data, measured
          ));

    finish_test();
  end

endmodule
