// ============================================================================
// tb_hist_engine.sv : histogram engine against a bin and statistics model
// ============================================================================

module tb_hist_engine
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG = GSB_CFG_SMALL
);

  localparam int NH = CFG.num_hists;
  localparam int NB = CFG.num_bins;
  localparam int WATCHDOG = 500_000 * NH;
  localparam int BIN_BASE = 32'h80000;
  localparam int HIST_BASE = 32'h60000;

  // Register offsets, from the register table
  localparam int OFS_STATUS = 'h0000;
  localparam int OFS_BANK0_INTERVAL = 'h0004;
  localparam int OFS_FROZEN_INTERVAL = 'h000C;
  localparam int OFS_RESULT = 'h0400;
  localparam int OFS_STATS = 'h1000;
  localparam int OFS_MAP = 'h8000;
  localparam int OFS_FRACTION = 'h8400;

  localparam int ST_ACTIVE_BANK = 0;
  localparam int ST_FROZEN_VALID = 1;
  localparam int ST_FROZEN_BANK = 2;
  localparam int ST_SCAN_BUSY = 3;
  localparam int ST_INIT_BUSY = 4;
  localparam int ST_RESULT_VALID = 5;

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;
  int   cycle = 0;
  int   phases;
  int   seed;

  always #1.0 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  gsb_reg_req_t                  reg_req;
  gsb_reg_rsp_t                  reg_rsp;
  gsb_commit_t                   commit;
  logic                          hist_valid;
  gsb_hist_req_t                 hist_req;
  logic                          scan_busy;
  logic          [NUM_SLOTS-1:0] busy_slot;
  gsb_irq_src_t                  irq_src;

  gsb_hist #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (reg_req),
      .reg_rsp   (reg_rsp),
      .commit    (commit),
      .hist_valid(hist_valid),
      .hist_req  (hist_req),
      .scan_busy (scan_busy),
      .busy_slot (busy_slot),
      .irq_src   (irq_src)
  );

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  typedef struct {
    int mode;
    int shift;
    int offset;
  } map_t;

  map_t               shadow_map         [       NH];
  map_t               slot_map           [NUM_SLOTS]           [NH];
  int unsigned        shadow_fraction    [QUANTILES];
  int unsigned        fraction           [QUANTILES];

  longint             model_bins         [        2]           [NH] [NB];
  longint             model_count        [        2]           [NH];
  int                 model_min          [        2]           [NH];
  int                 model_max          [        2]           [NH];
  logic        [63:0] model_sum          [        2]           [NH];
  logic        [95:0] model_sumsq        [        2]           [NH];
  int                 model_interval     [        2];

  // Counts wrap modulo 2^48, as the sums wrap modulo their widths
  localparam longint COUNT_MASK = 64'hffff_ffff_ffff;

  int                 underflow_hits = 0;
  int                 overflow_hits = 0;
  int                 mode_hits          [        2] = '{0, 0};
  int                 quiet_hist = -1;
  bit                 tame = 0;

  function automatic int map_value(map_t map, int value);
    longint x;
    longint y;
    longint r;
    int     e;
    x = longint'(value) - longint'(map.offset);
    if (x < 0) return HIST_UNDERFLOW_BIN;
    y = x >> map.shift;
    if (map.mode == 1 || y < 16) begin
      r = y;
    end else begin
      e = 0;
      while ((y >> (e + 1)) != 0) e++;
      r = longint'(e - 3) * 16 + ((y >> (e - 4)) & 15);
    end
    if (r >= NB - 2) return NB - 1;
    return int'(r) + 1;
  endfunction

  function automatic void model_open(int bank, int interval);
    model_interval[bank] = interval;
    for (int h = 0; h < NH; h++) begin
      for (int b = 0; b < NB; b++) model_bins[bank][h][b] = 0;
      model_count[bank][h] = 0;
      model_min[bank][h]   = 0;
      model_max[bank][h]   = 0;
      model_sum[bank][h]   = '0;
      model_sumsq[bank][h] = '0;
    end
  endfunction

  function automatic void model_sample(int bank, int hist, int gen, int value);
    int     bin;
    longint square;
    bin = map_value(slot_map[gen%NUM_SLOTS][hist], value);
    if (bin == HIST_UNDERFLOW_BIN) underflow_hits++;
    else if (bin == NB - 1) overflow_hits++;
    else mode_hits[slot_map[gen%NUM_SLOTS][hist].mode]++;
    model_bins[bank][hist][bin] = (model_bins[bank][hist][bin] + 1) & COUNT_MASK;
    if (model_count[bank][hist] == 0 || value < model_min[bank][hist])
      model_min[bank][hist] = value;
    if (model_count[bank][hist] == 0 || value > model_max[bank][hist])
      model_max[bank][hist] = value;
    model_count[bank][hist] = (model_count[bank][hist] + 1) & COUNT_MASK;
    model_sum[bank][hist] += 64'(longint'(value));
    square = longint'(value) * longint'(value);
    model_sumsq[bank][hist] += 96'(square);
  endfunction

  function automatic int model_quantile(int bank, int hist, int k, output bit valid);
    logic   [79:0] product;
    longint        target;
    longint        running;
    valid = 1'b0;
    if (model_count[bank][hist] == 0) return 0;
    product = 80'(model_count[bank][hist]) * 80'(fraction[k]);
    target  = longint'((product + 80'(65535)) >> 16);
    if (target < 1) target = 1;
    running = 0;
    for (int b = 0; b < NB; b++) begin
      running += model_bins[bank][hist][b];
      if (running >= target) begin
        valid = 1'b1;
        return b;
      end
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Register bus
  // --------------------------------------------------------------------------

  bit reg_lock = 0;

  task automatic reg_access(input bit write, input int addr, input int wdata, output int rdata,
                            output bit error);
    int waited;
    while (reg_lock) @(negedge clk);
    reg_lock      = 1;
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = REG_ADDR_W'(addr);
    reg_req.wdata = wdata;
    waited        = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!reg_rsp.ready);
    if (waited > 64) fail($sformatf("register answer took %0d cycles", waited));
    rdata         = reg_rsp.rdata;
    error         = reg_rsp.error;
    reg_req.valid = 1'b0;
    @(negedge clk);
    reg_lock = 0;
  endtask

  task automatic reg_read(input int addr, output int rdata);
    bit error;
    reg_access(1'b0, addr, 0, rdata, error);
    if (error) fail($sformatf("read of 0x%05x returned an error", addr));
  endtask

  task automatic reg_write(input int addr, input int wdata);
    int rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("write of 0x%05x returned an error", addr));
  endtask

  task automatic expect_error(input bit write, input int addr);
    int rdata;
    bit error;
    reg_access(write, addr, 32'h1234_5678, rdata, error);
    if (!error) fail($sformatf("access to 0x%05x (write %0d) gave no error", addr, write));
  endtask

  // --------------------------------------------------------------------------
  // Request stream
  // --------------------------------------------------------------------------

  int generation = 0;

  task automatic send(gsb_hist_kind_e kind, int bank, int interval, int hist, int gen, int value);
    hist_valid        = 1'b1;
    hist_req.kind     = kind;
    hist_req.bank     = bank[0];
    hist_req.interval = INTERVAL_W'(interval);
    hist_req.hist     = HIST_W'(hist);
    hist_req.gen      = GEN_W'(gen);
    hist_req.value    = value;
    unique case (kind)
      HIST_OPEN: model_open(bank, interval);
      HIST_SAMPLE: begin
        model_sample(bank, hist, gen, value);
        last_sample_cycle[gen%NUM_SLOTS] = cycle;
      end
      default:   ;
    endcase
    @(negedge clk);
    hist_valid = 1'b0;
  endtask

  // Slot busy from acceptance on, and clear again once the pipeline has
  // long emptied. Every slot reads busy during the clear after reset.
  int last_sample_cycle[NUM_SLOTS] = '{-1000, -1000, -1000, -1000};
  bit clearing = 1;
  int busy_checks = 0;

  always @(negedge clk) begin
    if (rst_n && clearing && busy_slot != '1) fail("busy_slot not all set during the clear");
    if (rst_n && !clearing) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (cycle - last_sample_cycle[s] inside {[1 : 3]} && !busy_slot[s]) begin
          fail($sformatf("busy_slot[%0d] clear with a sample just accepted", s));
        end
        if (cycle - last_sample_cycle[s] > 20 && busy_slot[s]) begin
          fail($sformatf("busy_slot[%0d] set long after its last sample", s));
        end
      end
      busy_checks++;
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic int pick_value(int hist, int gen);
    map_t map;
    int   choice;
    map    = slot_map[gen % NUM_SLOTS][hist];
    choice = tame ? 99 : $urandom_range(0, 99);
    if (choice < 4) return 32'sh8000_0000;
    if (choice < 8) return 32'sh7fff_ffff;
    if (choice < 12) return map.offset;
    if (choice < 16) return map.offset - 1;
    if (choice < 25) return int'($urandom);
    if (map.mode == 1) begin
      return map.offset + int'($urandom_range(0, 600) << map.shift) + int'($urandom_range(0, 3));
    end
    return map.offset + int'((64'($urandom_range(
        0, 32'h7fff_ffff
    )) >> $urandom_range(
        0, 31
    )) << map.shift);
  endfunction

  // A burst keeps hist and value for a number of samples. During a drain
  // window the bank follows the generation, picked at random per sample.
  task automatic traffic(int cycles, int new_bank, int new_interval, int old_bank, int old_interval,
                         bit drain);
    int burst_left = 0;
    int hist;
    int value_new;
    int value_old;
    for (int c = 0; c < cycles; c++) begin
      bit to_old;
      if ($urandom_range(0, 9) == 0) begin
        idle(1);
        continue;
      end
      if (burst_left == 0) begin
        do hist = $urandom_range(0, NH - 1); while (hist == quiet_hist);
        burst_left = ($urandom_range(0, 3) == 0) ? $urandom_range(4, 40) : 1;
        value_new  = pick_value(hist, generation);
        value_old  = (burst_left > 1) ? value_new : pick_value(hist, generation - 1);
      end
      burst_left--;
      to_old = drain && $urandom_range(0, 1);
      if (to_old) begin
        send(HIST_SAMPLE, old_bank, old_interval, hist, generation - 1, value_old);
      end else begin
        send(HIST_SAMPLE, new_bank, new_interval, hist, generation, value_new);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  function automatic map_t random_map();
    map_t map;
    int   choice;
    map.mode  = $urandom_range(0, 1);
    choice    = $urandom_range(0, 9);
    map.shift = (choice == 0) ? 0 : (choice == 1) ? 31 : $urandom_range(0, 12);
    choice    = $urandom_range(0, 9);
    if (choice == 0) map.offset = 32'sh8000_0000;
    else if (choice == 1) map.offset = 32'sh7fff_ffff;
    else if (choice == 2) map.offset = 0;
    else map.offset = $urandom_range(0, 200000) - 50000;
    return map;
  endfunction

  task automatic write_map(int hist, map_t map);
    reg_write(HIST_BASE + OFS_MAP + hist * 8, (map.shift << 8) | map.mode);
    reg_write(HIST_BASE + OFS_MAP + hist * 8 + 4, map.offset);
    shadow_map[hist] = map;
  endtask

  // The testbench plays the control unit: one commit pulse, new generation.
  task automatic do_commit();
    generation++;
    commit.valid = 1'b1;
    commit.gen   = GEN_W'(generation);
    for (int h = 0; h < NH; h++) slot_map[generation%NUM_SLOTS][h] = shadow_map[h];
    fraction = shadow_fraction;
    @(negedge clk);
    commit.valid = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Frozen bank check
  // --------------------------------------------------------------------------

  bit check_request = 0;
  bit check_done = 1;
  int check_bank;
  int check_swap_mark;
  int checks = 0;
  int swap_events = 0;
  int ready_events = 0;
  int reads_in_scan = 0;
  int scans_seen = 0;
  int empty_hists = 0;
  int aborted_scans = 0;
  int rewrite_checks = 0;

  // Forwarding sources seen by the bin and statistics pipelines, and bank
  // switches between consecutive samples of one bin
  int bin_sources[4] = '{0, 0, 0, 0};
  int stats_sources[4] = '{0, 0, 0, 0};
  int split_pairs = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_bins.up_valid_q) bin_sources[u_dut.u_bins.up_source_q]++;
    if (rst_n && u_dut.u_stats.up_valid_q) stats_sources[u_dut.u_stats.up_source_q]++;
    if (rst_n && u_dut.u_bins.up_valid_q && u_dut.u_bins.wr_valid_q
        && u_dut.u_bins.up_key_q.addr == u_dut.u_bins.wr_key_q.addr
        && u_dut.u_bins.up_key_q.bank != u_dut.u_bins.wr_key_q.bank) begin
      split_pairs++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && irq_src.hist_swap) swap_events++;
    if (rst_n && irq_src.quantile_ready) ready_events++;
  end

  // Scan time from hist_swap to quantile_ready. Without host reads it is
  // NH x (NB + 19) cycles, and each bin read that meets the walk adds one, so
  // every bin read whose request overlaps the scan is counted as a bound.
  localparam int SCAN_CYCLES = NH * (NB + 19);
  bit scan_timing = 0;
  bit bin_read_prev = 0;
  int scan_start_cycle;
  int scan_bin_reads;
  int scans_timed = 0;
  int scan_extra_max = 0;
  int scan_reads_max = 0;
  int scans_without_reads = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_timing   = 0;
      bin_read_prev = 0;
    end else begin
      bit bin_read;
      bin_read = reg_req.valid && !reg_req.write && int'(reg_req.addr) >= BIN_BASE;
      if (irq_src.hist_swap) begin
        scan_timing      = 1;
        scan_start_cycle = cycle;
        scan_bin_reads   = bin_read ? 1 : 0;
      end else if (scan_timing && bin_read && !bin_read_prev) begin
        scan_bin_reads++;
      end
      bin_read_prev = bin_read;
      if (irq_src.quantile_ready && scan_timing) begin
        int extra;
        extra = cycle - scan_start_cycle - SCAN_CYCLES;
        if (extra < 0 || extra > scan_bin_reads) begin
          fail($sformatf("scan took %0d cycles with %0d bin reads, bound %0d plus one per read",
                         cycle - scan_start_cycle, scan_bin_reads, SCAN_CYCLES));
        end
        if (scan_bin_reads == 0) scans_without_reads++;
        if (extra > scan_extra_max) scan_extra_max = extra;
        if (scan_bin_reads > scan_reads_max) scan_reads_max = scan_bin_reads;
        scans_timed++;
        scan_timing = 0;
      end
    end
  end

  longint read_bins        [NH][       NB];
  int     read_results     [NH][QUANTILES];
  int     numpy_checks = 0;

  // Quantiles of the bins as read back, recomputed by the NumPy script
  // Large configurations read the bins of a subset of the histograms: the
  // first four, the last one and every hist_stride-th one.
  int     hist_stride = 1;

  function automatic bit bins_read(int hist);
    return hist < 4 || hist == NH - 1 || hist % hist_stride == 0;
  endfunction

  task automatic numpy_quantiles();
    int    file;
    int    answer;
    string source;
    string result;
    source = $sformatf("build/hist_engine_bins_%0d_%0d.txt", seed, checks);
    result = $sformatf("build/hist_engine_quantiles_%0d_%0d.txt", seed, checks);
    file   = $fopen(source, "w");
    if (file == 0) begin
      fail("cannot write the quantile input file");
      return;
    end
    for (int k = 0; k < QUANTILES; k++) $fwrite(file, "%0d ", fraction[k]);
    $fwrite(file, "\n");
    for (int h = 0; h < NH; h++) begin
      if (!bins_read(h)) continue;
      for (int b = 0; b < NB; b++) $fwrite(file, "%0d ", read_bins[h][b]);
      $fwrite(file, "\n");
    end
    $fclose(file);
    void'($system($sformatf("python3 dv/unit/hist_engine/quantiles.py %s %s", source, result)));
    file = $fopen(result, "r");
    if (file == 0) begin
      fail("quantile script gave no result");
      return;
    end
    for (int h = 0; h < NH; h++) begin
      if (!bins_read(h)) continue;
      for (int k = 0; k < QUANTILES; k++) begin
        if ($fscanf(file, "%d", answer) != 1) fail("quantile script result short");
        if ((answer < 0) != !read_results[h][k][31]
            || (answer >= 0 && answer != int'(read_results[h][k][8:0]))) begin
          fail($sformatf(
               "hist %0d quantile %0d: read 0x%0x, NumPy %0d", h, k, read_results[h][k], answer));
        end
      end
    end
    $fclose(file);
    void'($system($sformatf("rm -f %s %s", source, result)));
    numpy_checks++;
  endtask

  // After the scan every bin and statistics word of the frozen bank carries
  // the frozen interval, read here through the behavioral RAM models.
  task automatic check_rewrite(int bank);
    gsb_hist_pkg::bin_word_t   bin_word;
    gsb_hist_pkg::stats_word_t stats_word;
    for (int h = 0; h < NH; h++) begin
      stats_word = (bank == 0) ? u_dut.u_stats.g_bank[0].u_port.u_ram.storage_q[h]
                               : u_dut.u_stats.g_bank[1].u_port.u_ram.storage_q[h];
      if (stats_word.epoch != 16'(model_interval[bank])) fail("stale statistics word left");
      for (int b = 0; b < NB; b += 7) begin
        bin_word = (bank == 0) ? u_dut.u_bins.g_bank[0].u_port.u_ram.storage_q[h*NB+b]
                               : u_dut.u_bins.g_bank[1].u_port.u_ram.storage_q[h*NB+b];
        if (bin_word.epoch != 16'(model_interval[bank])) fail("stale bin word left");
        rewrite_checks++;
      end
    end
  endtask

  task automatic check_frozen(int bank);
    int            value;
    int            status;
    longint        count;
    longint        bin_total;
    longint        bin_count;
    logic   [63:0] sum;
    logic   [95:0] sumsq;

    while (swap_events <= check_swap_mark) @(negedge clk);
    reg_read(HIST_BASE + OFS_STATUS, status);
    if (!status[ST_FROZEN_VALID] || status[ST_FROZEN_BANK] != bank[0]) begin
      fail($sformatf("status 0x%0x does not show bank %0d frozen", status, bank));
    end
    reg_read(HIST_BASE + OFS_FROZEN_INTERVAL, value);
    if (value != model_interval[bank]) fail("frozen interval differs");

    // Bins and statistics, read while the scan may still be running. The
    // first bank is read after its scan, which is then timed without reads.
    if (checks == 0) while (scan_busy) @(negedge clk);
    for (int h = 0; h < NH; h++) begin
      bin_total = 0;
      for (int b = 0; b < NB && bins_read(h); b++) begin
        if (scan_busy) reads_in_scan++;
        reg_read(BIN_BASE + (h * 512 + b) * 8, value);
        bin_count = longint'(unsigned'(value));
        if (b % 61 == 0 || model_bins[bank][h][b] > 64'hffff_ffff) begin
          int high;
          reg_read(BIN_BASE + (h * 512 + b) * 8 + 4, high);
          if (high != int'(model_bins[bank][h][b] >> 32)) fail("bin count high half differs");
          bin_count |= longint'(high) << 32;
        end
        bin_total += bin_count;
        read_bins[h][b] = bin_count;
        if (value != int'(model_bins[bank][h][b])) begin
          fail($sformatf(
               "bank %0d hist %0d bin %0d: read %0d, model %0d",
               bank,
               h,
               b,
               value,
               model_bins[bank][h][b]
               ));
        end
      end

      reg_read(HIST_BASE + OFS_STATS + h * 64 + 0, value);
      count = longint'(unsigned'(value));
      reg_read(HIST_BASE + OFS_STATS + h * 64 + 4, value);
      count |= longint'(value) << 32;
      if (count != model_count[bank][h])
        fail($sformatf("hist %0d count %0d, model %0d", h, count, model_count[bank][h]));
      if (bins_read(h) && count != bin_total)
        fail($sformatf("hist %0d bins add up to %0d, count %0d", h, bin_total, count));
      if (count == 0) empty_hists++;
      reg_read(HIST_BASE + OFS_STATS + h * 64 + 8, value);
      if (value != model_min[bank][h])
        fail($sformatf("hist %0d min %0d, model %0d", h, value, model_min[bank][h]));
      reg_read(HIST_BASE + OFS_STATS + h * 64 + 12, value);
      if (value != model_max[bank][h])
        fail($sformatf("hist %0d max %0d, model %0d", h, value, model_max[bank][h]));
      reg_read(HIST_BASE + OFS_STATS + h * 64 + 16, value);
      sum[31:0] = value;
      reg_read(HIST_BASE + OFS_STATS + h * 64 + 20, value);
      sum[63:32] = value;
      if (sum != model_sum[bank][h])
        fail($sformatf("hist %0d sum %0x, model %0x", h, sum, model_sum[bank][h]));
      for (int w = 0; w < 3; w++) begin
        reg_read(HIST_BASE + OFS_STATS + h * 64 + 24 + w * 4, value);
        sumsq[w*32+:32] = value;
      end
      if (sumsq != model_sumsq[bank][h])
        fail($sformatf("hist %0d sumsq %0x, model %0x", h, sumsq, model_sumsq[bank][h]));
    end

    // Quantiles once the scan is done
    while (scan_busy) @(negedge clk);
    check_rewrite(bank);
    reg_read(HIST_BASE + OFS_STATUS, status);
    if (!status[ST_RESULT_VALID]) fail("scan finished without RESULT_VALID");
    for (int h = 0; h < NH; h++) begin
      for (int k = 0; k < QUANTILES; k++) begin
        bit expect_valid;
        int expect_bin;
        expect_bin = model_quantile(bank, h, k, expect_valid);
        reg_read(HIST_BASE + OFS_RESULT + (h * 4 + k) * 4, value);
        read_results[h][k] = value;
        if (value[31] != expect_valid || (expect_valid && value[8:0] != expect_bin[8:0])) begin
          fail($sformatf(
               "hist %0d quantile %0d: read 0x%0x, model valid %0d bin %0d",
               h,
               k,
               value,
               expect_valid,
               expect_bin
               ));
        end
      end
    end
    numpy_quantiles();
    checks++;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (check_request) begin
        check_request = 0;
        check_frozen(check_bank);
        check_done = 1;
      end
    end
  end

  // Freeze a bank and start its check once the scan has begun
  task automatic freeze(int bank);
    int swaps;
    while (!check_done) @(negedge clk);
    swaps = swap_events;
    send(HIST_FREEZE, bank, 0, 0, 0, 0);
    if (!scan_busy) fail("scan_busy low after a freeze");
    check_done      = 0;
    check_bank      = bank;
    check_swap_mark = swaps;
    check_request   = 1;
    scans_seen++;
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------

  task automatic register_checks();
    int value;
    expect_error(1'b1, HIST_BASE + OFS_STATUS);
    expect_error(1'b1, HIST_BASE + OFS_RESULT);
    expect_error(1'b1, HIST_BASE + OFS_STATS);
    expect_error(1'b1, BIN_BASE);
    expect_error(1'b0, HIST_BASE + 'h0010);
    expect_error(1'b0, HIST_BASE + OFS_STATS + 9 * 4);
    expect_error(1'b0, HIST_BASE + OFS_MAP + NH * 8);
    expect_error(1'b0, BIN_BASE + NH * 512 * 8);
    for (int k = 0; k < QUANTILES; k++) begin
      reg_read(HIST_BASE + OFS_FRACTION + k * 4, value);
      if (value != int'(shadow_fraction[k])) fail("quantile fraction reset value differs");
    end
    reg_read(BIN_BASE + 8 * 17, value);
    if (value != 0) fail("bin read without a frozen bank is not zero");
    reg_read(HIST_BASE + OFS_MAP + 8 + 4, value);
    if (value != 0) fail("map offset reset value differs");
  endtask

  // Same-bin burst across a swap: samples of one bin alternate between the
  // old and the new bank on consecutive cycles.
  task automatic split_burst(int new_bank, int new_interval, int old_bank, int old_interval);
    int hist;
    int value;
    do hist = $urandom_range(0, NH - 1); while (hist == quiet_hist);
    value = pick_value(hist, generation);
    for (int i = 0; i < 24; i++) begin
      send(HIST_SAMPLE, old_bank, old_interval, hist, generation - 1, value);
    end
    send(HIST_OPEN, new_bank, new_interval, 0, 0, 0);
    for (int i = 0; i < 40; i++) begin
      if (i % 3 == 1) begin
        send(HIST_SAMPLE, old_bank, old_interval, hist, generation - 1, value);
      end else begin
        send(HIST_SAMPLE, new_bank, new_interval, hist, generation, value);
      end
    end
  endtask

  // A commit that changes a map in mid-interval swaps banks: samples of the
  // old generation finish in the old bank under the old map, samples of the
  // new generation start the new bank under the new map.
  task automatic map_change_case();
    localparam int HIST = NH - 1;
    localparam int LATENCY = 1000 * 16;
    int value;
    write_map(HIST, '{mode: 1, shift: 7, offset: 0});
    do_commit();
    send(HIST_OPEN, 0, 10, 0, 0, 0);
    repeat (50) send(HIST_SAMPLE, 0, 10, HIST, generation, LATENCY);
    write_map(HIST, '{mode: 1, shift: 10, offset: 0});
    do_commit();
    send(HIST_OPEN, 1, 11, 0, 0, 0);
    for (int i = 0; i < 60; i++) begin
      if (i % 2 == 0) send(HIST_SAMPLE, 0, 10, HIST, generation - 1, LATENCY);
      else send(HIST_SAMPLE, 1, 11, HIST, generation, LATENCY);
    end
    freeze(0);
    while (!check_done) @(negedge clk);
    reg_read(BIN_BASE + (HIST * 512 + 126) * 8, value);
    if (value != 80) fail($sformatf("old map bin 126 holds %0d, expected 80", value));
    reg_read(BIN_BASE + (HIST * 512 + 16) * 8, value);
    if (value != 0) fail($sformatf("old bank bin 16 holds %0d, expected 0", value));
    reg_read(HIST_BASE + OFS_RESULT + (HIST * 4 + 3) * 4, value);
    if (value != 32'h8000_0000 + 126) fail("old bank top quantile is not bin 126");

    // A map swap opens the frozen bank long before the other bank freezes,
    // and meanwhile nothing of the old frozen bank may show.
    send(HIST_OPEN, 0, 12, 0, 0, 0);
    reg_read(HIST_BASE + OFS_STATUS, value);
    if (value[ST_FROZEN_VALID]) fail("FROZEN_VALID still set after the open of the frozen bank");
    reg_read(HIST_BASE + OFS_FROZEN_INTERVAL, value);
    if (value != 0) fail($sformatf("FROZEN_INTERVAL %0d without a frozen bank", value));
    reg_read(HIST_BASE + OFS_RESULT + (HIST * 4 + 3) * 4, value);
    if (value != 0) fail($sformatf("quantile result 0x%0x without a frozen bank", value));
    reg_read(HIST_BASE + OFS_STATS + HIST * 64, value);
    if (value != 0) fail($sformatf("count %0d without a frozen bank", value));
    reg_read(BIN_BASE + (HIST * 512 + 126) * 8, value);
    if (value != 0) fail($sformatf("bin 126 holds %0d without a frozen bank", value));
    freeze(1);
    while (!check_done) @(negedge clk);
    reg_read(BIN_BASE + (HIST * 512 + 16) * 8, value);
    if (value != 30) fail($sformatf("new map bin 16 holds %0d, expected 30", value));
    reg_read(HIST_BASE + OFS_RESULT + (HIST * 4 + 3) * 4, value);
    if (value != 32'h8000_0000 + 16) fail("new bank top quantile is not bin 16");
  endtask

  // Extreme latencies, offsets and shifts with bins worked out by hand
  task automatic extremes_case();
    localparam int MOST_NEGATIVE = 32'sh8000_0000;
    localparam int MOST_POSITIVE = 32'sh7fff_ffff;
    int value;
    write_map(0, '{mode: 0, shift: 0, offset: MOST_NEGATIVE});
    write_map(1, '{mode: 1, shift: 31, offset: MOST_NEGATIVE});
    write_map(2, '{mode: 1, shift: 0, offset: MOST_POSITIVE});
    write_map(3, '{mode: 1, shift: 0, offset: 0});
    do_commit();
    send(HIST_OPEN, 1, 20, 0, 0, 0);
    repeat (3) send(HIST_SAMPLE, 1, 20, 0, generation, MOST_POSITIVE);
    repeat (2) send(HIST_SAMPLE, 1, 20, 0, generation, MOST_NEGATIVE);
    send(HIST_SAMPLE, 1, 20, 0, generation, 0);
    repeat (4) send(HIST_SAMPLE, 1, 20, 1, generation, MOST_POSITIVE);
    repeat (40) send(HIST_SAMPLE, 1, 20, 1, generation, MOST_NEGATIVE);
    repeat (2) send(HIST_SAMPLE, 1, 20, 2, generation, MOST_NEGATIVE);
    send(HIST_SAMPLE, 1, 20, 2, generation, MOST_POSITIVE);
    send(HIST_SAMPLE, 1, 20, 3, generation, 509);
    send(HIST_SAMPLE, 1, 20, 3, generation, 510);
    send(HIST_SAMPLE, 1, 20, 3, generation, 15);
    send(HIST_SAMPLE, 1, 20, 3, generation, -1);
    send(HIST_OPEN, 0, 21, 0, 0, 0);
    freeze(1);
    while (!check_done) @(negedge clk);

    expect_bin(0, 464, 3);
    expect_bin(0, 1, 2);
    expect_bin(0, 449, 1);
    expect_bin(1, 2, 4);
    expect_bin(1, 1, 40);
    expect_bin(2, 0, 2);
    expect_bin(2, 1, 1);
    expect_bin(3, 510, 1);
    expect_bin(3, 511, 1);
    expect_bin(3, 16, 1);
    expect_bin(3, 0, 1);
    reg_read(HIST_BASE + OFS_STATS + 1 * 64 + 8, value);
    if (value != MOST_NEGATIVE) fail("extreme min differs");
    reg_read(HIST_BASE + OFS_STATS + 1 * 64 + 12, value);
    if (value != MOST_POSITIVE) fail("extreme max differs");
    reg_read(HIST_BASE + OFS_STATS + 1 * 64 + 16, value);
    if (value != 32'hffff_fffc) fail("extreme sum low word differs");
    reg_read(HIST_BASE + OFS_STATS + 1 * 64 + 20, value);
    if (value != 32'hffff_ffed) fail("extreme sum high word differs");
    reg_read(HIST_BASE + OFS_STATS + 1 * 64 + 28, value);
    if (value != 32'hffff_fffc) fail("extreme sum of squares middle word differs");
    reg_read(HIST_BASE + OFS_STATS + 1 * 64 + 32, value);
    if (value != 10) fail("extreme sum of squares top word differs");
  endtask

  task automatic expect_bin(int hist, int bin, int count);
    int value;
    reg_read(BIN_BASE + (hist * 512 + bin) * 8, value);
    if (value != count)
      fail($sformatf("hist %0d bin %0d holds %0d, expected %0d", hist, bin, value, count));
  endtask

  // Counts past 32 bits, preloaded through the behavioral RAM models
  task automatic carry_case();
    localparam int HIST = 3;
    localparam int BIN = 5;
    localparam int WRAP_HIST = 2;
    localparam longint START = 64'hffff_fffd;
    gsb_hist_pkg::stats_word_t stats;
    int value;
    stats                                               = '0;
    stats.epoch                                         = 21;
    stats.count                                         = START;
    stats.min                                           = 32'sh7fff_ffff;
    stats.max                                           = 32'sh8000_0000;
    u_dut.u_bins.g_bank[0].u_port.u_ram.storage_q[HIST*NB+BIN] = {16'd21, 48'(START)};
    u_dut.u_stats.g_bank[0].u_port.u_ram.storage_q[HIST]       = stats;
    model_bins[0][HIST][BIN]                            = START;
    model_count[0][HIST]                                = START;
    model_min[0][HIST]                                  = 32'sh7fff_ffff;
    model_max[0][HIST]                                  = 32'sh8000_0000;
    repeat (6) send(HIST_SAMPLE, 0, 21, HIST, generation, BIN - 1);

    // Count, sum and sum of squares two, three and three short of their
    // wrap, in the underflow bin of histogram 2
    stats           = '0;
    stats.epoch     = 21;
    stats.count     = 48'hffff_ffff_fffe;
    stats.min       = 32'sh7fff_ffff;
    stats.max       = 32'sh8000_0000;
    stats.sum_seg   = '{17'hffff, 17'hffff, 17'hffff, 17'hfffd};
    stats.sumsq_seg = '{17'hffff, 17'hffff, 17'hffff, 17'hffff, 17'hffff, 17'hfffd};
    u_dut.u_bins.g_bank[0].u_port.u_ram.storage_q[WRAP_HIST*NB] = {16'd21, 48'hffff_ffff_fffe};
    u_dut.u_stats.g_bank[0].u_port.u_ram.storage_q[WRAP_HIST]   = stats;
    model_bins[0][WRAP_HIST][0]                                 = 64'hffff_ffff_fffe;
    model_count[0][WRAP_HIST]                                   = 64'hffff_ffff_fffe;
    model_min[0][WRAP_HIST]                                     = 32'sh7fff_ffff;
    model_max[0][WRAP_HIST]                                     = 32'sh8000_0000;
    model_sum[0][WRAP_HIST]                                     = 64'hffff_ffff_ffff_fffd;
    model_sumsq[0][WRAP_HIST]                                   = {{80{1'b1}}, 16'hfffd};
    repeat (4) send(HIST_SAMPLE, 0, 21, WRAP_HIST, generation, 1);

    send(HIST_OPEN, 1, 22, 0, 0, 0);
    freeze(0);
    while (!check_done) @(negedge clk);
    reg_read(BIN_BASE + (HIST * 512 + BIN) * 8 + 4, value);
    if (value != 1) fail("bin count high half did not carry");
    reg_read(HIST_BASE + OFS_STATS + HIST * 64 + 4, value);
    if (value != 1) fail("statistics count high half did not carry");
    expect_bin(WRAP_HIST, 0, 2);
    reg_read(BIN_BASE + WRAP_HIST * 512 * 8 + 4, value);
    if (value != 0) fail("wrapped bin count high half not zero");
    expect_stat(WRAP_HIST, 'h00, 2);
    expect_stat(WRAP_HIST, 'h04, 0);
    expect_stat(WRAP_HIST, 'h10, 1);
    expect_stat(WRAP_HIST, 'h14, 0);
    expect_stat(WRAP_HIST, 'h18, 1);
    expect_stat(WRAP_HIST, 'h1C, 0);
    expect_stat(WRAP_HIST, 'h20, 0);
  endtask

  task automatic expect_stat(int hist, int field, int expected);
    int value;
    reg_read(HIST_BASE + OFS_STATS + hist * 64 + field, value);
    if (value != expected)
      fail($sformatf("hist %0d statistic 0x%02x reads 0x%0x, expected 0x%0x", hist, field, value,
                     expected));
  endtask

  // Reset in mid-traffic during a scan, a register access in the first cycle
  // after the release, then one more interval checked end to end.
  task automatic reset_case(int bank, int interval);
    int status;
    int value;
    send(HIST_OPEN, 1 - bank, interval + 1, 0, 0, 0);
    send(HIST_FREEZE, bank, 0, 0, 0, 0);
    traffic(100, 1 - bank, interval + 1, 0, 0, 1'b0);
    if (!scan_busy) fail("no scan running before the reset");
    aborted_scans++;
    hist_valid    = 1'b1;
    hist_req.kind = HIST_SAMPLE;
    rst_n         = 1'b0;
    clearing      = 1;
    for (int s = 0; s < NUM_SLOTS; s++) last_sample_cycle[s] = -1000;
    @(negedge clk);
    hist_valid = 1'b0;
    repeat (3) @(negedge clk);

    generation = 0;
    for (int k = 0; k < QUANTILES; k++) shadow_fraction[k] = gsb_hist_pkg::QUANTILE_RESET[k];
    fraction = shadow_fraction;
    for (int h = 0; h < NH; h++) begin
      shadow_map[h] = '{mode: 0, shift: 0, offset: 0};
      for (int s = 0; s < NUM_SLOTS; s++) slot_map[s][h] = shadow_map[h];
    end
    rst_n = 1'b1;

    reg_read(HIST_BASE + OFS_STATUS, status);
    if (!status[ST_INIT_BUSY] || status[ST_FROZEN_VALID] || !status[ST_SCAN_BUSY]) begin
      fail($sformatf("status 0x%0x right after reset", status));
    end
    while (scan_busy) @(negedge clk);
    clearing = 0;
    reg_read(BIN_BASE + 8, value);
    if (value != 0) fail("bin read after reset is not zero");
    reg_read(HIST_BASE + OFS_MAP + 4, value);
    if (value != 0) fail("map offset not reset");
    reg_read(HIST_BASE + OFS_FRACTION + 12, value);
    if (value != int'(gsb_hist_pkg::QUANTILE_RESET[3])) fail("quantile fraction not reset");

    send(HIST_OPEN, 0, 5, 0, 0, 0);
    traffic(800, 0, 5, 0, 0, 1'b0);
    send(HIST_OPEN, 1, 6, 0, 0, 0);
    freeze(0);
    while (!check_done) @(negedge clk);
  endtask

  initial begin
    int interval;
    int bank;
    int status;

    if (!$value$plusargs("phases=%d", phases)) phases = 8;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("hist_stride=%d", hist_stride)) hist_stride = 1;
    void'($urandom(seed));

    rst_n      = 1'b0;
    reg_req    = '0;
    commit     = '0;
    hist_valid = 1'b0;
    hist_req   = '0;
    for (int k = 0; k < QUANTILES; k++) begin
      shadow_fraction[k] = gsb_hist_pkg::QUANTILE_RESET[k];
    end
    fraction = shadow_fraction;
    for (int h = 0; h < NH; h++) begin
      shadow_map[h] = '{mode: 0, shift: 0, offset: 0};
      for (int s = 0; s < NUM_SLOTS; s++) slot_map[s][h] = shadow_map[h];
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Clear after reset
    @(negedge clk);
    if (busy_slot != '1 || !scan_busy) fail("clear after reset not reported busy");
    reg_read(HIST_BASE + OFS_STATUS, status);
    if (!status[ST_INIT_BUSY]) fail("INIT_BUSY clear during the clear");
    while (scan_busy) @(negedge clk);
    clearing = 0;
    if (busy_slot != '0) fail("busy_slot set while idle");
    register_checks();

    // Quantile fractions including the extremes
    shadow_fraction = '{0, 1, 32768, 65535};
    for (int k = 0; k < QUANTILES; k++)
    reg_write(HIST_BASE + OFS_FRACTION + k * 4, shadow_fraction[k]);

    map_change_case();
    extremes_case();
    carry_case();

    interval = $urandom_range(0, 3) == 0 ? 32'hfffe : $urandom_range(23, 1000);
    bank     = 1;
    for (int h = 0; h < NH; h++) write_map(h, random_map());
    do_commit();
    send(HIST_OPEN, bank, interval, 0, 0, 0);
    traffic(1500, bank, interval, 0, 0, 1'b0);

    for (int p = 0; p < phases; p++) begin
      int old_bank;
      int old_interval;
      bit map_change;
      int length;

      old_bank     = bank;
      old_interval = interval;
      bank         = 1 - bank;
      interval     = (interval + 1) % 65536;
      map_change   = (p % 3) != 2;

      // Some intervals leave one histogram empty or keep every value in range
      quiet_hist   = (p % 3 == 1) ? $urandom_range(0, NH - 1) : -1;
      tame         = p % 3 == 0;

      // The router holds a swap until the previous scan and readout are done.
      while (scan_busy || !check_done) begin
        traffic(1, old_bank, old_interval, 0, 0, 1'b0);
      end

      if (map_change) begin
        for (int h = 0; h < NH; h++) begin
          if ($urandom_range(0, 1)) write_map(h, random_map());
        end
        if (p % 4 == 1) begin
          for (int k = 0; k < QUANTILES; k++) begin
            shadow_fraction[k] = $urandom_range(0, 65535);
            reg_write(HIST_BASE + OFS_FRACTION + k * 4, shadow_fraction[k]);
          end
        end
        do_commit();
        if (p % 2 == 0) begin
          split_burst(bank, interval, old_bank, old_interval);
        end else begin
          send(HIST_OPEN, bank, interval, 0, 0, 0);
        end
        traffic(200, bank, interval, old_bank, old_interval, 1'b1);
      end else begin
        send(HIST_OPEN, bank, interval, 0, 0, 0);
      end
      freeze(old_bank);

      // Short phases give back-to-back swaps
      length = (p % 4 == 3) ? 10 : $urandom_range(500, 3000);
      traffic(length, bank, interval, 0, 0, 1'b0);
    end

    while (scan_busy || !check_done) @(negedge clk);
    freeze(bank);
    while (!check_done) @(negedge clk);
    reset_case(bank, interval);
    idle(10);

    if (swap_events != scans_seen + aborted_scans)
      fail($sformatf("%0d hist_swap pulses for %0d freezes", swap_events, scans_seen));
    if (ready_events != scans_seen)
      fail($sformatf("%0d quantile_ready pulses for %0d freezes", ready_events, scans_seen));
    if (underflow_hits == 0 || overflow_hits == 0 || mode_hits[0] == 0 || mode_hits[1] == 0) begin
      fail("map coverage incomplete");
    end
    $display("underflow %0d, overflow %0d, log %0d, linear %0d", underflow_hits, overflow_hits,
             mode_hits[0], mode_hits[1]);
    if (empty_hists == 0) fail("no interval with an empty histogram");
    if (busy_checks < 1000) fail("busy_slot hardly checked");
    if (rewrite_checks == 0) fail("stale rewrite not checked");
    for (int k = 0; k < 4; k++) begin
      if (bin_sources[k] == 0 || stats_sources[k] == 0)
        fail($sformatf("forward source %0d unused", k));
    end
    if (split_pairs == 0) fail("no same-bin pair across the banks");
    $display("bin sources %p, statistics sources %p, bank splits %0d", bin_sources, stats_sources,
             split_pairs);
    if (reads_in_scan == 0) fail("no readout happened during a scan");
    if (scans_timed != scans_seen)
      fail($sformatf("%0d of %0d scans timed", scans_timed, scans_seen));
    if (scan_extra_max == 0) fail("no scan was stretched by a bin read");
    if (scans_without_reads == 0) fail("no scan ran without bin reads");
    $display("scan time %0d cycles in %0d scans without bin reads", SCAN_CYCLES,
             scans_without_reads);
    $display("scan time at most %0d cycles longer with up to %0d bin reads", scan_extra_max,
             scan_reads_max);
    if (checks != phases + 6) fail("not every frozen bank was checked");
    if (numpy_checks != checks) fail("NumPy quantile check missing");
    $display("checked %0d frozen banks, %0d bin reads during scans", checks, reads_in_scan);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
