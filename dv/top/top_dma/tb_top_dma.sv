// ============================================================================
// tb_top_dma.sv : record DMA top-level testbench
// ============================================================================

module tb_top_dma (
    input bit enable
);

  timeunit 1ns; timeprecision 1fs;

  import gsb_pkg::*;
  import gsb_tb_pkg::*;
  import gsb_tb_io_pkg::*;

  localparam int NP = 8;
  localparam int RINGS = 4;

  // --------------------------------------------------------------------------
  // Register offsets
  // --------------------------------------------------------------------------

  localparam logic [19:0] R_STATUS = 20'h004;
  localparam logic [19:0] R_SAMPLES = 20'h010;
  localparam logic [19:0] R_DMA_SAMPLES = 20'h018;
  localparam logic [19:0] R_BELOW = 20'h01C;
  localparam logic [19:0] R_SWAPS = 20'h024;
  localparam logic [19:0] R_SWAP_CONFLICTS = 20'h028;
  localparam logic [19:0] R_MAP = 20'h8000;
  localparam logic [19:0] R_THRESHOLD = 20'h8080;

  localparam logic [19:0] D_CONTROL = 20'h000;
  localparam logic [19:0] D_STATUS = 20'h004;
  localparam logic [19:0] D_IRQ = 20'h008;
  localparam logic [19:0] D_STRAY = 20'h00C;
  localparam logic [19:0] D_RING = 20'h100;
  localparam logic [19:0] D_ENABLE = 20'h00;
  localparam logic [19:0] D_SIZE = 20'h04;
  localparam logic [19:0] D_BASE_LO = 20'h08;
  localparam logic [19:0] D_BASE_HI = 20'h0C;
  localparam logic [19:0] D_WRITE_INDEX = 20'h10;
  localparam logic [19:0] D_READ_INDEX = 20'h14;
  localparam logic [19:0] D_FLUSH = 20'h18;
  localparam logic [19:0] D_IRQ_COUNT = 20'h1C;
  localparam logic [19:0] D_IRQ_TIMEOUT = 20'h20;
  localparam logic [19:0] D_RECORD_NUMBER = 20'h24;
  localparam logic [19:0] D_WRITTEN_LO = 20'h30;
  localparam logic [19:0] D_WRITTEN_HI = 20'h34;
  localparam logic [19:0] D_DROP_FULL = 20'h38;
  localparam logic [19:0] D_DROP_STAGING = 20'h3C;
  localparam logic [19:0] D_DROP_STOPPED = 20'h40;
  localparam logic [19:0] D_ERRORS = 20'h44;

  localparam logic [19:0] C_IRQ_ENABLE = 20'h030;
  localparam logic [31:0] C_IRQ_DMA_RING = 32'h100;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------

  logic            clk_core = 1'b0;
  logic            rst_core_n = 1'b0;
  logic   [NP-1:0] clk_port = '0;
  logic   [NP-1:0] rst_port_n = '0;
  logic            pps_out;
  logic            irq;

  int              ppm               [NP] = '{100, -100, 37, -64, 81, -12, -93, 55};
  longint          port_half_fs      [NP];
  real             port_period       [NP];

  initial begin
    wait (enable);
    #0.6ns;
    forever begin
      clk_core = ~clk_core;
      #(CORE_HALF_FS * 1fs);
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_port_clock
    initial begin
      wait (enable);
      port_half_fs[p] = longint'(1280000.0 / (1.0 + real'(ppm[p]) * 1.0e-6));
      port_period[p]  = 2.0 * real'(port_half_fs[p]) * 1.0e-6;
      #(0.1ns + real'(p) * 0.05ns);
      forever begin
        clk_port[p] = ~clk_port[p];
        #(port_half_fs[p] * 1fs);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interfaces and design
  // --------------------------------------------------------------------------

  gsb_axil_if axil (.clk(clk_core));
  gsb_axi_wr_if axi (.clk(clk_core));
  logic [NP-1:0][63:0] xgmii_rxd;
  logic [NP-1:0][7:0] xgmii_rxc;
  logic [NP-1:0][63:0] xgmii_txd;
  logic [NP-1:0][7:0] xgmii_txc;
  virtual gsb_xgmii_if xgmii_vif[NP];

  assign axi.rst_n = rst_core_n;

  for (genvar p = 0; p < NP; p++) begin : g_xgmii
    gsb_xgmii_if u_if (.clk(clk_port[p]));
    assign xgmii_rxd[p] = u_if.rxd;
    assign xgmii_rxc[p] = u_if.rxc;
    assign u_if.txd = xgmii_txd[p];
    assign u_if.txc = xgmii_txc[p];
    assign u_if.rst_n = rst_port_n[p];
    initial xgmii_vif[p] = u_if;
  end

  // The design is placed in tb_top_small, which connects it to this
  // harness while the harness is enabled.

  // --------------------------------------------------------------------------
  // Cycle watchdog
  // --------------------------------------------------------------------------

  longint core_cycles;
  longint watchdog_limit = 600000;

  always @(posedge clk_core) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > watchdog_limit) $fatal(1, "watchdog: %0d core cycles", core_cycles);
  end

  // --------------------------------------------------------------------------
  // Write channel monitor and moderation model
  // --------------------------------------------------------------------------

  // The DMA and control pipelines sit between the write response and irq,
  // and the delay through them is not specified. The bound is the
  // testbench's own.
  localparam int IRQ_LATENCY_MAX = 12;

  typedef struct {
    int     ring;
    longint cycle;
    bit     by_count;
  } moderation_t;

  gsb_dma_coverage dma_cov = new();

  int              burst_records   [RINGS] [$];
  longint          moderation_count[RINGS];
  longint          moderation_start[RINGS];
  int              irq_count_set   [RINGS];
  int              irq_timeout_set [RINGS];
  moderation_t     moderation_model[    $];
  longint          irq_rises       [    $];
  logic            irq_previous;

  // Write responses as seen at the ports, each counted at the edge after it
  typedef struct {
    realtime t;
    int      ring;
    bit      okay;
    bit      stray;
    int      records;
  } response_t;

  response_t       responses       [    $];

  function automatic void moderation_event(int r, bit by_count);
    moderation_model.push_back('{r, core_cycles, by_count});
    moderation_count[r] = 0;
  endfunction

  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1) begin
      foreach (burst_records[r]) burst_records[r].delete();
      foreach (moderation_count[r]) moderation_count[r] = 0;
      irq_previous = 1'b0;
    end else begin
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
        dma_cov.sample_burst(longint'(axi.awaddr), int'(axi.awlen) + 1);
        if (int'(axi.awid) < RINGS) burst_records[axi.awid].push_back((int'(axi.awlen) + 1) / 2);
      end

      // Responses of one ID return in order, so each pairs with its oldest burst
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1) begin
        int r;
        int records;
        bit stray;
        r = int'(axi.bid);
        records = 0;
        dma_cov.sample_response(int'(axi.bresp));
        stray = r < RINGS && burst_records[r].size() == 0;
        if (r < RINGS && burst_records[r].size() != 0) records = burst_records[r].pop_front();
        responses.push_back('{$realtime, r, !axi.bresp[1], stray, records});
        if (r < RINGS && axi.bresp[1] == 1'b0 && ring_on[r]) begin
          if (moderation_count[r] == 0) moderation_start[r] = core_cycles;
          moderation_count[r] += records;
          if (irq_count_set[r] != 0 && moderation_count[r] >= irq_count_set[r])
            moderation_event(r, 1'b1);
        end
      end

      for (int r = 0; r < RINGS; r++)
      if (irq_timeout_set[r] != 0 && moderation_count[r] != 0 &&
          core_cycles - moderation_start[r] >= irq_timeout_set[r])
        moderation_event(r, 1'b0);

      if (irq === 1'b1 && irq_previous !== 1'b1) irq_rises.push_back(core_cycles);
      irq_previous = irq;
    end
  end

  // --------------------------------------------------------------------------
  // Expected samples
  // --------------------------------------------------------------------------

  class exp_sample;
    gsb_frame tick;
    gsb_frame order;
    int       group;
    int       ring;
    int       gen;
    int       alt_gen;  // -1 unless the order starts near a commit
    int       start_gen;
    bit       written;
    bit       skipped;
    real      skipped_by;  // order SOF of the record that skipped this one
    int       record_gen;
    bit       axi_seen;  // its record crossed the AXI4 ports
    int       axi_period;  // enable period of the ring it was written in
  endclass

  typedef struct {
    realtime t;    // commit write finished
    int      gen;
  } commit_t;

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  gsb_axil      bus;
  gsb_pcs       pcs                 [   NP];
  gsb_templates templates;
  gsb_axi_mem   mem;
  int           errors;
  string        test_name;
  string        dump_path;
  int           dump_fd;
  int           seed;

  // Settings as written, per generation
  int           generation;
  int           threshold           [  256] [RINGS];
  int           shadow_threshold    [RINGS];
  commit_t      commits             [    $];

  // Ring state seen by the host
  longint       ring_base           [RINGS];
  int           ring_log2           [RINGS];
  bit           ring_on             [RINGS];
  longint       read_index          [RINGS];
  longint       next_number         [RINGS];
  bit           host_run            [RINGS];
  bit           host_hold           [RINGS];
  int           host_active;
  int           host_poll = 40;
  int           host_batch = 1;

  // Model queues per ring and order port, in order SOF order
  exp_sample    expected            [RINGS] [   NP] [$];
  exp_sample    below               [    $];
  int           tag_base            [   NP];
  int           tag_scanned         [   NP];
  bit           tag_free            [   NP];
  int           frame_index         [int];
  bit           check_interval = 1;

  // Histogram intervals as the commits and swaps predict them
  bit           map_dirty;
  int           interval_model;
  int           interval_of_gen     [  256];
  int           swaps_model;
  int           next_message = 1000;

  // Time calibration from the first record
  bit           wall_calibrated;
  real          wall_offset;
  real          worst_latency_error;
  real          worst_wall_error;
  real          latency_tol = 1.0;
  real          reorder_ns = 2000.0;
  real          wall_tol = 2.0;
  longint       checked_records;

  // Time step of the step run, applied at step_apply on the testbench clock
  bit           step_armed;
  realtime      step_apply;
  real          step_delta;
  real          step_guard = 40.0;
  longint       step_flagged;
  longint       step_unsure;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 100) $display("[%0t] ERROR %s", $realtime, msg);
  endfunction

  function automatic real absolute(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic logic [19:0] ring_reg(int r, logic [19:0] offset);
    return A_DMA + D_RING + 20'(r * 'h100) + offset;
  endfunction

  function automatic longint ring_size(int r);
    return 64'd1 << ring_log2[r];
  endfunction

  function automatic real lane_time(gsb_frame f, int port);
    return real'(f.sof_edge) + real'(f.lane) * port_period[port] / 8.0;
  endfunction

  // Epoch of a SOF on the testbench clock, or -1 within the guard of the step
  function automatic int epoch_at(real t);
    if (!step_armed || t < step_apply - step_guard) return 0;
    if (t < step_apply + step_guard) return -1;
    return 1;
  endfunction

  class gsb_step_item;
    rand int lead_ns;
    rand int delta_ns;
    rand bit backward;

    // A backward step stays below the wall time at the step, so W stays
    // positive
    constraint c_step {
      lead_ns inside {[12000 : 30000]};
      (!backward) -> delta_ns inside {[1000 : 2000000]};
      backward -> delta_ns inside {[1000 : 10000]};
    }
  endclass

  // A sample reaches its ring check after its order frame has ended at the
  // port. The specification gives no bound on the delay from the port, so
  // SAMPLE_BOUND_NS is the testbench's own.
  localparam real SAMPLE_BOUND_NS = 1000.0;
  localparam real MATCH_WINDOW_NS = 8000.0;

  // First and last edge at which a register access can reach its unit
  typedef struct {
    realtime first;
    realtime last;
  } span_t;

  // One phase of the clear_edge run. Verilator's solver gives fields under a
  // range constraint values bunched at the range's edges, so most fields are
  // steps of a width that needs no constraint.
  class gsb_clear_item;
    rand bit [4:0] pairs_step;  // 16 + n pairs
    rand bit [6:0] spacing_step;  // 100 + n ns apart
    rand bit [5:0] clear_step;  // CLEAR at 150 ns x n, before, inside or after the traffic
    rand bit       aim;
    rand bit [2:0] lead_cycles;  // an aimed CLEAR is written this far ahead of a due response
    rand bit       stall;
    rand bit [4:0] stall_step;  // write channels held from 100 ns x n
    rand bit [3:0] stall_len_step;  // for 1,000 + 100 ns x n
    rand bit [5:0] error_step;  // ring 2 pairs from 64 ns x n
    rand bit [2:0] late_pairs;
    rand bit [1:0] strays;
    rand bit [5:0] stray_step;  // from 100 ns x n
    rand bit [4:0] stray_gap_step;  // 20 + 32 ns x n apart

    constraint c_errors {late_pairs != 0;}

    constraint c_stall {stall -> stall_len_step >= 2;}

    function int pairs();
      return 16 + int'(pairs_step);
    endfunction
    function real spacing_ns();
      return 100.0 + real'(spacing_step);
    endfunction
    function real clear_ns();
      return 150.0 * real'(clear_step);
    endfunction
    function real stall_ns();
      return 100.0 * real'(stall_step);
    endfunction
    function real stall_len_ns();
      return 1000.0 + 100.0 * real'(stall_len_step);
    endfunction
    function real error_ns();
      return 64.0 * real'(error_step);
    endfunction
    function real stray_ns(int i);
      return 100.0 * real'(stray_step) + real'(i) * (20.0 + 32.0 * real'(stray_gap_step));
    endfunction
  endclass

  // One enable period of ring 0 in the enable_edge run
  class gsb_enable_item;
    rand bit [4:0] off_step;  // disabled for 100 + 100 ns x n
    rand bit [5:0] on_step;  // enabled for 300 + 100 ns x n
    rand bit [1:0] size_step;  // 16 << n records
    rand bit [7:0] flush;
    rand bit [2:0] poll_lead;
    rand bit       try_busy;
    rand bit       aim;
    rand bit [2:0] lead_cycles;

    constraint c_flush {flush != 0;}

    function real off_ns();
      return 100.0 + 100.0 * real'(off_step);
    endfunction
    function real on_ns();
      return 300.0 + 100.0 * real'(on_step);
    endfunction
    function int log2_size();
      return 4 + int'(size_step);
    endfunction
  endclass

  class dma_test;

    // --------------------------------------------------------------------------
    // Bring-up
    // --------------------------------------------------------------------------

    task automatic reset_all();
      rst_core_n = 1'b0;
      rst_port_n = '0;
      repeat (20) @(posedge clk_core);
      rst_port_n = '1;
      repeat (3) @(posedge clk_core);
      rst_core_n = 1'b1;
      repeat (64) @(posedge clk_core);
    endtask

    task automatic wait_ready();
      logic [31:0] value = '0;
      for (int i = 0; i < 4000; i++) begin
        bus.rd(A_HIST, value);
        if (!value[4]) break;
        repeat (50) @(posedge clk_core);
      end
      if (value[4]) fail("histogram clear did not finish");
      for (int i = 0; i < 4000; i++) begin
        bus.rd(A_CORR + 20'h4, value);
        if (value[1]) break;
        repeat (50) @(posedge clk_core);
      end
      if (!value[1]) fail("correlator table clear did not finish");
    endtask

    task automatic wait_locked();
      logic [31:0] value = '0;
      bit          all = 0;
      for (int i = 0; i < 400; i++) begin
        all = 1;
        for (int p = 0; p < NP; p++) begin
          bus.rd(A_PORT + 20'(p * 'h400) + 20'h4, value);
          all &= value[0];
        end
        if (all) return;
        repeat (200) @(posedge clk_core);
      end
      fail("port replicas did not lock");
    endtask

    task automatic set_rule(int r, logic [159:0] value, logic [159:0] mask, int role, int group,
                            int profile);
      logic [19:0] base = A_CLS + 20'h8000 + 20'(r * 'h40);
      for (int w = 0; w < 5; w++) begin
        bus.wr(base + 20'(4 * w), value[32*w+:32] & mask[32*w+:32]);
        bus.wr(base + 20'h14 + 20'(4 * w), mask[32*w+:32]);
      end
      bus.wr(base + 20'h28, {1'b1, 19'd0, 4'(profile), 4'(group), 2'd0, 2'(role)});
    endtask

    task automatic set_field(int p, int f, int offset, int size, logic [63:0] mask);
      logic [19:0] base = A_CLS + 20'hC000 + 20'(p * 'h40 + f * 'h10);
      bus.wr(base, {20'd0, 4'(size), 1'b0, 7'(offset)});
      bus.wr(base + 4, mask[31:0]);
      bus.wr(base + 8, mask[63:32]);
    endtask

    // An OKAY write to a map register (router MAP at 0x8000 to 0x807F,
    // histogram MAP_CONFIG and MAP_OFFSET at 0x8000 to 0x80FF) makes the next
    // commit a map swap, whether or not the value changed. Thresholds do not.
    task automatic map_wr(logic [19:0] addr, logic [31:0] data);
      logic [1:0] resp = '0;
      bus.write(addr, data, resp);
      if (resp != RESP_OKAY) begin
        fail($sformatf("shadow write 0x%05h: response %0d", addr, resp));
        return;
      end
      if (addr[19:16] == A_ROUTER[19:16] && addr[15:0] >= 16'h8000 && addr[15:0] < 16'h8080)
        map_dirty = 1;
      if (addr[19:16] == A_HIST[19:16] && addr[15:0] >= 16'h8000 && addr[15:0] < 16'h8100)
        map_dirty = 1;
    endtask

    // Source g maps to histogram g-1 and ring g-1
    task automatic set_map(int source, int hist, bit hist_en, int ring, bit ring_en);
      map_wr(A_ROUTER + R_MAP + 20'(4 * source), {
             7'd0, ring_en, 6'd0, 2'(ring), 7'd0, hist_en, 3'd0, 5'(hist)});
    endtask

    task automatic set_threshold(int r, int value);
      map_wr(A_ROUTER + R_THRESHOLD + 20'(4 * r), 32'(value));
      shadow_threshold[r] = value;
    endtask

    task automatic commit();
      logic [1:0] resp = '0;
      for (int i = 0; i < 1000; i++) begin
        bus.write(A_COMMIT, 32'h1, resp);
        if (resp == RESP_OKAY) break;
        repeat (4) @(posedge clk_core);
      end
      if (resp != RESP_OKAY) fail("COMMIT write refused");
      generation = (generation + 1) & 255;
      foreach (shadow_threshold[r]) threshold[generation][r] = shadow_threshold[r];
      commits.push_back('{bus.last_write_done, generation});

      // Map swap at the generation boundary
      if (map_dirty) begin
        interval_model++;
        swaps_model++;
      end
      interval_of_gen[generation] = interval_model & 16'hFFFF;
      map_dirty = 0;
    endtask

    // Interval of the active bank against the model, once no swap is settling
    task automatic check_active_interval(string where);
      logic [31:0] value = '0;
      bus.rd(A_ROUTER + R_STATUS, value);
      if (value[31:16] != 16'(interval_model))
        fail($sformatf("%s: router interval %0d, model %0d", where, value[31:16], interval_model));
    endtask

    task automatic reset_model_intervals();
      map_dirty      = 0;
      interval_model = 0;
      swaps_model    = 0;
      foreach (interval_of_gen[g]) interval_of_gen[g] = 0;
    endtask

    task automatic wait_barrier();
      logic [31:0] status = '0;
      for (int i = 0; i < 2000; i++) begin
        bus.rd(A_COMMIT_STATUS, status);
        if (!status[0] && !status[3]) begin
          check_active_interval($sformatf("commit of gen %0d", generation));
          return;
        end
        repeat (20) @(posedge clk_core);
      end
      fail("commit barrier did not complete");
    endtask

    // Four groups: plain IPv4, IPv4 all-match, VLAN and IPv6, each with its
    // tick and order rule. The IPv6 orders carry two tags, so the IPv6 rules
    // come first.
    task automatic configure();
      logic [159:0] mask = '0;
      logic [159:0] value = '0;
      mask[95:80]   = '1;
      mask[119:112] = '1;
      mask[122]     = 1'b1;
      value[122]    = 1'b1;
      for (int r = 0; r < 8; r++) begin
        int group = (r < 2) ? 4 : (r < 4) ? 3 : (r < 6) ? 1 : 2;
        bit order = r[0];
        logic [159:0] m = mask;
        logic [159:0] v = value;
        v[119:112] = order ? 8'd6 : 8'd17;
        v[95:80]   = (group == 2) ? (order ? 16'd9002 : 16'd30002) : (order ? 16'd9001 : 16'd30001);
        if (r < 2) begin
          m[121:120] = '1;
          v[121:120] = 2'd2;
        end else if (r < 4) begin
          m[144] = 1'b1;
          v[144] = 1'b1;
        end
        set_rule(r, v, m, order ? int'(ROLE_ORDER) : int'(ROLE_TICK), group, order ? 2 : 1);
      end
      set_field(1, 0, 4, 4, 64'hFFFF_FFFF);
      set_field(2, 0, 2, 4, 64'hFFFF_FFFF);
      for (int g = 1; g <= 4; g++)
        bus.wr(A_CORR + 20'h8000 + 20'(4 * g), {14'd0, 1'b0, 1'(g == 2), 1'b0, 15'd156});
      for (int g = 1; g <= 4; g++) set_map(g, g - 1, 1'b1, g - 1, 1'b1);
      map_wr(A_HIST + 20'h8000, {19'd0, 5'd6, 7'd0, 1'b0});
      map_wr(A_HIST + 20'h8004, 32'd0);
      map_wr(A_HIST + 20'h8008, {19'd0, 5'd8, 7'd0, 1'b1});
      map_wr(A_HIST + 20'h800C, 32'd8000);
      map_wr(A_HIST + 20'h8010, {19'd0, 5'd4, 7'd0, 1'b0});
      map_wr(A_HIST + 20'h8014, 32'd0);
      map_wr(A_HIST + 20'h8018, {19'd0, 5'd9, 7'd0, 1'b1});
      map_wr(A_HIST + 20'h801C, -32'sd16000);
      for (int r = 0; r < RINGS; r++) set_threshold(r, -32'sh8000_0000);
      commit();
      wait_barrier();
    endtask

    task automatic bring_up();
      logic [31:0] value = '0;
      logic [ 1:0] resp = '0;
      reset_all();
      bus.read(A_DMA + D_STATUS, value, resp);
      if (resp != RESP_OKAY) begin
        fail($sformatf("record DMA block answers %0d, it is not in the top level", resp));
        finish();
      end
      wait_ready();
      configure();
      wait_locked();
    endtask

    // --------------------------------------------------------------------------
    // Rings
    // --------------------------------------------------------------------------

    task automatic ring_setup(int r, int log2_size, int flush = 200, longint base = 0);
      ring_log2[r] = log2_size;
      ring_base[r] = (base != 0) ? base : 64'h0000_0010_0000_0000 + 64'(r) * 64'h100_0000;
      bus.wr(ring_reg(r, D_SIZE), 32'(log2_size));
      bus.wr(ring_reg(r, D_BASE_LO), ring_base[r][31:0]);
      bus.wr(ring_reg(r, D_BASE_HI), ring_base[r][63:32]);
      bus.wr(ring_reg(r, D_FLUSH), 32'(flush));
      ring_enable(r);
    endtask

    task automatic ring_enable(int r);
      bus.wr(ring_reg(r, D_ENABLE), 32'h1);
      ring_on[r] = 1;
      moderation_count[r] = 0;
      read_index[r] = 0;
      next_number[r] = 0;
    endtask

    task automatic ring_disable(int r);
      logic [31:0] status = '0;
      bus.wr(ring_reg(r, D_ENABLE), 32'h0);
      ring_on[r] = 0;
      for (int i = 0; i < 2000; i++) begin
        bus.rd(A_DMA + D_STATUS, status);
        if (!status[8+r]) return;
        repeat (20) @(posedge clk_core);
      end
      fail($sformatf("ring %0d stays BUSY after disable", r));
    endtask

    // --------------------------------------------------------------------------
    // Host
    // --------------------------------------------------------------------------

    // Records up to the write index are checked and the read index written
    task automatic host_pass(int r);
      logic   [31:0] value = '0;
      longint        write_index;
      longint        modulus = 2 * ring_size(r);
      int            taken = 0;
      bus.rd(ring_reg(r, D_WRITE_INDEX), value);
      write_index = longint'(value[20:0]) % modulus;
      while (read_index[r] != write_index) begin
        longint slot = read_index[r] % ring_size(r);
        longint addr = ring_base[r] + 32 * slot;
        gsb_record rec = new(
            mem.qword(addr), mem.qword(addr + 8), mem.qword(addr + 16), mem.qword(addr + 24)
        );
        check_record(r, rec, read_index[r]);
        read_index[r] = (read_index[r] + 1) % modulus;
        if (++taken % host_batch == 0) bus.wr(ring_reg(r, D_READ_INDEX), 32'(read_index[r]));
      end
      if (taken % host_batch != 0) bus.wr(ring_reg(r, D_READ_INDEX), 32'(read_index[r]));
    endtask

    task automatic host_loop(int r);
      host_active++;
      while (host_run[r]) begin
        if (!host_hold[r] && ring_on[r]) host_pass(r);
        repeat (host_poll) @(posedge clk_core);
      end
      host_active--;
    endtask

    // The AXI4-Lite master is reset with the core, so no host access may be
    // in flight when the core reset is asserted.
    task automatic host_quiesce();
      for (int r = 0; r < RINGS; r++) host_run[r] = 0;
      for (int i = 0; i < 200000 && host_active != 0; i++) @(posedge clk_core);
      if (host_active != 0) fail("host loops did not stop");
    endtask

    task automatic host_start();
      for (int r = 0; r < RINGS; r++) begin
        automatic int ring = r;
        host_run[ring] = 1;
        fork
          host_loop(ring);
        join_none
      end
    endtask

    task automatic host_stop();
      for (int r = 0; r < RINGS; r++) host_run[r] = 0;
      repeat (host_poll + 400) @(posedge clk_core);
      for (int r = 0; r < RINGS; r++) if (ring_on[r] && !host_hold[r]) host_pass(r);
    endtask

    // --------------------------------------------------------------------------
    // Traffic
    // --------------------------------------------------------------------------

    function automatic string tick_name(int group);
      case (group)
        1: return "tick_v4";
        2: return "tick_all_v4";
        3: return "tick_v4_vlan";
        default: return "tick_v6";
      endcase
    endfunction

    function automatic string order_name(int group);
      case (group)
        1: return "order_v4";
        2: return "order_all_v4";
        3: return "order_v4_vlan";
        default: return "order_v6";
      endcase
    endfunction

    function automatic gsb_frame make_frame(string name, int number, int length = 0);
      gsb_frame f = new();
      int       index = templates.find(name);
      if (index < 0) $fatal(1, "no frame template %s", name);
      f.template_name = name;
      f.number = number;
      f.data = templates.build(index, number, length);
      f.length = f.data.size();
      return f;
    endfunction

    function automatic void send(int port, gsb_frame f, realtime arrival, int gap = 12);
      f.arrival = arrival;
      f.gap = gap;
      pcs[port].push(f);
    endfunction

    // Generation of a frame starting at t, with the other allowed one near a commit
    function automatic int gen_at(realtime t, output int alt);
      int gen = commits[0].gen;
      alt = -1;
      foreach (commits[i]) begin
        realtime boundary = commits[i].t + 35 * CORE_PERIOD;
        if (t >= boundary + 200.0) gen = commits[i].gen;
        else if (t >= boundary - 200.0) begin
          alt = commits[i].gen;
        end
      end
      if (alt == gen) alt = -1;
      return gen;
    endfunction

    // One tick and its orders; every order gives one sample
    function automatic void pair(int group, int tick_port, int order_ports[$], realtime at,
                                 realtime delays[$], int order_length = 0);
      gsb_frame tick = make_frame(tick_name(group), next_message);
      send(tick_port, tick, at);
      foreach (order_ports[i]) begin
        exp_sample e = new();
        e.order = make_frame(order_name(group), next_message, order_length);
        e.tick  = tick;
        e.group = group;
        e.ring  = group - 1;
        send(order_ports[i], e.order, at + delays[i]);
        insert_expected(order_ports[i], e);
      end
      next_message++;
    endfunction

    function automatic void insert_expected(int port, exp_sample e);
      int at = expected[e.ring][port].size();
      while (at > 0 && expected[e.ring][port][at-1].order.arrival > e.order.arrival) at--;
      expected[e.ring][port].insert(at, e);
    endfunction

    // Pairs on random groups, ports and latencies from a fixed set
    function automatic void mixed(int count, realtime spacing, realtime start = 0,
                                  int groups_mask = 15);
      realtime      t0 = (start == 0) ? $realtime + 200.0 : start;
      gsb_pair_item item = new();
      item.groups_mask = groups_mask;
      for (int i = 0; i < count; i++) begin
        int      ports [$];
        realtime delays[$];
        if (!item.randomize()) $fatal(1, "pair item does not randomize");
        ports.push_back(item.order_port);
        delays.push_back(item.latency());
        pair(item.group, item.tick_port, ports, t0 + i * spacing, delays);
      end
    endfunction

    task automatic wait_sent();
      bit busy = 0;
      do begin
        @(posedge clk_core);
        busy = 0;
        for (int p = 0; p < NP; p++) busy |= pcs[p].busy();
      end while (busy);
    endtask

    // --------------------------------------------------------------------------
    // Record checks
    // --------------------------------------------------------------------------

    // Frame tags count the frames each port has accepted
    function automatic void scan_tags();
      for (int p = 0; p < NP; p++)
      while (tag_scanned[p] < pcs[p].sent_frames.size()) begin
        frame_index[pcs[p].sent_frames[tag_scanned[p]].id] = tag_scanned[p];
        tag_scanned[p]++;
      end
    endfunction

    function automatic int tag(gsb_frame f);
      return frame_index.exists(f.id) ? (tag_base[f.port] + frame_index[f.id]) & 255 : -1;
    endfunction

    // After a core reset the tag count of a port is taken from its first record
    function automatic void calibrate(gsb_frame f, int seen);
      if (!tag_free[f.port] || !frame_index.exists(f.id)) return;
      tag_base[f.port] = (seen - frame_index[f.id]) & 255;
      tag_free[f.port] = 0;
      $display("port %0d: tag count restarts at %0d frames before the first record", f.port,
               tag_base[f.port]);
    endfunction

    function automatic bit passes(exp_sample e, int gen);
      real latency = (lane_time(
          e.order, e.order.port
      ) - lane_time(
          e.tick, e.tick.port
      )) * U_RATE * 16.0;
      return latency >= real'(threshold[gen][e.ring]);
    endfunction

    function automatic void check_record(int r, gsb_record rec, longint index);
      int        port = rec.end_port();
      exp_sample e = null;
      int        skip = 0;
      real       latency;
      real       wall;
      real       wall_model;
      scan_tags();
      checked_records++;
      if (dump_fd != 0)
        $fdisplay(
            dump_fd,
            "R %0d %0d %0d %0d %0d %0d",
            r,
            rec.number(),
            rec.source(),
            rec.gen(),
            rec.interval(),
            rec.latency()
        );
      if (rec.number() != next_number[r])
        fail($sformatf(
             "ring %0d index %0d: record number %0d, expected %0d",
             r,
             index,
             rec.number(),
             next_number[r]
             ));
      next_number[r] = rec.number() + 1;
      if (rec.number() % (2 * ring_size(r)) != index)
        fail($sformatf("ring %0d: record number %0d at index %0d", r, rec.number(), index));
      if (!rec.spare_bits_zero())
        fail($sformatf("ring %0d: unlisted bits set: %s", r, rec.image()));
      if (rec.probe()) fail($sformatf("ring %0d: probe flag on a correlator record", r));
      if (rec.seq() != 0)
        fail($sformatf("ring %0d: sequence %0d on a correlator record", r, rec.seq()));

      // Find the order among the port's expected samples, skipping drops
      foreach (expected[r][port][i]) begin
        if (expected[r][port][i].written || expected[r][port][i].skipped) continue;
        calibrate(expected[r][port][i].order, rec.end_tag());
        calibrate(expected[r][port][i].tick, rec.start_tag());
        break;
      end
      foreach (expected[r][port][i]) begin
        exp_sample c = expected[r][port][i];
        if (c.written || c.skipped) continue;
        if (tag(c.order) == rec.end_tag() && tag(c.tick) == rec.start_tag()) begin
          e = c;
          break;
        end
        skip++;
        if (skip > 512) break;
      end
      if (e == null) begin
        string why = "";
        foreach (expected[r][port][i]) begin
          exp_sample c = expected[r][port][i];
          if (c.skipped && tag(c.order) == rec.end_tag() && tag(c.tick) == rec.start_tag()) begin
            why = $sformatf(
                " (taken as dropped when a record %0.1f ns later was checked)",
                c.skipped_by - lane_time(
                    c.order, c.order.port
                )
            );
            break;
          end
        end
        fail($sformatf("ring %0d: record matches no expected sample%s: %s", r, why, rec.image()));
        return;
      end

      // Samples of one port may leave the correlator out of order, because
      // its order commits go to four bank queues. An earlier sample still
      // missing is taken as dropped only once it is reorder_ns behind.
      foreach (expected[r][port][i]) begin
        exp_sample c = expected[r][port][i];
        real       behind = lane_time(e.order, e.order.port) - lane_time(c.order, c.order.port);
        if (c == e) break;
        if (!c.written && !c.skipped && behind > reorder_ns) begin
          c.skipped    = 1;
          c.skipped_by = lane_time(e.order, e.order.port);
        end
      end
      e.written = 1;
      e.record_gen = rec.gen();

      // Fields
      if (rec.source() != e.group) fail($sformatf("source %0d, group %0d", rec.source(), e.group));
      e.gen = gen_at(e.order.sof_edge, e.alt_gen);
      if (rec.gen() != e.gen && rec.gen() != e.alt_gen)
        fail(
            $sformatf(
            "ring %0d: gen %0d, model %0d (or %0d): %s", r, rec.gen(), e.gen, e.alt_gen, rec.image()
            ));
      e.start_gen = gen_at(e.tick.sof_edge, e.alt_gen);
      if (rec.start_gen() != e.start_gen && rec.start_gen() != e.alt_gen)
        fail($sformatf(
             "ring %0d: start_gen %0d, model %0d: %s", r, rec.start_gen(), e.start_gen, rec.image()
             ));
      if (!passes(e, rec.gen()))
        fail($sformatf(
             "ring %0d: record below the threshold of gen %0d: %s", r, rec.gen(), rec.image()));
      begin
        int tick_epoch = epoch_at(lane_time(e.tick, e.tick.port));
        int order_epoch = epoch_at(lane_time(e.order, e.order.port));
        if (tick_epoch < 0 || order_epoch < 0) step_unsure++;
        else if (rec.step() != (tick_epoch != order_epoch) || rec.end_epoch() != order_epoch)
          fail($sformatf(
               "step %0d epoch %0d, model step %0d epoch %0d: %s",
               rec.step(),
               rec.end_epoch(),
               tick_epoch != order_epoch,
               order_epoch,
               rec.image()
               ));
        if (rec.step()) step_flagged++;
      end
      if (!rec.start_locked() || !rec.end_locked())
        fail($sformatf("lock flags clear: %s", rec.image()));
      if (rec.start_port() != e.tick.port || rec.end_port() != e.order.port)
        fail($sformatf(
             "ports %0d/%0d, model %0d/%0d",
             rec.start_port(),
             rec.end_port(),
             e.tick.port,
             e.order.port
             ));
      if (check_interval && rec.interval() != interval_of_gen[rec.gen()])
        fail($sformatf(
             "interval %0d, model %0d for gen %0d: %s",
             rec.interval(),
             interval_of_gen[rec.gen()],
             rec.gen(),
             rec.image()
             ));

      latency = (lane_time(e.order, e.order.port) - lane_time(e.tick, e.tick.port)) * U_RATE;
      if (absolute(real'(rec.latency()) / 16.0 - latency) > worst_latency_error)
        worst_latency_error = absolute(real'(rec.latency()) / 16.0 - latency);
      if (absolute(real'(rec.latency()) / 16.0 - latency) > latency_tol)
        fail($sformatf(
             "latency %0.3f ns, model %0.3f ns: %s",
             real'(rec.latency()) / 16.0,
             latency,
             rec.image()
             ));

      wall = real'(rec.wall() >> 16) + real'(rec.wall() & 64'hFFFF) / 65536.0;
      wall_model = lane_time(e.order, e.order.port) * U_RATE +
          ((rec.end_epoch() == 1 && step_armed) ? step_delta : 0.0);
      if (!wall_calibrated) begin
        wall_offset = wall - wall_model;
        wall_calibrated = 1;
      end
      if (absolute(wall - wall_model - wall_offset) > worst_wall_error)
        worst_wall_error = absolute(wall - wall_model - wall_offset);
      if (absolute(wall - wall_model - wall_offset) > wall_tol)
        fail($sformatf("wall time off by %0.3f ns: %s", wall - wall_model - wall_offset, rec.image()
             ));
    endfunction

    // --------------------------------------------------------------------------
    // Counters
    // --------------------------------------------------------------------------

    typedef struct {
      longint written;
      longint full;
      longint staging;
      longint stopped;
      longint errors;
    } ring_counts_t;

    task automatic read_counts(int r, output ring_counts_t c);
      logic [31:0] lo = '0;
      logic [31:0] hi = '0;
      bus.rd(ring_reg(r, D_WRITTEN_LO), lo);
      bus.rd(ring_reg(r, D_WRITTEN_HI), hi);
      c.written = longint'({hi, lo});
      bus.rd(ring_reg(r, D_DROP_FULL), lo);
      c.full = lo;
      bus.rd(ring_reg(r, D_DROP_STAGING), lo);
      c.staging = lo;
      bus.rd(ring_reg(r, D_DROP_STOPPED), lo);
      c.stopped = lo;
      bus.rd(ring_reg(r, D_ERRORS), lo);
      c.errors = lo;
    endtask

    // Every sample of the model is a checked record or a counted drop
    task automatic check_accounts(longint exact_full[RINGS] = '{-1, -1, -1, -1});
      ring_counts_t        c;
      logic         [31:0] value = '0;
      longint              dma_samples_model = 0;
      longint              dma_samples = 0;
      for (int r = 0; r < RINGS; r++) begin
        longint samples = 0;
        longint written = 0;
        longint missing = 0;
        longint drops;
        read_counts(r, c);
        for (int p = 0; p < NP; p++)
        foreach (expected[r][p][i]) begin
          exp_sample e = expected[r][p][i];
          int        alt;
          int        gen = gen_at(e.order.sof_edge, alt);
          if (!e.written && !passes(e, gen) && (alt < 0 || !passes(e, alt))) continue;
          samples++;
          if (e.written) written++;
          else missing++;
        end
        drops = c.full + c.staging + c.stopped;
        $display(
            "ring %0d: %0d samples, %0d records checked, %0d written, drops full %0d staging %0d stopped %0d, errors %0d",
            r, samples, written, c.written, c.full, c.staging, c.stopped, c.errors);
        if (c.written != written)
          fail($sformatf("ring %0d: WRITTEN %0d, host checked %0d", r, c.written, written));
        if (missing != drops)
          fail($sformatf(
               "ring %0d: %0d samples without a record, %0d drops counted", r, missing, drops));
        if (exact_full[r] >= 0 && c.full != exact_full[r])
          fail($sformatf("ring %0d: DROP_FULL %0d, model %0d", r, c.full, exact_full[r]));
        else if (c.written == written && missing == drops)
          dma_cov.sample_ring(c.written, c.full, c.staging);
        dma_samples_model += samples;
      end
      bus.rd(A_ROUTER + R_DMA_SAMPLES, value);
      dma_samples = value;
      if (dma_samples != dma_samples_model)
        fail($sformatf("router DMA_SAMPLES %0d, model %0d", dma_samples, dma_samples_model));
      bus.rd(A_DMA + D_STRAY, value);
      if (value != 0) fail($sformatf("%0d stray write responses", value));
      bus.rd(A_ROUTER + R_SWAPS, value);
      if (value != swaps_model) fail($sformatf("router SWAPS %0d, model %0d", value, swaps_model));
      bus.rd(A_ROUTER + R_SWAP_CONFLICTS, value);
      if (value != 0) fail($sformatf("router SWAP_CONFLICTS %0d", value));
    endtask

    task automatic finish();
      if (mem.violations != 0) fail($sformatf("%0d AXI4 rule violations", mem.violations));
      if (bus.errors != 0)
        fail($sformatf("%0d AXI4-Lite accesses with an error response", bus.errors));
      $display("records checked %0d, worst latency error %0.3f ns, worst wall time error %0.3f ns",
               checked_records, worst_latency_error, worst_wall_error);
      $display(
          "AXI4: %0d bursts, %0d beats, %0d error responses, peak outstanding %0d, %0d data first",
          mem.bursts, mem.beats, mem.error_bursts, mem.outstanding_peak, mem.early_bursts);
      if (dump_fd != 0) begin
        int rc;
        $fclose(dump_fd);
        dump_fd = 0;
        rc = $system({"python3 dv/scripts/hist_records.py ", dump_path});
        if (rc != 0) fail("NumPy recomputation from the records disagrees");
      end
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "TEST FAILED: %0d errors", errors);
      $finish;
    endtask

    // --------------------------------------------------------------------------
    // Frozen bank dump for the NumPy check
    // --------------------------------------------------------------------------

    task automatic swap_and_dump();
      logic [31:0] status = '0;
      logic [31:0] interval = '0;
      logic [31:0] lo = '0;
      logic [31:0] hi = '0;
      logic [31:0] word = '0;
      bus.wr(A_ROUTER, 32'h2);
      interval_model++;
      swaps_model++;
      interval_of_gen[generation] = interval_model & 16'hFFFF;
      for (int i = 0; i < 4000; i++) begin
        repeat (50) @(posedge clk_core);
        bus.rd(A_HIST, status);
        if (status[1] && status[5] && !status[3]) break;
      end
      if (!(status[1] && status[5])) begin
        fail("frozen bank not ready after the swap");
        return;
      end
      bus.rd(A_HIST + 20'hC, interval);
      if (interval[15:0] != 16'(interval_model - 1))
        fail($sformatf("FROZEN_INTERVAL %0d, model %0d", interval[15:0], interval_model - 1));
      for (int k = 0; k < 4; k++) begin
        bus.rd(A_HIST + 20'h8400 + 20'(4 * k), word);
        $fdisplay(dump_fd, "F %0d %0d", k, word[15:0]);
      end
      for (int h = 0; h < 4; h++) begin
        logic [63:0] sum = '0;
        logic [95:0] sumsq = '0;
        logic [31:0] vmin = '0;
        logic [31:0] vmax = '0;
        bus.rd(A_HIST + 20'h1000 + 20'(h * 'h40), lo);
        bus.rd(A_HIST + 20'h1004 + 20'(h * 'h40), hi);
        bus.rd(A_HIST + 20'h1008 + 20'(h * 'h40), vmin);
        bus.rd(A_HIST + 20'h100C + 20'(h * 'h40), vmax);
        bus.rd64(A_HIST + 20'h1010 + 20'(h * 'h40), sum);
        bus.rd(A_HIST + 20'h1018 + 20'(h * 'h40), sumsq[31:0]);
        bus.rd(A_HIST + 20'h101C + 20'(h * 'h40), sumsq[63:32]);
        bus.rd(A_HIST + 20'h1020 + 20'(h * 'h40), sumsq[95:64]);
        $fdisplay(dump_fd, "C %0d %0d %0d %0d %0d %0d %0h", interval[15:0], h, {hi[15:0], lo},
                  $signed(vmin), $signed(vmax), $signed(sum), sumsq);
        for (int b = 0; b < 512; b++) begin
          bus.rd(A_BINS + 20'((512 * h + b) * 8), lo);
          bus.rd(A_BINS + 20'((512 * h + b) * 8 + 4), hi);
          $fdisplay(dump_fd, "B %0d %0d %0d %0d", interval[15:0], h, b, {hi[15:0], lo});
        end
        for (int q = 0; q < 4; q++) begin
          bus.rd(A_HIST + 20'h400 + 20'((4 * h + q) * 4), word);
          $fdisplay(dump_fd, "Q %0d %0d %0d %0d %0d", interval[15:0], h, q, word[31], word[8:0]);
        end
      end
    endtask

    function automatic void dump_maps();
      int linear[4] = '{0, 1, 0, 1};
      int shift [4] = '{6, 8, 4, 9};
      int offset[4] = '{0, 8000, 0, -16000};
      if (dump_fd == 0) return;
      foreach (commits[i])
      for (int h = 0; h < 4; h++)
      $fdisplay(
          dump_fd, "M %0d %0d %0d %0d %0d", commits[i].gen, h, linear[h], shift[h], offset[h]
      );
      for (int s = 1; s <= 4; s++) $fdisplay(dump_fd, "H %0d %0d", s, s - 1);
    endfunction

    // --------------------------------------------------------------------------
    // Scenarios
    // --------------------------------------------------------------------------

    // Four rings of 16 to 128 records, random ready and latency, wraps
    task automatic scenario_basic();
      bring_up();
      mem.aw_ready_pct = 70;
      mem.w_ready_pct  = 80;
      mem.b_valid_pct  = 70;
      mem.latency_min  = 10;
      mem.latency_max  = 300;
      for (int r = 0; r < RINGS; r++) ring_setup(r, 4 + r, 100 + 50 * r);
      host_batch = 3;
      host_start();
      mixed(400, 150.0);
      wait_sent();
      repeat (6000) @(posedge clk_core);
      host_stop();
      check_accounts();
      dump_maps();
      if (dump_fd != 0) swap_and_dump();
    endtask

    // Seven order ports against one tick port, all-match, at the given length.
    // The orders of one tick are spread over 900 ns so that the orders in
    // flight at any time hit different keys and banks.
    task automatic peak(int order_length, realtime duration, int tail_cycles = 3000);
      realtime frame_ns = real'(order_length + 20) * 0.32 * 1.0002;
      int      count = int'(duration / frame_ns);
      realtime t0 = $realtime + 300.0;
      int      ports                                               [$] = '{1, 2, 3, 4, 5, 6, 7};
      realtime delays                                              [$];
      longint  beats0;
      longint  cycle0;
      realtime first_record;
      foreach (ports[i]) delays.push_back(2000.0 + real'(i) * 150.0);
      for (int i = 0; i < count; i++) pair(2, 0, ports, t0 + i * frame_ns, delays, order_length);
      wait_sent();
      repeat (tail_cycles) @(posedge clk_core);
      host_stop();
      $display(
          "peak: %0d order frames of %0d bytes on 7 ports, %0.3f samples per core cycle offered",
          7 * count, order_length, 7.0 * CORE_PERIOD / frame_ns);
      if (mem.last_beat_cycle > mem.first_beat_cycle)
        $display(
            "peak: %0d beats in %0d cycles from the first to the last beat",
            mem.beats,
            mem.last_beat_cycle - mem.first_beat_cycle + 1
        );
    endtask

    task automatic scenario_peak();
      bring_up();
      mem.latency_min = 480;
      mem.latency_max = 480;
      mem.reorder = 0;
      ring_setup(1, 12, 64);
      host_poll  = 20;
      host_batch = 8;
      host_start();
      peak(72, 12000.0);
      check_accounts('{-1, 0, -1, -1});
      begin
        ring_counts_t c;
        read_counts(1, c);
        if (c.full + c.staging + c.stopped != 0)
          fail($sformatf(
               "peak: %0d records dropped below one record every two cycles",
               c.full + c.staging + c.stopped
               ));
      end
    endtask

    // Review finding 14: 64-byte orders on seven ports exceed the write channel
    task automatic scenario_overload();
      ring_counts_t c;
      bring_up();
      mem.latency_min = 480;
      mem.latency_max = 480;
      mem.reorder = 0;
      ring_setup(1, 12, 64);
      host_poll  = 20;
      host_batch = 8;
      host_start();
      peak(64, 12000.0);
      check_accounts();
      read_counts(1, c);
      $display("overload: %0d records written, %0d dropped (full %0d, staging %0d)", c.written,
               c.full + c.staging, c.full, c.staging);
    endtask

    // Write responses 2 us after the last beat. Covering that at the peak
    // rate would take about 60 bursts, so the limit of 32 binds and the
    // staging drops the rest.
    task automatic scenario_burst_limit();
      localparam int BURST_LIMIT = 32;
      int           response_cycles = int'(2000.0 / CORE_PERIOD);
      ring_counts_t c;
      bring_up();
      mem.latency_min = response_cycles;
      mem.latency_max = response_cycles;
      mem.reorder = 0;
      ring_setup(1, 12, 64);
      host_poll  = 20;
      host_batch = 8;
      host_start();
      peak(72, 12000.0, 3000 + 2 * response_cycles);
      check_accounts('{-1, 0, -1, -1});
      read_counts(1, c);
      $display("burst_limit: response latency %0d cycles, peak outstanding %0d, %0d cycles at %0d",
               response_cycles, mem.outstanding_peak, mem.cycles_at_limit, BURST_LIMIT);
      $display("burst_limit: ring 1 written %0d, dropped %0d (full %0d, staging %0d, stopped %0d)",
               c.written, c.full + c.staging + c.stopped, c.full, c.staging, c.stopped);
      if (mem.outstanding_peak > BURST_LIMIT)
        fail($sformatf("%0d bursts outstanding at the AXI4 ports, limit %0d", mem.outstanding_peak,
                       BURST_LIMIT));
      else if (mem.outstanding_peak < BURST_LIMIT)
        fail($sformatf("at most %0d bursts outstanding, so the limit of %0d never bound",
                       mem.outstanding_peak, BURST_LIMIT));
      else dma_cov.sample_limit(mem.outstanding_peak);
      if (c.staging == 0) fail("no record dropped at the staging with the burst limit binding");
      if (c.stopped != 0) fail($sformatf("%0d records counted as stopped", c.stopped));
    endtask

    // A commit while ring 0 is full; then the host drains it
    task automatic scenario_full_commit();
      logic         [31:0] latency = '0;
      longint              held_full;
      bit                  held = 0;
      longint              exact        [RINGS] = '{-1, -1, -1, -1};
      ring_counts_t        c;
      bring_up();
      mem.latency_min = 20;
      mem.latency_max = 120;
      for (int r = 0; r < RINGS; r++) ring_setup(r, 4, 100);
      host_hold[0] = 1;
      host_start();
      mixed(120, 250.0, 0, 4'b0001);
      wait_sent();
      repeat (4000) @(posedge clk_core);
      read_counts(0, c);
      held_full = c.full;
      held = c.written == 16 && c.full == 120 - 16;
      if (c.written != 16) fail($sformatf("full ring holds %0d records, size 16", c.written));
      if (c.full != 120 - 16)
        fail($sformatf("DROP_FULL %0d with the host stopped, model %0d", c.full, 120 - 16));

      // Commit while full, with traffic running
      mixed(80, 250.0, 0, 4'b0001);
      repeat (300) @(posedge clk_core);
      set_threshold(2, 30000);
      commit();
      wait_barrier();
      bus.rd(A_COMMIT_LATENCY, latency);
      if (latency > 64) fail($sformatf("commit latency %0d cycles with ring 0 full", latency));
      $display("full_commit: commit latency %0d core cycles while ring 0 was full", latency);
      wait_sent();
      repeat (4000) @(posedge clk_core);
      read_counts(0, c);
      if (c.full != held_full + 80)
        fail($sformatf("DROP_FULL %0d after the commit, model %0d", c.full, held_full + 80));
      else if (held && latency <= 64) dma_cov.sample_commit_ring_full(1);

      // Drain the full ring, then fill it partly again
      host_hold[0] = 0;
      repeat (2000) @(posedge clk_core);
      mixed(10, 300.0, 0, 4'b0001);
      wait_sent();
      repeat (4000) @(posedge clk_core);
      host_stop();
      exact[0] = 120 - 16 + 80;
      check_accounts(exact);
    endtask

    // A step of the time base while pairs are in flight. Records whose tick
    // and order lie on either side of U_apply carry the step flag and the
    // order's epoch, and their wall time includes the step.
    task automatic scenario_step();
      gsb_step_item step_item = new();
      logic [31:0]  lo;
      logic [31:0]  hi;
      logic [31:0]  frac;
      longint       delta;
      longint       w_step;
      real          u_now;
      realtime      t_read;
      step_item.srandom($urandom());
      if (!step_item.randomize()) $fatal(1, "step item does not randomize");
      delta = step_item.backward ? -longint'(step_item.delta_ns) : longint'(step_item.delta_ns);
      bring_up();
      mem.latency_min = 5;
      mem.latency_max = 60;
      for (int r = 0; r < RINGS; r++) ring_setup(r, 7, 100);
      host_start();
      mixed(300, 150.0);

      // The snapshot is taken inside the read, so the apply time is known to
      // a few core cycles, well inside the guard
      t_read = $realtime;
      bus.rd(A_TIME + 20'h010, lo);
      bus.rd(A_TIME + 20'h014, hi);
      bus.rd(A_TIME + 20'h018, frac);
      u_now = real'({hi, lo}) + real'(frac[15:0]) / 65536.0;
      w_step = longint'(u_now) + step_item.lead_ns;
      step_apply = t_read + 4.0 * CORE_PERIOD + (real'(w_step) - u_now) / U_RATE;
      step_delta = real'(delta);
      step_armed = 1;
      $display("step: %0d ns at W %0d ns, %.1f ns after the snapshot", delta, w_step,
               step_apply - t_read);
      bus.wr(A_TIME + 20'h060, 32'h0);
      bus.wr(A_TIME + 20'h064, delta[31:0]);
      bus.wr(A_TIME + 20'h068, delta[63:32]);
      bus.wr(A_TIME + 20'h06C, 32'(w_step));
      bus.wr(A_TIME + 20'h070, 32'(w_step >> 32));
      bus.wr(A_TIME + 20'h074, 32'h1);

      wait_sent();
      repeat (6000) @(posedge clk_core);
      host_stop();
      check_accounts();
      bus.rd(A_TIME + 20'h004, lo);
      if (lo[3:2] != 2'd1) fail($sformatf("epoch %0d after the step", lo[3:2]));
      $display("step: %0d records flagged, %0d within %.0f ns of the step not checked",
               step_flagged, step_unsure, step_guard);
      if (step_flagged == 0) fail("no record carries the step flag");
    endtask

    // Threshold changes by commit, with quiet gaps around each commit
    task automatic scenario_threshold();
      int values[3] = '{24000, 48000, 80000};
      bring_up();
      mem.latency_min = 5;
      mem.latency_max = 60;
      for (int r = 0; r < RINGS; r++) ring_setup(r, 6, 100);
      host_start();
      for (int step = 0; step < 3; step++) begin
        mixed(60, 200.0);
        wait_sent();
        repeat (4000) @(posedge clk_core);
        for (int r = 0; r < RINGS; r++) set_threshold(r, values[(step+r)%3]);
        commit();
        wait_barrier();
      end
      mixed(60, 200.0);
      wait_sent();
      repeat (4000) @(posedge clk_core);
      host_stop();
      check_accounts();
    endtask

    // An error response stops ring 1 and the host restarts it, once with
    // SLVERR and once with DECERR
    task automatic scenario_errors();
      logic         [31:0] status = '0;
      logic         [31:0] value = '0;
      logic         [ 1:0] codes       [2] = '{2'b10, 2'b11};
      string               names       [2] = '{"SLVERR", "DECERR"};
      ring_counts_t        c;
      bring_up();
      mem.latency_min = 5;
      mem.latency_max = 40;
      for (int r = 0; r < RINGS; r++) ring_setup(r, 5, 60);
      host_start();
      mixed(40, 200.0, 0, 4'b0010);
      wait_sent();
      repeat (3000) @(posedge clk_core);

      foreach (codes[k]) begin
        longint stopped_before;
        read_counts(1, c);
        stopped_before = c.stopped;
        host_hold[1]   = 1;
        repeat (host_poll + 200) @(posedge clk_core);
        host_pass(1);

        // Failed burst
        mem.error_next = 1;
        mem.error_resp = codes[k];
        mixed(40, 200.0, 0, 4'b0010);
        wait_sent();
        repeat (3000) @(posedge clk_core);
        bus.rd(A_DMA + D_STATUS, status);
        if (!status[5]) fail($sformatf("ring 1 not stopped after %s", names[k]));
        bus.rd(A_DMA + D_IRQ, value);
        if (!value[5]) fail($sformatf("ring 1 IRQ_STATUS.ERROR clear after %s", names[k]));
        read_counts(1, c);
        if (c.errors != k + 1)
          fail($sformatf("ring 1 ERRORS %0d after %0d error responses", c.errors, k + 1));
        if (c.stopped == stopped_before)
          fail($sformatf("no record counted as stopped after %s", names[k]));

        // Restart
        host_pass(1);
        bus.wr(A_DMA + D_IRQ, 32'hF0);
        ring_disable(1);
        for (int p = 0; p < NP; p++)
        foreach (expected[1][p][i]) if (!expected[1][p][i].written) expected[1][p][i].skipped = 1;
        ring_enable(1);
        host_hold[1] = 0;
        mixed(40, 200.0, 0, 4'b0010);
        wait_sent();
        repeat (3000) @(posedge clk_core);
      end

      host_stop();
      read_counts(1, c);
      $display("errors: ring 1 written %0d, stopped drops %0d, error responses %0d", c.written,
               c.stopped, c.errors);
      if (mem.error_bursts != 2)
        fail($sformatf("%0d error responses sent, 2 planned", mem.error_bursts));
    endtask

    // Moderation events of one phase against the model, then cleared by the host
    task automatic check_moderation(string phase, int r, bit by_count, longint since);
      logic        [31:0] value = '0;
      moderation_t        events     [$];
      longint             rises      [$];
      foreach (moderation_model[i]) events.push_back(moderation_model[i]);
      foreach (irq_rises[i]) if (irq_rises[i] > since) rises.push_back(irq_rises[i]);
      moderation_model.delete();
      if (events.size() != 1 || events[0].ring != r || events[0].by_count != by_count) begin
        fail($sformatf(
             "%s: the stimulus gave %0d moderation events, 1 on ring %0d planned",
             phase,
             events.size(),
             r
             ));
        return;
      end
      if (rises.size() != 1)
        fail($sformatf("%s: irq rose %0d times for one moderation event", phase, rises.size()));
      else if (rises[0] <= events[0].cycle || rises[0] > events[0].cycle + IRQ_LATENCY_MAX)
        fail($sformatf(
             "%s: irq rose at cycle %0d, moderation event due at cycle %0d",
             phase,
             rises[0],
             events[0].cycle
             ));
      else begin
        $display("%s: ring %0d event at cycle %0d, irq %0d cycles later", phase, r,
                 events[0].cycle, rises[0] - events[0].cycle);
        dma_cov.sample_irq(by_count);
      end

      bus.rd(A_DMA + D_IRQ, value);
      if (value != (32'h1 << r))
        fail($sformatf("%s: DMA IRQ_STATUS 0x%08h, model 0x%08h", phase, value, 32'h1 << r));
      bus.rd(A_IRQ_STATUS, value);
      if (value[8] != 1'b1) fail($sformatf("%s: IRQ_STATUS.DMA_RING clear", phase));
      if (irq !== 1'b1) fail($sformatf("%s: irq low before the host cleared the event", phase));

      // Write 1 to clear
      bus.wr(A_DMA + D_IRQ, 32'h1 << r);
      bus.wr(A_IRQ_STATUS, C_IRQ_DMA_RING);
      bus.rd(A_DMA + D_IRQ, value);
      if (value != 0) fail($sformatf("%s: DMA IRQ_STATUS 0x%08h after the clear", phase, value));
      bus.rd(A_IRQ_STATUS, value);
      if (value[8] != 1'b0) fail($sformatf("%s: IRQ_STATUS.DMA_RING set after the clear", phase));
      repeat (4) @(posedge clk_core);
      if (irq !== 1'b0) fail($sformatf("%s: irq high after the clear", phase));
    endtask

    // Ring 0 moderates by count and ring 1 by timer, one phase each
    task automatic scenario_moderation();
      localparam int COUNT = 16;
      localparam int TIMEOUT = 3000;
      longint since;
      bring_up();
      mem.latency_min = 30;
      mem.latency_max = 200;
      ring_setup(0, 6, 0);
      ring_setup(1, 6, 100);
      bus.wr(ring_reg(0, D_IRQ_COUNT), 32'(COUNT));
      irq_count_set[0] = COUNT;
      bus.wr(ring_reg(1, D_IRQ_COUNT), 64);
      irq_count_set[1] = 64;
      bus.wr(ring_reg(1, D_IRQ_TIMEOUT), 32'(TIMEOUT));
      irq_timeout_set[1] = TIMEOUT;
      bus.wr(A_IRQ_STATUS, 32'h1FF);
      bus.wr(C_IRQ_ENABLE, C_IRQ_DMA_RING);
      if (irq !== 1'b0) fail("irq high before any moderation event");
      host_start();

      // Three whole bursts with the flush timer off, so the count passes 16
      // on the second response and stays at 8 after the third
      since = core_cycles;
      mixed(3 * COUNT / 2, 200.0, 0, 4'b0001);
      wait_sent();
      repeat (3000) @(posedge clk_core);
      check_moderation("moderation by count", 0, 1, since);

      // Five records, far fewer than the count of 64
      bus.wr(ring_reg(0, D_FLUSH), 100);
      since = core_cycles;
      mixed(5, 150.0, 0, 4'b0010);
      wait_sent();
      repeat (TIMEOUT + 2000) @(posedge clk_core);
      check_moderation("moderation by timer", 1, 0, since);

      // No record, so no further event
      since = core_cycles;
      repeat (2 * TIMEOUT) @(posedge clk_core);
      foreach (irq_rises[i]) if (irq_rises[i] > since) fail("irq rose without records written");
      if (moderation_model.size() != 0) fail("moderation event predicted without records");
      if (irq !== 1'b0) fail("irq high without records written");
      host_stop();
      check_accounts();
    endtask

    // Ring registers at their reset values
    task automatic check_reset_values();
      logic [19:0] offsets[11] = '{
          D_ENABLE,
          D_SIZE,
          D_BASE_LO,
          D_BASE_HI,
          D_WRITE_INDEX,
          D_READ_INDEX,
          D_RECORD_NUMBER,
          D_WRITTEN_LO,
          D_DROP_FULL,
          D_DROP_STAGING,
          D_DROP_STOPPED
      };
      logic [31:0] value = '0;
      for (int r = 0; r < RINGS; r++)
        foreach (offsets[i]) begin
          bus.rd(ring_reg(r, offsets[i]), value);
          if (value != ((offsets[i] == D_SIZE) ? 32'd3 : 32'd0))
            fail($sformatf(
                 "ring %0d offset 0x%02h reads 0x%08h after the core reset", r, offsets[i], value));
        end
      bus.rd(A_DMA + D_IRQ, value);
      if (value != 0) fail($sformatf("DMA IRQ_STATUS 0x%08h after the core reset", value));
      bus.rd(A_DMA + D_STRAY, value);
      if (value != 0) fail($sformatf("STRAY_RESPONSES %0d after the core reset", value));
    endtask

    // Core reset while a burst is on the write channel
    task automatic scenario_core_reset();
      logic [31:0] value = '0;
      logic [ 1:0] resp = '0;
      bring_up();
      mem.w_ready_pct = 30;
      mem.latency_min = 200;
      mem.latency_max = 400;
      for (int r = 0; r < RINGS; r++) ring_setup(r, 6, 60);
      host_start();
      mixed(200, 60.0);
      repeat (1500) @(posedge clk_core);
      host_quiesce();
      for (int i = 0; i < 20000; i++) begin
        @(posedge clk_core);
        if (axi.wvalid === 1'b1 && mem.open_bursts.size() != 0 && mem.open_bursts[0].data.size() > 0)
          break;
      end
      if (mem.open_bursts.size() == 0) fail("no burst in flight to reset");
      rst_core_n = 1'b0;
      repeat (30) @(posedge clk_core);
      fork
        rst_core_n = 1'b1;
        bus.read(ring_reg(0, D_SIZE), value, resp);
      join
      if (resp != RESP_OKAY || value != 3)
        fail($sformatf("RING_SIZE right after the core reset: %0d response %0d", value, resp));
      bus.rd(A_DMA + D_STATUS, value);
      if (value != 0) fail($sformatf("DMA STATUS 0x%08h after the core reset", value));
      check_reset_values();
      $display("core_reset: %0d bursts abandoned by the reset", mem.abandoned);
      wait_sent();
      repeat (2000) @(posedge clk_core);

      // Start again from the reset state
      foreach (expected[r, p]) expected[r][p].delete();
      commits.delete();
      generation = 0;
      for (int r = 0; r < RINGS; r++) threshold[0][r] = 0;
      commits.push_back('{0, 0});
      for (int p = 0; p < NP; p++) tag_free[p] = 1;
      for (int r = 0; r < RINGS; r++) shadow_threshold[r] = 0;
      reset_model_intervals();
      wall_calibrated = 0;
      mem.w_ready_pct = 90;
      wait_ready();
      check_active_interval("core reset");
      configure();
      wait_locked();
      for (int r = 0; r < RINGS; r++) ring_setup(r, 6, 60);
      host_start();
      mixed(200, 150.0);
      wait_sent();
      repeat (4000) @(posedge clk_core);
      host_stop();
      check_accounts();
    endtask

    // --------------------------------------------------------------------------
    // Records at the AXI4 ports
    // --------------------------------------------------------------------------

    int     aimed;
    int     stalls;
    int     strays_sent;
    int     late_pairs_sent;
    longint pointer_reads;

    int      bursts_scanned;
    int      ring_period      [RINGS];
    longint  axi_next         [RINGS];
    longint  axi_records;
    realtime ring_last_aw     [RINGS];

    function automatic int cycles(realtime from, realtime to);
      return int'((to - from) / CORE_PERIOD);
    endfunction

    // Every record of every answered burst. The responses of one ID return in
    // order, so a ring's records arrive in record number order within each
    // enable period.
    function automatic void scan_bursts();
      scan_tags();
      while (bursts_scanned < mem.done.size()) begin
        gsb_axi_burst b = mem.done[bursts_scanned++];
        if (b.stray) continue;
        if (b.id >= RINGS) begin
          fail($sformatf("burst on ID %0d", b.id));
          continue;
        end
        ring_last_aw[b.id] = b.aw_time;
        for (int k = 0; 2 * k + 1 < b.data.size(); k++) begin
          gsb_record rec = new(
              b.data[2*k][63:0], b.data[2*k][127:64], b.data[2*k+1][63:0], b.data[2*k+1][127:64]
          );
          axi_record(b, rec, b.addr + 32 * k);
        end
      end
    endfunction

    function automatic void axi_record(gsb_axi_burst b, gsb_record rec, longint addr);
      int        r = b.id;
      int        port = rec.end_port();
      longint    slot = ring_base[r] + 32 * (rec.number() % ring_size(r));
      exp_sample e = null;
      real       latency;
      axi_records++;
      if (rec.number() != axi_next[r])
        fail($sformatf(
             "ring %0d: record number %0d at the AXI4 ports, expected %0d",
             r,
             rec.number(),
             axi_next[r]
             ));
      axi_next[r] = rec.number() + 1;
      if (addr != slot)
        fail($sformatf(
             "ring %0d: record %0d written at 0x%0h, expected 0x%0h", r, rec.number(), addr, slot));
      if (!rec.spare_bits_zero() || rec.probe() || rec.seq() != 0)
        fail($sformatf("ring %0d: malformed record at the AXI4 ports: %s", r, rec.image()));

      // Oldest sample of the port with both tags, among orders that ended
      // before the burst and recently enough that no tag has wrapped
      foreach (expected[r][port][i]) begin
        exp_sample c = expected[r][port][i];
        if (c.axi_seen || !c.order.sent || c.order.eof_time == 0 ||
            c.order.eof_time > b.aw_time || c.order.eof_time < b.aw_time - MATCH_WINDOW_NS)
          continue;
        if (tag(c.order) == rec.end_tag() && tag(c.tick) == rec.start_tag()) begin
          e = c;
          break;
        end
      end
      if (e == null) begin
        fail($sformatf("ring %0d: record at the AXI4 ports matches no sample: %s", r, rec.image()));
        return;
      end
      e.axi_seen   = 1;
      e.axi_period = ring_period[r];
      latency = (lane_time(e.order, e.order.port) - lane_time(e.tick, e.tick.port)) * U_RATE;
      if (rec.source() != e.group || rec.start_port() != e.tick.port ||
          absolute(real'(rec.latency()) / 16.0 - latency) > latency_tol)
        fail($sformatf(
             "ring %0d: record at the AXI4 ports, model group %0d ports %0d/%0d latency %0.3f: %s",
             r,
             e.group,
             e.tick.port,
             e.order.port,
             latency,
             rec.image()
             ));
    endfunction

    // Records of OKAY responses of ring r counted at an edge in (from, to]
    function automatic longint okay_records(int r, realtime from, realtime to);
      longint n = 0;
      foreach (responses[i]) begin
        realtime counted = responses[i].t + CORE_PERIOD;
        if (responses[i].ring != r || !responses[i].okay || responses[i].stray) continue;
        if (counted > from + CORE_PERIOD / 2 && counted <= to + CORE_PERIOD / 2)
          n += responses[i].records;
      end
      return n;
    endfunction

    task automatic write_span(logic [19:0] addr, logic [31:0] data, output logic [1:0] resp,
                              output span_t span);
      bus.write(addr, data, resp);
      span.first = bus.last_write_done;
      span.last  = bus.last_write_response;
    endtask

    task automatic read_span(logic [19:0] addr, output logic [31:0] data, output span_t span);
      logic [1:0] resp;
      bus.read(addr, data, resp);
      span.first = bus.last_read_address;
      span.last  = bus.last_read_done;
      if (resp != RESP_OKAY) fail($sformatf("read 0x%05h: response %0d", addr, resp));
    endtask

    task automatic program_ring(int r, int log2_size, int flush);
      ring_log2[r] = log2_size;
      ring_base[r] = 64'h0000_0010_0000_0000 + 64'(r) * 64'h100_0000;
      bus.wr(ring_reg(r, D_SIZE), 32'(log2_size));
      bus.wr(ring_reg(r, D_BASE_LO), ring_base[r][31:0]);
      bus.wr(ring_reg(r, D_BASE_HI), ring_base[r][63:32]);
      bus.wr(ring_reg(r, D_FLUSH), 32'(flush));
    endtask

    // Waits until the host has read ring r up to its last record
    task automatic host_catch_up(int r);
      for (int i = 0; i < 400; i++) begin
        if (read_index[r] == axi_next[r] % (2 * ring_size(r))) break;
        repeat (20) @(posedge clk_core);
        scan_bursts();
      end
      repeat (host_poll + 20) @(posedge clk_core);
    endtask

    // --------------------------------------------------------------------------
    // CLEAR edge
    // --------------------------------------------------------------------------

    typedef struct {
      longint written[RINGS];
      longint errors[RINGS];
      longint drop_min[RINGS];
      longint drop_max[RINGS];
      longint stray;
    } clear_model_t;

    int     clears_checked;
    longint clear_written;
    longint clear_errors;
    longint clear_strays;
    longint clear_drops;
    longint clear_drops_unsure;
    longint clear_responses_in_span;
    longint clear_edges_feasible;
    longint clear_edges_tried;

    // Counts that a CLEAR taken at edge e leaves, once every event up to
    // `settled' has been counted. A response is counted at the edge after its
    // handshake and a drop at the edge after its ring check, and an event
    // counted at the CLEAR edge itself is cleared.
    function automatic clear_model_t clear_model(realtime e, realtime settled);
      clear_model_t m;
      for (int r = 0; r < RINGS; r++) begin
        m.written[r]  = 0;
        m.errors[r]   = 0;
        m.drop_min[r] = 0;
        m.drop_max[r] = 0;
      end
      m.stray = 0;
      foreach (responses[i]) begin
        response_t x = responses[i];
        realtime   counted = x.t + CORE_PERIOD;
        if (counted <= e + CORE_PERIOD / 2 || x.t > settled) continue;
        if (x.stray) m.stray++;
        else if (!x.okay) m.errors[x.ring]++;
        else m.written[x.ring] += x.records;
      end
      for (int r = 0; r < RINGS; r++)
      for (int p = 0; p < NP; p++)
      foreach (expected[r][p][i]) begin
        exp_sample s = expected[r][p][i];
        realtime   earliest;
        if (s.axi_seen || !s.order.sent || s.order.eof_time == 0 || s.order.eof_time > settled)
          continue;
        earliest = s.order.eof_time + CORE_PERIOD;
        if (earliest > e) begin
          m.drop_min[r]++;
          m.drop_max[r]++;
        end else if (earliest + SAMPLE_BOUND_NS > e) m.drop_max[r]++;
      end
      return m;
    endfunction

    // Cycles from an edge to the nearest edge at which a response was counted
    function automatic int nearest_response(realtime from);
      int nearest = 1 << 30;
      foreach (responses[i]) begin
        int d = cycles(from, responses[i].t + CORE_PERIOD);
        if ((d < 0 ? -d : d) < (nearest < 0 ? -nearest : nearest)) nearest = d;
      end
      return nearest;
    endfunction

    // The counters read after the phase against every edge of the CLEAR span
    task automatic check_clear(int phase, span_t span, realtime settled);
      ring_counts_t c[RINGS];
      logic [31:0] value = '0;
      longint      stray;
      int          last = cycles(span.first, span.last);
      int          feasible[$];
      string       seen;
      for (int r = 0; r < RINGS; r++) read_counts(r, c[r]);
      bus.rd(A_DMA + D_STRAY, value);
      stray = value;
      seen = $sformatf("STRAY %0d", stray);
      for (int r = 0; r < RINGS; r++)
        seen = {seen, $sformatf(", ring %0d WRITTEN %0d ERRORS %0d drops %0d/%0d/%0d", r,
          c[r].written, c[r].errors, c[r].full, c[r].staging, c[r].stopped)};

      // Drop reasons that this run cannot give
      if (c[0].full + c[0].staging + c[0].stopped != 0 || c[1].full != 0 || c[1].stopped != 0 ||
          c[2].full != 0 || c[2].staging != 0 || c[3].staging != 0 || c[3].stopped != 0)
        fail($sformatf("clear %0d: a drop of a reason the ring cannot meet: %s", phase, seen));

      for (int k = 0; k <= last; k++) begin
        clear_model_t m = clear_model(span.first + k * CORE_PERIOD, settled);
        bit           match = (m.stray == stray);
        for (int r = 0; r < RINGS; r++) begin
          longint drops = c[r].full + c[r].staging + c[r].stopped;
          match &= m.written[r] == c[r].written && m.errors[r] == c[r].errors;
          match &= drops >= m.drop_min[r] && drops <= m.drop_max[r];
        end
        clear_edges_tried++;
        if (match) feasible.push_back(k);
      end

      if (feasible.size() == 0) begin
        int ends[2] = '{0, last};
        foreach (ends[j]) begin
          clear_model_t m = clear_model(span.first + ends[j] * CORE_PERIOD, settled);
          string        model = $sformatf("STRAY %0d", m.stray);
          for (int r = 0; r < RINGS; r++)
            model = {model, $sformatf(", ring %0d WRITTEN %0d ERRORS %0d drops %0d to %0d", r,
              m.written[r], m.errors[r], m.drop_min[r], m.drop_max[r])};
          fail($sformatf("clear %0d: no edge of the %0d-cycle span fits, edge +%0d gives %s", phase,
                         last, ends[j], model));
        end
        fail($sformatf("clear %0d: read %s", phase, seen));
        return;
      end

      for (int r = 0; r < RINGS; r++) begin
        clear_model_t m = clear_model(span.first + feasible[0] * CORE_PERIOD, settled);
        clear_written += c[r].written;
        clear_errors += c[r].errors;
        clear_drops += c[r].full + c[r].staging + c[r].stopped;
        clear_drops_unsure += m.drop_max[r] - m.drop_min[r];
      end
      clear_strays += stray;
      foreach (responses[i]) begin
        realtime counted = responses[i].t + CORE_PERIOD;
        if (counted >= span.first && counted <= span.last + CORE_PERIOD / 2)
          clear_responses_in_span++;
      end
      clears_checked++;
      clear_edges_feasible += feasible.size();
      $display("clear %0d: span of %0d cycles, edges +%0d to +%0d fit, nearest response counted at %0d: %s",
               phase, last, feasible[0], feasible[$], nearest_response(span.first), seen);
    endtask

    // Ring pointers after a phase, every event counted and the host caught up
    task automatic check_clear_pointers(int phase);
      logic [31:0] value = '0;
      for (int r = 0; r < RINGS; r++) begin
        longint modulus = 2 * ring_size(r);
        longint write_model = (r == 2) ? 0 : axi_next[r] % modulus;
        longint read_model = (r < 2) ? read_index[r] : 0;
        bus.rd(ring_reg(r, D_RECORD_NUMBER), value);
        if (value != 32'(axi_next[r]))
          fail($sformatf("clear %0d: ring %0d RECORD_NUMBER %0d, %0d records at the AXI4 ports",
                         phase, r, value, axi_next[r]));
        bus.rd(ring_reg(r, D_WRITE_INDEX), value);
        if (value != 32'(write_model))
          fail($sformatf("clear %0d: ring %0d WRITE_INDEX %0d, model %0d", phase, r, value,
                         write_model));
        bus.rd(ring_reg(r, D_READ_INDEX), value);
        if (value != 32'(read_model))
          fail($sformatf("clear %0d: ring %0d READ_INDEX %0d, model %0d", phase, r, value,
                         read_model));
        pointer_reads += 3;
      end
      bus.rd(A_DMA + D_STATUS, value);
      if (value[7:4] != 4'b0100)
        fail($sformatf("clear %0d: STOPPED 0x%0h, ring 2 alone stopped by its error", phase,
                       value[7:4]));
    endtask

    // Ring 2 writes eight records in one burst that is answered with SLVERR,
    // so it stops with every record it accepted on the AXI4 ports. The pairs
    // sent after that response are dropped as stopped.
    task automatic error_cycle(gsb_clear_item item, realtime t0, int phase);
      bit      seen = 0;
      realtime start = $realtime;
      mixed(8, 150.0, t0 + item.error_ns(), 4'b0100);
      for (int i = 0; i < 40000; i++) begin
        @(posedge clk_core);
        for (int k = responses.size() - 1; k >= 0 && responses[k].t >= start; k--)
        if (responses[k].ring == 2 && !responses[k].okay && !responses[k].stray) seen = 1;
        if (seen) break;
      end
      if (!seen) begin
        fail($sformatf("phase %0d: ring 2 gave no error response", phase));
        return;
      end
      mixed(int'(item.late_pairs), 150.0, 0, 4'b0100);
      late_pairs_sent += item.late_pairs;
    endtask

    // Ring 3 holds eight records and is never read, so once they are written
    // it has no burst outstanding and takes the stray responses
    function automatic bit ring3_idle();
      return okay_records(3, 0, $realtime) >= 8 && mem.waiting[3].size() == 0;
    endfunction

    task automatic clear_phase(int phase, gsb_clear_item item);
      realtime t0 = $realtime + 300.0;
      span_t   span;
      realtime settled;
      logic    [1:0] resp;

      mixed(item.pairs(), item.spacing_ns(), t0, 4'b1001);
      if (item.stall) begin
        realtime frame_ns = 60.0;
        int      ports[$] = '{1, 2, 3, 4, 5, 6, 7};
        realtime delays[$];
        int      ticks = int'((item.stall_len_ns() + 500.0) / frame_ns);
        foreach (ports[i]) delays.push_back(1000.0 + real'(i) * 150.0);
        for (int i = 0; i < ticks; i++)
          pair(2, 0, ports, t0 + item.stall_ns() - 1500.0 + i * frame_ns, delays);
      end

      fork
        begin
          if (item.stall) begin
            int w_ready_pct = mem.w_ready_pct;
            #(t0 + item.stall_ns() - $realtime);
            mem.aw_ready_pct = 0;
            mem.w_ready_pct  = 0;
            #(item.stall_len_ns());
            mem.aw_ready_pct = 100;
            mem.w_ready_pct  = w_ready_pct;
            stalls++;
          end
        end
        error_cycle(item, t0, phase);
        begin
          for (int i = 0; i < item.strays; i++) begin
            #(t0 + item.stray_ns(i) - $realtime);
            if (ring3_idle()) begin
              mem.stray_next++;
              strays_sent++;
            end
          end
        end
        begin
          #(t0 + item.clear_ns() - $realtime);
          // The host holds its read index writes, so the CLEAR finds the
          // AXI4-Lite write channel free when its response falls due
          if (item.aim) begin
            bit found = 0;
            host_hold[0] = 1;
            host_hold[1] = 1;
            for (int i = 0; i < 4000 && !found; i++) begin
              @(posedge clk_core);
              for (int id = 0; id < RINGS; id++)
              if (mem.waiting[id].size() != 0 &&
                  mem.waiting[id][0].due_cycle == mem.cycle + item.lead_cycles)
                found = 1;
              if (found && bus.wlock.try_get()) bus.wlock.put();
              else found = 0;
            end
            aimed += found;
          end
          write_span(A_DMA + D_CONTROL, 32'h1, resp, span);
          host_hold[0] = 0;
          host_hold[1] = 0;
          if (resp != RESP_OKAY) fail($sformatf("clear %0d: CONTROL.CLEAR response %0d", phase, resp));
        end
      join

      // Every event of the phase counted, then the counters and pointers
      wait_sent();
      repeat (int'((SAMPLE_BOUND_NS + 2000.0) / CORE_PERIOD)) @(posedge clk_core);
      for (int i = 0; i < 20000 && (mem.outstanding != 0 || mem.stray_next != 0); i++)
        @(posedge clk_core);
      if (mem.outstanding != 0 || mem.stray_next != 0)
        fail($sformatf("clear %0d: bursts or stray responses still pending", phase));
      scan_bursts();
      host_catch_up(0);
      host_catch_up(1);
      scan_bursts();
      settled = $realtime;
      check_clear(phase, span, settled);
      check_clear_pointers(phase);

      // Restart ring 2 for the next phase
      bus.wr(A_DMA + D_IRQ, 32'h40);
      ring_disable(2);
      scan_bursts();
      ring_enable(2);
      ring_period[2]++;
      axi_next[2] = 0;
    endtask

    // Four rings, each meeting other counter events: records written on ring
    // 0, staging drops of ring 1 behind held write channels, SLVERR and
    // stopped drops on ring 2, and full drops and stray responses on ring 3,
    // which the host never reads
    task automatic scenario_clear_edge();
      localparam int PHASES = 16;
      gsb_clear_item item = new();
      bring_up();
      mem.latency_min = 10;
      mem.latency_max = 80;
      mem.error_id    = 2;
      mem.error_pct   = 100;
      mem.error_resp  = 2'b10;
      ring_setup(0, 8, 64);
      ring_setup(1, 10, 64);
      ring_setup(2, 3, 0);
      ring_setup(3, 3, 64);
      host_hold[2] = 1;
      host_hold[3] = 1;
      host_start();
      item.srandom($urandom());
      for (int phase = 0; phase < PHASES; phase++) begin
        if (!item.randomize()) $fatal(1, "clear item does not randomize");
        $display(
            "clear %0d: %0d pairs every %0d ns, CLEAR at %0d ns%s, stall %0d, errors at %0d ns, %0d strays",
            phase, item.pairs(), int'(item.spacing_ns()), int'(item.clear_ns()),
            item.aim ? $sformatf(" aimed %0d cycles ahead of a response", item.lead_cycles) : "",
            item.stall, int'(item.error_ns()), item.strays);
        clear_phase(phase, item);
      end

      host_stop();
      host_hold[3] = 0;
      host_pass(3);
      scan_bursts();
      $display("clear_edge: %0d CLEAR writes checked, %0d aimed at a response, %0d stalls", clears_checked,
               aimed, stalls);
      $display("clear_edge: counted after the CLEARs: %0d records written, %0d error responses, %0d stray, %0d drops (%0d within the sample bound of an edge)",
               clear_written, clear_errors, clear_strays, clear_drops, clear_drops_unsure);
      $display("clear_edge: %0d responses counted inside a CLEAR span, %0d of %0d candidate edges fit",
               clear_responses_in_span, clear_edges_feasible, clear_edges_tried);
      $display("clear_edge: %0d records checked at the AXI4 ports, %0d by the host, %0d pointer reads, %0d strays sent, %0d ring 2 pairs sent after its stop",
               axi_records, checked_records, pointer_reads, strays_sent, late_pairs_sent);
      if (clears_checked != PHASES) fail($sformatf("%0d of %0d CLEAR writes checked", clears_checked, PHASES));
      if (mem.strays_sent != strays_sent)
        fail($sformatf("%0d stray responses sent, %0d planned", mem.strays_sent, strays_sent));
    endtask

    // --------------------------------------------------------------------------
    // ENABLE edges
    // --------------------------------------------------------------------------

    typedef struct {
      span_t  on;
      span_t  off;
      longint accepted;  // RECORD_NUMBER after the disable
      longint on_axi;  // records of the period at the AXI4 ports
    } period_t;

    period_t periods[$];
    longint  written_total;
    longint  status_reads_judged;
    longint  busy_refused;
    longint  size_refused;
    bit      traffic_on;
    realtime idle_at;
    longint  disable_fits;
    longint  disable_edges;
    longint  disable_in_span;

    // Group 1 and 2 pairs in batches for as long as the run lasts
    task automatic background_traffic();
      while (traffic_on) begin
        mixed(10, 100.0, 0, 4'b0011);
        #1000ns;
      end
    endtask

    // STATUS reads around a write that sets ENABLE. A read taken at an edge
    // up to the write's own sees ENABLED clear, and one taken later sees it set.
    task automatic check_status_polls(int k, span_t on, span_t polls[$], bit enabled[$]);
      bit seen_set = 0;
      foreach (polls[i]) begin
        if (polls[i].last <= on.first) begin
          status_reads_judged++;
          if (enabled[i]) fail($sformatf("enable %0d: ENABLED set %0d cycles before the write",
                                         k, cycles(polls[i].last, on.first)));
        end else if (polls[i].first >= on.last + CORE_PERIOD / 2) begin
          status_reads_judged++;
          if (!enabled[i]) fail($sformatf("enable %0d: ENABLED clear %0d cycles after the write",
                                          k, cycles(on.last, polls[i].first)));
        end
        if (seen_set && !enabled[i]) fail($sformatf("enable %0d: ENABLED fell back to 0", k));
        seen_set |= enabled[i];
      end
      if (!seen_set) fail($sformatf("enable %0d: ENABLED never read 1", k));
    endtask

    task automatic enable_ring0(int k, gsb_enable_item item);
      span_t       on;
      span_t       polls[$];
      bit          enabled[$];
      span_t       read;
      logic [31:0] value = '0;
      logic [ 1:0] resp;
      longint      lower = 0;
      longint      upper = 0;

      // No burst of the last period after BUSY cleared
      scan_bursts();
      if (periods.size() != 0 && ring_last_aw[0] > idle_at)
        fail($sformatf("enable %0d: ring 0 burst chosen after BUSY read clear", k));
      if (mem.waiting[0].size() != 0) fail($sformatf("enable %0d: ring 0 burst still open", k));

      // Static settings while disabled and idle
      if (item.log2_size() != ring_log2[0]) begin
        bus.write(ring_reg(0, D_SIZE), 32'(item.log2_size()), resp);
        if (resp != RESP_OKAY) fail($sformatf("enable %0d: RING_SIZE refused while idle", k));
        ring_log2[0] = item.log2_size();
      end
      bus.wr(ring_reg(0, D_FLUSH), 32'(item.flush));

      host_hold[0] = 1;
      fork
        begin
          repeat (item.poll_lead) @(posedge clk_core);
          write_span(ring_reg(0, D_ENABLE), 32'h1, resp, on);
        end
        begin
          int after = 0;
          for (int i = 0; i < 200 && after < 4; i++) begin
            read_span(A_DMA + D_STATUS, value, read);
            polls.push_back(read);
            enabled.push_back(value[0]);
            if (value[0]) after++;
          end
        end
      join
      if (resp != RESP_OKAY) fail($sformatf("enable %0d: ENABLE write response %0d", k, resp));
      check_status_polls(k, on, polls, enabled);
      ring_period[0]++;
      axi_next[0]    = 0;
      read_index[0]  = 0;
      next_number[0] = 0;
      ring_on[0]     = 1;

      // The indexes reset at the edge after the write, so these reads are
      // taken at least two edges after it
      @(posedge clk_core);
      read_span(ring_reg(0, D_READ_INDEX), value, read);
      if (value != 0) fail($sformatf("enable %0d: READ_INDEX %0d after ENABLE", k, value));
      read_span(ring_reg(0, D_WRITE_INDEX), value, read);
      lower = okay_records(0, on.last + CORE_PERIOD, read.first - CORE_PERIOD);
      upper = okay_records(0, on.first, read.last);
      if (value < lower || value > upper)
        fail($sformatf("enable %0d: WRITE_INDEX %0d after ENABLE, model %0d to %0d", k, value,
                       lower, upper));

      // Records checked from the second edge after the write up to the read
      read_span(ring_reg(0, D_RECORD_NUMBER), value, read);
      lower = 0;
      upper = 0;
      for (int p = 0; p < NP; p++)
      foreach (expected[0][p][i]) begin
        exp_sample s = expected[0][p][i];
        realtime   earliest = s.order.eof_time;
        if (!s.order.sent || earliest == 0) continue;
        if (earliest >= on.last + 2 * CORE_PERIOD && earliest + SAMPLE_BOUND_NS < read.first)
          lower++;
        if (earliest < read.last && earliest + SAMPLE_BOUND_NS >= on.first + 2 * CORE_PERIOD)
          upper++;
      end
      if (value < lower || value > upper)
        fail($sformatf("enable %0d: RECORD_NUMBER %0d after ENABLE, model %0d to %0d", k, value,
                       lower, upper));
      pointer_reads += 3;
      periods.push_back('{on, '{0, 0}, 0, 0});
      host_hold[0] = 0;
    endtask

    task automatic disable_ring0(int k, gsb_enable_item item);
      span_t        off;
      span_t        read;
      logic  [31:0] value = '0;
      logic  [31:0] write_after;
      logic  [ 1:0] resp;
      ring_counts_t c;
      int           last;
      int           fits = 0;
      longint       counted = -1;

      // RING_SIZE is static while enabled
      bus.write(ring_reg(0, D_SIZE), 32'(item.log2_size() ^ 1), resp);
      if (resp != RESP_SLVERR)
        fail($sformatf("disable %0d: RING_SIZE write while enabled answered %0d", k, resp));
      else size_refused++;
      bus.rd(ring_reg(0, D_SIZE), value);
      if (value != 32'(ring_log2[0]))
        fail($sformatf("disable %0d: RING_SIZE %0d after a refused write, was %0d", k, value,
                       ring_log2[0]));

      // An aimed disable is written lead_cycles before a ring 0 response
      // falls due, with the host's writes held
      host_hold[0] = 1;
      if (item.aim) begin
        bit found = 0;
        host_hold[1] = 1;
        for (int i = 0; i < 4000 && !found; i++) begin
          @(posedge clk_core);
          found = mem.waiting[0].size() != 0 &&
              mem.waiting[0][0].due_cycle == mem.cycle + item.lead_cycles;
          if (found && bus.wlock.try_get()) bus.wlock.put();
          else found = 0;
        end
        aimed += found;
      end
      write_span(ring_reg(0, D_ENABLE), 32'h0, resp, off);
      host_hold[1] = 0;
      if (resp != RESP_OKAY) fail($sformatf("disable %0d: ENABLE write response %0d", k, resp));
      ring_on[0] = 0;
      periods[periods.size()-1].off = off;
      @(posedge clk_core);
      read_span(ring_reg(0, D_WRITE_INDEX), write_after, read);

      // Setting ENABLE while a burst of the ring is still in the memory
      if (item.try_busy) begin
        gsb_axi_burst held = null;
        foreach (mem.open_bursts[i]) if (mem.open_bursts[i].id == 0) held = mem.open_bursts[i];
        if (held == null && mem.waiting[0].size() != 0 &&
            mem.waiting[0][$].due_cycle > mem.cycle + 40)
          held = mem.waiting[0][$];
        if (held != null) begin
          span_t attempt;
          write_span(ring_reg(0, D_ENABLE), 32'h1, resp, attempt);
          if (held.resp_time != 0 && held.resp_time <= attempt.last)
            $display("disable %0d: the held burst was answered before the write ended", k);
          else if (resp == RESP_OKAY) fail($sformatf("disable %0d: ENABLE set while BUSY", k));
          else busy_refused++;
          bus.rd(A_DMA + D_STATUS, value);
          if (value[0]) fail($sformatf("disable %0d: ENABLED after a refused write", k));
          bus.rd(ring_reg(0, D_WRITE_INDEX), value);
          if (value != write_after)
            fail($sformatf("disable %0d: WRITE_INDEX %0d after a refused ENABLE, was %0d", k, value,
                           write_after));
        end
      end

      // BUSY settled the last burst of the ring is answered
      for (int i = 0; i < 4000; i++) begin
        bit open = 0;
        read_span(A_DMA + D_STATUS, value, read);
        foreach (mem.open_bursts[j]) if (mem.open_bursts[j].id == 0) open = 1;
        if (mem.waiting[0].size() != 0) open = 1;
        if (!value[8]) begin
          if (open) fail($sformatf("disable %0d: BUSY clear with a burst unanswered", k));
          break;
        end
        repeat (10) @(posedge clk_core);
      end
      if (value[8]) fail($sformatf("disable %0d: ring 0 stays BUSY", k));
      idle_at = read.last;

      // Pointers and counters of the period
      scan_bursts();
      read_span(ring_reg(0, D_WRITE_INDEX), value, read);
      if (value != write_after)
        fail($sformatf("disable %0d: WRITE_INDEX moved from %0d to %0d after the disable", k,
                       write_after, value));
      bus.rd(ring_reg(0, D_RECORD_NUMBER), value);
      periods[periods.size()-1].accepted = value;
      periods[periods.size()-1].on_axi = axi_next[0];
      read_counts(0, c);
      pointer_reads += 3;
      if (value < axi_next[0] || value > axi_next[0] + 64)
        fail($sformatf("disable %0d: RECORD_NUMBER %0d with %0d records at the AXI4 ports", k,
                       value, axi_next[0]));

      // Responses counted while enabled move the write index and WRITTEN. One
      // counted at the disable edge itself may count either way.
      last = cycles(off.first, off.last);
      for (int e = -1; e <= last; e++) begin
        longint n = okay_records(0, periods[periods.size()-1].on.first, off.first + e * CORE_PERIOD);
        if (write_after == 32'(n % (2 * ring_size(0))) && c.written == written_total + n) begin
          fits++;
          counted = n;
        end
      end
      if (fits == 0)
        fail($sformatf("disable %0d: WRITE_INDEX %0d and WRITTEN %0d fit no edge of the disable", k,
                       write_after, c.written));
      else written_total += counted;
      disable_fits += fits;
      disable_edges += last + 2;
      foreach (responses[i]) begin
        realtime counted_at = responses[i].t + CORE_PERIOD;
        if (responses[i].ring == 0 && counted_at >= off.first - CORE_PERIOD / 2 &&
            counted_at <= off.last + CORE_PERIOD / 2)
          disable_in_span++;
      end
      if (c.full != 0 || c.staging != 0)
        fail($sformatf("disable %0d: DROP_FULL %0d DROP_STAGING %0d", k, c.full, c.staging));

      host_pass(0);
      host_hold[0] = 0;
      $display("enable %0d: size %0d, %0d records accepted, %0d at the AXI4 ports, %0d written",
               k, ring_size(0), periods[periods.size()-1].accepted, periods[periods.size()-1].on_axi, counted);
    endtask

    // Every sample of ring 0 against the enable periods
    task automatic check_enable_samples();
      ring_counts_t c;
      longint       missing = 0;
      longint       discards = 0;
      longint       sure_taken = 0;
      longint       sure_dropped = 0;
      longint       unsure = 0;
      longint       sure_missing[$];
      foreach (periods[k]) sure_missing.push_back(0);
      for (int p = 0; p < NP; p++)
      foreach (expected[0][p][i]) begin
        exp_sample s = expected[0][p][i];
        realtime   earliest = s.order.eof_time;
        realtime   latest = earliest + SAMPLE_BOUND_NS;
        int        period_in = -1;
        bit        maybe = 0;
        if (!s.order.sent || earliest == 0) continue;
        foreach (periods[k]) begin
          if (earliest >= periods[k].on.last + 2 * CORE_PERIOD && latest <= periods[k].off.first)
            period_in = k;
          if (latest >= periods[k].on.first + 2 * CORE_PERIOD && earliest <= periods[k].off.last)
            maybe = 1;
        end
        if (s.axi_seen) begin
          int k = s.axi_period - 1;
          if (k < 0 || k >= periods.size() ||
              latest < periods[k].on.first + 2 * CORE_PERIOD || earliest > periods[k].off.last)
            fail($sformatf("ring 0: record of a sample ending at %0.1f ns outside enable period %0d",
                           earliest, k));
        end else missing++;
        if (period_in >= 0) begin
          if (s.axi_seen) sure_taken++;
          else sure_missing[period_in]++;
        end else if (!maybe) begin
          if (s.axi_seen) fail($sformatf("ring 0: record of a sample ending at %0.1f ns while disabled", earliest));
          else sure_dropped++;
        end else unsure++;
      end
      foreach (periods[k]) begin
        discards += periods[k].accepted - periods[k].on_axi;
        if (sure_missing[k] > periods[k].accepted - periods[k].on_axi)
          fail($sformatf("ring 0: %0d samples of period %0d missing, %0d staged records discarded",
                         sure_missing[k], k, periods[k].accepted - periods[k].on_axi));
      end
      read_counts(0, c);
      if (missing != c.stopped + discards)
        fail($sformatf("ring 0: %0d samples without a record, DROP_STOPPED %0d and %0d discarded",
                       missing, c.stopped, discards));
      if (c.written != written_total)
        fail($sformatf("ring 0: WRITTEN %0d, model %0d", c.written, written_total));
      $display("enable_edge: ring 0 samples %0d taken inside a period, %0d dropped outside, %0d within the sample bound of an edge",
               sure_taken, sure_dropped, unsure);
      $display("enable_edge: ring 0 %0d samples without a record, DROP_STOPPED %0d, %0d staged records discarded",
               missing, c.stopped, discards);
    endtask

    // Ring 0 enabled and disabled at random against its records, while ring
    // 1 runs throughout
    task automatic scenario_enable_edge();
      localparam int PERIODS = 10;
      gsb_enable_item item = new();
      ring_counts_t   c;
      logic    [31:0] value = '0;
      bring_up();
      mem.latency_min  = 40;
      mem.latency_max  = 400;
      mem.aw_ready_pct = 80;
      mem.w_ready_pct  = 90;
      program_ring(0, 4, 100);
      ring_setup(1, 9, 64);
      host_start();
      traffic_on = 1;
      fork
        background_traffic();
      join_none
      item.srandom($urandom());
      for (int k = 0; k < PERIODS; k++) begin
        if (!item.randomize()) $fatal(1, "enable item does not randomize");
        repeat (int'(item.off_ns() / CORE_PERIOD)) @(posedge clk_core);
        enable_ring0(k, item);
        repeat (int'(item.on_ns() / CORE_PERIOD)) @(posedge clk_core);
        disable_ring0(k, item);
      end
      traffic_on = 0;
      wait_sent();
      repeat (int'((SAMPLE_BOUND_NS + 2000.0) / CORE_PERIOD)) @(posedge clk_core);
      host_stop();
      scan_bursts();
      check_enable_samples();

      // Ring 1 ran throughout with every record written
      read_counts(1, c);
      bus.rd(ring_reg(1, D_RECORD_NUMBER), value);
      if (value != 32'(axi_next[1]) || c.written != axi_next[1] || c.full + c.staging + c.stopped != 0)
        fail($sformatf("ring 1: RECORD_NUMBER %0d WRITTEN %0d drops %0d, %0d records at the AXI4 ports",
                       value, c.written, c.full + c.staging + c.stopped, axi_next[1]));
      $display("enable_edge: %0d periods, %0d STATUS reads judged, %0d ENABLE and %0d RING_SIZE writes refused",
               periods.size(), status_reads_judged, busy_refused, size_refused);
      $display("enable_edge: %0d disables aimed at a response, %0d responses counted inside a disable span, %0d of %0d candidate edges fit",
               aimed, disable_in_span, disable_fits, disable_edges);
      $display("enable_edge: %0d records checked at the AXI4 ports, %0d by the host, %0d pointer reads",
               axi_records, checked_records, pointer_reads);
      if (periods.size() != PERIODS) fail("enable periods missing");
    endtask
  endclass

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  dma_test test;

  initial begin
    wait (enable);
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("cycles=%d", watchdog_limit));
    void'($urandom(seed));
    test = new();
    templates = new();
    if (templates.load("dv/tests/cases/frames.txt") == 0) $fatal(1, "frame templates not found");
    bus = new(axil);
    bus.init();
    mem = new(axi);
    commits.push_back('{0, 0});
    for (int r = 0; r < RINGS; r++) threshold[0][r] = 0;
    #0;
    for (int p = 0; p < NP; p++) pcs[p] = new(xgmii_vif[p], p, 2.56);
    #1ns;
    for (int p = 0; p < NP; p++) pcs[p].period = port_period[p];
    fork
      pcs[0].run();
      pcs[1].run();
      pcs[2].run();
      pcs[3].run();
      pcs[4].run();
      pcs[5].run();
      pcs[6].run();
      pcs[7].run();
      mem.run();
    join_none
    if ($value$plusargs("dump=%s", dump_path)) dump_fd = $fopen(dump_path, "w");

    case (test_name)
      "basic":       test.scenario_basic();
      "peak":        test.scenario_peak();
      "overload":    test.scenario_overload();
      "burst_limit": test.scenario_burst_limit();
      "full_commit": test.scenario_full_commit();
      "threshold":   test.scenario_threshold();
      "errors":      test.scenario_errors();
      "core_reset":  test.scenario_core_reset();
      "moderation":  test.scenario_moderation();
      "step":        test.scenario_step();
      "clear_edge":  test.scenario_clear_edge();
      "enable_edge": test.scenario_enable_edge();
      default:       $fatal(1, "unknown test %s", test_name);
    endcase
    test.finish();
  end

endmodule
