// ============================================================================
// gsb_tb_harness.sv : top-level harness, clocks, design and environment
// ============================================================================

module gsb_tb_harness
  import gsb_pkg::*;
  import gsb_tb_pkg::*;
  import gsb_top_env_pkg::*;
#(
    parameter gsb_cfg_t CFG = GSB_CFG_SMALL
) (
    input bit enable
);

  timeunit 1ns; timeprecision 1fs;

  localparam int NP = 8;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------

  logic            clk_core = 1'b0;
  logic   [NP-1:0] clk_port = '0;

  int              ppm             [NP] = '{100, -100, 37, -64, 81, -12, -93, 55};
  longint          port_half_fs    [NP];
  real             port_period     [NP];

  // Every clock has its first rising edge within the first nanosecond, ports
  // first, while every reset is low from time 0. Design assertions are live
  // from time 0.
  initial begin
    wait (enable);
    #0.6ns;
    forever begin
      clk_core = ~clk_core;
      #(CORE_HALF_FS * 1fs);

      // Held low in whole periods, so U stops while every port clock runs
      while (!clk_core && ctl.core_hold) begin
        #(2 * CORE_HALF_FS * 1fs);
        ctl.core_held_cycles++;
      end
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

  gsb_ctl_if ctl (
      .clk_core(clk_core),
      .clk_port(clk_port)
  );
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
    assign u_if.rst_n = ctl.rst_port_n[p];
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

  // In the shared reduced build tb_top_small holds the one design, and the
  // dut references below resolve upward to it.
`ifndef GSB_SHARED_DUT
  gsb_top #(
      .CFG(CFG)
  ) dut (
      .clk_core      (clk_core),
      .rst_core_n    (ctl.rst_core_n),
      .clk_port      (clk_port),
      .rst_port_n    (ctl.rst_port_n),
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
      .irq           (ctl.irq),
      .pps_in        (ctl.pps_in),
      .pps_out       (ctl.pps_out)
  );
`endif

  // --------------------------------------------------------------------------
  // AXI4 memory model
  // --------------------------------------------------------------------------

  // The record DMA is not present, so the memory only has to prove that the
  // master never starts a transfer. Its ready signals toggle with a programmed
  // latency so that a stray valid would still be accepted and seen.
  int mem_latency = 4;
  int mem_count;

  assign m_axi_bid = '0;
  assign m_axi_bresp = 2'b00;
  assign m_axi_bvalid = 1'b0;

  always_ff @(posedge clk_core) begin
    mem_count     <= (mem_count >= mem_latency) ? 0 : mem_count + 1;
    m_axi_awready <= (mem_count == mem_latency);
    m_axi_wready  <= (mem_count == mem_latency);
    if (ctl.rst_core_n && (m_axi_awvalid === 1'b1 || m_axi_wvalid === 1'b1))
      ctl.master_activity <= ctl.master_activity + 1;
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
  // Internal channels
  // --------------------------------------------------------------------------

  gsb_chan_if chan (
      .clk  (clk_core),
      .rst_n(ctl.rst_core_n)
  );

  assign chan.desc_valid      = dut.cdesc_valid;
  assign chan.desc_ready      = dut.cdesc_ready;
  assign chan.desc            = dut.cdesc;
  assign chan.verdict_valid   = dut.cvrd_valid;
  assign chan.verdict_ready   = dut.cvrd_ready;
  assign chan.verdict         = dut.cvrd;
  assign chan.sample_valid    = dut.csmp_valid;
  assign chan.sample_ready    = dut.csmp_ready;
  assign chan.sample          = dut.csmp;
  assign chan.hist_valid      = dut.hist_valid;
  assign chan.hist_req        = dut.hist_req;
  gsb_commit_t commit_probe;
  assign commit_probe         = dut.commit;
  assign chan.commit_valid    = commit_probe.valid;
  assign chan.commit_gen      = commit_probe.gen;
  assign chan.commit_map_swap = commit_probe.map_swap;

  // --------------------------------------------------------------------------
  // Cover probes
  // --------------------------------------------------------------------------

  // Sweep position of each bank. The testbench uses it only to place frames
  // and to sample cover points, never to decide a check. A correlator netlist
  // keeps no internals, so there the position reads as zero.
  int sweep_bucket[4];
  int sweep_timer [4];
  for (genvar b = 0; b < 4; b++) begin : g_sweep_probe
`ifdef GSB_NETLIST_CORRELATOR
    assign sweep_bucket[b] = 0;
    assign sweep_timer[b]  = 0;
`else
    assign sweep_bucket[b] = int'(dut.u_correlator.g_bank[b].u_bank.sweep_bucket_q);
    assign sweep_timer[b]  = int'(dut.u_correlator.g_bank[b].u_bank.sweep_timer_q);
`endif
  end

  int sweep_bank;
  int sweep_left;

  always @(posedge clk_core) begin
    if (env != null) begin
      foreach (sweep_bucket[b]) begin
        env.sweep_bucket[b] = sweep_bucket[b];
        env.sweep_timer[b]  = sweep_timer[b];
      end
      if (ctl.rst_core_n && env.sweep_buckets != 0 && chan.desc_valid && chan.desc_ready &&
          chan.desc.role == ROLE_ORDER) begin
        sweep_bank = int'(chan.desc.key[1:0]);
        sweep_left = int'(chan.desc.key[2+:16]) % env.sweep_buckets;
        if (sweep_bucket[sweep_bank] == sweep_left) env.cov.sample_sweep(sweep_timer[sweep_bank]);
      end
    end
  end

  // Unit activity in the 16 core cycles before each accepted commit
  longint last_desc;
  longint last_verdict;
  longint last_sample;
  longint last_hist;
  longint last_commit;
  bit     port_in_frame;

  always @(posedge clk_core) begin
    if (chan.desc_valid === 1'b1) last_desc <= core_cycles;
    if (chan.verdict_valid === 1'b1) last_verdict <= core_cycles;
    if (chan.sample_valid === 1'b1) last_sample <= core_cycles;
    if (chan.hist_valid === 1'b1) last_hist <= core_cycles;
    if (env != null && ctl.rst_core_n && chan.commit_valid === 1'b1) begin
      port_in_frame = 0;
      foreach (env.pcs[p]) port_in_frame |= env.pcs[p].in_frame();
      env.cov.sample_commit(port_in_frame, core_cycles - last_desc <= 16,
                            core_cycles - last_verdict <= 16, core_cycles - last_sample <= 16,
                            core_cycles - last_hist <= 16, core_cycles - last_commit <= 64);
      last_commit <= core_cycles;
    end
  end

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  gsb_env           env;
  gsb_settings_test test;
  string            test_name;
  string            dump_path;
  int               seed;

  initial begin
    wait (enable);
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("cycles=%d", watchdog_limit));
    void'($urandom(seed));
    #0;
    env  = new(ctl, axil, xgmii_vif, chan);
    env.num_ports = CFG.num_ports;
    env.num_probe_streams = CFG.probe_streams;
    test = new(env);
    if (env.templates.load("dv/tests/cases/frames.txt") == 0)
      $fatal(1, "frame templates not found");
    env.bus.init();
    #1ns;
    env.start(port_period);
    if ($value$plusargs("dump=%s", dump_path)) env.dump_fd = $fopen(dump_path, "w");

    test.run(test_name);
    test.finish(dump_path);
    $finish;
  end

endmodule
