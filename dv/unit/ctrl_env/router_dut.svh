// ============================================================================
// router_dut.svh : sample router instance and its signals
// ============================================================================

  localparam int NUM_SOURCES = PROBE_SOURCE0 + CFG.probe_streams;
  localparam int ID_W = 20;

  // --------------------------------------------------------------------------
  // Sample router
  // --------------------------------------------------------------------------

  gsb_reg_req_t                  router_req;
  gsb_reg_rsp_t                  router_rsp;
  logic                          csmp_valid = 1'b0;
  gsb_sample_t                   csmp = '0;
  logic                          csmp_ready;
  logic                          psmp_valid = 1'b0;
  gsb_sample_t                   psmp = '0;
  logic                          psmp_ready;
  logic                          hist_valid;
  gsb_hist_req_t                 hist_req;
  logic                          dma_valid;
  gsb_dma_req_t                  dma_req;
  logic          [NUM_SLOTS-1:0] router_busy;

  gsb_sample_router #(
      .CFG      (CFG),
      .reg_req_t(gsb_reg_req_t),
      .reg_rsp_t(gsb_reg_rsp_t)
  ) u_router (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (router_req),
      .reg_rsp   (router_rsp),
      .commit    (commit),
      .generation(generation),
      .live_floor(live_floor),
      .map_queued(map_queued),
      .csmp_valid(csmp_valid),
      .csmp      (csmp),
      .csmp_ready(csmp_ready),
      .psmp_valid(psmp_valid),
      .psmp      (psmp),
      .psmp_ready(psmp_ready),
      .scan_busy (scan_busy),
      .hist_valid(hist_valid),
      .hist_req  (hist_req),
      .dma_valid (dma_valid),
      .dma_req   (dma_req),
      .busy_slot (router_busy)
  );
