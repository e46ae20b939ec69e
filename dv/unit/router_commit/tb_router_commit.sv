// ============================================================================
// tb_router_commit.sv : control and router, map commits split the banks
// ============================================================================

module tb_router_commit;

  import gsb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int NUM_SOURCES = PROBE_SOURCE0 + CFG.probe_lanes;
  localparam int ID_W = 20;
  localparam int COMMITS = 40;

  localparam logic [1:0] OKAY = 2'b00;

  localparam logic [19:0] REG_COMMIT = 20'h00010;
  localparam logic [19:0] REG_LATENCY = 20'h0001C;
  localparam logic [19:0] ROUTER_MAP = 20'h58000;
  localparam logic [19:0] ROUTER_PERIOD = 20'h50008;
  localparam logic [19:0] ROUTER_CONTROL = 20'h50000;
  localparam logic [19:0] ROUTER_CONFLICT = 20'h50028;
  localparam logic [19:0] CLASSIFY_SHADOW = 20'h38000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #1.0 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(bit condition, string message);
    if (!condition) begin
      errors++;
      if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit older(int a, int b);
    return gen_older(GEN_W'(a), GEN_W'(b));
  endfunction

  // --------------------------------------------------------------------------
  // DUTs: control and router
  // --------------------------------------------------------------------------

  logic                            awvalid = 1'b0;
  logic                            awready;
  logic          [AXIL_ADDR_W-1:0] awaddr = '0;
  logic                            wvalid = 1'b0;
  logic                            wready;
  logic          [ REG_DATA_W-1:0] wdata = '0;
  logic                            bvalid;
  logic          [            1:0] bresp;
  logic                            arvalid = 1'b0;
  logic                            arready;
  logic          [AXIL_ADDR_W-1:0] araddr = '0;
  logic                            rvalid;
  logic          [ REG_DATA_W-1:0] rdata;
  logic          [            1:0] rresp;

  gsb_reg_req_t                    reg_req             [REGP_COUNT];
  gsb_reg_rsp_t                    reg_rsp             [REGP_COUNT];
  gsb_reg_rsp_t                    stub_rsp            [REGP_COUNT];
  gsb_commit_t                     commit;
  logic          [      GEN_W-1:0] generation;
  logic                            barrier_done = 1'b0;
  logic                            barrier_pending;
  logic          [  NUM_SLOTS-1:0] slot_busy;
  logic          [  NUM_SLOTS-1:0] upstream_busy = '0;
  logic                            scan_busy = 1'b0;
  logic          [      GEN_W-1:0] live_floor;
  logic                            irq;

  logic                            csmp_valid = 1'b0;
  gsb_sample_t                     csmp = '0;
  logic                            csmp_ready;
  logic                            psmp_ready;
  logic                            hist_valid;
  gsb_hist_req_t                   hist_req;
  logic                            dma_valid;
  gsb_dma_req_t                    dma_req;
  logic          [  NUM_SLOTS-1:0] router_busy;

  assign slot_busy = upstream_busy | router_busy;

  gsb_control #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_control (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_awaddr  (awaddr),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (4'hF),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (1'b1),
      .s_axil_bresp   (bresp),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_araddr  (araddr),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (1'b1),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .generation     (generation),
      .barrier_done   (barrier_done),
      .barrier_pending(barrier_pending),
      .slot_busy      (slot_busy),
      .scan_busy      (scan_busy),
      .live_floor     (live_floor),
      .irq_src        ('0),
      .irq            (irq)
  );

  gsb_sample_router #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_router (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (reg_req[REGP_ROUTER]),
      .reg_rsp   (reg_rsp[REGP_ROUTER]),
      .commit    (commit),
      .generation(generation),
      .live_floor(live_floor),
      .csmp_valid(csmp_valid),
      .csmp      (csmp),
      .csmp_ready(csmp_ready),
      .psmp_valid(1'b0),
      .psmp      ('0),
      .psmp_ready(psmp_ready),
      .scan_busy (scan_busy),
      .hist_valid(hist_valid),
      .hist_req  (hist_req),
      .dma_valid (dma_valid),
      .dma_req   (dma_req),
      .busy_slot (router_busy)
  );

  // Other units answer at once
  for (genvar p = 0; p < REGP_COUNT; p++) begin : g_stub
    if (p != REGP_ROUTER) begin : g_answer
      logic answered = 1'b0;
      always @(negedge clk) begin
        stub_rsp[p] <= '0;
        if (reg_req[p].valid && !answered) begin
          stub_rsp[p].ready <= 1'b1;
          answered <= 1'b1;
        end else if (!reg_req[p].valid) begin
          answered <= 1'b0;
        end
      end
      assign reg_rsp[p] = stub_rsp[p];
    end
  end

  // --------------------------------------------------------------------------
  // AXI4-Lite driver
  // --------------------------------------------------------------------------

  task automatic axi_write(input logic [19:0] address, input logic [31:0] data,
                           output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = address;
    wvalid  = 1'b1;
    wdata   = data;
    while (!(aw_done && w_done)) begin
      bit aw_fire;
      bit w_fire;
      aw_fire = awvalid && awready;
      w_fire  = wvalid && wready;
      @(negedge clk);
      if (aw_fire) begin
        awvalid = 1'b0;
        aw_done = 1;
      end
      if (w_fire) begin
        wvalid = 1'b0;
        w_done = 1;
      end
    end
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
  endtask

  task automatic axi_read(input logic [19:0] address, output logic [31:0] data);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    while (!(arvalid && arready)) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid) @(negedge clk);
    data = rdata;
    @(negedge clk);
  endtask

  task automatic write_ok(logic [19:0] address, logic [31:0] data);
    logic [1:0] resp;
    axi_write(address, data, resp);
    check(resp == OKAY, $sformatf("write %05h failed", address));
  endtask

  // --------------------------------------------------------------------------
  // Settings model: committed map of every generation and its map version
  // --------------------------------------------------------------------------

  int shadow_hist[NUM_SOURCES];
  int committed_hist[int][NUM_SOURCES];
  int map_version[int];
  int version_now = 0;
  bit map_dirty_model = 0;

  task automatic write_map(int source, int hist);
    shadow_hist[source] = hist;
    write_ok(ROUTER_MAP + 20'(4 * source), 32'(hist) | (32'h1 << 8));
    map_dirty_model = 1;
  endtask

  // --------------------------------------------------------------------------
  // Environment: barriers, frames upstream of the router, samples
  // --------------------------------------------------------------------------

  int model_generation = 0;
  int model_barriers = 0;
  int barrier_due[$];
  int tc_cycle[int];
  int item_gen[$];
  int item_end[$];
  int sample_queue[$];
  int item_rate = 0;
  int next_id = 1;
  int sample_gen[int];
  int sample_source[int];

  function automatic int producible_low();
    return model_generation - model_barriers;
  endfunction

  function automatic int producible_high();
    int high = producible_low();
    for (int g = model_generation; g > producible_low(); g--) begin
      if (tc_cycle.exists(g) && cycle >= tc_cycle[g]) begin
        high = g;
        break;
      end
    end
    return high;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      logic [NUM_SLOTS-1:0] busy;

      if (commit.valid) begin
        check(int'(commit.gen) == model_generation + 1, "commit generation");
        check(commit.map_swap == map_dirty_model, "map swap flag");
        model_generation++;
        model_barriers++;
        tc_cycle[model_generation] = cycle + COMMIT_LEAD;
        if (commit.map_swap) version_now++;
        map_version[model_generation] = version_now;
        committed_hist[model_generation] = shadow_hist;
        map_dirty_model = 0;
        barrier_due.push_back(
            ((barrier_due.size() > 0) ? barrier_due[$] : cycle + COMMIT_LEAD) + $urandom_range(
            10, 60));
      end

      barrier_done <= 1'b0;
      if (barrier_due.size() > 0 && cycle >= barrier_due[0]) begin
        void'(barrier_due.pop_front());
        barrier_done <= 1'b1;
        model_barriers--;
      end

      // A frame ends as a sample of its own generation
      for (int i = item_gen.size() - 1; i >= 0; i--) begin
        if (cycle >= item_end[i]) begin
          sample_queue.push_back(item_gen[i]);
          item_gen.delete(i);
          item_end.delete(i);
        end
      end
      if ($urandom_range(99) < item_rate) begin
        item_gen.push_back($urandom_range(producible_high(), producible_low()));
        item_end.push_back(cycle + $urandom_range(300, 1));
      end

      // Present one sample at a time; it stays upstream until taken
      if (csmp_valid && csmp_taken) begin
        void'(sample_queue.pop_front());
      end
      if (sample_queue.size() > 0) begin
        gsb_sample_t sample;
        if (csmp_valid && !csmp_taken) begin
          sample = csmp;
        end else begin
          sample                 = '0;
          sample.gen             = GEN_W'(sample_queue[0]);
          sample.source          = SOURCE_W'($urandom_range(NUM_SOURCES - 1));
          sample.latency         = {12'($urandom), ID_W'(next_id)};
          sample.seq             = next_id;
          sample_gen[next_id]    = sample_queue[0];
          sample_source[next_id] = sample.source;
          next_id++;
        end
        csmp_valid <= 1'b1;
        csmp       <= sample;
      end else begin
        csmp_valid <= 1'b0;
      end

      busy = '0;
      foreach (item_gen[i]) busy[gen_slot(GEN_W'(item_gen[i]))] = 1'b1;
      foreach (sample_queue[i]) busy[gen_slot(GEN_W'(sample_queue[i]))] = 1'b1;
      upstream_busy <= busy;
    end
  end

  logic csmp_taken = 1'b0;
  always @(posedge clk) csmp_taken <= csmp_valid && csmp_ready;

  // --------------------------------------------------------------------------
  // Histogram model: scans after a freeze; one map version per interval
  // --------------------------------------------------------------------------

  int scan_left = 0;
  int scan_bank = 0;
  int open_interval[2] = '{0, -1};
  bit bank_frozen[2] = '{0, 1};
  int interval_version[int];
  int samples_binned = 0;
  int splits_seen = 0;
  int freezes = 0;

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
        int b;
        b = hist_req.bank;
        unique case (hist_req.kind)
          HIST_FREEZE: begin
            check(!bank_frozen[b] && int'(hist_req.interval) == open_interval[b],
                  "freeze of a closed bank");
            bank_frozen[b] = 1;
            scan_left = $urandom_range(400, 100);
            scan_bank = b;
            freezes++;
          end
          HIST_OPEN: begin
            check(bank_frozen[b], "open of a bank still counting");
            check(scan_left == 0 || scan_bank != b, "open of a bank under scan");
            check(int'(hist_req.interval) == open_interval[1-b] + 1,
                  "interval numbers not consecutive");
            if (!bank_frozen[1-b]) splits_seen++;
            bank_frozen[b]   = 0;
            open_interval[b] = hist_req.interval;
          end
          default: begin
            int id;
            int gen;
            id  = int'(hist_req.value[ID_W-1:0]);
            gen = sample_gen[id];
            samples_binned++;
            check(!bank_frozen[b] && int'(hist_req.interval) == open_interval[b], $sformatf(
                  "sample %0d of generation %0d into closed bank %0d", id, gen, b));
            check(int'(hist_req.hist) == committed_hist[gen][sample_source[id]], $sformatf(
                  "sample %0d binned with another generation's map", id));
            // Every sample of one interval was taken with the same map version
            if (!interval_version.exists(hist_req.interval)) begin
              interval_version[hist_req.interval] = map_version[gen];
            end
            check(interval_version[hist_req.interval] == map_version[gen], $sformatf(
                  "interval %0d mixes map versions %0d and %0d (generation %0d)",
                  hist_req.interval,
                  interval_version[hist_req.interval],
                  map_version[gen],
                  gen
                  ));
          end
        endcase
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
    logic [31:0] data;
    logic [ 1:0] resp;

    for (int s = 0; s < NUM_SOURCES; s++) shadow_hist[s] = 0;
    for (int s = 0; s < NUM_SOURCES; s++) committed_hist[0][s] = 0;
    map_version[0] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    for (int s = 0; s < NUM_SOURCES; s++) write_map(s, s);
    write_ok(REG_COMMIT, 32'h1);
    repeat (100) @(negedge clk);
    item_rate = 40;
    write_ok(ROUTER_PERIOD, 32'd2500);

    for (int k = 0; k < COMMITS; k++) begin
      int choice;
      repeat ($urandom_range(600, 50)) @(negedge clk);
      choice = $urandom_range(9);
      if (choice < 5) begin
        // Map change, some sources moved to other histograms
        repeat ($urandom_range(
            4, 1
        ))
        write_map($urandom_range(NUM_SOURCES - 1), $urandom_range(31));
      end else if (choice < 7) begin
        write_ok(CLASSIFY_SHADOW, $urandom);
      end else if (choice == 7) begin
        write_ok(ROUTER_CONTROL, 32'h2);
      end
      axi_write(REG_COMMIT, 32'h1, resp);
      check(resp == OKAY, "commit refused");
      while (model_generation < k + 2) @(negedge clk);
    end

    item_rate = 0;
    while (item_gen.size() != 0 || sample_queue.size() != 0) @(negedge clk);
    repeat (200) @(negedge clk);
    axi_read(ROUTER_CONFLICT, data);
    check(data == 0, $sformatf("%0d map swaps refused by the router", data));
    check(splits_seen > 0, "no map swap ever split the banks");
    $display("commits %0d, map swaps %0d, samples %0d, freezes %0d", model_generation, version_now,
             samples_binned, freezes);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
