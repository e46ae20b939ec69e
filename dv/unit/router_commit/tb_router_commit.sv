// ============================================================================
// tb_router_commit.sv : control and router, map commits split the banks
// ============================================================================

module tb_router_commit;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int COMMITS = 40;

  logic [NUM_SLOTS-1:0] slot_busy;
  logic                 scan_busy = 1'b0;

  `include "ctrl_bench.svh"
  `include "ctrl_axil.svh"

  localparam logic [REGP_COUNT-1:0] STUB_SKIP = 1 << REGP_ROUTER;

  `include "ctrl_stubs.svh"
  `include "router_dut.svh"
  `include "upstream_model.svh"

  initial stub_delay = '{default: STUB_AT_ONCE};

  assign slot_busy = upstream_busy | router_busy;

  // --------------------------------------------------------------------------
  // Histogram model: scans after a freeze
  // --------------------------------------------------------------------------

  int scan_left = 0;
  int scan_bank = 0;

  bit debug = 0;
  initial debug = $test$plusargs("debug");
  logic [GEN_W-1:0] floor_seen = '0;
  always @(negedge clk) begin
    if (debug && rst_n) begin
      if (commit.valid)
        $display("%0d commit gen %0d map_swap %0d", cycle, commit.gen, commit.map_swap);
      if (hist_valid && hist_req.kind != HIST_SAMPLE)
        $display(
            "%0d token %s bank %0d interval %0d",
            cycle,
            hist_req.kind.name(),
            hist_req.bank,
            hist_req.interval
        );
      if (live_floor != floor_seen) $display("%0d floor %0d", cycle, live_floor);
      if (barrier_done) $display("%0d barrier done", cycle);
      floor_seen = live_floor;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (hist_valid) begin
        if (hist_req.kind == HIST_OPEN) begin
          check(scan_left == 0 || scan_bank != int'(hist_req.bank), "open of a bank under scan");
        end
        check_stream(hist_req);
        if (hist_req.kind == HIST_FREEZE) begin
          scan_left = $urandom_range(400, 100);
          scan_bank = hist_req.bank;
        end
      end else if (scan_left > 0) begin
        scan_left--;
      end
      scan_busy <= (scan_left > 0);
    end
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    clear_settings();
    release_reset();

    start_traffic();
    run_commits(COMMITS, 31, 1'b0);
    drain_upstream();
    check_router_totals();

    finish_test();
  end

endmodule
