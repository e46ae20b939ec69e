// ============================================================================
// tb_router_swap.sv : bank swaps by timer, command and map commit
// ============================================================================

module tb_router_swap;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int PIPE = 4;  // swap decision to token on the output
  localparam int TOKEN_LIMIT = 8;  // cycles from a trigger to its token

  localparam logic [15:0] R_STATUS = 16'h0004;
  localparam logic [15:0] R_PERIOD = 16'h0008;
  localparam logic [15:0] R_SWAPS = 16'h0024;
  localparam logic [15:0] R_CONFLICTS = 16'h0028;

  `include "router_alone.svh"

  // Every source to histogram (source + shift) mod 32 and to ring source mod 4, no threshold
  task automatic program_maps(int shift);
    for (int s = 0; s < NUM_SOURCES; s++) begin
      reg_write(R_MAP + 16'(4 * s),
                32'((s + shift) % 32) | (32'h1 << 8) | (32'(s % 4) << 16) | (32'h1 << 24));
    end
    for (int r = 0; r < 4; r++) reg_write(R_THRESHOLD + 16'(4 * r), 32'h8000_0000);
  endtask

  int map_shift[int];  // generation to histogram shift

  task automatic do_commit(int gen, bit map_swap);
    @(negedge clk);
    commit.valid    = 1'b1;
    commit.gen      = GEN_W'(gen);
    commit.map_swap = map_swap;
    generation      = GEN_W'(gen);
    @(negedge clk);
    commit = '0;
  endtask

  // --------------------------------------------------------------------------
  // Histogram engine model: busy from the cycle after a freeze
  // --------------------------------------------------------------------------

  int scan_min = 50;
  int scan_max = 200;
  int scan_left = 0;
  bit scan_forced = 0;
  bit scan_history[int];

  always @(negedge clk) begin
    if (rst_n) begin
      if (hist_valid && hist_req.kind == HIST_FREEZE) begin
        scan_left = $urandom_range(scan_max, scan_min);
      end else if (scan_left > 0) begin
        scan_left--;
      end
      scan_busy <= (scan_left > 0) || scan_forced;
    end
  end

  always @(posedge clk) scan_history[cycle] = scan_busy;

  // --------------------------------------------------------------------------
  // Samples
  // --------------------------------------------------------------------------

  int next_id = 1;
  int valid_percent = 0;
  int sample_gens       [$] = '{0};
  int sent_gen          [int];
  int pending_gen       [int];  // samples inside the router, by generation

  for (genvar i = 0; i < 2; i++) begin : g_driver
    always @(negedge clk) begin
      logic        valid_now;
      gsb_sample_t sample_now;
      valid_now  = (i == 0) ? csmp_valid : psmp_valid;
      sample_now = (i == 0) ? csmp : psmp;
      if (rst_n) begin
        if (valid_now && ready_transfer[i]) begin
          sent_gen[int'(sample_now.seq)] = sample_now.gen;
          if (!pending_gen.exists(sample_now.gen)) pending_gen[sample_now.gen] = 0;
          pending_gen[sample_now.gen]++;
          valid_now = 1'b0;
        end
        if (!valid_now && ($urandom_range(99) < valid_percent) && sample_gens.size() > 0) begin
          sample_now         = '0;
          sample_now.gen     = GEN_W'(sample_gens[$urandom_range(sample_gens.size()-1)]);
          sample_now.source  = SOURCE_W'($urandom_range(NUM_SOURCES - 1));
          sample_now.latency = {12'($urandom), ID_W'(next_id)};
          sample_now.seq     = next_id;
          next_id++;
          valid_now = 1'b1;
        end
        drive_input(i, valid_now, sample_now);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stream checker: tokens and the bank of every sample
  // --------------------------------------------------------------------------

  int cur_bank = 0;
  int cur_interval = 0;
  bit split_expected = 0;  // a map swap has opened the new bank
  int split_gen = 0;
  int old_bank = 0;
  int old_interval = 0;
  bit expect_open = 0;  // a FREEZE of a token swap was seen
  bit expect_map_open = 0;
  int map_commit_cycle = 0;
  int floor_cycle = -1;  // cycle the floor passed the split generation
  bit old_frozen = 0;
  int token_swaps = 0;
  int map_swaps = 0;
  int last_token_cycle = -1000;
  int token_cycles                                                     [$];
  int hist_interval                                                    [int];
  int hist_bank                                                        [int];
  bit swaps_allowed = 1;

  always @(negedge clk) begin
    if (rst_n && hist_valid) begin
      unique case (hist_req.kind)
        HIST_FREEZE: begin
          check(!expect_open && !expect_map_open, "freeze while an open was due");
          if (split_expected && floor_cycle >= 0 && !old_frozen) begin
            // End of a map split: the old bank closes
            check(int'(hist_req.bank) == old_bank && int'(hist_req.interval) == old_interval,
                  "split freeze names the wrong bank");
            check(cycle - floor_cycle <= TOKEN_LIMIT, $sformatf(
                  "split freeze %0d cycles after the floor", cycle - floor_cycle));
            old_frozen = 1;
            split_expected = 0;
          end else begin
            check(swaps_allowed, "token swap while swaps must wait");
            check(!split_expected, "token swap during a map split");
            check(int'(hist_req.bank) == cur_bank && int'(hist_req.interval) == cur_interval,
                  $sformatf(
                  "freeze of bank %0d interval %0d, active is %0d/%0d",
                  hist_req.bank,
                  hist_req.interval,
                  cur_bank,
                  cur_interval
                  ));
            check(!scan_history[cycle-PIPE], "token swap decided while the scanner was busy");
            expect_open = 1;
            token_swaps++;
            token_cycles.push_back(cycle);
          end
        end
        HIST_OPEN: begin
          check(expect_open || expect_map_open, "open without a trigger");
          check(
              int'(hist_req.bank) == 1 - cur_bank && int'(hist_req.interval) == ((cur_interval + 1) & 16'hFFFF),
              "open names the wrong bank or interval");
          if (expect_map_open) begin
            check(cycle - map_commit_cycle <= TOKEN_LIMIT, "map open late");
            old_bank = cur_bank;
            old_interval = cur_interval;
            split_expected = 1;
            old_frozen = 0;
            map_swaps++;
          end
          cur_bank = 1 - cur_bank;
          cur_interval = (cur_interval + 1) & 16'hFFFF;
          expect_open = 0;
          expect_map_open = 0;
        end
        default: begin
          int id;
          int gen;
          id = int'(hist_req.value[ID_W-1:0]);
          check(!expect_open, "sample between freeze and open");
          check(sent_gen.exists(id), $sformatf("unknown sample %0d", id));
          gen = sent_gen[id];
          check(int'(hist_req.gen) == gen, "sample generation");
          check(int'(hist_req.hist) == (sample_source[id] + map_shift[gen]) % 32, $sformatf(
                "sample %0d of generation %0d binned with another map", id, gen));
          if (split_expected && older(gen, split_gen)) begin
            check(int'(hist_req.bank) == old_bank && int'(hist_req.interval) == old_interval,
                  $sformatf(
                  "old generation %0d sample in bank %0d interval %0d",
                  gen,
                  hist_req.bank,
                  hist_req.interval
                  ));
          end else begin
            check(!(old_frozen && older(gen, split_gen)),
                  "old generation sample after the old bank froze");
            check(int'(hist_req.bank) == cur_bank && int'(hist_req.interval) == cur_interval,
                  $sformatf(
                  "sample %0d of generation %0d in bank %0d/%0d, active %0d/%0d",
                  id,
                  gen,
                  hist_req.bank,
                  hist_req.interval,
                  cur_bank,
                  cur_interval
                  ));
          end
          hist_interval[id] = hist_req.interval;
          hist_bank[id] = hist_req.bank;
          pending_gen[gen]--;
        end
      endcase
    end
    if (rst_n && dma_valid) begin
      int id;
      id = int'(dma_req.sample.seq);
      check(hist_interval.exists(id) && hist_interval[id] == int'(dma_req.interval), $sformatf(
            "DMA interval of sample %0d differs from its histogram interval", id));
      check(int'(dma_req.ring) == sample_source[id] % 4, "DMA ring");
    end
  end

  // The scanner idle for a while, as the control unit requires before a map commit
  task automatic wait_scan_idle();
    int idle = 0;
    while (idle < 40) begin
      @(negedge clk);
      idle = scan_busy ? 0 : idle + 1;
    end
  endtask

  task automatic quiet(int cycles);
    valid_percent = 0;
    repeat (cycles) @(negedge clk);
  endtask

  function automatic int pending_older(int gen);
    int total = 0;
    foreach (pending_gen[g]) if (older(g, gen)) total += pending_gen[g];
    return total;
  endfunction

  // --------------------------------------------------------------------------
  // Timer and command in one cycle during a scan
  // --------------------------------------------------------------------------

  localparam int PERIOD = 400;

  bit both_seen = 0;

  always @(posedge clk) begin
    if (rst_n && u_router.timer_fire && u_router.swap_command && scan_busy) both_seen = 1;
  end

  // The timer fires while a scan runs, in the same cycle as a SWAP write.
  // Exactly one swap follows the scan, and it restarts the timer, so the next
  // timer swap comes one period after it.
  task automatic timer_command_case();
    logic [31:0] data;
    int          held_cycle;
    scan_min = 700;
    scan_max = 700;
    valid_percent = 60;
    reg_write(R_PERIOD, 32'(PERIOD));
    while (token_swaps < 1) @(negedge clk);

    // The write reaches the router two edges after this one
    @(negedge clk);
    while (!(u_router.timer_on_q && u_router.timer_q == u_router.timer_last_q - 2)) begin
      @(negedge clk);
    end
    reg_write(R_CONTROL, 32'h2);
    @(negedge clk);
    check(both_seen, "timer and command did not meet in one cycle during the scan");
    scan_min = 50;
    scan_max = 50;
    reg_read(R_STATUS, data);
    check(data[1], "SWAP_PENDING not shown while the scan runs");

    while (token_swaps < 2) @(negedge clk);
    held_cycle = token_cycles[$];
    while (token_swaps < 3 && cycle < held_cycle + 2 * PERIOD) @(negedge clk);
    check(token_swaps == 3, "no timer swap after the held one");
    check(token_cycles[$] - held_cycle == PERIOD, $sformatf(
          "timer swap %0d cycles after the held swap, period %0d",
          token_cycles[$] - held_cycle, PERIOD));

    reg_write(R_PERIOD, 32'd0);
    quiet(200);
    reg_read(R_SWAPS, data);
    check(int'(data) == token_swaps, $sformatf("SWAPS %0d, model %0d", data, token_swaps));
  endtask

  // --------------------------------------------------------------------------
  // Reset during a split under traffic
  // --------------------------------------------------------------------------

  // Access presented in the first cycle after the release
  task automatic first_access(input bit write, input logic [15:0] offset, input logic [31:0] data,
                              output logic [31:0] rdata, output bit error);
    rst_n            = 1'b1;
    router_req.valid = 1'b1;
    router_req.write = write;
    router_req.addr  = ROUTER_BASE | 20'(offset);
    router_req.wdata = data;
    @(negedge clk);
    while (!router_rsp.ready) @(negedge clk);
    rdata      = router_rsp.rdata;
    error      = router_rsp.error;
    router_req = '0;
  endtask

  // The router is reset while a map swap splits the banks and samples keep
  // coming. It takes nothing until the scanner first reads idle, answers an
  // access in the first cycle after the release, and starts again from bank
  // 0, interval 0 and empty maps.
  task automatic reset_case();
    logic [31:0] data;
    bit          error;
    scan_min = 100;
    scan_max = 100;
    valid_percent = 80;
    reg_write(R_PERIOD, 32'd300);
    while (token_swaps < 2) @(negedge clk);
    wait_scan_idle();
    program_maps(8);
    map_shift[2] = 8;
    live_floor = 8'd1;
    map_commit_cycle = cycle + 1;
    expect_map_open = 1;
    split_gen = 2;
    do_commit(2, 1'b1);
    sample_gens = '{1, 2};
    repeat (200) @(negedge clk);
    check(u_router.split_q, "no split before the reset");

    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      check(!csmp_ready && !psmp_ready && !hist_valid && !dma_valid, "router active in reset");
    end

    // Model state after reset, with the scanner held busy
    generation       = '0;
    live_floor       = '0;
    commit           = '0;
    scan_left        = 0;
    scan_forced      = 1;
    scan_busy        <= 1'b1;
    cur_bank         = 0;
    cur_interval     = 0;
    split_expected   = 0;
    expect_open      = 0;
    expect_map_open  = 0;
    old_frozen       = 0;
    token_swaps      = 0;
    token_cycles.delete();
    pending_gen.delete();
    sample_gens      = '{1};
    map_shift[1]     = 0;
    map_shift[2]     = -1000;
    first_access(1'b0, R_STATUS, '0, data, error);
    check(!error && data == 0, $sformatf("STATUS 0x%08x, error %0d after reset", data, error));
    reg_access(1'b0, R_MAP, '0, data, error);
    check(!error && data == 0, "MAP 0 not reset");
    reg_read(R_PERIOD, data);
    check(data == 0, "INTERVAL_PERIOD not reset");
    reg_read(R_SWAPS, data);
    check(data == 0, "SWAPS not reset");
    reg_read(R_CONFLICTS, data);
    check(data == 0, "SWAP_CONFLICTS not reset");
    reg_write(R_CONTROL, 32'h2);
    repeat (50) begin
      @(negedge clk);
      check(!csmp_ready && !psmp_ready && !hist_valid, "router active before the scanner read idle");
    end

    // Release the scanner: the held command swap goes first
    scan_forced = 0;
    repeat (TOKEN_LIMIT + 4) @(negedge clk);
    check(token_swaps == 1, "held command swap not issued once after the scanner read idle");
    wait_scan_idle();
    program_maps(0);
    do_commit(1, 1'b0);
    repeat (300) @(negedge clk);
    reg_read(R_STATUS, data);
    check(data == 32'h0001_0001, $sformatf("STATUS 0x%08x after one swap", data));
    reg_read(R_SWAPS, data);
    check(data == 1, $sformatf("SWAPS %0d after one swap", data));
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    logic [31:0] data;
    int          swaps_before;

    release_reset();

    program_maps(0);
    do_commit(1, 1'b0);
    map_shift[0] = 0;
    map_shift[1] = 0;
    sample_gens = '{1};
    // Generation 0 has no map and must never be sent
    map_shift[0] = -1000;

    if ($test$plusargs("same_cycle")) begin
      timer_command_case();
      finish_test();
    end
    if ($test$plusargs("reset")) begin
      reset_case();
      finish_test();
    end

    // Timer swaps, scanner fast
    scan_min = 20;
    scan_max = 60;
    valid_percent = 80;
    reg_write(R_PERIOD, 32'd500);
    repeat (5200) @(negedge clk);
    check(token_swaps >= 9 && token_swaps <= 11, $sformatf(
          "%0d timer swaps in 5,200 cycles at 500", token_swaps));
    for (int k = 1; k < token_cycles.size(); k++) begin
      check(token_cycles[k] - token_cycles[k-1] == 500, $sformatf(
            "timer swaps %0d cycles apart", token_cycles[k] - token_cycles[k-1]));
    end

    // Scanner slower than the period: every swap waits for the scan
    token_cycles.delete();
    scan_min = 700;
    scan_max = 900;
    swaps_before = token_swaps;
    repeat (6000) @(negedge clk);
    check(token_swaps - swaps_before >= 5 && token_swaps - swaps_before <= 8, $sformatf(
          "%0d swaps with a slow scanner", token_swaps - swaps_before));
    reg_write(R_PERIOD, 32'd0);
    repeat (1000) @(negedge clk);

    // Command swaps: one at once when idle, held while the scan runs, collapsed
    swaps_before = token_swaps;
    scan_min = 300;
    scan_max = 300;
    while (scan_busy) @(negedge clk);
    reg_write(R_CONTROL, 32'h2);
    repeat (TOKEN_LIMIT) @(negedge clk);
    check(token_swaps == swaps_before + 1, "command swap not issued");
    repeat (20) @(negedge clk);
    check(scan_busy, "scanner model not busy after the freeze");
    reg_write(R_CONTROL, 32'h2);
    reg_write(R_CONTROL, 32'h2);
    reg_read(R_STATUS, data);
    check(data[1], "SWAP_PENDING not shown");
    repeat (100) @(negedge clk);
    check(token_swaps == swaps_before + 1, "command swap issued during the scan");
    while (scan_busy) @(negedge clk);
    repeat (TOKEN_LIMIT + 2) @(negedge clk);
    check(token_swaps == swaps_before + 2, "held command swaps did not give exactly one swap");
    while (scan_busy) @(negedge clk);
    repeat (20) @(negedge clk);
    check(token_swaps == swaps_before + 2, "extra swap after the held one");

    // Map commit: generation split between the banks
    scan_min = 100;
    scan_max = 200;
    while (scan_busy) @(negedge clk);
    program_maps(8);
    map_shift[2] = 8;
    live_floor = 8'd1;
    valid_percent = 90;
    repeat (50) @(negedge clk);
    reg_write(R_PERIOD, 32'd100);
    map_commit_cycle = cycle + 1;
    floor_cycle = -1;
    old_frozen = 0;
    expect_map_open = 1;
    split_gen = 2;
    do_commit(2, 1'b1);
    // Older samples keep coming for a while, interleaved with the new generation
    repeat (40) @(negedge clk);
    sample_gens   = '{1, 2};
    swaps_allowed = 0;
    repeat (600) @(negedge clk);
    reg_read(R_STATUS, data);
    check(data[2] && data[15:8] == 8'd2, "split not shown in STATUS");
    sample_gens = '{2};
    repeat (4) @(negedge clk);
    while (pending_older(2) != 0) @(negedge clk);
    @(negedge clk);
    live_floor  = 8'd2;
    floor_cycle = cycle;
    repeat (TOKEN_LIMIT + 2) @(negedge clk);
    check(old_frozen, "old bank not frozen after the floor passed");
    swaps_allowed = 1;
    // The timer swap that waited for the split goes after the scan
    swaps_before  = token_swaps;
    repeat (400) @(negedge clk);
    check(token_swaps > swaps_before, "timer swap lost after the split");
    reg_write(R_PERIOD, 32'd0);

    // A map commit during a split is refused and counted
    wait_scan_idle();
    map_shift[3] = 8;
    map_commit_cycle = cycle + 1;
    floor_cycle = -1;
    old_frozen = 0;
    expect_map_open = 1;
    split_gen = 3;
    do_commit(3, 1'b1);
    sample_gens = '{2, 3};
    repeat (100) @(negedge clk);
    reg_read(R_CONFLICTS, data);
    check(data == 0, "conflict counted for a clean map swap");
    map_shift[4] = 8;
    do_commit(4, 1'b1);
    repeat (20) @(negedge clk);
    reg_read(R_CONFLICTS, data);
    check(data == 1, "map commit during a split not counted as a conflict");
    sample_gens = '{4};
    while (pending_older(4) != 0) @(negedge clk);
    @(negedge clk);
    live_floor  = 8'd4;
    floor_cycle = cycle;
    repeat (TOKEN_LIMIT + 2) @(negedge clk);
    check(old_frozen, "old bank not frozen after the second split");

    quiet(100);
    reg_read(R_SWAPS, data);
    check(int'(data) == token_swaps + map_swaps, $sformatf(
          "SWAPS %0d, model %0d", data, token_swaps + map_swaps));
    check(router_busy == '0, "busy slots when idle");
    $display("token swaps %0d, map swaps %0d, samples %0d", token_swaps, map_swaps, next_id - 1);

    finish_test();
  end

endmodule
