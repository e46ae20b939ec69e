// ============================================================================
// gsb_top.sv : Grassbird-XLM latency monitor top level
// ============================================================================

// The reduced build for layout trials sets GSB_TOP_CFG to GSB_CFG_SMALL.
`ifndef GSB_TOP_CFG
`define GSB_TOP_CFG GSB_CFG_FULL
`endif

module gsb_top
  import gsb_pkg::*;
#(
  parameter gsb_cfg_t CFG = `GSB_TOP_CFG
) (
  // Core clock and reset
  input  logic                          clk_core,
  input  logic                          rst_core_n,

  // Ports
  input  logic [MAX_PORTS-1:0]          clk_port,
  input  logic [MAX_PORTS-1:0]          rst_port_n,
  input  logic [MAX_PORTS-1:0][XGMII_DATA_W-1:0] xgmii_rxd,
  input  logic [MAX_PORTS-1:0][XGMII_CTRL_W-1:0] xgmii_rxc,
  output logic [MAX_PORTS-1:0][XGMII_DATA_W-1:0] xgmii_txd,
  output logic [MAX_PORTS-1:0][XGMII_CTRL_W-1:0] xgmii_txc,

  // AXI4-Lite slave
  input  logic                          s_axil_awvalid,
  output logic                          s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]        s_axil_awaddr,
  input  logic                          s_axil_wvalid,
  output logic                          s_axil_wready,
  input  logic [REG_DATA_W-1:0]         s_axil_wdata,
  input  logic [REG_DATA_W/8-1:0]       s_axil_wstrb,
  output logic                          s_axil_bvalid,
  input  logic                          s_axil_bready,
  output logic [1:0]                    s_axil_bresp,
  input  logic                          s_axil_arvalid,
  output logic                          s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]        s_axil_araddr,
  output logic                          s_axil_rvalid,
  input  logic                          s_axil_rready,
  output logic [REG_DATA_W-1:0]         s_axil_rdata,
  output logic [1:0]                    s_axil_rresp,

  // AXI4 master, write only
  output logic                          m_axi_awvalid,
  input  logic                          m_axi_awready,
  output logic [AXI_ID_W-1:0]           m_axi_awid,
  output logic [AXI_ADDR_W-1:0]         m_axi_awaddr,
  output logic [7:0]                    m_axi_awlen,
  output logic [2:0]                    m_axi_awsize,
  output logic [1:0]                    m_axi_awburst,
  output logic                          m_axi_wvalid,
  input  logic                          m_axi_wready,
  output logic [AXI_DATA_W-1:0]         m_axi_wdata,
  output logic [AXI_DATA_W/8-1:0]       m_axi_wstrb,
  output logic                          m_axi_wlast,
  input  logic                          m_axi_bvalid,
  output logic                          m_axi_bready,
  input  logic [AXI_ID_W-1:0]           m_axi_bid,
  input  logic [1:0]                    m_axi_bresp,

  // Interrupt and PPS
  output logic                          irq,
  input  logic                          pps_in,
  output logic                          pps_out
);

  localparam int unsigned NP = CFG.num_ports;

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------

  gsb_reg_req_t    reg_req [REGP_COUNT];
  gsb_reg_rsp_t    reg_rsp [REGP_COUNT];
  gsb_commit_t     commit;
  gsb_ts_t         now;
  gsb_time_t       wall_offset [2**EPOCH_W];
  logic [GEN_W-1:0] live_floor;
  logic            barrier_done;
  logic            barrier_pending;
  logic [GEN_W-1:0] generation;
  logic            map_queued;

  logic            tc_valid       [NP];
  gsb_tc_msg_t     tc_msg         [NP];
  logic            tc_ready       [NP];
  logic            win_valid      [NP];
  gsb_window_t     win            [NP];
  logic            win_ready      [NP];
  logic            vrd_valid      [NP];
  gsb_verdict_t    vrd            [NP];
  logic            vrd_ready      [NP];
  logic            pword_valid    [NP];
  gsb_probe_word_t pword          [NP];
  logic            ptx_valid      [NP];
  gsb_ptx_word_t   ptx_word       [NP];
  logic            ptx_ready      [NP];
  logic [NP-1:0]   port_in_reset;
  logic [NP-1:0]   port_unsynced;
  /* verilator lint_off UNUSEDSIGNAL */  // lock is reported in each port's STATUS register
  logic [NP-1:0]   port_locked;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NP-1:0]   port_lock_change;
  logic [NUM_SLOTS-1:0] port_busy [NP];
  logic [NP-1:0]   port_error;

  logic            cdesc_valid;
  gsb_desc_t       cdesc;
  logic            cdesc_ready;
  logic            cvrd_valid;
  gsb_verdict_t    cvrd;
  logic            cvrd_ready;
  logic            pdesc_valid;
  gsb_desc_t       pdesc;
  logic            pdesc_ready;
  logic            pvrd_valid;
  gsb_verdict_t    pvrd;
  logic            pvrd_ready;

  logic            csmp_valid;
  gsb_sample_t     csmp;
  logic            csmp_ready;
  logic            psmp_valid;
  gsb_sample_t     psmp;
  logic            psmp_ready;
  logic            hist_valid;
  gsb_hist_req_t   hist_req;
  logic            scan_busy;
  logic            dma_valid;
  gsb_dma_req_t    dma_req;

  logic [NUM_SLOTS-1:0] cls_busy;
  logic [NUM_SLOTS-1:0] corr_busy;
  logic [NUM_SLOTS-1:0] router_busy;
  logic [NUM_SLOTS-1:0] hist_busy;
  logic [NUM_SLOTS-1:0] probe_gen_busy;
  logic [NUM_SLOTS-1:0] probe_chk_busy;
  logic [NUM_SLOTS-1:0] slot_busy;

  gsb_irq_src_t    time_irq;
  gsb_irq_src_t    corr_irq;
  gsb_irq_src_t    hist_irq;
  gsb_irq_src_t    cls_irq;
  gsb_irq_src_t    port_irq;
  gsb_irq_src_t    probe_irq;
  gsb_irq_src_t    dma_irq;
  gsb_irq_src_t    irq_src;

  // --------------------------------------------------------------------------
  // Core reset release
  // --------------------------------------------------------------------------

  logic core_rst_n;

  gsb_reset_sync u_core_reset (
    .clk        (clk_core),
    .rst_n      (rst_core_n),
    .rst_sync_n (core_rst_n)
  );

  // --------------------------------------------------------------------------
  // Control, registers and commit
  // --------------------------------------------------------------------------

  gsb_control #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_control (
    .clk             (clk_core),
    .rst_n           (core_rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wstrb    (s_axil_wstrb),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_araddr   (s_axil_araddr),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .reg_req         (reg_req),
    .reg_rsp         (reg_rsp),
    .commit          (commit),
    .generation      (generation),
    .barrier_done    (barrier_done),
    .barrier_pending (barrier_pending),
    .slot_busy       (slot_busy),
    .scan_busy       (scan_busy),
    .live_floor      (live_floor),
    .map_queued      (map_queued),
    .irq_src         (irq_src),
    .irq             (irq)
  );

  always_comb begin
    slot_busy = cls_busy | corr_busy | router_busy | hist_busy | probe_gen_busy | probe_chk_busy;
    for (int p = 0; p < NP; p++) slot_busy |= port_busy[p];
  end

  always_comb begin
    port_irq             = '0;
    port_irq.lock_change = |port_lock_change;
    port_irq.error       = |port_error;
    irq_src              = time_irq | corr_irq | hist_irq | cls_irq | port_irq | probe_irq | dma_irq;
  end

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------

  gsb_time_base #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_time_base (
    .clk             (clk_core),
    .rst_n           (core_rst_n),
    .reg_req         (reg_req[REGP_TIME]),
    .reg_rsp         (reg_rsp[REGP_TIME]),
    .commit          (commit),
    .generation      (generation),
    .barrier_pending (barrier_pending),
    .port_in_reset   (port_in_reset),
    .tc_valid        (tc_valid),
    .tc_msg          (tc_msg),
    .tc_ready        (tc_ready),
    .port_unsynced   (port_unsynced),
    .now             (now),
    .wall_offset     (wall_offset),
    .pps_in          (pps_in),
    .pps_out         (pps_out),
    .irq_src         (time_irq)
  );

  // --------------------------------------------------------------------------
  // Port front ends
  // --------------------------------------------------------------------------

  for (genvar p = 0; p < NP; p++) begin : g_port
    gsb_port #(
      .CFG        (CFG),
      .PORT_INDEX (p),
      .reg_req_t  (gsb_reg_req_t),
      .reg_rsp_t  (gsb_reg_rsp_t)
    ) u_port (
      .clk_core      (clk_core),
      .rst_core_n    (core_rst_n),
      .clk_port      (clk_port[p]),
      .rst_port_n    (rst_port_n[p]),
      .xgmii_rxd     (xgmii_rxd[p]),
      .xgmii_rxc     (xgmii_rxc[p]),
      .xgmii_txd     (xgmii_txd[p]),
      .xgmii_txc     (xgmii_txc[p]),
      .reg_req       (reg_req[REGP_PORT0+p]),
      .reg_rsp       (reg_rsp[REGP_PORT0+p]),
      .tc_valid      (tc_valid[p]),
      .tc_msg        (tc_msg[p]),
      .tc_ready      (tc_ready[p]),
      .win_valid     (win_valid[p]),
      .win           (win[p]),
      .win_ready     (win_ready[p]),
      .vrd_valid     (vrd_valid[p]),
      .vrd           (vrd[p]),
      .vrd_ready     (vrd_ready[p]),
      .pword_valid   (pword_valid[p]),
      .pword         (pword[p]),
      .ptx_valid     (ptx_valid[p]),
      .ptx_word      (ptx_word[p]),
      .ptx_ready     (ptx_ready[p]),
      .port_in_reset (port_in_reset[p]),
      .locked        (port_locked[p]),
      .lock_change   (port_lock_change[p]),
      .busy_slot     (port_busy[p]),
      .error_event   (port_error[p])
    );
  end

  for (genvar r = NP; r < MAX_PORTS; r++) begin : g_absent_port
    assign xgmii_txd[r] = {LANES{XGMII_IDLE}};
    assign xgmii_txc[r] = '1;
  end

  // --------------------------------------------------------------------------
  // Classifier
  // --------------------------------------------------------------------------

  gsb_classifier #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_classifier (
    .clk             (clk_core),
    .rst_n           (core_rst_n),
    .reg_req         (reg_req[REGP_CLASSIFY]),
    .reg_rsp         (reg_rsp[REGP_CLASSIFY]),
    .commit          (commit),
    .barrier_done    (barrier_done),
    .win_valid       (win_valid),
    .win             (win),
    .win_ready       (win_ready),
    .vrd_valid       (vrd_valid),
    .vrd             (vrd),
    .vrd_ready       (vrd_ready),
    .port_in_reset   (port_in_reset),
    .port_unsynced   (port_unsynced),
    .cdesc_valid     (cdesc_valid),
    .cdesc           (cdesc),
    .cdesc_ready     (cdesc_ready),
    .cvrd_valid      (cvrd_valid),
    .cvrd            (cvrd),
    .cvrd_ready      (cvrd_ready),
    .pdesc_valid     (pdesc_valid),
    .pdesc           (pdesc),
    .pdesc_ready     (pdesc_ready),
    .pvrd_valid      (pvrd_valid),
    .pvrd            (pvrd),
    .pvrd_ready      (pvrd_ready),
    .busy_slot       (cls_busy),
    .irq_src         (cls_irq)
  );

  // --------------------------------------------------------------------------
  // Probe generator and checker
  // --------------------------------------------------------------------------

  gsb_probe_gen #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_probe_gen (
    .clk           (clk_core),
    .rst_n         (core_rst_n),
    .reg_req       (reg_req[REGP_PROBE_GEN]),
    .reg_rsp       (reg_rsp[REGP_PROBE_GEN]),
    .commit        (commit),
    .generation    (generation),
    .port_in_reset (port_in_reset),
    .ptx_valid     (ptx_valid),
    .ptx_word      (ptx_word),
    .ptx_ready     (ptx_ready),
    .busy_slot     (probe_gen_busy)
  );

  gsb_probe_chk #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_probe_chk (
    .clk           (clk_core),
    .rst_n         (core_rst_n),
    .reg_req       (reg_req[REGP_PROBE_CHK]),
    .reg_rsp       (reg_rsp[REGP_PROBE_CHK]),
    .commit        (commit),
    .generation    (generation),
    .port_in_reset (port_in_reset),
    .pdesc_valid   (pdesc_valid),
    .pdesc         (pdesc),
    .pdesc_ready   (pdesc_ready),
    .pvrd_valid    (pvrd_valid),
    .pvrd          (pvrd),
    .pvrd_ready    (pvrd_ready),
    .pword_valid   (pword_valid),
    .pword         (pword),
    .psmp_valid    (psmp_valid),
    .psmp          (psmp),
    .psmp_ready    (psmp_ready),
    .busy_slot     (probe_chk_busy),
    .irq_src       (probe_irq)
  );

  // --------------------------------------------------------------------------
  // Correlator
  // --------------------------------------------------------------------------

  gsb_correlator #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_correlator (
    .clk        (clk_core),
    .rst_n      (core_rst_n),
    .reg_req    (reg_req[REGP_CORR]),
    .reg_rsp    (reg_rsp[REGP_CORR]),
    .commit     (commit),
    .now        (now),
    .desc_valid (cdesc_valid),
    .desc       (cdesc),
    .desc_ready (cdesc_ready),
    .vrd_valid  (cvrd_valid),
    .vrd        (cvrd),
    .vrd_ready  (cvrd_ready),
    .smp_valid  (csmp_valid),
    .smp        (csmp),
    .smp_ready  (csmp_ready),
    .busy_slot  (corr_busy),
    .irq_src    (corr_irq)
  );

  // --------------------------------------------------------------------------
  // Sample router and histograms
  // --------------------------------------------------------------------------

  gsb_sample_router #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_router (
    .clk        (clk_core),
    .rst_n      (core_rst_n),
    .reg_req    (reg_req[REGP_ROUTER]),
    .reg_rsp    (reg_rsp[REGP_ROUTER]),
    .commit     (commit),
    .generation (generation),
    .live_floor (live_floor),
    .map_queued (map_queued),
    .csmp_valid (csmp_valid),
    .csmp       (csmp),
    .csmp_ready (csmp_ready),
    .psmp_valid (psmp_valid),
    .psmp       (psmp),
    .psmp_ready (psmp_ready),
    .scan_busy  (scan_busy),
    .hist_valid (hist_valid),
    .hist_req   (hist_req),
    .dma_valid  (dma_valid),
    .dma_req    (dma_req),
    .busy_slot  (router_busy)
  );

  gsb_hist #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_hist (
    .clk        (clk_core),
    .rst_n      (core_rst_n),
    .reg_req    (reg_req[REGP_HIST]),
    .reg_rsp    (reg_rsp[REGP_HIST]),
    .commit     (commit),
    .hist_valid (hist_valid),
    .hist_req   (hist_req),
    .scan_busy  (scan_busy),
    .busy_slot  (hist_busy),
    .irq_src    (hist_irq)
  );

  // --------------------------------------------------------------------------
  // Record DMA
  // --------------------------------------------------------------------------

  gsb_dma #(
    .CFG       (CFG),
    .reg_req_t (gsb_reg_req_t),
    .reg_rsp_t (gsb_reg_rsp_t)
  ) u_dma (
    .clk           (clk_core),
    .rst_n         (core_rst_n),
    .reg_req       (reg_req[REGP_DMA]),
    .reg_rsp       (reg_rsp[REGP_DMA]),
    .wall_offset   (wall_offset),
    .dma_valid     (dma_valid),
    .dma_req       (dma_req),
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
    .irq_src       (dma_irq)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned BURST_TRACK = 2 ** ($clog2(CFG.dma_outstanding) + 1);
  localparam int unsigned TRACK_W = $clog2(BURST_TRACK);
  localparam int unsigned OUTSTANDING_W = $clog2(CFG.dma_outstanding + 1) + 1;
  localparam int unsigned LITE_COUNT_W = 3;

  logic                     aw_accept;
  logic                     w_accept;
  logic                     b_accept;
  logic [              7:0] burst_length_q    [BURST_TRACK];
  logic [              7:0] data_length_q     [BURST_TRACK];
  logic [        TRACK_W:0] burst_head_q;
  logic [        TRACK_W:0] burst_tail_q;
  logic [        TRACK_W:0] bursts_open;
  logic                     address_ahead;
  logic                     data_ahead;
  logic                     beat_has_address;
  logic [              7:0] beat_length;
  logic [              7:0] beat_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  logic                     lite_aw_accept;
  logic                     lite_w_accept;
  logic                     lite_b_accept;
  logic                     lite_ar_accept;
  logic                     lite_r_accept;
  logic [ LITE_COUNT_W-1:0] write_addresses_q;
  logic [ LITE_COUNT_W-1:0] write_data_q;
  logic [ LITE_COUNT_W-1:0] read_addresses_q;

  // Handshakes
  assign aw_accept = m_axi_awvalid && m_axi_awready;
  assign w_accept = m_axi_wvalid && m_axi_wready;
  assign b_accept = m_axi_bvalid && m_axi_bready;
  assign lite_aw_accept = s_axil_awvalid && s_axil_awready;
  assign lite_w_accept = s_axil_wvalid && s_axil_wready;
  assign lite_b_accept = s_axil_bvalid && s_axil_bready;
  assign lite_ar_accept = s_axil_arvalid && s_axil_arready;
  assign lite_r_accept = s_axil_rvalid && s_axil_rready;

  // Burst lengths in address order and in data order. The tail counts
  // address handshakes and the head counts data bursts, which may run ahead.
  assign bursts_open = burst_tail_q - burst_head_q;
  assign address_ahead = !bursts_open[TRACK_W] && bursts_open != '0;
  assign data_ahead = bursts_open[TRACK_W];
  assign beat_has_address = address_ahead || (aw_accept && bursts_open == '0);
  assign beat_length = address_ahead ? burst_length_q[burst_head_q[TRACK_W-1:0]] : m_axi_awlen;

  always_ff @(posedge clk_core) begin
    if (aw_accept) begin
      burst_length_q[burst_tail_q[TRACK_W-1:0]] <= m_axi_awlen;
    end
    if (w_accept && m_axi_wlast) begin
      data_length_q[burst_head_q[TRACK_W-1:0]] <= beat_q;
    end
  end

  // A write response that finds no burst outstanding is legal after a core
  // reset, so the count does not go below zero.
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      burst_head_q  <= '0;
      burst_tail_q  <= '0;
      beat_q        <= '0;
      outstanding_q <= '0;
    end else begin
      if (aw_accept) begin
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (w_accept && m_axi_wlast) begin
        burst_head_q <= burst_head_q + 1'b1;
        beat_q       <= '0;
      end else if (w_accept) begin
        beat_q <= beat_q + 1'b1;
      end
      if (aw_accept && !(b_accept && outstanding_q != '0)) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!aw_accept && b_accept && outstanding_q != '0) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // AXI4-Lite requests not yet answered
  always_ff @(posedge clk_core or negedge core_rst_n) begin
    if (!core_rst_n) begin
      write_addresses_q <= '0;
      write_data_q      <= '0;
      read_addresses_q  <= '0;
    end else begin
      write_addresses_q <= write_addresses_q + LITE_COUNT_W'(lite_aw_accept) -
          LITE_COUNT_W'(lite_b_accept);
      write_data_q <= write_data_q + LITE_COUNT_W'(lite_w_accept) - LITE_COUNT_W'(lite_b_accept);
      read_addresses_q  <= read_addresses_q + LITE_COUNT_W'(lite_ar_accept) -
          LITE_COUNT_W'(lite_r_accept);
    end
  end

  // AXI4 master
  a_aw_held :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awsize
  ) && $stable(
      m_axi_awburst
  ));

  a_w_held :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  a_wlast_on_last_beat :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      w_accept && beat_has_address |-> m_axi_wlast == (beat_q == beat_length));

  a_data_burst_length :
  assert property (@(posedge clk_core) disable iff (!core_rst_n) w_accept |-> beat_q < 8'd16);

  a_address_after_data :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      aw_accept && data_ahead |-> m_axi_awlen == data_length_q[burst_tail_q[TRACK_W-1:0]]);

  a_address_during_data :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      aw_accept && bursts_open == '0 |-> beat_q <= m_axi_awlen);

  a_data_lead :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      data_ahead |-> burst_head_q - burst_tail_q <= (TRACK_W + 1)'(BURST_TRACK / 2));

  a_bursts_outstanding :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      outstanding_q <= OUTSTANDING_W'(CFG.dma_outstanding));

  // AXI4-Lite slave
  a_lite_write_answered :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      s_axil_bvalid |-> write_addresses_q != '0 && write_data_q != '0);

  a_lite_read_answered :
  assert property (@(posedge clk_core) disable iff (!core_rst_n)
      s_axil_rvalid |-> read_addresses_q != '0);

  // Quiet in reset. The first clock edge of a run is skipped, because until
  // then simulated flops hold random values that the asynchronous clear
  // would have removed in silicon.
  a_master_quiet_in_reset :
  assert property (@(posedge clk_core) 1'b1 ##1 !core_rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  a_lite_quiet_in_reset :
  assert property (@(posedge clk_core) 1'b1 ##1 !core_rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  a_irq_quiet_in_reset :
  assert property (@(posedge clk_core) 1'b1 ##1 !core_rst_n |-> !irq);
`endif

endmodule
