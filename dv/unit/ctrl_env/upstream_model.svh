// ============================================================================
// upstream_model.svh : barriers, frames and samples upstream of the router
// ============================================================================

  localparam logic [19:0] ROUTER_MAP = 20'h58000;
  localparam logic [19:0] ROUTER_PERIOD = 20'h50008;
  localparam logic [19:0] ROUTER_CONTROL = 20'h50000;
  localparam logic [19:0] ROUTER_CONFLICT = 20'h50028;
  localparam logic [19:0] CLASSIFY_SHADOW = 20'h38000;
  localparam logic [19:0] HIST_MAP = 20'h68000;
  localparam logic [19:0] ROUTER_THRESHOLD = 20'h58080;
  localparam logic [19:0] HIST_FRACTION = 20'h68400;

  assign router_req = reg_req[REGP_ROUTER];
  assign reg_rsp[REGP_ROUTER] = router_rsp;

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

  logic [NUM_SLOTS-1:0] upstream_busy = '0;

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

  logic csmp_taken = 1'b0;
  always @(posedge clk) csmp_taken <= csmp_valid && csmp_ready;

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

  // --------------------------------------------------------------------------
  // Stream checks: bank state and one map version per interval
  // --------------------------------------------------------------------------

  int open_interval[2] = '{0, -1};
  bit bank_frozen[2] = '{0, 1};
  int interval_version[int];
  int samples_binned = 0;
  int splits_seen = 0;
  int freezes = 0;

  task automatic check_stream(gsb_hist_req_t request);
    int b;
    b = request.bank;
    unique case (request.kind)
      HIST_FREEZE: begin
        check(!bank_frozen[b] && int'(request.interval) == open_interval[b],
              "freeze of a closed bank");
        bank_frozen[b] = 1;
        freezes++;
      end
      HIST_OPEN: begin
        check(bank_frozen[b], "open of a bank still counting");
        check(int'(request.interval) == open_interval[1-b] + 1, "interval numbers not consecutive");
        if (!bank_frozen[1-b]) splits_seen++;
        bank_frozen[b]   = 0;
        open_interval[b] = request.interval;
      end
      default: begin
        int id;
        int gen;
        id  = int'(request.value[ID_W-1:0]);
        gen = sample_gen[id];
        samples_binned++;
        check(!bank_frozen[b] && int'(request.interval) == open_interval[b], $sformatf(
              "sample %0d of generation %0d into closed bank %0d", id, gen, b));
        check(int'(request.hist) == committed_hist[gen][sample_source[id]], $sformatf(
              "sample %0d binned with another generation's map", id));
        if (!interval_version.exists(request.interval)) begin
          interval_version[request.interval] = map_version[gen];
        end
        check(interval_version[request.interval] == map_version[gen], $sformatf(
              "interval %0d mixes map versions %0d and %0d (generation %0d)",
              request.interval,
              interval_version[request.interval],
              map_version[gen],
              gen
              ));
      end
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Commit sequence
  // --------------------------------------------------------------------------

  function automatic void clear_settings();
    for (int s = 0; s < NUM_SOURCES; s++) shadow_hist[s] = 0;
    for (int s = 0; s < NUM_SOURCES; s++) committed_hist[0][s] = 0;
    map_version[0] = 0;
  endfunction

  task automatic start_traffic();
    for (int s = 0; s < NUM_SOURCES; s++) write_map(s, s % CFG.num_hists);
    write_ok(REG_COMMIT, 32'h1);
    repeat (100) @(negedge clk);
    item_rate = 40;
    write_ok(ROUTER_PERIOD, 32'd2500);
  endtask

  // Commits with map, classifier and swap changes between them
  task automatic run_commits(int commits, int hist_limit, bit hist_maps);
    logic [1:0] resp;
    for (int k = 0; k < commits; k++) begin
      int choice;
      repeat ($urandom_range(600, 50)) @(negedge clk);
      choice = $urandom_range(9);
      if (choice < 5) begin
        // Map change, some sources moved to other histograms
        repeat ($urandom_range(
            4, 1
        ))
        write_map($urandom_range(NUM_SOURCES - 1), $urandom_range(hist_limit));
        if (hist_maps && $urandom_range(1) == 0) begin
          write_ok(HIST_MAP + 20'(8 * $urandom_range(CFG.num_hists - 1)), 32'($urandom_range(1
                   )) | (32'($urandom_range(8)) << 8));
          map_dirty_model = 1;
        end
      end else if (choice < 7) begin
        write_ok(CLASSIFY_SHADOW, $urandom);
      end else if (choice == 7) begin
        write_ok(ROUTER_CONTROL, 32'h2);
      end else if (choice == 8) begin
        // Thresholds and quantile fractions are no map change
        write_ok(ROUTER_THRESHOLD + 20'(4 * $urandom_range(3)), $urandom);
        write_ok(HIST_FRACTION + 20'(4 * $urandom_range(3)), 32'($urandom_range(65535, 1)));
      end
      axi_write(REG_COMMIT, 32'h1, resp);
      check(resp == OKAY, "commit refused");
      while (model_generation < k + 2) @(negedge clk);
    end
  endtask

  task automatic drain_upstream();
    item_rate = 0;
    while (item_gen.size() != 0 || sample_queue.size() != 0) @(negedge clk);
    repeat (200) @(negedge clk);
  endtask

  task automatic check_router_totals();
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(ROUTER_CONFLICT, data, resp);
    check(data == 0, $sformatf("%0d map swaps refused by the router", data));
    check(splits_seen > 0, "no map swap ever split the banks");
    $display("commits %0d, map swaps %0d, samples %0d, freezes %0d", model_generation, version_now,
             samples_binned, freezes);
  endtask
