// ============================================================================
// tb_router_hist.sv : control, router and histogram engine under commits
// ============================================================================

module tb_router_hist;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  localparam gsb_cfg_t CFG = GSB_CFG_SMALL;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int COMMITS = 40;
  localparam logic [19:0] HIST_STATUS = 20'h60000;
  localparam logic [19:0] HIST_FROZEN = 20'h6000C;
  localparam logic [19:0] HIST_COUNT_LO = 20'h61000;
  localparam logic [19:0] ROUTER_STATUS = 20'h50004;

  // Map commit bound: one scan plus 64 cycles of wait, on top of the
  // latency of a commit with a free slot
  localparam int SCAN_CYCLES = CFG.num_hists * (CFG.num_bins + 19);
  localparam int MAP_WAIT_LIMIT = 64;
  localparam int FREE_LATENCY = 35;
  localparam int MAP_LATENCY_LIMIT = SCAN_CYCLES + MAP_WAIT_LIMIT + FREE_LATENCY;
  localparam int STATUS_SWAP_PENDING = 1;
  localparam int STATUS_SPLIT_ACTIVE = 2;

  logic         [NUM_SLOTS-1:0] slot_busy;
  logic                         scan_busy;
  logic         [NUM_SLOTS-1:0] hist_busy;
  gsb_irq_src_t                 hist_irq;

  `include "ctrl_bench.svh"
  `include "ctrl_axil.svh"

  localparam logic [REGP_COUNT-1:0] STUB_SKIP = 1 << REGP_ROUTER | 1 << REGP_HIST;

  `include "ctrl_stubs.svh"
  `include "router_dut.svh"
  `include "upstream_model.svh"

  initial stub_delay = '{default: STUB_AT_ONCE};

  assign slot_busy = upstream_busy | router_busy | hist_busy;

  gsb_hist #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_hist (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (reg_req[REGP_HIST]),
      .reg_rsp   (reg_rsp[REGP_HIST]),
      .commit    (commit),
      .hist_valid(hist_valid),
      .hist_req  (hist_req),
      .scan_busy (scan_busy),
      .busy_slot (hist_busy),
      .irq_src   (hist_irq)
  );

  // --------------------------------------------------------------------------
  // Stream model: counts per interval
  // --------------------------------------------------------------------------

  bit debug = 0;
  initial debug = $test$plusargs("debug");

  always @(negedge clk) begin
    if (debug && rst_n && hist_valid && hist_req.kind != HIST_SAMPLE) begin
      $display("%0d token %s bank %0d interval %0d", cycle, hist_req.kind.name(), hist_req.bank,
               hist_req.interval);
    end
  end

  // Expected count of every histogram in every interval
  int interval_count[int][int];

  int opens = 0;
  int commit_cycle = 0;

  always @(negedge clk) begin
    if (rst_n && commit.valid) commit_cycle = cycle;
  end

  always @(negedge clk) begin
    if (rst_n && hist_valid) begin
      if (hist_req.kind == HIST_OPEN) opens++;
      check_stream(hist_req);
      if (hist_req.kind == HIST_SAMPLE) begin
        if (!interval_count[hist_req.interval].exists(hist_req.hist)) begin
          interval_count[hist_req.interval][hist_req.hist] = 0;
        end
        interval_count[hist_req.interval][hist_req.hist]++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Source mapped past the histogram count
  // --------------------------------------------------------------------------

  // Source 0 gets a HIST value past the build's histograms in every settings
  // slot, slot 0 included, which bank tokens read with generation 0. Its
  // samples send no histogram request, and timer swaps must run as usual.
  task automatic map_past_count();
    int swaps_before;
    write_map(0, CFG.num_hists + 3);
    for (int k = 0; k < NUM_SLOTS; k++) begin
      write_ok(REG_COMMIT, 32'h1);
      while (model_generation < k + 2) @(negedge clk);
    end
    swaps_before = freezes;
    repeat (8000) @(negedge clk);
    check(freezes >= swaps_before + 2, $sformatf(
          "%0d timer swaps in 8,000 cycles at 2,500", freezes - swaps_before));
  endtask

  // --------------------------------------------------------------------------
  // Map commits behind waiting swaps
  // --------------------------------------------------------------------------

  // Map commit with its latency as the testbench measures it. A commit not
  // accepted within twice the bound fails, and the timer is then turned off
  // to let it through.
  task automatic map_commit(string label, output int measured);
    int          generation_before;
    int          handshake_cycle;
    logic [31:0] data;
    write_map($urandom_range(NUM_SOURCES - 1), $urandom_range(CFG.num_hists - 1));
    generation_before = model_generation;
    write_ok(REG_COMMIT, 32'h1);
    handshake_cycle = write_handshake_cycle;
    while (model_generation == generation_before && cycle - handshake_cycle < 2 * MAP_LATENCY_LIMIT) begin
      @(negedge clk);
    end
    if (model_generation == generation_before) begin
      check(0, $sformatf(
            "%s: map commit not accepted after %0d cycles", label, cycle - handshake_cycle));
      write_ok(ROUTER_PERIOD, 32'd0);
      while (model_generation == generation_before) @(negedge clk);
    end
    measured = commit_cycle - handshake_cycle + COMMIT_LEAD;
    read_reg(REG_LATENCY, data);
    check(int'(data) == measured, $sformatf(
          "%s: latency register %0d, measured %0d", label, data, measured));
    check(measured <= MAP_LATENCY_LIMIT, $sformatf(
          "%s: map commit latency %0d, limit %0d", label, measured, MAP_LATENCY_LIMIT));
  endtask

  task automatic wait_router_idle();
    logic [31:0] status;
    do begin
      repeat (20) @(negedge clk);
      read_reg(ROUTER_STATUS, status);
    end while (scan_busy || status[STATUS_SWAP_PENDING] || status[STATUS_SPLIT_ACTIVE]);
  endtask

  // A command swap waits behind a running scan, then a map commit arrives.
  // The commit must take the end of the scan and serve the command swap.
  task automatic swap_wait();
    int          freezes_before;
    int          swap_cycle;
    int          second_swap;
    int          opens_after;
    int          measured;
    logic [31:0] status;
    write_ok(ROUTER_PERIOD, 32'd0);
    for (int k = 0; k < 3; k++) begin
      // A map write not yet committed must not hold the first swap
      wait_router_idle();
      write_map($urandom_range(NUM_SOURCES - 1), $urandom_range(CFG.num_hists - 1));
      freezes_before = freezes;
      write_ok(ROUTER_CONTROL, 32'h2);
      swap_cycle = cycle;
      read_reg(ROUTER_STATUS, status);
      check(!status[STATUS_SWAP_PENDING], "command swap held with the scanner idle");
      second_swap = SCAN_CYCLES / 4 + $urandom_range(100);
      while (freezes == freezes_before) @(negedge clk);
      while (!scan_busy) @(negedge clk);
      while (cycle - swap_cycle < second_swap) @(negedge clk);
      write_ok(ROUTER_CONTROL, 32'h2);
      read_reg(ROUTER_STATUS, status);
      check(status[STATUS_SWAP_PENDING] && scan_busy, "command swap not waiting behind the scan");

      map_commit("command swap waiting", measured);
      opens_after = opens;
      read_reg(ROUTER_STATUS, status);
      check(!status[STATUS_SWAP_PENDING], "map swap left the command swap waiting");
      $display("command swap waiting: map commit latency %0d", measured);

      // Only the map swap opens a bank until the next request
      wait_router_idle();
      repeat (100) @(negedge clk);
      check(opens == opens_after, $sformatf(
            "%0d bank opens after the map swap, expected none", opens - opens_after));
    end
  endtask

  // Timer at half a scan, so a timer swap waits behind every scan. Map
  // commits at random points of a scan must still be accepted within the
  // bound.
  task automatic short_interval();
    int freezes_before;
    int measured;
    int worst = 0;
    for (int k = 0; k < 6; k++) begin
      write_ok(ROUTER_PERIOD, 32'(SCAN_CYCLES / 2));
      freezes_before = freezes;
      while (freezes == freezes_before) @(negedge clk);
      while (!scan_busy) @(negedge clk);
      repeat ($urandom_range(SCAN_CYCLES - 1)) @(negedge clk);
      map_commit("short interval", measured);
      if (measured > worst) worst = measured;
    end
    $display("short interval: worst map commit latency %0d, limit %0d", worst, MAP_LATENCY_LIMIT);
    write_ok(ROUTER_PERIOD, 32'd0);
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    logic [31:0] data;
    logic [ 1:0] resp;

    clear_settings();
    release_reset();

    // The histogram engine clears its banks first; the router waits for it
    while (scan_busy) @(negedge clk);
    start_traffic();
    if ($test$plusargs("map_past_count")) map_past_count();
    else if ($test$plusargs("swap_wait")) swap_wait();
    else if ($test$plusargs("short_interval")) short_interval();
    else run_commits(COMMITS, CFG.num_hists - 1, 1'b1);
    drain_upstream();

    // Close the last interval by command and compare its counts
    begin
      int freezes_before;
      freezes_before = freezes;
      write_ok(ROUTER_CONTROL, 32'h2);
      while (freezes == freezes_before) @(negedge clk);
      repeat (20) @(negedge clk);
      while (scan_busy) @(negedge clk);
    end
    axi_read(HIST_STATUS, data, resp);
    check(data[1], "no frozen bank after the last swap");
    begin
      logic [31:0] frozen;
      logic [31:0] bank0;
      logic [31:0] bank1;
      axi_read(HIST_FROZEN, frozen, resp);
      axi_read(HIST_STATUS + 20'h4, bank0, resp);
      axi_read(HIST_STATUS + 20'h8, bank1, resp);
      if (debug) begin
        $display("%0d status %08h frozen %0d bank0 %0d bank1 %0d", cycle, data, frozen, bank0,
                 bank1);
        $display("engine: frozen_valid %0d frozen_bank %0d frozen_interval %0d active %0d",
                 u_hist.frozen_valid_q, u_hist.frozen_bank_q, u_hist.frozen_interval_q,
                 u_hist.active_bank_q);
      end
      for (int h = 0; h < CFG.num_hists; h++) begin
        int expected_count;
        expected_count = (interval_count.exists(frozen) && interval_count[frozen].exists(h)) ?
            interval_count[frozen][h] : 0;
        axi_read(HIST_COUNT_LO + 20'(h * 'h40), data, resp);
        if (debug) $display("histogram %0d count %0d expected %0d", h, data, expected_count);
        check(int'(data) == expected_count, $sformatf(
              "interval %0d histogram %0d count %0d, expected %0d", frozen, h, data, expected_count
              ));
      end
      $display("last interval %0d checked", frozen);
    end
    check_router_totals();

    finish_test();
  end

endmodule
