// ============================================================================
// tb_top_small.sv : reduced-size top level for every harness
// ============================================================================

module tb_top_small;

  import gsb_pkg::*;

  localparam int NP = MAX_PORTS;

  // --------------------------------------------------------------------------
  // Bench selection
  // --------------------------------------------------------------------------

  // Each harness holds its clocks and its test until it is enabled, so the
  // idle ones cost no simulation time and one build serves all three.
  typedef enum logic [1:0] {
    BENCH_SYS,
    BENCH_PROBE,
    BENCH_DMA
  } bench_e;

  string  bench;
  bench_e selected = BENCH_SYS;
  bit     sys_enable;
  bit     probe_enable;
  bit     dma_enable;

  initial begin
    if (!$value$plusargs("bench=%s", bench)) bench = "top_sys";
    case (bench)
      "top_sys":   selected = BENCH_SYS;
      "top_probe": selected = BENCH_PROBE;
      "top_dma":   selected = BENCH_DMA;
      default:     $fatal(1, "unknown bench %s", bench);
    endcase
    sys_enable   = (selected == BENCH_SYS);
    probe_enable = (selected == BENCH_PROBE);
    dma_enable   = (selected == BENCH_DMA);
  end

  gsb_tb_harness #(.CFG(GSB_CFG_SMALL)) u_harness (.enable(sys_enable));
  tb_top_probe u_probe (.enable(probe_enable));
  tb_top_dma u_dma (.enable(dma_enable));

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  logic                              clk_core;
  logic                              rst_core_n;
  logic [      NP-1:0]               clk_port;
  logic [      NP-1:0]               rst_port_n;
  logic [      NP-1:0][XGMII_DATA_W-1:0] xgmii_rxd;
  logic [      NP-1:0][XGMII_CTRL_W-1:0] xgmii_rxc;
  logic [      NP-1:0][XGMII_DATA_W-1:0] xgmii_txd;
  logic [      NP-1:0][XGMII_CTRL_W-1:0] xgmii_txc;

  logic                              s_axil_awvalid;
  logic                              s_axil_awready;
  logic [ AXIL_ADDR_W-1:0]           s_axil_awaddr;
  logic                              s_axil_wvalid;
  logic                              s_axil_wready;
  logic [  REG_DATA_W-1:0]           s_axil_wdata;
  logic                              s_axil_bvalid;
  logic                              s_axil_bready;
  logic [             1:0]           s_axil_bresp;
  logic                              s_axil_arvalid;
  logic                              s_axil_arready;
  logic [ AXIL_ADDR_W-1:0]           s_axil_araddr;
  logic                              s_axil_rvalid;
  logic                              s_axil_rready;
  logic [  REG_DATA_W-1:0]           s_axil_rdata;
  logic [             1:0]           s_axil_rresp;

  logic                              m_axi_awvalid;
  logic                              m_axi_awready;
  logic [    AXI_ID_W-1:0]           m_axi_awid;
  logic [  AXI_ADDR_W-1:0]           m_axi_awaddr;
  logic [             7:0]           m_axi_awlen;
  logic [             2:0]           m_axi_awsize;
  logic [             1:0]           m_axi_awburst;
  logic                              m_axi_wvalid;
  logic                              m_axi_wready;
  logic [  AXI_DATA_W-1:0]           m_axi_wdata;
  logic [AXI_DATA_W/8-1:0]           m_axi_wstrb;
  logic                              m_axi_wlast;
  logic                              m_axi_bvalid;
  logic                              m_axi_bready;
  logic [    AXI_ID_W-1:0]           m_axi_bid;
  logic [             1:0]           m_axi_bresp;

  logic                              irq;
  logic                              pps_in;
  logic                              pps_out;

  gsb_top #(
      .CFG(GSB_CFG_SMALL)
  ) dut (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .clk_port      (clk_port),
      .rst_port_n    (rst_port_n),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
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
  // Design inputs from the selected harness
  // --------------------------------------------------------------------------

  // The harnesses drive on their own clocks with nonblocking assignments, so
  // the one delta cycle the clocks spend in this multiplexer cannot race them.
  always_comb begin
    unique case (selected)
      BENCH_PROBE: begin
        clk_core       = u_probe.clk_core;
        rst_core_n     = u_probe.rst_core_n;
        clk_port       = u_probe.clk_port;
        rst_port_n     = u_probe.rst_port_n;
        xgmii_rxd      = u_probe.xgmii_rxd;
        xgmii_rxc      = u_probe.xgmii_rxc;
        s_axil_awvalid = u_probe.axil.awvalid;
        s_axil_awaddr  = u_probe.axil.awaddr;
        s_axil_wvalid  = u_probe.axil.wvalid;
        s_axil_wdata   = u_probe.axil.wdata;
        s_axil_bready  = u_probe.axil.bready;
        s_axil_arvalid = u_probe.axil.arvalid;
        s_axil_araddr  = u_probe.axil.araddr;
        s_axil_rready  = u_probe.axil.rready;
        m_axi_awready  = u_probe.axi.awready;
        m_axi_wready   = u_probe.axi.wready;
        m_axi_bvalid   = u_probe.axi.bvalid;
        m_axi_bid      = u_probe.axi.bid;
        m_axi_bresp    = u_probe.axi.bresp;
        pps_in         = 1'b0;
      end
      BENCH_DMA: begin
        clk_core       = u_dma.clk_core;
        rst_core_n     = u_dma.rst_core_n;
        clk_port       = u_dma.clk_port;
        rst_port_n     = u_dma.rst_port_n;
        xgmii_rxd      = u_dma.xgmii_rxd;
        xgmii_rxc      = u_dma.xgmii_rxc;
        s_axil_awvalid = u_dma.axil.awvalid;
        s_axil_awaddr  = u_dma.axil.awaddr;
        s_axil_wvalid  = u_dma.axil.wvalid;
        s_axil_wdata   = u_dma.axil.wdata;
        s_axil_bready  = u_dma.axil.bready;
        s_axil_arvalid = u_dma.axil.arvalid;
        s_axil_araddr  = u_dma.axil.araddr;
        s_axil_rready  = u_dma.axil.rready;
        m_axi_awready  = u_dma.axi.awready;
        m_axi_wready   = u_dma.axi.wready;
        m_axi_bvalid   = u_dma.axi.bvalid;
        m_axi_bid      = u_dma.axi.bid;
        m_axi_bresp    = u_dma.axi.bresp;
        pps_in         = 1'b0;
      end
      default: begin
        clk_core       = u_harness.clk_core;
        rst_core_n     = u_harness.ctl.rst_core_n;
        clk_port       = u_harness.clk_port;
        rst_port_n     = u_harness.ctl.rst_port_n;
        xgmii_rxd      = u_harness.xgmii_rxd;
        xgmii_rxc      = u_harness.xgmii_rxc;
        s_axil_awvalid = u_harness.axil.awvalid;
        s_axil_awaddr  = u_harness.axil.awaddr;
        s_axil_wvalid  = u_harness.axil.wvalid;
        s_axil_wdata   = u_harness.axil.wdata;
        s_axil_bready  = u_harness.axil.bready;
        s_axil_arvalid = u_harness.axil.arvalid;
        s_axil_araddr  = u_harness.axil.araddr;
        s_axil_rready  = u_harness.axil.rready;
        m_axi_awready  = u_harness.m_axi_awready;
        m_axi_wready   = u_harness.m_axi_wready;
        m_axi_bvalid   = u_harness.m_axi_bvalid;
        m_axi_bid      = u_harness.m_axi_bid;
        m_axi_bresp    = u_harness.m_axi_bresp;
        pps_in         = u_harness.ctl.pps_in;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Design outputs to every harness
  // --------------------------------------------------------------------------

  // System harness
  assign u_harness.xgmii_txd     = xgmii_txd;
  assign u_harness.xgmii_txc     = xgmii_txc;
  assign u_harness.axil.awready  = s_axil_awready;
  assign u_harness.axil.wready   = s_axil_wready;
  assign u_harness.axil.bvalid   = s_axil_bvalid;
  assign u_harness.axil.bresp    = s_axil_bresp;
  assign u_harness.axil.arready  = s_axil_arready;
  assign u_harness.axil.rvalid   = s_axil_rvalid;
  assign u_harness.axil.rdata    = s_axil_rdata;
  assign u_harness.axil.rresp    = s_axil_rresp;
  assign u_harness.m_axi_awvalid = m_axi_awvalid;
  assign u_harness.m_axi_awid    = m_axi_awid;
  assign u_harness.m_axi_awaddr  = m_axi_awaddr;
  assign u_harness.m_axi_awlen   = m_axi_awlen;
  assign u_harness.m_axi_awsize  = m_axi_awsize;
  assign u_harness.m_axi_awburst = m_axi_awburst;
  assign u_harness.m_axi_wvalid  = m_axi_wvalid;
  assign u_harness.m_axi_wdata   = m_axi_wdata;
  assign u_harness.m_axi_wstrb   = m_axi_wstrb;
  assign u_harness.m_axi_wlast   = m_axi_wlast;
  assign u_harness.m_axi_bready  = m_axi_bready;
  assign u_harness.ctl.irq       = irq;
  assign u_harness.ctl.pps_out   = pps_out;

  // Probe harness
  assign u_probe.xgmii_txd       = xgmii_txd;
  assign u_probe.xgmii_txc       = xgmii_txc;
  assign u_probe.axil.awready    = s_axil_awready;
  assign u_probe.axil.wready     = s_axil_wready;
  assign u_probe.axil.bvalid     = s_axil_bvalid;
  assign u_probe.axil.bresp      = s_axil_bresp;
  assign u_probe.axil.arready    = s_axil_arready;
  assign u_probe.axil.rvalid     = s_axil_rvalid;
  assign u_probe.axil.rdata      = s_axil_rdata;
  assign u_probe.axil.rresp      = s_axil_rresp;
  assign u_probe.axi.awvalid     = m_axi_awvalid;
  assign u_probe.axi.awid        = m_axi_awid;
  assign u_probe.axi.awaddr      = m_axi_awaddr;
  assign u_probe.axi.awlen       = m_axi_awlen;
  assign u_probe.axi.awsize      = m_axi_awsize;
  assign u_probe.axi.awburst     = m_axi_awburst;
  assign u_probe.axi.wvalid      = m_axi_wvalid;
  assign u_probe.axi.wdata       = m_axi_wdata;
  assign u_probe.axi.wstrb       = m_axi_wstrb;
  assign u_probe.axi.wlast       = m_axi_wlast;
  assign u_probe.axi.bready      = m_axi_bready;
  assign u_probe.irq             = irq;
  assign u_probe.pps_out         = pps_out;

  // DMA harness
  assign u_dma.xgmii_txd         = xgmii_txd;
  assign u_dma.xgmii_txc         = xgmii_txc;
  assign u_dma.axil.awready      = s_axil_awready;
  assign u_dma.axil.wready       = s_axil_wready;
  assign u_dma.axil.bvalid       = s_axil_bvalid;
  assign u_dma.axil.bresp        = s_axil_bresp;
  assign u_dma.axil.arready      = s_axil_arready;
  assign u_dma.axil.rvalid       = s_axil_rvalid;
  assign u_dma.axil.rdata        = s_axil_rdata;
  assign u_dma.axil.rresp        = s_axil_rresp;
  assign u_dma.axi.awvalid       = m_axi_awvalid;
  assign u_dma.axi.awid          = m_axi_awid;
  assign u_dma.axi.awaddr        = m_axi_awaddr;
  assign u_dma.axi.awlen         = m_axi_awlen;
  assign u_dma.axi.awsize        = m_axi_awsize;
  assign u_dma.axi.awburst       = m_axi_awburst;
  assign u_dma.axi.wvalid        = m_axi_wvalid;
  assign u_dma.axi.wdata         = m_axi_wdata;
  assign u_dma.axi.wstrb         = m_axi_wstrb;
  assign u_dma.axi.wlast         = m_axi_wlast;
  assign u_dma.axi.bready        = m_axi_bready;
  assign u_dma.irq               = irq;
  assign u_dma.pps_out           = pps_out;

endmodule
