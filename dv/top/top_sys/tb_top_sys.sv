// ============================================================================
// tb_top_sys.sv : top-level testbench with scoreboard and scenarios
// ============================================================================

module tb_top_sys;

  timeunit 1ns; timeprecision 1fs;

  import gsb_pkg::*;
  import gsb_tb_pkg::*;

  localparam gsb_cfg_t CFG = GSB_CFG_SMALL;
  localparam int NP = 8;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------

  logic            clk_core = 1'b0;
  logic            rst_core_n = 1'b0;
  logic   [NP-1:0] clk_port = '0;
  logic   [NP-1:0] rst_port_n = '0;
  logic            pps_in = 1'b0;
  logic            pps_out;
  logic            irq;

  int              ppm               [NP] = '{100, -100, 37, -64, 81, -12, -93, 55};
  longint          port_half_fs      [NP];
  real             port_period       [NP];

  // Every clock has its first rising edge within the first nanosecond, ports
  // first, while every reset is low from time 0. Design assertions stay off
  // until every domain has seen clock edges in reset, because some of them
  // evaluate the random initial state at time 0.
  initial begin
    if (!$test$plusargs("assert_from_zero")) $assertoff(0, dut);
    #0.6ns;
    forever begin
      clk_core = ~clk_core;
      #(CORE_HALF_FS * 1fs);
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_port_clock
    initial begin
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
  logic [NP-1:0][63:0] xgmii_rxd;
  logic [NP-1:0][7:0] xgmii_rxc;
  logic [NP-1:0][63:0] xgmii_txd;
  logic [NP-1:0][7:0] xgmii_txc;
  virtual gsb_xgmii_if xgmii_vif[NP];

  for (genvar p = 0; p < NP; p++) begin : g_xgmii
    gsb_xgmii_if u_if (.clk(clk_port[p]));
    assign xgmii_rxd[p] = u_if.rxd;
    assign xgmii_rxc[p] = u_if.rxc;
    assign u_if.txd = xgmii_txd[p];
    assign u_if.txc = xgmii_txc[p];
    assign u_if.rst_n = rst_port_n[p];
    initial xgmii_vif[p] = u_if;
  end

  logic                    m_axi_awvalid;
  logic                    m_axi_awready;
  logic [    AXI_ID_W-1:0] m_axi_awid;
  logic [  AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [             7:0] m_axi_awlen;
  logic [             2:0] m_axi_awsize;
  logic [             1:0] m_axi_awburst;
  logic                    m_axi_wvalid;
  logic                    m_axi_wready;
  logic [  AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_DATA_W/8-1:0] m_axi_wstrb;
  logic                    m_axi_wlast;
  logic                    m_axi_bvalid;
  logic                    m_axi_bready;
  logic [    AXI_ID_W-1:0] m_axi_bid;
  logic [             1:0] m_axi_bresp;

  gsb_top #(
      .CFG(CFG)
  ) dut (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .clk_port      (clk_port),
      .rst_port_n    (rst_port_n),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq),
      .pps_in        (pps_in),
      .pps_out       (pps_out)
  );

  // --------------------------------------------------------------------------
  // AXI4 memory model
  // --------------------------------------------------------------------------

  // The record DMA is not present, so the memory only has to prove that the
  // master never starts a transfer. Its ready signals toggle with a programmed
  // latency so that a stray valid would still be accepted and seen.
  int     mem_latency = 4;
  int     mem_count;
  longint master_activity;

  assign m_axi_bid = '0;
  assign m_axi_bresp = 2'b00;
  assign m_axi_bvalid = 1'b0;

  always_ff @(posedge clk_core) begin
    mem_count     <= (mem_count >= mem_latency) ? 0 : mem_count + 1;
    m_axi_awready <= (mem_count == mem_latency);
    m_axi_wready  <= (mem_count == mem_latency);
    if (rst_core_n && (m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1))
      master_activity <= master_activity + 1;
  end

  // --------------------------------------------------------------------------
  // Cycle watchdog
  // --------------------------------------------------------------------------

  longint core_cycles;
  longint watchdog_limit = 400000;

  always @(posedge clk_core) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > watchdog_limit) $fatal(1, "watchdog: %0d core cycles", core_cycles);
  end

  // --------------------------------------------------------------------------
  // Channel monitors
  // --------------------------------------------------------------------------

  typedef struct {
    realtime   t;
    gsb_desc_t d;
  } desc_obs_t;

  typedef struct {
    realtime      t;
    gsb_verdict_t v;
  } vrd_obs_t;

  typedef struct {
    realtime     t;
    gsb_sample_t s;
  } smp_obs_t;

  typedef struct {
    realtime       t;
    gsb_hist_req_t h;
  } hist_obs_t;

  typedef struct {
    realtime t;
    int      gen;
    bit      map_swap;
  } commit_obs_t;

  desc_obs_t   descs      [$];
  vrd_obs_t    verdicts   [$];
  smp_obs_t    samples    [$];
  hist_obs_t   hist_reqs  [$];
  commit_obs_t commits    [$];
  bit          monitor_on;

  always @(posedge clk_core) begin
    if (rst_core_n && monitor_on) begin
      if (dut.cdesc_valid && dut.cdesc_ready) descs.push_back('{$realtime, dut.cdesc});
      if (dut.cvrd_valid && dut.cvrd_ready) verdicts.push_back('{$realtime, dut.cvrd});
      if (dut.csmp_valid && dut.csmp_ready) samples.push_back('{$realtime, dut.csmp});
      if (dut.hist_valid) hist_reqs.push_back('{$realtime, dut.hist_req});
      if (dut.commit.valid)
        commits.push_back('{$realtime, int'(dut.commit.gen), dut.commit.map_swap});
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  gsb_axil      bus;
  gsb_pcs       pcs                 [ NP];
  gsb_templates templates;
  gsb_settings  shadow;
  gsb_settings  active              [256];
  int           generation;
  gsb_frame     frames              [  $];
  int           errors;
  string        test_name;
  string        dump_path;
  int           seed;

  // Time model: U = (t - t_ref) * U_RATE + u_ref, fixed from descriptors
  real          u_offset;
  bit           u_calibrated;
  real          latency_tol = 1.0;
  real          worst_ts_error;
  real          worst_latency_error;

  // Commit windows: a frame starting inside one may carry either generation
  typedef struct {
    realtime start;
    realtime stop;
    int      gen;
  } window_t;
  window_t gen_windows  [$];
  realtime commit_writes[$];

  // Time steps: epoch of each frame, with a window of either epoch
  typedef struct {
    real u_apply;
    int  epoch;
  } step_t;
  step_t steps[$];
  int    base_epoch;

  // Ticks and orders of uncertain fate around resets
  typedef struct {
    int      port;
    realtime start;
    realtime stop;
  } reset_window_t;
  reset_window_t reset_windows[$];

  int hist_of_group[NUM_GROUPS_TB];
  int overruns;
  int dump_fd;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 100) $display("[%0t] ERROR %s", $realtime, msg);
  endfunction

  // Unlocked replicas after a reset are held only to the unlock threshold
  function automatic real tol_of(gsb_frame f);
    return f.hw_locked ? latency_tol : 8.0;
  endfunction

  function automatic real model_u(realtime t);
    return real'(t) * U_RATE + u_offset;
  endfunction

  // --------------------------------------------------------------------------
  // Model records
  // --------------------------------------------------------------------------

  typedef enum int {
    OUT_NONE,
    OUT_SAMPLE,
    OUT_UNMATCHED,
    OUT_REPEAT,
    OUT_EITHER
  } outcome_e;

  class tick_cluster;
    gsb_frame survivor;
    gsb_frame members                               [$];
    longint   deadline;
    int       matched;  // 0 clear, 1 set, 2 unknown
    bit       all_match;
    int       samples_seen;
    bit       must_match;
    bit       uncertain;
    gsb_frame last_order;
  endclass

  class order_exp;
    gsb_frame    tick_seen;
    gsb_frame    order;
    outcome_e    outcome;
    tick_cluster cluster;
    tick_cluster alternatives [$];
    int          samples_seen;
  endclass

  class hist_acc;
    longint        counts    [512];
    longint        count;
    int            min_value;
    int            max_value;
    logic   [63:0] sum;
    logic   [95:0] sumsq;
    int            gens      [  $];
    function new();
      foreach (counts[i]) counts[i] = 0;
      count = 0;
      sum   = '0;
      sumsq = '0;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Test sequences, checks and scenarios
  // --------------------------------------------------------------------------

  class top_test;

    // --------------------------------------------------------------------------
    // Settings writes, to the design and the model
    // --------------------------------------------------------------------------

    task automatic set_rule(int r, logic [159:0] value, logic [159:0] mask, int role, int group,
                            int profile);
      logic [19:0] base = A_CLS + 20'h8000 + 20'(r * 'h40);
      for (int w = 0; w < 5; w++) begin
        bus.wr(base + 20'(4 * w), value[32*w+:32]);
        bus.wr(base + 20'h14 + 20'(4 * w), mask[32*w+:32]);
      end
      bus.wr(base + 20'h28, {1'b1, 19'd0, 4'(profile), 4'(group), 2'd0, 2'(role)});
      shadow.rules[r] = '{value & mask, mask, 1'b1, role, group, profile};
    endtask

    task automatic set_field(int p, int f, int offset, int size, logic [63:0] mask);
      logic [19:0] base = A_CLS + 20'hC000 + 20'(p * 'h40 + f * 'h10);
      bus.wr(base, {20'd0, 4'(size), 1'b0, 7'(offset)});
      bus.wr(base + 4, mask[31:0]);
      bus.wr(base + 8, mask[63:32]);
      shadow.fields[p][f] = '{offset, size, mask};
    endtask

    task automatic set_group(int g, int age, bit all_match, bit restart = 0);
      bus.wr(A_CORR + 20'h8000 + 20'(4 * g), {14'd0, restart, all_match, 1'b0, 15'(age)});
      shadow.groups[g].age       = age;
      shadow.groups[g].all_match = all_match;
      shadow.groups[g].restart   = restart;
    endtask

    task automatic set_map(int s, int hist, bit enable);
      bus.wr(A_ROUTER + 20'h8000 + 20'(4 * s), {23'd0, enable, 3'd0, 5'(hist)});
      shadow.maps[s] = '{hist, enable};
      if (s < NUM_GROUPS_TB) hist_of_group[s] = enable ? hist : -1;
    endtask

    task automatic set_hmap(int h, bit linear, int shift, int offset);
      bus.wr(A_HIST + 20'h8000 + 20'(8 * h), {19'd0, 5'(shift), 7'd0, linear});
      bus.wr(A_HIST + 20'h8004 + 20'(8 * h), 32'(offset));
      shadow.hmaps[h] = '{linear, shift, offset};
    endtask

    // Model side of an accepted commit
    function automatic void model_commit();
      gsb_settings next = shadow.copy();
      generation = (generation + 1) & 255;
      foreach (next.groups[g]) begin
        if (shadow.groups[g].restart) next.groups[g].fvg = generation;
        next.groups[g].restart = 0;
        shadow.groups[g].restart = 0;
        shadow.groups[g].fvg = next.groups[g].fvg;
      end
      active[generation] = next;
    endfunction

    // Commit write; the generation boundary window is closed by the monitor
    task automatic commit();
      logic [1:0] resp = '0;
      for (int i = 0; i < 1000; i++) begin
        bus.write(A_COMMIT, 32'h1, resp);
        if (resp == RESP_OKAY) break;
        if (resp != RESP_SLVERR) fail($sformatf("COMMIT write: response %0d", resp));
        overruns++;
        repeat (4) @(posedge clk_core);
      end
      commit_writes.push_back(bus.last_write_done);
      model_commit();
      gen_windows.push_back('{bus.last_write_done, bus.last_write_done + 200 * CORE_PERIOD,
                            generation});
    endtask

    // Wait for the last commit's classifier copy
    task automatic wait_barrier();
      logic [31:0] status = '0;
      for (int i = 0; i < 2000; i++) begin
        bus.rd(A_COMMIT_STATUS, status);
        if (!status[0] && !status[3]) return;
        repeat (20) @(posedge clk_core);
      end
      fail("commit barrier did not complete");
    endtask

    // --------------------------------------------------------------------------
    // Bring-up
    // --------------------------------------------------------------------------

    task automatic reset_all();
      rst_core_n = 1'b0;
      rst_port_n = '0;
      repeat (10) @(posedge clk_core);
      $asserton(0, dut);
      repeat (10) @(posedge clk_core);
      rst_port_n = '1;
      repeat (3) @(posedge clk_core);
      rst_core_n = 1'b1;
      monitor_on = 1;
      repeat (64) @(posedge clk_core);
      for (int p = 0; p < NP; p++) pcs[p].idle_check = 1;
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

    // Rules, profiles, groups, maps and the first commit
    task automatic configure(int age = 156);
      logic [159:0] mask = '0;
      logic [159:0] value = '0;
      mask[95:80]    = '1;
      mask[119:112]  = '1;
      mask[122]      = 1'b1;
      value[122]     = 1'b1;
      value[119:112] = 8'd17;
      value[95:80]   = 16'd30001;
      set_rule(0, value, mask, int'(ROLE_TICK), 1, 1);
      value[119:112] = 8'd6;
      value[95:80]   = 16'd9001;
      set_rule(1, value, mask, int'(ROLE_ORDER), 1, 2);
      value[119:112] = 8'd17;
      value[95:80]   = 16'd30002;
      set_rule(2, value, mask, int'(ROLE_TICK), 2, 1);
      value[119:112] = 8'd6;
      value[95:80]   = 16'd9002;
      set_rule(3, value, mask, int'(ROLE_ORDER), 2, 2);
      set_field(1, 0, 4, 4, 64'hFFFF_FFFF);
      set_field(2, 0, 2, 4, 64'hFFFF_FFFF);
      set_group(1, age, 1'b0);
      set_group(2, age, 1'b1);
      set_map(1, 0, 1'b1);
      set_map(2, 1, 1'b1);
      set_hmap(0, 1'b0, 4, 0);
      set_hmap(1, 1'b1, 6, 0);
      commit();
      wait_barrier();
    endtask

    task automatic bring_up(int age = 156);
      reset_all();
      wait_ready();
      configure(age);
      wait_locked();
      base_gen_of_run = generation;
    endtask

    // --------------------------------------------------------------------------
    // Traffic helpers
    // --------------------------------------------------------------------------

    function automatic gsb_frame make_frame(string name, int number, err_e err = ERR_NONE,
                                            int length = 0);
      gsb_frame f = new();
      int       index = templates.find(name);
      if (index < 0) $fatal(1, "no frame template %s", name);
      f.template_name = name;
      f.number = number;
      f.err = err;
      f.data = templates.build(index, number, length);
      if (err == ERR_CODE && f.data.size() < 100) begin
        err   = ERR_FCS;
        f.err = ERR_FCS;
      end
      if (err == ERR_RUNT) begin
        bytes_t cut = new[60];
        foreach (cut[i]) cut[i] = f.data[i];
        set_fcs(cut);
        f.data = cut;
      end
      if (err == ERR_FCS) begin
        int last = f.data.size() - 1;
        f.data[last] = f.data[last] ^ 8'hA5;
      end
      f.length = f.data.size();
      return f;
    endfunction

    function automatic void send(int port, gsb_frame f, realtime arrival = 0, int gap = 12);
      f.arrival = (arrival == 0) ? $realtime : arrival;
      f.gap = gap;
      pcs[port].push(f);
      frames.push_back(f);
    endfunction

    task automatic wait_sent();
      bit busy = 0;
      do begin
        @(posedge clk_core);
        busy = 0;
        for (int p = 0; p < NP; p++) busy |= pcs[p].busy();
      end while (busy);
    endtask

    // Let every frame finish and the correlator empty
    task automatic drain(int extra_cycles = 3000);
      logic [31:0] status = '0;
      wait_sent();
      repeat (extra_cycles) @(posedge clk_core);
      for (int i = 0; i < 200; i++) begin
        bus.rd(A_CORR + 20'h4, status);
        if (status[0]) break;
        repeat (100) @(posedge clk_core);
      end
      if (!status[0]) fail("correlator not idle after traffic");
      repeat (200) @(posedge clk_core);
    endtask

    // --------------------------------------------------------------------------
    // Model: generation and epoch of each frame
    // --------------------------------------------------------------------------

    // Close each commit window at the observed acceptance plus the lead time
    function automatic void close_windows();
      foreach (gen_windows[i]) begin
        foreach (commits[c]) begin
          if (commits[c].gen == gen_windows[i].gen && commits[c].t >= gen_windows[i].start) begin
            gen_windows[i].stop = commits[c].t + (COMMIT_LEAD + 2) * CORE_PERIOD;
            break;
          end
        end
      end
    endfunction

    // Generation from the commit windows, -1 when either of two is allowed
    function automatic int frame_gen(realtime t, int base_gen, output int alt_gen);
      int gen = base_gen;
      alt_gen = -1;
      foreach (gen_windows[i]) begin
        if (t >= gen_windows[i].stop) gen = gen_windows[i].gen;
        else if (t >= gen_windows[i].start) begin
          alt_gen = gen_windows[i].gen;
          return gen;
        end
      end
      return gen;
    endfunction

    function automatic int frame_epoch(real u, output bit either);
      int epoch = base_epoch;
      either = 0;
      foreach (steps[i]) begin
        if (u >= steps[i].u_apply + 3.0) epoch = steps[i].epoch;
        else if (u > steps[i].u_apply - 3.0) either = 1;
      end
      return epoch;
    endfunction

    function automatic bit near_reset(gsb_frame f);
      foreach (reset_windows[i])
      if (reset_windows[i].port == f.port && f.sof_edge >= reset_windows[i].start - 4000.0 &&
          f.sof_edge <= reset_windows[i].stop)
        return 1;
      return 0;
    endfunction

    // --------------------------------------------------------------------------
    // Scoreboard: descriptors and verdicts
    // --------------------------------------------------------------------------

    int       base_gen_of_run;
    int       checked_descs;
    gsb_frame frame_by_desc[string];
    gsb_frame ticks_by_tag[string]  [$];

    function automatic string dkey(int port, int tag, logic [79:0] u);
      return $sformatf("%0d_%0d_%0h", port, tag, u);
    endfunction
    int checked_verdicts;

    // Fix the U offset from the first descriptors, then match every descriptor
    // to the frame of its port nearest in time
    task automatic check_descriptors();
      real      diffs  [ $];
      gsb_frame by_port[NP] [$];
      diffs.delete();
      foreach (by_port[p]) by_port[p].delete();
      frame_by_desc.delete();
      ticks_by_tag.delete();
      foreach (frames[i]) if (frames[i].sent) by_port[frames[i].port].push_back(frames[i]);
      foreach (by_port[p]) by_port[p].sort() with (item.sof_edge);

      // Offset: first descriptors of each port against the first expected frame
      for (int p = 0; p < NP; p++) begin
        foreach (descs[d]) begin
          if (descs[d].d.port == p) begin
            foreach (by_port[p][k]) begin
              gsb_frame f = by_port[p][k];
              classify(active[base_gen_of_run], f);
              if (f.role == int'(ROLE_TICK) || f.role == int'(ROLE_ORDER)) begin
                diffs.push_back(
                    real'(descs[d].d.ts.u) / 65536.0 - real'(f.sof_edge) * U_RATE -
                              real'(f.lane) * LANE_NS);
                break;
              end
            end
            break;
          end
        end
      end
      if (diffs.size() == 0) begin
        fail("no descriptor to fix the time offset");
        return;
      end
      diffs.sort();
      u_offset = diffs[diffs.size()/2];
      u_calibrated = 1;

      foreach (frames[i]) begin
        gsb_frame f = frames[i];
        if (!f.sent) continue;
        f.sof_u = model_u(f.sof_edge) + real'(f.lane) * LANE_NS;
      end

      // Each descriptor to its frame
      foreach (descs[d]) begin
        gsb_desc_t dd = descs[d].d;
        real       ts = real'(dd.ts.u) / 65536.0;
        gsb_frame  best = null;
        real       best_error = 1.0e9;
        foreach (by_port[dd.port][k]) begin
          real e = ts - by_port[dd.port][k].sof_u;
          if (e < 0) e = -e;
          if (e < best_error) begin
            best_error = e;
            best = by_port[dd.port][k];
          end
        end
        if (best == null || best_error > 8.0) begin
          fail($sformatf("descriptor port %0d tag %0d ts %.3f matches no frame", dd.port, dd.tag, ts
               ));
          continue;
        end
        if (best.desc_seen)
          fail($sformatf("frame %0d port %0d has two descriptors", best.id, best.port));
        best.desc_seen = 1;
        frame_by_desc[dkey(dd.port, dd.tag, dd.ts.u)] = best;
        best.hw_tag = dd.tag;
        best.hw_gen = dd.gen;
        best.hw_locked = dd.ts.locked;
        best.hw_epoch = dd.ts.epoch;
        best.hw_ts = ts;
        if (!best.in_reset && dd.ts.locked && best_error > worst_ts_error)
          worst_ts_error = best_error;
      end

      // Every frame against the model
      foreach (frames[i]) begin
        gsb_frame f = frames[i];
        int       alt_gen = 0;
        int       gen = 0;
        bit       uncertain = 0;
        if (!f.sent) continue;
        uncertain = near_reset(f);
        gen = frame_gen(f.sof_edge, base_gen_of_run, alt_gen);
        if (f.desc_seen && alt_gen >= 0 && f.hw_gen == alt_gen) gen = alt_gen;
        f.gen = gen;
        classify(active[gen], f);
        if (f.desc_seen && f.hw_locked) begin
          bit either = 0;
          int epoch = frame_epoch(f.sof_u, either);
          if (!either && f.hw_epoch != epoch)
            fail($sformatf(
                 "frame %0d port %0d SOF %.3f: epoch %0d, expected %0d",
                 f.id,
                 f.port,
                 f.sof_u,
                 f.hw_epoch,
                 epoch
                 ));
        end
        if (f.desc_seen) begin
          if (f.hw_gen != gen)
            fail($sformatf(
                 "frame %0d port %0d SOF at %.1f ns: generation %0d, expected %0d",
                 f.id,
                 f.port,
                 f.sof_edge,
                 f.hw_gen,
                 gen
                 ));
          if (f.role != int'(ROLE_TICK) && f.role != int'(ROLE_ORDER))
            fail($sformatf(
                 "frame %0d port %0d (%s): descriptor for a frame of role %0d",
                 f.id,
                 f.port,
                 f.template_name,
                 f.role
                 ));
          if (!uncertain && (f.hw_ts - f.sof_u > tol_of(f) || f.sof_u - f.hw_ts > tol_of(f)))
            fail($sformatf(
                 "frame %0d port %0d: SOF %.3f ns, model %.3f ns", f.id, f.port, f.hw_ts, f.sof_u));
        end else if (!uncertain && (f.role == int'(ROLE_TICK) || f.role == int'(ROLE_ORDER))) begin
          fail($sformatf(
               "frame %0d port %0d (%s, %0d bytes): no descriptor",
               f.id,
               f.port,
               f.template_name,
               f.length
               ));
        end
        if (f.desc_seen) checked_descs++;
      end

      // Role, group and key of each descriptor
      foreach (descs[d]) begin
        gsb_desc_t dd = descs[d].d;
        string     k = dkey(dd.port, dd.tag, dd.ts.u);
        gsb_frame  f = null;
        if (!frame_by_desc.exists(k)) continue;
        f = frame_by_desc[k];
        if (int'(dd.role) != f.role || int'(dd.group) != f.group || dd.key !== f.key)
          fail($sformatf(
               "frame %0d port %0d: role %0d group %0d key %016h, expected %0d %0d %016h",
               f.id,
               f.port,
               dd.role,
               dd.group,
               dd.key,
               f.role,
               f.group,
               f.key
               ));
      end
      foreach (frames[i])
        if (frames[i].desc_seen && frames[i].role == int'(ROLE_TICK))
          ticks_by_tag[$sformatf("%0d_%0d", frames[i].port, frames[i].hw_tag)].push_back(frames[i]);
    endtask

    // One verdict per descriptor, in order per port, with the model's verdict
    function automatic void check_verdicts();
      gsb_frame pending       [NP][$];
      int       next_desc = 0;
      foreach (pending[p]) pending[p].delete();
      foreach (verdicts[v]) begin
        gsb_verdict_t vv = verdicts[v].v;
        while (next_desc < descs.size() && descs[next_desc].t <= verdicts[v].t) begin
          string k = dkey(descs[next_desc].d.port, descs[next_desc].d.tag, descs[next_desc].d.ts.u);
          if (frame_by_desc.exists(k)) pending[descs[next_desc].d.port].push_back(frame_by_desc[k]);
          next_desc++;
        end
        if (vv.kind == VERDICT_FLUSH) begin
          while (pending[vv.port].size() != 0) begin
            gsb_frame f = pending[vv.port].pop_front();
            if (!f.in_reset && !near_reset(f))
              fail($sformatf("frame %0d port %0d retracted by a flush outside a reset", f.id, f.port
                   ));
            f.verdicts++;
          end
          continue;
        end
        if (pending[vv.port].size() == 0) begin
          fail($sformatf("verdict port %0d tag %0d without a descriptor", vv.port, vv.tag));
          continue;
        end
        begin
          gsb_frame f = pending[vv.port].pop_front();
          f.verdicts++;
          f.hw_good = vv.good;
          checked_verdicts++;
          if (vv.tag != 8'(f.hw_tag))
            fail($sformatf("port %0d: verdict tag %0d, expected %0d", vv.port, vv.tag, f.hw_tag));
          else if (!near_reset(f) && vv.good != f.expected_good())
            fail($sformatf(
                 "frame %0d port %0d (%0d bytes, error %s): verdict good=%0d",
                 f.id,
                 f.port,
                 f.length,
                 f.err.name(),
                 vv.good
                 ));
          else if (vv.good && vv.length != LEN_W'(f.length))
            fail($sformatf(
                 "frame %0d port %0d: verdict length %0d, expected %0d",
                 f.id,
                 f.port,
                 vv.length,
                 f.length
                 ));
        end
      end
      for (int d = next_desc; d < descs.size(); d++) begin
        string k = dkey(descs[d].d.port, descs[d].d.tag, descs[d].d.ts.u);
        if (frame_by_desc.exists(k)) pending[descs[d].d.port].push_back(frame_by_desc[k]);
      end
      for (int p = 0; p < NP; p++)
      foreach (pending[p][k])
      fail($sformatf(
           "frame %0d port %0d tag %0d: no verdict", pending[p][k].id, p, pending[p][k].hw_tag));
    endfunction

    // --------------------------------------------------------------------------
    // Model: correlation
    // --------------------------------------------------------------------------




    tick_cluster clusters[string]      [$];
    order_exp    order_by_id[int];
    order_exp    orders_exp        [$];
    int          exp_unmatched_min;
    int          exp_unmatched_max;
    int          exp_repeats_min;
    int          exp_repeats_max;
    int          exp_duplicates;
    int          exp_retracts;
    int          exp_samples_min;
    int          exp_samples_max;
    int          exp_expired_max;

    function automatic string ckey(int group, logic [63:0] key);
      return $sformatf("%0d_%016h", group, key);
    endfunction

    function automatic bit usable(gsb_frame f, int role);
      return f.sent && f.desc_seen && f.role == role && !near_reset(f) && !f.in_reset;
    endfunction

    function automatic void model_correlate();
      gsb_frame ticks [$];
      gsb_frame orders[$];
      ticks.delete();
      orders.delete();
      clusters.delete();
      orders_exp.delete();
      order_by_id.delete();
      exp_unmatched_min = 0;
      exp_unmatched_max = 0;
      exp_repeats_min = 0;
      exp_repeats_max = 0;
      exp_duplicates = 0;
      exp_retracts = 0;
      exp_samples_min = 0;
      exp_samples_max = 0;
      foreach (frames[i]) begin
        gsb_frame f = frames[i];
        if (f.sent && f.desc_seen && f.role == int'(ROLE_TICK) && f.expected_good() && (near_reset(
                f
            ) || f.in_reset)) begin
          tick_cluster cl = new();
          cl.survivor = f;
          cl.members.push_back(f);
          cl.deadline  = (d64_of(f.sof_u) + active[f.gen].groups[f.group].age + 1) & 16'hFFFF;
          cl.uncertain = 1;
          clusters[ckey(f.group, f.key)].push_back(cl);
        end
        if (usable(frames[i], int'(ROLE_TICK))) begin
          if (frames[i].expected_good()) ticks.push_back(frames[i]);
          else exp_retracts++;
        end
        if (f.sent && f.desc_seen && f.role == int'(ROLE_ORDER) && f.expected_good())
          orders.push_back(f);
      end
      ticks.sort() with (item.sof_u);
      orders.sort() with (item.eof_time);

      // Duplicate copies: the earliest live copy survives
      foreach (ticks[i]) begin
        gsb_frame t = ticks[i];
        string    k = ckey(t.group, t.key);
        int       fvg = active[t.gen].groups[t.group].fvg;
        bit       joined = 0;
        if (clusters.exists(k))
          foreach (clusters[k][c]) begin
            tick_cluster cl = clusters[k][c];
            if (cl.uncertain) continue;
            if (gen_is_older(cl.survivor.gen, fvg)) continue;
            if (deadline_passed(cl.deadline, t.sof_u)) continue;
            cl.members.push_back(t);
            exp_duplicates++;
            joined = 1;
            break;
          end
        if (!joined) begin
          tick_cluster cl = new();
          cl.survivor = t;
          cl.members.push_back(t);
          cl.deadline  = (d64_of(t.sof_u) + active[t.gen].groups[t.group].age + 1) & 16'hFFFF;
          cl.all_match = 0;
          clusters[k].push_back(cl);
        end
      end

      // Orders in the order their commits reach the table
      foreach (orders[i]) begin
        gsb_frame    o = orders[i];
        string       k = ckey(o.group, o.key);
        int          fvg = active[o.gen].groups[o.group].fvg;
        bit          all_match = active[o.gen].groups[o.group].all_match;
        order_exp    e = new();
        tick_cluster chosen = null;
        bit          doubt = 0;
        e.order = o;
        if (near_reset(o) || o.in_reset) begin
          // Around a port reset the order may or may not reach the table
          e.outcome = OUT_EITHER;
          if (clusters.exists(k))
            foreach (clusters[k][c]) begin
              e.alternatives.push_back(clusters[k][c]);
              if (!all_match) clusters[k][c].matched = 2;
            end
          exp_unmatched_max++;
          exp_repeats_max++;
          exp_samples_max++;
          orders_exp.push_back(e);
          order_by_id[o.id] = e;
          continue;
        end
        if (clusters.exists(k)) begin
          foreach (clusters[k][c]) begin
            tick_cluster cl = clusters[k][c];
            real         ts = cl.survivor.sof_u;
            bit          in_time = 0;
            bit          live = 0;
            bit          live_lo = 0;
            bit          live_hi = 0;
            if (gen_is_older(cl.survivor.gen, fvg)) continue;
            if (ts > o.sof_u + latency_tol) continue;
            live_lo = !deadline_passed(cl.deadline, o.sof_u - 4.0);
            live_hi = !deadline_passed(cl.deadline, o.sof_u + 4.0);
            if (!live_lo && !live_hi) continue;
            in_time = (o.sof_u - ts) >= ORDER_FREE_NS && !cl.uncertain;
            if (live_lo && live_hi && in_time && (chosen == null || ts < chosen.survivor.sof_u) &&
              !doubt) begin
              chosen = cl;
            end else begin
              e.alternatives.push_back(cl);
            end
          end
          // An uncertain cluster earlier than the chosen one makes the outcome free
          foreach (e.alternatives[a])
          if (chosen == null || e.alternatives[a].survivor.sof_u < chosen.survivor.sof_u) doubt = 1;
        end
        if (doubt) begin
          e.outcome = OUT_EITHER;
          if (chosen != null) e.alternatives.push_back(chosen);
          foreach (e.alternatives[a]) if (!all_match) e.alternatives[a].matched = 2;
          exp_unmatched_max++;
          exp_repeats_max++;
          exp_samples_max++;
        end else if (chosen == null) begin
          e.outcome = OUT_UNMATCHED;
          exp_unmatched_min++;
          exp_unmatched_max++;
        end else begin
          e.cluster = chosen;
          if (all_match) begin
            e.outcome = OUT_SAMPLE;
            chosen.matched = 1;
            exp_samples_min++;
            exp_samples_max++;
          end else if (chosen.matched == 0) begin
            e.outcome = OUT_SAMPLE;
            chosen.matched = 1;
            chosen.last_order = o;
            chosen.must_match = 1;
            exp_samples_min++;
            exp_samples_max++;
          end else if (chosen.matched == 1 && chosen.last_order != null &&
                     o.eof_time - chosen.last_order.eof_time < ORDER_FREE_NS + 50.0) begin
            // Competing first-match orders: either may take the sample
            order_exp prev = order_by_id[chosen.last_order.id];
            e.outcome = OUT_EITHER;
            e.alternatives.push_back(chosen);
            if (prev.outcome == OUT_SAMPLE) begin
              prev.outcome = OUT_EITHER;
              prev.alternatives.push_back(chosen);
              exp_samples_min--;
              exp_repeats_max++;
            end
            exp_repeats_max++;
            exp_samples_max++;
            chosen.last_order = o;
          end else if (chosen.matched == 1) begin
            e.outcome = OUT_REPEAT;
            exp_repeats_min++;
            exp_repeats_max++;
          end else begin
            e.outcome = OUT_EITHER;
            e.alternatives.push_back(chosen);
            exp_repeats_max++;
            exp_samples_max++;
            exp_unmatched_max++;
          end
        end
        orders_exp.push_back(e);
        order_by_id[o.id] = e;
      end
    endfunction

    // --------------------------------------------------------------------------
    // Scoreboard: samples
    // --------------------------------------------------------------------------

    int samples_checked;

    function automatic gsb_frame frame_of(int port, int tag, logic [79:0] u);
      gsb_frame best = null;
      real      best_error = 1.0e9;
      real      ts = real'(u) / 65536.0;
      string    k = dkey(port, tag, u);
      if (frame_by_desc.exists(k)) return frame_by_desc[k];
      foreach (frames[i]) begin
        gsb_frame f = frames[i];
        real      e = 0;
        if (!f.desc_seen || f.port != port || f.hw_tag != tag) continue;
        e = f.hw_ts - ts;
        if (e < 0) e = -e;
        if (e < best_error) begin
          best_error = e;
          best = f;
        end
      end
      return (best_error < 2.0) ? best : null;
    endfunction

    function automatic void check_samples();
      foreach (samples[s]) begin
        gsb_sample_t sm = samples[s].s;
        gsb_frame    o = frame_of(sm.end_port, sm.end_tag, sm.end_ts.u);
        gsb_frame    t = null;
        order_exp    e = null;
        tick_cluster hit = null;
        real         model_latency = 0;
        real         hw_latency = real'(sm.latency) / 16.0;
        real         error = 0;
        int          epoch_o = 0;
        int          epoch_t = 0;
        bit          either_o = 0;
        bit          either_t = 0;
        if (o == null) begin
          fail($sformatf(
               "sample end port %0d tag %0d matches no order frame", sm.end_port, sm.end_tag));
          continue;
        end
        if (!order_by_id.exists(o.id)) begin
          if (!near_reset(o) && !o.in_reset)
            fail($sformatf("sample from frame %0d port %0d, not a good order", o.id, o.port));
          continue;
        end
        e = order_by_id[o.id];
        e.samples_seen++;
        samples_checked++;
        if (e.samples_seen > 1)
          fail($sformatf("order frame %0d gave %0d samples", o.id, e.samples_seen));

        // The tick the sample names
        t = null;
        begin
          string tk = $sformatf("%0d_%0d", sm.start_port, sm.start_tag);
          if (ticks_by_tag.exists(tk))
            foreach (ticks_by_tag[tk][i]) begin
              gsb_frame c = ticks_by_tag[tk][i];
              if (c.key == o.key && c.sof_u <= o.sof_u + latency_tol && (t == null || c.sof_u > t.sof_u))
                t = c;
            end
        end
        if (t == null) begin
          fail($sformatf(
               "sample of order %0d names tick port %0d tag %0d, no such tick",
               o.id,
               sm.start_port,
               sm.start_tag
               ));
          continue;
        end
        if (e.outcome == OUT_SAMPLE) begin
          foreach (e.cluster.members[m]) if (e.cluster.members[m] == t) hit = e.cluster;
        end else if (e.outcome == OUT_EITHER) begin
          foreach (e.alternatives[a])
          foreach (e.alternatives[a].members[m])
          if (e.alternatives[a].members[m] == t) hit = e.alternatives[a];
        end else begin
          fail($sformatf(
               "order frame %0d port %0d: sample from tick %0d, expected %s",
               o.id,
               o.port,
               t.id,
               e.outcome.name()
               ));
          continue;
        end
        if (hit == null) begin
          fail($sformatf(
               "order frame %0d: sample from tick %0d (port %0d), expected tick %0d (port %0d)",
               o.id,
               t.id,
               t.port,
               (e.cluster != null) ? e.cluster.survivor.id : -1,
               (e.cluster != null) ? e.cluster.survivor.port : -1
               ));
          continue;
        end
        hit.samples_seen++;
        e.tick_seen = t;
        if (t != hit.survivor && hit.survivor.sof_u < t.sof_u - latency_tol)
          fail($sformatf(
               "order frame %0d: sample from copy %0d, expected the earlier copy %0d",
               o.id,
               t.id,
               hit.survivor.id
               ));
        model_latency = o.sof_u - t.sof_u;
        error = hw_latency - model_latency;
        if (error < 0) error = -error;
        if (error > worst_latency_error && o.hw_locked && t.hw_locked) worst_latency_error = error;
        if (error > tol_of(o) + tol_of(t) - latency_tol)
          fail($sformatf(
               "order frame %0d: latency %.3f ns, model %.3f ns", o.id, hw_latency, model_latency));
        if (int'(sm.source) != o.group)
          fail($sformatf("sample source %0d, expected %0d", sm.source, o.group));
        if (int'(sm.gen) != o.gen) fail($sformatf("sample gen %0d, expected %0d", sm.gen, o.gen));
        if (int'(sm.start_gen) != t.gen)
          fail($sformatf("sample start_gen %0d, expected %0d", sm.start_gen, t.gen));
        epoch_o = frame_epoch(o.sof_u, either_o);
        epoch_t = frame_epoch(t.sof_u, either_t);
        if (!either_o && !either_t && sm.step != (epoch_o != epoch_t))
          fail($sformatf(
               "order frame %0d: step flag %0d, expected %0d (tick SOF %.3f epoch %0d, order SOF %.3f epoch %0d)",
               o.id,
               sm.step,
               epoch_o != epoch_t,
               t.sof_u,
               t.hw_epoch,
               o.sof_u,
               o.hw_epoch
               ));
        if (sm.start_locked != t.hw_locked || sm.end_locked != o.hw_locked)
          fail($sformatf(
               "order frame %0d: lock flags %0d %0d, timestamps %0d %0d",
               o.id,
               sm.start_locked,
               sm.end_locked,
               t.hw_locked,
               o.hw_locked
               ));
        if (!near_reset(
                o
            ) && !near_reset(
                t
            ) && reset_windows.size() == 0 && !(t.hw_locked && o.hw_locked))
          fail($sformatf("order frame %0d: unlocked timestamp outside a reset", o.id));
      end

      foreach (orders_exp[i]) begin
        order_exp e = orders_exp[i];
        if (e.outcome == OUT_SAMPLE && e.samples_seen != 1)
          fail($sformatf(
               {
                 "order frame %0d port %0d tag %0d gen %0d SOF %.3f (tick frame %0d port %0d tag %0d ",
                 "gen %0d SOF %.3f, %0d copies): %0d samples, expected 1"
               },
               e.order.id,
               e.order.port,
               e.order.hw_tag,
               e.order.gen,
               e.order.sof_u,
               e.cluster.survivor.id,
               e.cluster.survivor.port,
               e.cluster.survivor.hw_tag,
               e.cluster.survivor.gen,
               e.cluster.survivor.sof_u,
               e.cluster.members.size(),
               e.samples_seen
               ));
      end
      foreach (clusters[k])
      foreach (clusters[k][c]) begin
        tick_cluster cl = clusters[k][c];
        bit          all_match = active[cl.survivor.gen].groups[cl.survivor.group].all_match;
        if (!all_match && cl.samples_seen > 1)
          fail($sformatf(
               "first-match tick frame %0d gave %0d samples", cl.survivor.id, cl.samples_seen));
        if (!all_match && cl.must_match && cl.samples_seen == 0)
          fail($sformatf("first-match tick frame %0d gave no sample", cl.survivor.id));
        if (cl.samples_seen == 0 && cl.matched != 1) exp_expired_max++;
      end
    endfunction

    // --------------------------------------------------------------------------
    // Scoreboard: histogram requests and banks
    // --------------------------------------------------------------------------


    hist_acc accs[string];
    int      hist_samples_checked;

    function automatic string hkey(int bank, int interval, int hist);
      return $sformatf("%0d_%0d_%0d", bank, interval, hist);
    endfunction

    // Every sample with a histogram map gives one request, in order, and every
    // request lands in the bank the stream says
    function automatic void check_hist_stream();
      int next = 0;
      accs.delete();
      foreach (samples[s]) begin
        gsb_sample_t sm = samples[s].s;
        map_t        m = active[sm.gen].maps[sm.source];
        if (!m.hist_en) continue;
        while (next < hist_reqs.size() && hist_reqs[next].h.kind != HIST_SAMPLE) next++;
        if (next >= hist_reqs.size()) begin
          fail($sformatf(
               "sample %0d (source %0d gen %0d) has no histogram request", s, sm.source, sm.gen));
          break;
        end
        begin
          gsb_hist_req_t h = hist_reqs[next].h;
          if (int'(h.hist) != m.hist || h.value != sm.latency || h.gen != sm.gen)
            fail($sformatf(
                 "histogram request %0d: hist %0d value %0d gen %0d, expected %0d %0d %0d",
                 next,
                 h.hist,
                 h.value,
                 h.gen,
                 m.hist,
                 sm.latency,
                 sm.gen
                 ));
        end
        next++;
        hist_samples_checked++;
      end
      for (int i = next; i < hist_reqs.size(); i++)
      if (hist_reqs[i].h.kind == HIST_SAMPLE)
        fail($sformatf("histogram request %0d without a sample", i));

      foreach (hist_reqs[i]) begin
        gsb_hist_req_t h = hist_reqs[i].h;
        string         k;
        hist_acc       a = null;
        int            bin = 0;
        if (h.kind != HIST_SAMPLE) continue;
        k = hkey(h.bank, h.interval, h.hist);
        if (!accs.exists(k)) accs[k] = new();
        a   = accs[k];
        bin = hist_bin(active[h.gen].hmaps[h.hist], h.value);
        a.counts[bin]++;
        if (a.count == 0 || h.value < a.min_value) a.min_value = h.value;
        if (a.count == 0 || h.value > a.max_value) a.max_value = h.value;
        a.count++;
        a.sum   = a.sum + 64'(longint'(h.value));
        a.sumsq = a.sumsq + 96'(longint'(h.value) * longint'(h.value));
        if (a.gens.size() == 0 || a.gens[$] != int'(h.gen)) a.gens.push_back(h.gen);
      end

      // A bank never mixes two maps
      foreach (accs[k]) begin
        hist_acc a = accs[k];
        int      h = 0;
        void'($sscanf(k, "%*d_%*d_%d", h));
        foreach (a.gens[g])
        if (active[a.gens[g]].hmaps[h] != active[a.gens[0]].hmaps[h])
          fail(
              $sformatf(
              "histogram bank %s mixes the maps of generations %0d and %0d", k, a.gens[0], a.gens[g]
              ));
      end
    endfunction

    // Requests and maps for the NumPy recomputation
    function automatic void dump_requests();
      bit seen[int];
      if (dump_fd == 0) return;
      foreach (hist_reqs[i]) begin
        gsb_hist_req_t h = hist_reqs[i].h;
        if (h.kind != HIST_SAMPLE) continue;
        $fdisplay(dump_fd, "S %0d %0d %0d %0d %0d", h.bank, h.interval, h.hist, h.gen, h.value);
        if (!seen.exists(int'(h.gen) * 64 + int'(h.hist))) begin
          hmap_t m = active[h.gen].hmaps[h.hist];
          seen[int'(h.gen)*64+int'(h.hist)] = 1;
          $fdisplay(dump_fd, "M %0d %0d %0d %0d %0d", h.gen, h.hist, m.linear, m.shift, m.offset);
        end
      end
    endfunction

    // Swap by command and wait for the frozen bank's scan
    task automatic swap_and_scan();
      logic [31:0] status = '0;
      bus.wr(A_ROUTER, 32'h2);
      repeat (20) @(posedge clk_core);
      for (int i = 0; i < 3000; i++) begin
        bus.rd(A_HIST, status);
        if (status[1] && status[5] && !status[3]) break;
        repeat (50) @(posedge clk_core);
      end
      if (!(status[1] && status[5])) fail("frozen bank scan did not finish");
    endtask

    int bins_checked;

    // Read the frozen bank of one histogram and compare it with the model
    task automatic check_frozen(int h);
      logic    [31:0] status = '0;
      logic    [31:0] interval = '0;
      logic    [31:0] lo = '0;
      logic    [31:0] hi = '0;
      logic    [31:0] word = '0;
      hist_acc        a = null;
      string          k;
      longint         total = 0;
      longint         count = 0;
      logic    [63:0] sum = '0;
      logic    [95:0] sumsq = '0;
      bus.rd(A_HIST, status);
      bus.rd(A_HIST + 20'hC, interval);
      k = hkey(status[2], interval[15:0], h);
      if (accs.exists(k)) a = accs[k];
      else a = new();
      bus.rd(A_HIST + 20'h1000 + 20'(h * 'h40), lo);
      bus.rd(A_HIST + 20'h1004 + 20'(h * 'h40), hi);
      count = {hi[15:0], lo};
      if (count != a.count)
        fail($sformatf("hist %0d bank %s: count %0d, model %0d", h, k, count, a.count));
      if (a.count != 0) begin
        bus.rd(A_HIST + 20'h1008 + 20'(h * 'h40), word);
        if (int'(word) != a.min_value)
          fail($sformatf("hist %0d: min %0d, model %0d", h, int'(word), a.min_value));
        bus.rd(A_HIST + 20'h100C + 20'(h * 'h40), word);
        if (int'(word) != a.max_value)
          fail($sformatf("hist %0d: max %0d, model %0d", h, int'(word), a.max_value));
      end
      bus.rd64(A_HIST + 20'h1010 + 20'(h * 'h40), sum);
      if (sum != a.sum) fail($sformatf("hist %0d: sum %0h, model %0h", h, sum, a.sum));
      bus.rd(A_HIST + 20'h1018 + 20'(h * 'h40), sumsq[31:0]);
      bus.rd(A_HIST + 20'h101C + 20'(h * 'h40), sumsq[63:32]);
      bus.rd(A_HIST + 20'h1020 + 20'(h * 'h40), sumsq[95:64]);
      if (sumsq != a.sumsq)
        fail($sformatf("hist %0d: sum of squares %0h, model %0h", h, sumsq, a.sumsq));
      for (int b = 0; b < 512; b++) begin
        bus.rd(A_BINS + 20'((512 * h + b) * 8), lo);
        hi = '0;
        if (lo != 0 || a.counts[b] != 0 || b == 0 || b == 511)
          bus.rd(A_BINS + 20'((512 * h + b) * 8 + 4), hi);
        if ({hi[15:0], lo} != a.counts[b])
          fail($sformatf("hist %0d bin %0d: %0d, model %0d", h, b, {hi[15:0], lo}, a.counts[b]));
        total += {hi[15:0], lo};
        if (dump_fd != 0)
          $fdisplay(
              dump_fd, "B %0d %0d %0d %0d %0d", status[2], interval[15:0], h, b, {hi[15:0], lo}
          );
        bins_checked++;
      end
      if (total != count)
        fail($sformatf("hist %0d: bins add up to %0d, count %0d", h, total, count));
      for (int q = 0; q < 4; q++) begin
        bus.rd(A_HIST + 20'h400 + 20'((4 * h + q) * 4), word);
        if (dump_fd != 0)
          $fdisplay(
              dump_fd,
              "Q %0d %0d %0d %0d %0d %0d",
              status[2],
              interval[15:0],
              h,
              q,
              word[31],
              word[8:0]
          );
      end
      if (dump_fd != 0) begin
        $fdisplay(dump_fd, "C %0d %0d %0d %0d %0d %0d %0d %0h", status[2], interval[15:0], h,
                  count, a.min_value, a.max_value, $signed(sum), sumsq);
      end
      $display("hist %0d interval %0d bank %0d: count %0d checked", h, interval[15:0], status[2],
               count);
    endtask

    // --------------------------------------------------------------------------
    // Scoreboard: counters
    // --------------------------------------------------------------------------

    typedef struct {
      int unmatched;
      int expired;
      int table_full;
      int duplicates;
      int repeats;
      int retracts;
      int stale;
      longint samples;
    } corr_counts_t;

    task automatic read_corr(output corr_counts_t c);
      logic [31:0] v = '0;
      logic [63:0] w = '0;
      bus.rd(A_CORR + 20'h10, v);
      c.unmatched = v;
      bus.rd(A_CORR + 20'h14, v);
      c.expired = v;
      bus.rd(A_CORR + 20'h18, v);
      c.table_full = v;
      bus.rd(A_CORR + 20'h1C, v);
      c.duplicates = v;
      bus.rd(A_CORR + 20'h20, v);
      c.repeats = v;
      bus.rd(A_CORR + 20'h24, v);
      c.retracts = v;
      bus.rd(A_CORR + 20'h28, v);
      c.stale = v;
      bus.rd64(A_CORR + 20'h30, w);
      c.samples = w;
    endtask

    task automatic check_counters();
      corr_counts_t c = '{default: 0};
      read_corr(c);
      $display(
          "correlator: unmatched %0d [%0d..%0d] repeats %0d [%0d..%0d] duplicates %0d (%0d) retracts %0d (%0d) samples %0d [%0d..%0d] table full %0d stale %0d expired %0d",
          c.unmatched, exp_unmatched_min, exp_unmatched_max, c.repeats, exp_repeats_min,
          exp_repeats_max, c.duplicates, exp_duplicates, c.retracts, exp_retracts, c.samples,
          exp_samples_min, exp_samples_max, c.table_full, c.stale, c.expired);
      if (reset_windows.size() == 0) begin
        if (c.unmatched < exp_unmatched_min || c.unmatched > exp_unmatched_max)
          fail("UNMATCHED outside the model's range");
        if (c.repeats < exp_repeats_min || c.repeats > exp_repeats_max)
          fail("REPEATS outside the model's range");
        if (c.duplicates != exp_duplicates) fail("DUPLICATES differs from the model");
        if (c.retracts != exp_retracts) fail("RETRACTS differs from the model");
        if (c.samples < exp_samples_min || c.samples > exp_samples_max)
          fail("SAMPLES outside the model's range");
      end
      if (c.samples != samples.size())
        fail($sformatf("SAMPLES %0d, %0d seen on the channel", c.samples, samples.size()));
      if (c.table_full != 0) fail("TABLE_FULL moved");
      if (c.stale != 0) fail("STALE_PENDING moved");
    endtask

    task automatic clear_counters();
      bus.wr(A_CORR, 32'h1);
      bus.wr(A_CLS, 32'h1);
      bus.wr(A_ROUTER, 32'h1);
      for (int p = 0; p < NP; p++) bus.wr(A_PORT + 20'(p * 'h400), 32'h103);
    endtask

    // Whole check after a scenario's traffic has drained
    task automatic check_all(bit hist = 1);
      close_windows();
      check_descriptors();
      check_verdicts();
      model_correlate();
      check_samples();
      check_counters();
      if (hist) swap_and_scan();
      check_hist_stream();
      if (hist) for (int h = 0; h < 2; h++) check_frozen(h);
      $display(
          "checked: %0d frames, %0d descriptors, %0d verdicts, %0d samples, %0d histogram requests, %0d bins",
          frames.size(), checked_descs, checked_verdicts, samples_checked, hist_samples_checked,
          bins_checked);
      $display("largest SOF error %.3f ns, largest latency error %.3f ns (tolerance %.1f ns)",
               worst_ts_error, worst_latency_error, latency_tol);
    endtask

    // --------------------------------------------------------------------------
    // Traffic patterns
    // --------------------------------------------------------------------------

    int next_number = 1000;

    string tick_names[$] = '{"tick_v4", "tick_v4_vlan", "tick_v4_qinq", "tick_v6", "tick_v6_long"};
    string order_names[$] = '{"order_v4", "order_v4_vlan", "order_v4_opts", "order_v6"};

    // A feed tick with its A and B copies, orders for it on the order ports
    typedef struct {
      int      number;
      int      group;
      realtime when;
    } issued_t;
    issued_t issued[$];

    task automatic mixed_traffic(int pairs, realtime spacing, bit group2_only = 0);
      realtime t0 = $realtime + 200.0;
      for (int i = 0; i < pairs; i++) begin
        int group = (group2_only || $urandom_range(0, 2) == 0) ? 2 : 1;
        int number = next_number++;
        realtime at = t0 + i * spacing;
        int a_port = (group == 1) ? 0 : 2;
        string tname = (group == 1) ? tick_names[$urandom_range(
            0, tick_names.size()-1
        )] : (($urandom_range(
            0, 1
        ) == 0) ? "tick_all_v4" : "tick_all_v6");
        err_e a_err = ($urandom_range(0, 9) == 0) ? ERR_FCS : ERR_NONE;
        err_e b_err = ($urandom_range(0, 9) == 0) ? ERR_FCS : ERR_NONE;
        realtime b_delay = real'($urandom_range(40, 200));
        int orders = $urandom_range(0, 3);
        if ($urandom_range(0, 15) == 0) a_err = ERR_CODE;
        if ($urandom_range(0, 15) == 0) b_err = ERR_RUNT;
        if (b_err == ERR_RUNT && tname != "tick_v4" && tname != "tick_all_v4") b_err = ERR_FCS;
        send(a_port, make_frame(tname, number, a_err), at);
        send(a_port + 1, make_frame(tname, number, b_err), at + b_delay);
        for (int k = 0; k < orders; k++) begin
          int oport = group2_only ? 5 + $urandom_range(0, 2) : 4 + $urandom_range(0, 3);
          string oname = (group == 1) ? order_names[$urandom_range(
              0, order_names.size()-1
          )] : (($urandom_range(
              0, 1
          ) == 0) ? "order_all_v4" : "order_all_v6");
          err_e oerr = ($urandom_range(0, 11) == 0) ? ERR_FCS : ERR_NONE;
          realtime odelay = b_delay + 300.0 + real'($urandom_range(0, 2500));
          send(oport, make_frame(oname, number, oerr), at + odelay);
        end
        if ($urandom_range(0, 5) == 0)
          send(5 + $urandom_range(0, 2), make_frame("order_v4", next_number + 50000), at + 100.0);
        if ($urandom_range(0, 7) == 0 && !group2_only)
          send($urandom_range(0, 7), make_frame(
               ($urandom_range(0, 1) == 0) ? "other_arp" : "other_udp", 0), at + 20.0);
      end
    endtask

    // Line rate on every port: 64-byte ticks on 0 to 3 (A and B copies of
    // two feeds), 64-byte orders on 4 to 7 for ticks at least 300 ns old
    task automatic line_rate(realtime duration, int order_miss_pct = 10);
      realtime t0 = $realtime + 100.0;
      realtime frame_ns = 84.0 * 0.32;
      int      count = int'(duration / frame_ns);
      int      numbers1                          [$];
      int      numbers2                          [$];
      realtime times                             [$];
      numbers1.delete();
      numbers2.delete();
      times.delete();
      for (int i = 0; i < count; i++) begin
        int n1 = next_number++;
        int n2 = next_number++;
        numbers1.push_back(n1);
        numbers2.push_back(n2);
        times.push_back(t0 + i * frame_ns);
        send(0, make_frame("tick_v4", n1), t0);
        send(1, make_frame("tick_v4", n1), t0 + 120.0);
        send(2, make_frame("tick_all_v4", n2), t0);
        send(3, make_frame("tick_all_v4", n2), t0 + 60.0);
      end
      for (int p = 4; p < 8; p++) begin
        for (int i = 0; i < count; i++) begin
          realtime at = t0 + 400.0 + i * frame_ns;
          int      back = $urandom_range(1, 40);
          int      index = i - back;
          bit      all = (p >= 6);
          int      number = 0;
          if (index < 0 || $urandom_range(0, 99) < order_miss_pct) number = 900000 + next_number++;
          else number = all ? numbers2[index] : numbers1[index];
          send(p, make_frame(all ? "order_all_v4" : "order_v4", number), at);
        end
      end
    endtask

    // --------------------------------------------------------------------------
    // Scenarios
    // --------------------------------------------------------------------------

    task automatic scenario_basic();
      bring_up();
      clear_counters();
      mixed_traffic(120, 400.0);
      drain();
      check_all();
    endtask

    // Worst case: line rate on all eight ports for longer than the age limit
    task automatic scenario_worst();
      logic         [31:0] v = '0;
      logic         [63:0] ops               [4];
      logic         [63:0] cycles = '0;
      int                  peak              [4];
      corr_counts_t        c = '{default: 0};
      logic         [63:0] ops0              [4];
      logic         [63:0] cycles0 = '0;
      bring_up(156);
      clear_counters();
      line_rate(14000.0);
      repeat (400) @(posedge clk_core);
      bus.rd64(A_CORR + 20'h38, cycles0);
      for (int b = 0; b < 4; b++) bus.rd64(A_CORR + 20'h60 + 20'(8 * b), ops0[b]);
      wait_sent();
      bus.rd64(A_CORR + 20'h38, cycles);
      for (int b = 0; b < 4; b++) bus.rd64(A_CORR + 20'h60 + 20'(8 * b), ops[b]);
      cycles -= cycles0;
      for (int b = 0; b < 4; b++) ops[b] -= ops0[b];
      drain(6000);
      for (int b = 0; b < 4; b++) begin
        bus.rd(A_CORR + 20'h40 + 20'(4 * b), v);
        peak[b] = v[4:0];
      end
      check_all();
      read_corr(c);
      begin
        logic [31:0] overruns = '0;
        int          total_overruns = 0;
        for (int p = 0; p < NP; p++) begin
          bus.rd(A_PORT + 20'(p * 'h400) + 20'h70, overruns);
          total_overruns += overruns;
        end
        if (total_overruns != 0)
          fail($sformatf("%0d ingress overruns at line rate", total_overruns));
        $display(
            "worst case: %0d frames in %.1f us, %0d samples, table full %0d, ingress overruns %0d",
            frames.size(), 14.0, samples.size(), c.table_full, total_overruns);
      end
      $display("stash peak per bank: %0d %0d %0d %0d", peak[0], peak[1], peak[2], peak[3]);
      for (int b = 0; b < 4; b++)
        $display(
            "bank %0d utilization %.3f (%0d operations in %0d cycles)",
            b,
            real'(ops[b]) / real'(cycles),
            ops[b],
            cycles
        );
    endtask

    // Commits under full load, one and back to back, and shadow writes at once
    task automatic scenario_commit(bit back_to_back);
      logic    [31:0] v = '0;
      logic    [31:0] latency = '0;
      logic    [31:0] latency_max = '0;
      realtime        t_start = 0;
      bring_up(156);
      clear_counters();
      bus.wr(A_CONTROL, 32'h1);
      line_rate(9000.0);
      t_start = $realtime;
      repeat (1500) @(posedge clk_core);

      // Single commit, then a shadow write right after its response
      commit();
      set_group(1, 200, 1'b0);
      bus.rd(A_COMMIT_LATENCY, latency);
      repeat (600) @(posedge clk_core);

      if (back_to_back) begin
        // Two commits back to back
        commit();
        commit();
        repeat (600) @(posedge clk_core);

        // Three back to back
        commit();
        commit();
        commit();
        set_hmap(0, 1'b0, 4, 16);
        repeat (400) @(posedge clk_core);
      end else begin
        commit();
        repeat (600) @(posedge clk_core);
      end
      drain(6000);

      bus.rd(A_COMMIT_LAT_MAX, latency_max);
      $display("commit latency: last %0d, largest %0d core cycles (limit 64)", latency,
               latency_max);
      if (latency_max[15:0] > 64)
        fail($sformatf("commit latency %0d cycles over 64", latency_max[15:0]));

      // The age limit written after the first commit is in no slot before
      // the second commit
      for (int n = 0; n < 4; n++) begin
        int gen_in_slot = -1;
        for (int g = generation; g > generation - 4; g--) if ((g & 3) == n) gen_in_slot = g;
        bus.rd(A_CORR + 20'h1000 + 20'(n * 'h40 + 4), v);
        if (gen_in_slot >= 0 && int'(v[14:0]) != active[gen_in_slot].groups[1].age)
          fail($sformatf(
               "slot %0d (generation %0d): group 1 age %0d, expected %0d",
               n,
               gen_in_slot,
               v[14:0],
               active[gen_in_slot].groups[1].age
               ));
      end
      check_all();
      measure_boundaries();
    endtask

    // Generation boundary seen in the frames against each commit write
    function automatic void measure_boundaries();
      foreach (commits[c])
      $display(
          "commit of generation %0d accepted at %.1f ns, T_c near %.1f ns",
          commits[c].gen,
          commits[c].t - CORE_PERIOD,
          commits[c].t + (COMMIT_LEAD - 1) * CORE_PERIOD
      );
      foreach (gen_windows[i])
      $display(
          "commit write for generation %0d done at %.1f ns",
          gen_windows[i].gen,
          gen_windows[i].start
      );
      foreach (gen_windows[i]) begin
        realtime last_old = 0;
        realtime first_new = 1.0e12;
        foreach (frames[k]) begin
          gsb_frame f = frames[k];
          if (!f.desc_seen) continue;
          if (f.hw_gen == gen_windows[i].gen && f.sof_edge < first_new) first_new = f.sof_edge;
          if (f.hw_gen == ((gen_windows[i].gen - 1) & 255) && f.sof_edge > last_old)
            last_old = f.sof_edge;
        end
        if (first_new < 1.0e12 && last_old > 0) begin
          real cycles_hi = (first_new - gen_windows[i].start) / CORE_PERIOD;
          real cycles_lo = (last_old - gen_windows[i].start) / CORE_PERIOD;
          $display(
              "generation %0d: boundary between %.1f and %.1f core cycles after the commit write",
              gen_windows[i].gen, cycles_lo, cycles_hi);
          if (last_old > first_new + 1.0)
            fail($sformatf(
                 "generation %0d: frames of the old generation after the first new one",
                 gen_windows[i].gen
                 ));
          if (cycles_lo > 64.0)
            fail($sformatf("generation %0d boundary after 64 core cycles", gen_windows[i].gen));
        end
      end
    endfunction

    // --------------------------------------------------------------------------
    // Directed checks
    // --------------------------------------------------------------------------

    gsb_frame must_order [$];
    gsb_frame must_tick  [$];
    gsb_frame never_order[$];

    function automatic void expect_pair(gsb_frame order, gsb_frame tick);
      must_order.push_back(order);
      must_tick.push_back(tick);
    endfunction

    function automatic void check_directed();
      foreach (must_order[i]) begin
        gsb_frame o = must_order[i];
        if (!order_by_id.exists(
                o.id
            ) || order_by_id[o.id].samples_seen != 1 || order_by_id[o.id].tick_seen != must_tick[i])
          fail($sformatf(
               "directed: order frame %0d (port %0d) must give one sample from tick frame %0d (port %0d)",
               o.id,
               o.port,
               must_tick[i].id,
               must_tick[i].port
               ));
      end
      foreach (never_order[i]) begin
        gsb_frame o = never_order[i];
        if (order_by_id.exists(o.id) && order_by_id[o.id].samples_seen != 0)
          fail($sformatf("directed: order frame %0d (port %0d) must give no sample", o.id, o.port));
      end
    endfunction

    // Estimate of U at a simulation time from a snapshot read
    real u_est_offset;

    task automatic snapshot_time(output real u_now, output real w_now);
      logic    [31:0] lo = '0;
      logic    [31:0] hi = '0;
      logic    [31:0] frac = '0;
      realtime        t0 = $realtime;
      bus.rd(A_TIME + 20'h10, lo);
      bus.rd(A_TIME + 20'h14, hi);
      bus.rd(A_TIME + 20'h18, frac);
      u_now = real'({hi, lo}) + real'(frac[15:0]) / 65536.0;
      bus.rd(A_TIME + 20'h20, lo);
      bus.rd(A_TIME + 20'h24, hi);
      bus.rd(A_TIME + 20'h28, frac);
      w_now = real'(longint'({hi, lo})) + real'(frac[15:0]) / 65536.0;
      u_est_offset = u_now - real'(t0 + 3 * CORE_PERIOD) * U_RATE;
    endtask

    function automatic realtime time_of_u(real u);
      return (u - u_est_offset) / U_RATE;
    endfunction

    // --------------------------------------------------------------------------
    // More scenarios
    // --------------------------------------------------------------------------

    // Orders around the deadline and around the reclaim of their ticks
    task automatic scenario_expiry();
      real          u_now = 0;
      real          w_now = 0;
      int           age = 156;
      gsb_frame     ticks             [$];
      corr_counts_t c = '{default: 0};
      bring_up(age);
      clear_counters();
      snapshot_time(u_now, w_now);
      for (int i = 0; i < 40; i++) begin
        gsb_frame t = make_frame((i % 2 == 0) ? "tick_v4" : "tick_all_v4", next_number++);
        send((i % 2 == 0) ? 0 : 2, t, $realtime + 300.0 + i * 150.0);
        ticks.push_back(t);
      end
      wait_sent();
      foreach (ticks[i]) begin
        gsb_frame t = ticks[i];
        real      u_tick = model_u_est(t);
        real      u_expire = real'((longint'($floor(u_tick / 64.0)) + age + 1)) * 64.0;
        real      delta = 0;
        gsb_frame o = null;
        if (i < 24) delta = -48.0 + real'(i) * 4.0;
        else delta = 4096.0 - 32.0 + real'(i - 24) * 4.0;
        o = make_frame((t.template_name == "tick_v4") ? "order_v4" : "order_all_v4", t.number);
        send(4 + (i % 4), o, time_of_u(u_expire + delta));
      end
      wait_sent();
      drain();
      // Let the sweeper visit every bucket once
      repeat (20000) @(posedge clk_core);
      check_all();
      read_corr(c);
      $display("expiry: EXPIRED %0d, unmatched clusters %0d", c.expired, exp_expired_max);
      if (c.expired != exp_expired_max) fail("EXPIRED differs from the model's unmatched ticks");
    endtask

    function automatic real model_u_est(gsb_frame f);
      return real'(f.sof_edge) * U_RATE + u_est_offset + real'(f.lane) * LANE_NS;
    endfunction

    // A same-bin burst on all eight ports with a command swap inside it
    task automatic scenario_swap();
      gsb_frame ticks    [$];
      realtime  t0 = 0;
      int       half = 0;
      bring_up();
      set_hmap(1, 1'b1, 14, 0);
      commit();
      wait_barrier();
      base_gen_of_run = generation;
      clear_counters();
      // The burst must meet an idle scanner, or the command swap waits past it
      begin
        logic [31:0] hist_status;
        logic [31:0] router_status;
        for (int i = 0; i < 3000; i++) begin
          bus.rd(A_HIST, hist_status);
          bus.rd(A_ROUTER + 20'h4, router_status);
          if (!hist_status[3] && !router_status[2] && !router_status[1]) break;
          repeat (50) @(posedge clk_core);
        end
        repeat (100) @(posedge clk_core);
      end
      t0 = $realtime + 200.0;
      for (int p = 0; p < NP; p++)
        for (int i = 0; i < 24; i++) begin
          gsb_frame t = make_frame("tick_all_v4", next_number++);
          send(p, t, t0);
          ticks.push_back(t);
        end
      for (int p = 0; p < NP; p++)
        for (int i = 0; i < 24; i++)
          send(p, make_frame("order_all_v4", ticks[p*24+i].number), t0 + 1000.0);
      half = NP * 12;
      while (samples.size() < half) @(posedge clk_core);
      bus.wr(A_ROUTER, 32'h2);
      drain();
      check_hist_stream();
      // The swap tokens must land inside the burst, between same-bin samples
      begin
        int ahead = 0;
        int behind = 0;
        int token = -1;
        foreach (hist_reqs[i])
        if (hist_reqs[i].h.kind == HIST_FREEZE && hist_reqs[i].t > samples[0].t && token < 0)
          token = i;
        foreach (hist_reqs[i])
        if (hist_reqs[i].h.kind == HIST_SAMPLE && hist_reqs[i].h.hist == 1) begin
          if (token >= 0 && i < token) ahead++;
          else if (token >= 0) behind++;
        end
        $display("swap inside the burst: %0d samples before the freeze, %0d after", ahead, behind);
        if (token < 0 || ahead == 0 || behind == 0)
          fail("command swap did not land inside the same-bin burst");
        else begin
          realtime gap_ahead = hist_reqs[token].t - hist_reqs[token-1].t;
          realtime gap_behind = 1.0e9;
          for (int i = token + 1; i < hist_reqs.size(); i++)
          if (hist_reqs[i].h.kind == HIST_SAMPLE) begin
            gap_behind = hist_reqs[i].t - hist_reqs[token].t;
            break;
          end
          $display("freeze %.0f core cycles after the last sample and %.0f before the next",
                   gap_ahead / CORE_PERIOD, gap_behind / CORE_PERIOD);
          if (gap_ahead > 16 * CORE_PERIOD || gap_behind > 16 * CORE_PERIOD)
            fail("no same-bin sample within 16 cycles of the freeze");
        end
      end
      begin
        logic [31:0] status = '0;
        for (int i = 0; i < 3000; i++) begin
          bus.rd(A_HIST, status);
          if (status[1] && status[5] && !status[3]) break;
          repeat (50) @(posedge clk_core);
        end
        check_frozen(1);
      end
      check_all();
    endtask

    // Steps while ticks are in flight, and a backward step right after a commit
    task automatic scenario_step();
      real           u_now = 0;
      real           w_now = 0;
      real           offset = 0.0;
      logic   [31:0] latency = '0;
      logic   [31:0] v = '0;
      longint        delta = 0;
      bring_up();
      clear_counters();
      mixed_traffic(70, 400.0);
      repeat (3000) @(posedge clk_core);
      for (int k = 0; k < 2; k++) begin
        real w_step = 0;
        delta = (k == 0) ? 64'sd1000000 : -64'sd500000;
        snapshot_time(u_now, w_now);
        w_step = $floor(w_now) + 3000.0;
        bus.wr(A_TIME + 20'h60, 32'h0);
        bus.wr(A_TIME + 20'h64, delta[31:0]);
        bus.wr(A_TIME + 20'h68, delta[63:32]);
        bus.wr(A_TIME + 20'h6C, 32'(longint'(w_step)));
        bus.wr(A_TIME + 20'h70, 32'(longint'(w_step) >> 32));
        bus.wr(A_TIME + 20'h74, 32'h1);
        steps.push_back('{w_step - offset, (base_epoch + k + 1) & 3});
        offset += real'(delta);
        repeat (2500) @(posedge clk_core);
      end

      // Backward step armed to land just after a commit's T_c
      snapshot_time(u_now, w_now);
      delta = -64'sd200000;
      bus.wr(A_TIME + 20'h60, 32'h0);
      bus.wr(A_TIME + 20'h64, delta[31:0]);
      bus.wr(A_TIME + 20'h68, delta[63:32]);
      begin
        real w_step = $floor(w_now) + 400.0;
        bus.wr(A_TIME + 20'h6C, 32'(longint'(w_step)));
        bus.wr(A_TIME + 20'h70, 32'(longint'(w_step) >> 32));
        commit();
        bus.wr(A_TIME + 20'h74, 32'h1);
        steps.push_back('{w_step - offset, (base_epoch + 3) & 3});
        offset += real'(delta);
      end
      set_group(2, 180, 1'b1);
      bus.rd(A_COMMIT_LATENCY, latency);
      $display("commit latency with a backward step after T_c: %0d core cycles", latency[15:0]);
      if (latency[15:0] > 64) fail("commit latency over 64 cycles with a backward step");
      wait_barrier();
      drain();
      bus.rd(A_TIME + 20'h4, v);
      if (v[3:2] != 2'((base_epoch + 3) & 3))
        fail($sformatf("epoch %0d after three steps", v[3:2]));
      begin
        longint expected[4] = '{0, 1000000, 500000, 300000};
        for (int e = 1; e < 4; e++) begin
          logic [31:0] lo;
          logic [31:0] hi;
          bus.rd(A_TIME + 20'h84 + 20'(e * 'h10), lo);
          bus.rd(A_TIME + 20'h88 + 20'(e * 'h10), hi);
          if (longint'({hi, lo}) != expected[e])
            fail($sformatf("OFFSET[%0d] = %0d ns, expected %0d", e, longint'({hi, lo}), expected[e]
                 ));
        end
      end
      check_all();
      measure_boundaries();
    endtask

    realtime  release_at [NP];
    gsb_frame first_after[NP];

    // Reset each port alone in mid-traffic, with an access right after
    task automatic scenario_port_reset();
      logic [31:0] v = '0;
      logic [ 1:0] resp = '0;
      bring_up();
      clear_counters();
      mixed_traffic(20 * NP + 20, 300.0);
      repeat (1200) @(posedge clk_core);
      for (int p = 0; p < NP; p++) begin
        realtime  start = 0;
        realtime  stop = 0;
        gsb_frame first = null;
        // Reset in the middle of a frame where the port has one
        for (int i = 0; i < 400 && !pcs[p].in_frame(); i++) @(posedge clk_port[p]);
        repeat (10) @(posedge clk_port[p]);
        start = $realtime;
        rst_port_n[p] = 1'b0;
        repeat (100) @(posedge clk_port[p]);
        pcs[p].hold = 1;
        repeat (50) @(posedge clk_port[p]);
        // A start character in the first cycle after the reset ends
        first = make_frame("order_v4", 800000 + p);
        first.port = p;
        first.gap = 12;
        first.arrival = 1.0;
        pcs[p].queue.push_front(first);
        frames.push_back(first);
        rst_port_n[p] = 1'b1;
        pcs[p].hold = 0;
        release_at[p] = $realtime;
        first_after[p] = first;
        @(posedge clk_core);
        bus.read(A_PORT + 20'(p * 'h400) + 20'h4, v, resp);
        if (resp != RESP_OKAY)
          fail($sformatf("port %0d STATUS right after its reset: response %0d", p, resp));
        repeat (1500) @(posedge clk_core);
        stop = $realtime;
        reset_windows.push_back('{p, start, stop});
      end
      drain(8000);
      wait_locked();
      check_all();
      foreach (descs[d])
        if (real'(descs[d].d.ts.u) / 65536.0 < 1000.0)
          fail($sformatf(
               "port %0d: frame accepted before SYNC (descriptor tag %0d, SOF U %.3f ns)",
               descs[d].d.port,
               descs[d].d.tag,
               real'(descs[d].d.ts.u) / 65536.0
               ));
      for (int p = 0; p < NP; p++) begin
        gsb_frame f = first_after[p];
        $display(
            "port %0d: frame in the first cycles after reset started %.2f ns after the release", p,
            f.sof_edge - release_at[p]);
        if (f.sof_edge - release_at[p] < 3.0 * port_period[p] && f.desc_seen)
          fail($sformatf("port %0d: frame starting right after its reset was not ignored", p));
      end
      begin
        corr_counts_t c = '{default: 0};
        read_corr(c);
        if (c.stale != 0) fail("stale PENDING entries after port resets");
      end
    endtask

    // Port reset in the middle of a long tick that an order already waits on
    task automatic scenario_flush();
      gsb_frame a = null;
      gsb_frame b = null;
      gsb_frame o = null;
      realtime  t0 = 0;
      bring_up();
      clear_counters();
      mixed_traffic(30, 400.0, 1'b1);
      repeat (2000) @(posedge clk_core);
      t0 = $realtime + 200.0;
      a  = make_frame("tick_v4_long", 700001);
      b  = make_frame("tick_v4", 700001);
      o  = make_frame("order_v4", 700001);
      send(0, a, t0);
      send(1, b, t0 + 60.0);
      send(4, o, t0 + 380.0);
      expect_pair(o, b);
      while (!o.sent || $realtime < o.sof_edge + 60.0) @(posedge clk_core);
      if ($realtime > a.sof_edge + 450.0) fail("flush: long tick ended before the port reset");
      rst_port_n[0] = 1'b0;
      reset_windows.push_back('{0, t0 - 100.0, t0 + 3000.0});
      repeat (100) @(posedge clk_port[0]);
      rst_port_n[0] = 1'b1;
      drain(6000);
      wait_locked();
      check_all();
      check_directed();
    endtask

    // Core reset alone in mid-traffic, with a read in the first cycle after it
    task automatic scenario_core_reset();
      logic [31:0] v = '0;
      logic [ 1:0] resp = '0;
      bring_up();
      mixed_traffic(40, 400.0);
      repeat (4000) @(posedge clk_core);
      rst_core_n = 1'b0;
      repeat (60) @(posedge clk_core);
      fork
        begin
          rst_core_n = 1'b1;
        end
        begin
          bus.read(A_ID, v, resp);
        end
      join
      if (resp != RESP_OKAY || v != 32'h4753_4258)
        fail($sformatf("ID read right after the core reset: 0x%08h response %0d", v, resp));
      wait_sent();
      repeat (200) @(posedge clk_core);

      // Start again from the reset state
      monitor_on = 0;
      frames.delete();
      descs.delete();
      verdicts.delete();
      samples.delete();
      hist_reqs.delete();
      commits.delete();
      gen_windows.delete();
      commit_writes.delete();
      shadow = new();
      active[0] = new();
      generation = 0;
      monitor_on = 1;
      wait_ready();
      configure();
      wait_locked();
      base_gen_of_run = generation;
      clear_counters();
      mixed_traffic(60, 400.0);
      drain();
      check_all();
    endtask

    // A commit while an order port is in reset
    task automatic scenario_commit_reset();
      realtime start = 0;
      bring_up();
      clear_counters();
      mixed_traffic(60, 300.0);
      repeat (3000) @(posedge clk_core);
      start = $realtime;
      rst_port_n[5] = 1'b0;
      repeat (100) @(posedge clk_core);
      set_group(1, 170, 1'b0);
      commit();
      repeat (300) @(posedge clk_core);
      rst_port_n[5] = 1'b1;
      wait_barrier();
      // A port reset released in the middle of a barrier
      rst_port_n[6] = 1'b0;
      commit();
      repeat (20) @(posedge clk_core);
      rst_port_n[6] = 1'b1;
      wait_barrier();
      repeat (1500) @(posedge clk_core);
      reset_windows.push_back('{5, start, $realtime});
      reset_windows.push_back('{6, start, $realtime});
      drain(6000);
      check_all();
      measure_boundaries();
    endtask

    // Second review: restart generation, waiting on a retracted copy, and a
    // fresh tick after an expired one
    task automatic scenario_review();
      gsb_frame t = null;
      gsb_frame t2 = null;
      gsb_frame o = null;
      realtime  t0 = 0;
      int       age = 156;
      bring_up(age);
      clear_counters();

      // Bad long copy A, good short copy B, order between B and the end of A
      t0 = $realtime + 200.0;
      t  = make_frame("tick_v4_long", 600001, ERR_FCS);
      t2 = make_frame("tick_v4", 600001);
      o  = make_frame("order_v4", 600001);
      send(0, t, t0);
      send(1, t2, t0 + 100.0);
      send(4, o, t0 + 420.0);
      expect_pair(o, t2);

      // Expired tick still in the table, fresh tick of the same key
      t = make_frame("tick_v4", 600002);
      send(0, t, t0 + 1000.0);
      t2 = make_frame("tick_v4", 600002);
      send(1, t2, t0 + 1000.0 + real'(age) * 64.0 + 700.0);
      o = make_frame("order_v4", 600002);
      send(5, o, t0 + 1000.0 + real'(age) * 64.0 + 1500.0);
      expect_pair(o, t2);

      // Ticks of the old generation are not matched after a restart
      t = make_frame("tick_v4", 600003);
      send(2, make_frame("tick_all_v4", 600004), t0 + 2000.0);
      send(0, t, t0 + 2000.0);
      wait_sent();
      repeat (500) @(posedge clk_core);
      set_group(1, age, 1'b0, 1'b1);
      commit();
      wait_barrier();
      o = make_frame("order_v4", 600003);
      send(4, o, $realtime + 100.0);
      never_order.push_back(o);
      o = make_frame("order_all_v4", 600004);
      send(6, o, $realtime + 100.0);
      t2 = make_frame("tick_v4", 600003);
      send(1, t2, $realtime + 600.0);
      o = make_frame("order_v4", 600003);
      send(5, o, $realtime + 1200.0);
      expect_pair(o, t2);
      wait_sent();
      drain();
      check_all();
      check_directed();
    endtask

    // Commit that changes a histogram map in the middle of an interval
    task automatic scenario_map_commit();
      logic [31:0] status = '0;
      bring_up();
      clear_counters();
      mixed_traffic(50, 300.0);
      repeat (5000) @(posedge clk_core);
      set_hmap(0, 1'b0, 5, 0);
      set_hmap(1, 1'b1, 7, 0);
      commit();
      wait_barrier();
      repeat (3000) @(posedge clk_core);
      // The old bank freezes once the older generations drained
      drain();
      check_hist_stream();
      for (int i = 0; i < 3000; i++) begin
        bus.rd(A_HIST, status);
        if (status[1] && status[5] && !status[3]) break;
        repeat (50) @(posedge clk_core);
      end
      for (int h = 0; h < 2; h++) check_frozen(h);
      check_all();
    endtask

  endclass

  top_test test;

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("cycles=%d", watchdog_limit));
    void'($urandom(seed));
    test = new();
    templates = new();
    if (templates.load("dv/tests/cases/frames.txt") == 0) $fatal(1, "frame templates not found");
    shadow = new();
    active[0] = new();
    bus = new(axil);
    bus.init();
    #0;
    for (int p = 0; p < NP; p++) pcs[p] = new(xgmii_vif[p], p, 2.56);
    for (int g = 0; g < NUM_GROUPS_TB; g++) hist_of_group[g] = -1;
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
    join_none
    if ($value$plusargs("dump=%s", dump_path)) dump_fd = $fopen(dump_path, "w");

    case (test_name)
      "basic":        test.scenario_basic();
      "worst":        test.scenario_worst();
      "commit":       test.scenario_commit(1'b0);
      "commit_b2b":   test.scenario_commit(1'b1);
      "expiry":       test.scenario_expiry();
      "swap":         test.scenario_swap();
      "step":         test.scenario_step();
      "port_reset":   test.scenario_port_reset();
      "flush":        test.scenario_flush();
      "core_reset":   test.scenario_core_reset();
      "commit_reset": test.scenario_commit_reset();
      "review":       test.scenario_review();
      "map_commit":   test.scenario_map_commit();
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    for (int p = 0; p < NP; p++)
    if (pcs[p].tx_errors != 0)
      fail($sformatf("port %0d transmitted %0d non-idle words", p, pcs[p].tx_errors));
    if (master_activity != 0) fail($sformatf("AXI4 master active in %0d cycles", master_activity));
    if (bus.errors != 0)
      fail($sformatf("%0d AXI4-Lite accesses with an error response", bus.errors));
    if (dump_fd != 0) begin
      int rc;
      test.dump_requests();
      $fclose(dump_fd);
      rc = $system({"python3 dv/scripts/hist_check.py ", dump_path});
      if (rc != 0) fail("NumPy histogram recomputation disagrees");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
