// ============================================================================
// tb_ctrl_commit.sv : commit acceptance, drain, held writes and latency
// ============================================================================

module tb_ctrl_commit;

  timeunit 1ns; timeprecision 1ps;

  import gsb_pkg::*;

  localparam gsb_cfg_t CFG = GSB_CFG_FULL;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int LATENCY_TARGET = 64;
  localparam int PROGRESS_LIMIT = 4;
  localparam int MAP_SETTLE = 16;

  localparam int STATUS_PENDING = 0;
  localparam int STATUS_HELD_SLOT = 1;
  localparam int STATUS_HELD_SCAN = 2;
  localparam int STATUS_BARRIER = 3;
  localparam int STATUS_MAP_DIRTY = 4;

  `include "ctrl_alone.svh"

  // Units answer 0 to 3 cycles late
  initial stub_delay = '{default: STUB_RANDOM};

  // --------------------------------------------------------------------------
  // Environment model: barriers and in-flight items
  // --------------------------------------------------------------------------

  int model_generation = 0;  // generations accepted so far
  int model_barriers = 0;  // accepted commits whose barrier is outstanding
  int barrier_due[$];  // cycles at which barriers complete, in order
  int tc_cycle[int];  // T_c of each generation
  int item_gen[$];
  int item_end[$];
  int barrier_min = 8;
  int barrier_max = 60;
  int item_rate = 0;  // percent per cycle
  int item_life = 1;
  bit map_dirty_model = 0;
  int last_map_gen = -1;
  int floor_reached_cycle = 0;  // first cycle the floor reached the last map generation
  int accepted_cycle[$];
  int accepted_gen[$];
  int free_since = 0;
  bit was_free = 0;
  bit scan_at_edge = 0;

  bit scan_random = 0;

  always @(posedge clk) scan_at_edge = scan_busy;

  // Scanner busy periods while the load runs
  initial begin
    forever begin
      @(negedge clk);
      if (scan_random) begin
        scan_busy = 1'b1;
        repeat ($urandom_range(300, 20)) @(negedge clk);
        scan_busy = 1'b0;
        repeat ($urandom_range(300, 20)) @(negedge clk);
      end
    end
  end

  // A generation may gain items from its T_c until its successor's barrier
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

  function automatic bit gen_alive(int gen);
    foreach (item_gen[i]) if (item_gen[i] == gen) return 1;
    return 0;
  endfunction

  // The slot of G + 1 is free when G - 3 has drained and the barrier of G - 2 is done
  function automatic bit model_slot_free();
    for (int g = model_generation - 3; g >= model_generation - 6; g--) begin
      if (gen_alive(g)) return 0;
    end
    return model_barriers <= 2;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      slot_busy    <= '0;
      barrier_done <= 1'b0;
    end else begin
      logic [NUM_SLOTS-1:0] busy;

      // Commit pulse seen in this cycle
      if (commit.valid) begin
        check(int'(commit.gen) == ((model_generation + 1) & 8'hFF), $sformatf(
              "commit gen %0d after %0d", commit.gen, model_generation));
        check(model_slot_free(), "commit accepted while its slot was not free");
        foreach (item_gen[i]) begin
          check(gen_slot(GEN_W'(item_gen[i])) != gen_slot(commit.gen), $sformatf(
                "commit %0d overwrites slot of live generation %0d", commit.gen, item_gen[i]));
        end
        check(commit.map_swap == map_dirty_model, "map swap flag differs from the model");
        if (commit.map_swap) begin
          check(!scan_at_edge, "map commit accepted while the scanner was busy");
          if (last_map_gen >= 0) begin
            check(!older(int'(live_floor), last_map_gen), "map commit during the previous split");
            check(cycle - floor_reached_cycle >= MAP_SETTLE, "map commit inside the settle time");
          end
          last_map_gen = model_generation + 1;
        end
        if (was_free && !commit.map_swap) begin
          int ready_cycle;
          ready_cycle = (free_since > commit_handshake + 3) ? free_since : commit_handshake + 3;
          check(cycle - ready_cycle <= PROGRESS_LIMIT, $sformatf(
                "commit accepted %0d cycles after its slot was free", cycle - ready_cycle));
        end
        commit_queued   = 0;
        map_dirty_model = 0;
        model_generation++;
        model_barriers++;
        tc_cycle[model_generation] = cycle + COMMIT_LEAD;
        accepted_cycle.push_back(cycle);
        accepted_gen.push_back(model_generation);
        barrier_due.push_back(
            ((barrier_due.size() > 0) ? barrier_due[$] : cycle + COMMIT_LEAD) + $urandom_range(
            barrier_min, barrier_max));
      end

      // Classifier barriers complete in order
      barrier_done <= 1'b0;
      if (barrier_due.size() > 0 && cycle >= barrier_due[0]) begin
        void'(barrier_due.pop_front());
        barrier_done <= 1'b1;
        model_barriers--;
      end

      // Floor: no live item older than it
      foreach (item_gen[i]) begin
        check(!older(item_gen[i], int'(live_floor)), $sformatf(
              "item of generation %0d live below floor %0d", item_gen[i], live_floor));
      end
      check(!older(model_generation, int'(live_floor)) || model_generation == int'(live_floor),
            "floor ahead of the generation");
      if (last_map_gen >= 0 && older(int'(live_floor), last_map_gen)) begin
        floor_reached_cycle = cycle + 1;
      end

      // Retire and create items
      for (int i = item_gen.size() - 1; i >= 0; i--) begin
        if (cycle >= item_end[i]) begin
          item_gen.delete(i);
          item_end.delete(i);
        end
      end
      if ($urandom_range(99) < item_rate) begin
        item_gen.push_back($urandom_range(producible_high(), producible_low()));
        item_end.push_back(cycle + $urandom_range(item_life, 1));
      end

      busy = '0;
      foreach (item_gen[i]) busy[gen_slot(GEN_W'(item_gen[i]))] = 1'b1;
      slot_busy <= busy;

      // Progress reference for the commit waiting now
      if (!model_slot_free()) begin
        was_free = 0;
      end else if (!was_free) begin
        was_free   = 1;
        free_since = cycle;
      end
    end
  end

  // Shadow writes must not reach a unit while a barrier or commit is outstanding
  assign stub_hold = (model_barriers != 0) || commit_queued;

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------

  // Commit write; returns the latency the testbench measures
  task automatic do_commit(output int measured, output logic [1:0] resp);
    int handshake_cycle;
    int accepted_before;
    accepted_before = accepted_cycle.size();
    axi_write(REG_COMMIT, 32'h1, resp);
    handshake_cycle = write_handshake_cycle;
    measured = -1;
    if (resp != OKAY) return;
    while (!(accepted_cycle.size() > accepted_before)) @(negedge clk);
    measured = accepted_cycle[accepted_before] - handshake_cycle + COMMIT_LEAD;
  endtask

  // Map registers: router MAP at 0x8000 + 4s and histogram MAP_CONFIG and
  // MAP_OFFSET at 0x8000 + 8h and 0x8004 + 8h, 32 indices each
  function automatic bit map_register(logic [19:0] address);
    if (address[19:16] == 4'h5) return address[15:0] >= 16'h8000 && address[15:0] < 16'h8080;
    if (address[19:16] == 4'h6) return address[15:0] >= 16'h8000 && address[15:0] < 16'h8100;
    return 0;
  endfunction

  task automatic shadow_write_value(logic [19:0] address, logic [31:0] value,
                                    output int response_cycle);
    logic [1:0] resp;
    axi_write(address, value, resp);
    response_cycle = write_response_cycle;
    check(resp == OKAY, $sformatf("shadow write %05h failed", address));
    if (resp == OKAY && map_register(address)) map_dirty_model = 1;
  endtask

  task automatic shadow_write(logic [19:0] address, output int response_cycle);
    shadow_write_value(address, $urandom, response_cycle);
  endtask

  task automatic wait_idle();
    while (!(model_barriers == 0 && barrier_due.size() == 0)) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Formal properties, checked in simulation
  // --------------------------------------------------------------------------

  // Generations below the floor whose slot no live generation shares
  function automatic bit floor_drained(logic [GEN_W-1:0] floor, logic [GEN_W-1:0] current,
                                       logic [NUM_SLOTS-1:0] busy);
    logic [GEN_W-1:0] span;
    span = current - floor;
    for (int k = 1; k < NUM_SLOTS; k++) begin
      if (GEN_W'(k) + span < GEN_W'(NUM_SLOTS) && busy[gen_slot(floor-GEN_W'(k))]) return 0;
    end
    return 1;
  endfunction

  a_commit_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit.valid |-> !slot_busy[gen_slot(
      commit.gen
  )]);

  a_floor_drained :
  assert property (@(posedge clk) disable iff (!rst_n) floor_drained(
      live_floor, generation, slot_busy
  ));

  a_shadow_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req[REGP_ROUTER].valid && reg_req[REGP_ROUTER].write && reg_req[REGP_ROUTER].addr[SHADOW_BIT]
      |-> !barrier_pending);

  // --------------------------------------------------------------------------
  // Shadow addresses
  // --------------------------------------------------------------------------

  // Router THRESHOLD 0 and 3, histogram QUANTILE_FRACTION 0 and 3
  localparam logic [19:0] PLAIN_REGISTERS[4] = '{20'h5_8080, 20'h5_808C, 20'h6_8400, 20'h6_840C};

  // Router MAP 0, 4 and 31, histogram MAP_CONFIG and MAP_OFFSET 0 and 31
  localparam logic [19:0] MAP_REGISTERS[7] = '{
      20'h5_8000,
      20'h5_8010,
      20'h5_807C,
      20'h6_8000,
      20'h6_8004,
      20'h6_80F8,
      20'h6_80FC
  };

  // Shadow writes under load: two maps, a threshold and a fraction
  localparam logic [19:0] LOAD_REGISTERS[4] = '{20'h5_8010, 20'h6_8000, 20'h5_8084, 20'h6_8408};

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------

  initial begin
    int          measured;
    logic [ 1:0] resp;
    logic [31:0] data;
    int          response_cycle;
    int          worst_free = 0;
    int          worst_load = 0;
    int          data_leads     [2] = '{4, -4};

    release_reset();

    // Single commit, idle: latency with a free slot
    do_commit(measured, resp);
    check(resp == OKAY, "commit write failed");
    read_reg(REG_LATENCY, data);
    check(int'(data) == measured, $sformatf("latency register %0d, measured %0d", data, measured));
    check(measured <= LATENCY_TARGET, $sformatf("idle commit latency %0d", measured));
    $display("idle commit latency %0d cycles", measured);
    read_reg(REG_GENERATION, data);
    check(data[7:0] == 8'd1, "generation after one commit");
    wait_idle();
    read_reg(REG_GENERATION, data);
    check(data[15:8] == 8'd1, $sformatf("floor %0d after an idle drain", data[15:8]));

    $display("phase held write at %0d", cycle);
    // Held shadow write: issued right after a commit, answered only after the barrier
    barrier_min = 150;
    barrier_max = 150;
    fork
      begin
        do_commit(measured, resp);
      end
      begin
        int done_cycle;
        while (!(awvalid && awaddr == REG_COMMIT)) @(negedge clk);
        shadow_write(20'h5_8004, response_cycle);
        done_cycle = cycle;
        check(accepted_cycle.size() == 2, "second commit not accepted");
        check(response_cycle > accepted_cycle[1] + COMMIT_LEAD + 150, $sformatf(
              "shadow write answered at %0d before the barrier", response_cycle));
        check(model_barriers == 0, "shadow write answered with a barrier pending");
      end
      begin
        // Reads go on during the hold
        while (!(barrier_pending)) @(negedge clk);
        repeat (10) @(negedge clk);
        read_reg(REG_COMMIT_STATUS, data);
        check(data[STATUS_BARRIER] && !data[STATUS_PENDING], "status during the barrier");
        read_reg(REG_SCRATCH, data);
        check(barrier_pending, "read did not complete during the hold");
      end
    join
    check(stub_held_writes == 0, "a unit saw a shadow write during the hold");
    wait_idle();

    $display("phase map hold at %0d", cycle);
    // Map-dirty commit held while the scanner is busy
    read_reg(REG_COMMIT_STATUS, data);
    check(data[STATUS_MAP_DIRTY], "map dirty not set by a router shadow write");
    scan_busy   = 1'b1;
    barrier_min = 8;
    barrier_max = 40;
    fork
      do_commit(measured, resp);
      begin
        repeat (100) @(negedge clk);
        read_reg(REG_COMMIT_STATUS, data);
        check(data[STATUS_PENDING] && data[STATUS_HELD_SCAN] && !data[STATUS_HELD_SLOT], $sformatf(
              "status %02h while held by the scanner", data[7:0]));
        check(accepted_cycle.size() == 2, "map commit accepted during a scan");
        @(negedge clk);
        scan_busy = 1'b0;
      end
    join
    check(accepted_cycle.size() == 3, "map commit not accepted after the scan");
    wait_idle();

    // A commit without map writes is not held by the scanner
    scan_busy = 1'b1;
    do_commit(measured, resp);
    check(measured <= LATENCY_TARGET, $sformatf(
          "plain commit held by the scanner, latency %0d", measured));
    scan_busy = 1'b0;
    wait_idle();

    $display("phase slot hold at %0d", cycle);
    // Slot held by outstanding barriers, then an overrun
    barrier_min = 400;
    barrier_max = 400;
    for (int k = 0; k < 3; k++) begin
      do_commit(measured, resp);
      check(measured <= LATENCY_TARGET, $sformatf("back-to-back commit %0d latency %0d", k, measured
            ));
    end
    begin
      axi_write(REG_COMMIT, 32'h1, resp);
      check(resp == OKAY, "fourth commit write refused");
      repeat (20) @(negedge clk);
      read_reg(REG_COMMIT_STATUS, data);
      check(data[STATUS_PENDING] && data[STATUS_HELD_SLOT], $sformatf(
            "status %02h with the slot busy", data[7:0]));
      axi_write(REG_COMMIT, 32'h1, resp);
      check(resp == SLVERR, "second queued commit not refused");
      read_reg(REG_ERROR_STATUS, data);
      check(data[3], "overrun not flagged");
      check(!data[1], "overrun flagged as a unit error");
    end
    wait_idle();
    check(accepted_cycle.size() == 8, $sformatf(
          "%0d commits accepted, expected 8", accepted_cycle.size()));

    $display("phase map decode at %0d", cycle);
    // Router thresholds and quantile fractions leave MAP_DIRTY clear, so
    // their commit is no map swap and is not held by the scanner
    barrier_min = 8;
    barrier_max = 40;
    scan_busy   = 1'b1;
    foreach (PLAIN_REGISTERS[i]) begin
      shadow_write(PLAIN_REGISTERS[i], response_cycle);
      read_reg(REG_COMMIT_STATUS, data);
      check(!data[STATUS_MAP_DIRTY], $sformatf(
            "map dirty set by a write to %05h", PLAIN_REGISTERS[i]));
    end
    fork
      do_commit(measured, resp);
      begin
        repeat (4 * LATENCY_TARGET) @(negedge clk);
        scan_busy = 1'b0;
      end
    join
    check(resp == OKAY && measured <= LATENCY_TARGET, $sformatf(
          "threshold and fraction commit held during a scan, latency %0d", measured));
    wait_idle();

    // Every map register sets MAP_DIRTY, also when written with the value it
    // holds, and its commit swaps banks
    foreach (MAP_REGISTERS[i]) begin
      read_reg(MAP_REGISTERS[i], data);
      shadow_write_value(MAP_REGISTERS[i], data, response_cycle);
      read_reg(REG_COMMIT_STATUS, data);
      check(data[STATUS_MAP_DIRTY], $sformatf(
            "map dirty clear after a write to %05h", MAP_REGISTERS[i]));
      do_commit(measured, resp);
      check(resp == OKAY, "map commit refused");
      wait_idle();
    end

    // A map write that the unit does not answer in time sets nothing
    stub_delay[REGP_ROUTER] = 100000;
    axi_write(20'h5_8008, 32'h1, resp);
    check(resp == SLVERR, "timed-out map write answered OKAY");
    stub_delay[REGP_ROUTER] = STUB_RANDOM;
    repeat (4) @(negedge clk);
    read_reg(REG_COMMIT_STATUS, data);
    check(!data[STATUS_MAP_DIRTY], "map dirty set by a map write answered SLVERR");
    axi_write(REG_ERROR_STATUS, 32'hF, resp);
    check(accepted_cycle.size() == 9 + $size(MAP_REGISTERS), $sformatf(
          "%0d commits accepted, expected %0d", accepted_cycle.size(), 9 + $size(MAP_REGISTERS)));

    $display("phase load at %0d", cycle);
    // Commits under load: random items, barriers, scans and map writes
    barrier_min = 8;
    barrier_max = 80;
    item_rate   = 60;
    item_life   = 120;
    scan_random = 1;
    for (int k = 0; k < 60; k++) begin
      bit slot_was_free;
      if ($urandom_range(3) == 0) begin
        shadow_write(LOAD_REGISTERS[$urandom_range($size(LOAD_REGISTERS)-1)], response_cycle);
      end else if ($urandom_range(3) == 0) begin
        shadow_write(20'h3_8000, response_cycle);
      end
      repeat ($urandom_range(40)) @(negedge clk);
      slot_was_free = model_slot_free() && !map_dirty_model;
      do_commit(measured, resp);
      check(resp == OKAY, "commit under load refused");
      if (slot_was_free && measured > worst_free) worst_free = measured;
      if (measured > worst_load) worst_load = measured;
      read_reg(REG_LATENCY, data);
      check(int'(data) == measured, $sformatf("latency register %0d, measured %0d", data, measured
            ));
    end
    scan_random = 0;
    @(negedge clk);
    scan_busy = 1'b0;
    item_rate = 0;
    while (!(item_gen.size() == 0)) @(negedge clk);
    wait_idle();
    check(worst_free <= LATENCY_TARGET, $sformatf("latency %0d with the slot free", worst_free));
    read_reg(REG_LATENCY_MAX, data);
    check(int'(data) >= worst_load, "max latency below a measured latency");
    read_reg(REG_COMMIT_COUNT, data);
    check(int'(data) == accepted_cycle.size(), "commit count");
    $display("latency under load: worst %0d with the slot free, worst %0d overall", worst_free,
             worst_load);
    check(stub_held_writes == 0, "a unit saw a shadow write during a hold");

    // The latency counts from the later of the address and data handshakes
    foreach (data_leads[i]) begin
      axi_data_lead = data_leads[i];
      do_commit(measured, resp);
      axi_data_lead = 0;
      check(resp == OKAY, "split commit write refused");
      read_reg(REG_LATENCY, data);
      check(int'(data) == measured, $sformatf(
            "latency register %0d, measured %0d with data lead %0d", data, measured, data_leads[i]
            ));
      wait_idle();
    end

    // A commit accepted in the cycle of a CLEAR write counts after the clear,
    // in COMMIT_COUNT and COMMIT_LATENCY_MAX alike
    begin
      int          clear_cycle;
      logic [31:0] latency;
      logic [31:0] latency_max;
      shadow_write(20'h5_8000, response_cycle);
      scan_busy = 1'b1;
      fork
        do_commit(measured, resp);
        begin
          repeat (10) @(negedge clk);
          fork
            write_ok(REG_CONTROL, 32'h1);
            begin
              while (!u_control.clear) @(negedge clk);
              clear_cycle = cycle;
              scan_busy   = 1'b0;
            end
          join
        end
      join
      check(accepted_cycle[$] == clear_cycle + 1, $sformatf(
            "commit pulse at %0d, clear at %0d", accepted_cycle[$], clear_cycle));
      wait_idle();
      read_reg(REG_COMMIT_COUNT, data);
      check(data == 32'd1, $sformatf("commit count %0d after a clear met a commit", data));
      read_reg(REG_LATENCY, latency);
      read_reg(REG_LATENCY_MAX, latency_max);
      check(latency_max == latency, $sformatf(
            "latency maximum %0d, latency %0d after a clear met a commit", latency_max, latency));
    end

    finish_test();
  end

endmodule
