// ============================================================================
// tb_router_merge.sv : router merge, maps by generation slot and thresholds
// ============================================================================

module tb_router_merge;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  localparam gsb_cfg_t CFG = GSB_CFG_SMALL;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int DRAIN_CYCLES = 16;

  localparam logic [15:0] R_SAMPLES = 16'h0010;
  localparam logic [15:0] R_HIST_SAMPLES = 16'h0014;
  localparam logic [15:0] R_DMA_SAMPLES = 16'h0018;
  localparam logic [15:0] R_BELOW = 16'h001C;
  localparam logic [15:0] R_UNMAPPED = 16'h0020;
  localparam logic [15:0] R_ACTIVE = 16'h1000;

  `include "router_alone.svh"

  // --------------------------------------------------------------------------
  // Settings model
  // --------------------------------------------------------------------------

  typedef struct {
    bit hist_enable;
    int hist;
    bit ring_enable;
    int ring;
  } map_t;

  map_t shadow_map[NUM_SOURCES];
  int shadow_threshold[4];
  map_t slot_map[NUM_SLOTS][NUM_SOURCES];
  int slot_threshold[NUM_SLOTS][4];

  function automatic logic [31:0] map_word(map_t map);
    return 32'(map.hist) | (32'(map.hist_enable) << 8) | (32'(map.ring) << 16) | (32'(map.ring_enable) << 24);
  endfunction

  task automatic program_random_settings();
    for (int s = 0; s < NUM_SOURCES; s++) begin
      shadow_map[s].hist_enable = ($urandom_range(3) != 0);
      shadow_map[s].hist = ($urandom_range(3) == 0) ? $urandom_range(31) :
          $urandom_range(CFG.num_hists - 1);
      shadow_map[s].ring_enable = ($urandom_range(2) != 0);
      shadow_map[s].ring = $urandom_range(3);
      reg_write(R_MAP + 16'(4 * s), map_word(shadow_map[s]));
    end
    for (int r = 0; r < 4; r++) begin
      shadow_threshold[r] = $urandom;
      reg_write(R_THRESHOLD + 16'(4 * r), shadow_threshold[r]);
    end
  endtask

  task automatic do_commit(int gen);
    @(negedge clk);
    commit.valid                          = 1'b1;
    commit.gen                            = GEN_W'(gen);
    commit.map_swap                       = 1'b0;
    generation                            = GEN_W'(gen);
    slot_map[gen_slot(GEN_W'(gen))]       = shadow_map;
    slot_threshold[gen_slot(GEN_W'(gen))] = shadow_threshold;
    @(negedge clk);
    commit = '0;
  endtask

  // --------------------------------------------------------------------------
  // Samples and scoreboard
  // --------------------------------------------------------------------------

  typedef struct {
    bit hist;
    bit dma;
    int hist_index;
    int ring;
    int gen;
    int input_index;
    int pushed;
  } expect_t;

  expect_t expected           [int];
  int      next_id = 1;
  int      last_id            [        2] = '{0, 0};
  int      count_samples = 0;
  int      count_hist = 0;
  int      count_dma = 0;
  int      count_below = 0;
  int      count_unmapped = 0;
  int      count_past_hists = 0;
  int      gens_in_use        [        $];
  int      valid_percent      [        2] = '{0, 0};
  int      run_input = -1;
  int      run_length = 0;
  int      max_run = 0;
  bit      measure_runs = 0;
  int      outstanding        [NUM_SLOTS] = '{0, 0, 0, 0};

  // With both FIFOs full, one slot frees per cycle, so the input transfers
  // follow the arbiter's grants.
  function automatic void record_run(int input_index);
    if (input_index == run_input) begin
      run_length++;
    end else begin
      run_input  = input_index;
      run_length = 1;
    end
    if (run_length > max_run) max_run = run_length;
  endfunction

  function automatic gsb_sample_t new_sample(int input_index, int id);
    gsb_sample_t sample;
    int          gen;
    sample = '0;
    gen = gens_in_use[$urandom_range(gens_in_use.size()-1)];
    sample.gen = GEN_W'(gen);
    sample.start_gen = GEN_W'(gen);
    sample.source = ($urandom_range(15) == 0) ? SOURCE_W'($urandom_range(31, NUM_SOURCES)) :
        SOURCE_W'($urandom_range(NUM_SOURCES - 1));
    sample.latency = {12'($urandom), ID_W'(id)};
    // Latency exactly at the threshold, on DMA-only sources that need no value as an identifier
    if (sample.source < NUM_SOURCES && $urandom_range(3) == 0) begin
      map_t map;
      map = slot_map[gen_slot(sample.gen)][sample.source];
      if (!map.hist_enable && map.ring_enable) begin
        sample.latency = slot_threshold[gen_slot(sample.gen)][map.ring] + $urandom_range(1) - 1;
      end
    end
    sample.seq = id;
    sample.start_port = PORT_W'(input_index);
    return sample;
  endfunction

  function automatic void predict(gsb_sample_t sample, int input_index, int id);
    expect_t item;
    map_t    map;
    int      slot;
    slot = gen_slot(sample.gen);
    item.gen = sample.gen;
    item.input_index = input_index;
    item.pushed = cycle;
    item.hist = 0;
    item.dma = 0;
    count_samples++;
    if (sample.source < NUM_SOURCES) begin
      map = slot_map[slot][sample.source];
      // An index past the configured histograms sends nothing
      item.hist = map.hist_enable && map.hist < CFG.num_hists;
      item.hist_index = map.hist;
      item.ring = map.ring;
      if (map.ring_enable) begin
        if (sample.latency >= slot_threshold[slot][map.ring]) begin
          item.dma = 1;
        end else begin
          count_below++;
        end
      end
      if (!item.hist && !map.ring_enable) count_unmapped++;
      if (map.hist_enable && !item.hist && !map.ring_enable) count_past_hists++;
    end else begin
      count_unmapped++;
    end
    if (item.hist) count_hist++;
    if (item.dma) count_dma++;
    if (item.hist || item.dma) outstanding[slot]++;
    expected[id] = item;
  endfunction

  // Drivers, one per input; a sample is taken at the edge after valid && ready
  for (genvar i = 0; i < 2; i++) begin : g_driver
    always @(negedge clk) begin
      logic        valid_now;
      logic        ready_now;
      gsb_sample_t sample_now;
      valid_now  = (i == 0) ? csmp_valid : psmp_valid;
      ready_now  = (i == 0) ? csmp_ready : psmp_ready;
      sample_now = (i == 0) ? csmp : psmp;
      if (rst_n) begin
        // The transfer of the previous cycle has happened
        if (valid_now && ready_transfer[i]) begin
          predict(sample_now, i, int'(sample_now.seq));
          if (measure_runs) record_run(i);
          valid_now = 1'b0;
        end
        if (!valid_now && ($urandom_range(99) < valid_percent[i])) begin
          sample_now = new_sample(i, next_id);
          next_id++;
          valid_now = 1'b1;
        end
        drive_input(i, valid_now, sample_now);
      end
    end
  end

  // Output checks
  always @(negedge clk) begin
    if (rst_n && hist_valid) begin
      int id;
      id = int'(hist_req.value[ID_W-1:0]);
      if (hist_req.kind != HIST_SAMPLE) begin
        check(0, "bank token without a swap");
      end else if (!expected.exists(id) || !expected[id].hist) begin
        check(0, $sformatf("unexpected histogram request for id %0d", id));
      end else begin
        check(int'(hist_req.hist) == expected[id].hist_index, $sformatf(
              "id %0d histogram %0d, expected %0d", id, hist_req.hist, expected[id].hist_index));
        check(int'(hist_req.gen) == expected[id].gen, $sformatf("id %0d generation", id));
        check(hist_req.bank == 1'b0 && hist_req.interval == '0, "bank or interval without a swap");
        check(id > last_id[expected[id].input_index], $sformatf("id %0d out of order", id));
        last_id[expected[id].input_index] = id;
        expected[id].hist = 0;
        if (!expected[id].dma) outstanding[gen_slot(GEN_W'(expected[id].gen))]--;
      end
    end
    if (rst_n && dma_valid) begin
      int id;
      id = int'(dma_req.sample.seq);
      if (!expected.exists(id) || !expected[id].dma) begin
        check(0, $sformatf("unexpected DMA request for id %0d", id));
      end else begin
        check(int'(dma_req.ring) == expected[id].ring, $sformatf("id %0d ring", id));
        check(dma_req.sample.seq == SEQ_W'(id) && dma_req.sample.gen == GEN_W'(expected[id].gen),
              "DMA sample payload");
        check(dma_req.interval == '0, "DMA interval without a swap");
        expected[id].dma = 0;
        if (!expected[id].hist) outstanding[gen_slot(GEN_W'(expected[id].gen))]--;
      end
    end
    // A slot with a sample still to come out must read busy
    if (rst_n) begin
      for (int n = 0; n < NUM_SLOTS; n++) begin
        if (outstanding[n] > 0 && !hist_valid && !dma_valid) begin
          check(router_busy[n], $sformatf(
                "slot %0d not busy with %0d samples inside", n, outstanding[n]));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Formal property, checked in simulation: a sample is binned and sent with
  // the map committed for its own generation
  // --------------------------------------------------------------------------

  function automatic bit hist_own_map(gsb_hist_req_t request);
    int   id;
    map_t map;
    id = int'(request.value[ID_W-1:0]);
    if (!sample_source.exists(id) || sample_source[id] >= NUM_SOURCES) return 0;
    map = slot_map[gen_slot(request.gen)][sample_source[id]];
    return map.hist_enable && int'(request.hist) == map.hist;
  endfunction

  function automatic bit dma_own_map(gsb_dma_req_t request);
    map_t map;
    int   slot;
    slot = gen_slot(request.sample.gen);
    if (request.sample.source >= NUM_SOURCES) return 0;
    map = slot_map[slot][request.sample.source];
    return map.ring_enable && int'(request.ring) == map.ring &&
        request.sample.latency >= slot_threshold[slot][map.ring];
  endfunction

  a_hist_own_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_valid && hist_req.kind == HIST_SAMPLE |-> hist_own_map(
      hist_req
  ));

  a_dma_own_map :
  assert property (@(posedge clk) disable iff (!rst_n) dma_valid |-> dma_own_map(dma_req));

  task automatic drain_and_check();
    repeat (DRAIN_CYCLES + 2 * CFG.sample_fifo_depth) @(negedge clk);
    foreach (expected[id]) begin
      check(!expected[id].hist && !expected[id].dma, $sformatf("id %0d never came out", id));
    end
    expected.delete();
    check(router_busy == '0, "busy slots after the drain");
  endtask

  task automatic check_counters();
    logic [31:0] data;
    reg_read(R_SAMPLES, data);
    check(int'(data) == count_samples, $sformatf("SAMPLES %0d, model %0d", data, count_samples));
    reg_read(R_HIST_SAMPLES, data);
    check(int'(data) == count_hist, $sformatf("HIST_SAMPLES %0d, model %0d", data, count_hist));
    reg_read(R_DMA_SAMPLES, data);
    check(int'(data) == count_dma, $sformatf("DMA_SAMPLES %0d, model %0d", data, count_dma));
    reg_read(R_BELOW, data);
    check(int'(data) == count_below, $sformatf("BELOW_THRESHOLD %0d, model %0d", data, count_below
          ));
    reg_read(R_UNMAPPED, data);
    check(int'(data) == count_unmapped, $sformatf("UNMAPPED %0d, model %0d", data, count_unmapped));
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  int corr_stalls = 0;
  always @(negedge clk) if (rst_n && csmp_valid && !csmp_ready) corr_stalls++;

  initial begin
    logic [31:0] data;
    bit          error;

    for (int n = 0; n < NUM_SLOTS; n++) begin
      for (int s = 0; s < NUM_SOURCES; s++) slot_map[n][s] = '{0, 0, 0, 0};
      for (int r = 0; r < 4; r++) slot_threshold[n][r] = 0;
    end
    release_reset();

    // Register checks: read-only refusals, unmapped offsets, shadow readback
    reg_access(1'b1, R_SAMPLES, 32'h1, data, error);
    check(error, "write to a counter accepted");
    reg_access(1'b0, 16'h0100, 32'h0, data, error);
    check(error, "unmapped offset accepted");
    // Sources end at 16 + probe streams, below 16 + probe lanes at this size
    reg_access(1'b0, R_MAP + 16'(4 * NUM_SOURCES), 32'h0, data, error);
    check(error, "map beyond the last source accepted");
    reg_access(1'b1, R_MAP + 16'(4 * NUM_SOURCES), 32'h0000_0101, data, error);
    check(error, "map write beyond the last source accepted");
    for (int n = 0; n < NUM_SLOTS; n++) begin
      reg_access(1'b0, R_ACTIVE + 16'(n * 16'h0100) + 16'(4 * NUM_SOURCES), 32'h0, data, error);
      check(error, $sformatf("active map beyond the last source accepted in slot %0d", n));
    end
    reg_access(1'b0, R_MAP + 16'(4 * (NUM_SOURCES - 1)), 32'h0, data, error);
    check(!error, "map of the last source refused");
    reg_access(1'b1, R_ACTIVE, 32'h0, data, error);
    check(error, "write to an active map accepted");

    // Three generations with different settings
    gens_in_use = '{0};
    for (int g = 1; g <= 3; g++) begin
      program_random_settings();
      do_commit(g);
      gens_in_use.push_back(g);
    end
    reg_read(R_MAP + 16'(4 * 5), data);
    check(data == map_word(shadow_map[5]), "shadow map readback");
    reg_read(R_ACTIVE + 16'h0200 + 16'(4 * 7), data);
    check(data == map_word(slot_map[2][7]), "active map readback of slot 2");
    reg_read(R_ACTIVE + 16'h0300 + 16'h0080 + 16'd8, data);
    check(int'(data) == slot_threshold[3][2], "active threshold readback of slot 3");

    // Correlator alone at full rate never sees backpressure
    valid_percent = '{100, 0};
    repeat (2000) @(negedge clk);
    valid_percent = '{0, 0};
    drain_and_check();
    check(corr_stalls == 0, $sformatf(
          "correlator stalled %0d cycles without probe traffic", corr_stalls));

    // Both inputs saturated: strict alternation
    valid_percent = '{100, 100};
    repeat (60) @(negedge clk);
    measure_runs = 1;
    repeat (2000) @(negedge clk);
    measure_runs  = 0;
    valid_percent = '{0, 0};
    drain_and_check();
    check(max_run <= 1, $sformatf("one input won %0d times in a row while both waited", max_run));

    // Random traffic, then a slot retired and reused for generation 4
    valid_percent = '{70, 30};
    repeat (3000) @(negedge clk);
    valid_percent = '{0, 0};
    drain_and_check();
    gens_in_use = '{1, 2, 3};
    program_random_settings();
    do_commit(4);
    gens_in_use.push_back(4);
    valid_percent = '{60, 40};
    repeat (3000) @(negedge clk);
    valid_percent = '{0, 0};
    drain_and_check();
    check_counters();
    check(count_past_hists > 0, "no unmapped sample with HIST_ENABLE set");
    $display(
        "samples %0d, histogram %0d, DMA %0d, below threshold %0d, unmapped %0d, longest run %0d",
        count_samples, count_hist, count_dma, count_below, count_unmapped, max_run);

    // Counters clear
    reg_write(R_CONTROL, 32'h1);
    count_samples = 0;
    count_hist = 0;
    count_dma = 0;
    count_below = 0;
    count_unmapped = 0;
    check_counters();

    // Reset in mid-traffic: everything returns to reset values, then samples
    // presented in the first cycle after release are taken with empty maps
    valid_percent = '{80, 80};
    repeat (500) @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    outstanding = '{0, 0, 0, 0};
    for (int n = 0; n < NUM_SLOTS; n++) begin
      for (int src = 0; src < NUM_SOURCES; src++) slot_map[n][src] = '{0, 0, 0, 0};
      for (int r = 0; r < 4; r++) slot_threshold[n][r] = 0;
    end
    gens_in_use = '{0};
    repeat (3) begin
      @(negedge clk);
      check(!csmp_ready && !psmp_ready, "ready during reset");
      check(!hist_valid && !dma_valid && router_busy == '0, "outputs active during reset");
    end
    count_samples = 0;
    count_hist = 0;
    count_dma = 0;
    count_below = 0;
    count_unmapped = 0;
    // The histogram engine clears its banks after reset: nothing is taken meanwhile
    scan_busy = 1'b1;
    rst_n = 1'b1;
    repeat (50) begin
      @(negedge clk);
      check(!csmp_ready && !psmp_ready && !hist_valid && !dma_valid,
            "samples taken while the banks clear");
    end
    scan_busy = 1'b0;
    repeat (300) @(negedge clk);
    valid_percent = '{0, 0};
    drain_and_check();
    check_counters();
    check(count_samples > 0 && count_unmapped == count_samples,
          "samples after reset not all unmapped");
    program_random_settings();
    do_commit(1);
    gens_in_use   = '{1};
    valid_percent = '{50, 50};
    repeat (1000) @(negedge clk);
    valid_percent = '{0, 0};
    drain_and_check();
    check_counters();

    finish_test();
  end

endmodule
