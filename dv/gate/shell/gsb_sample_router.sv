// ============================================================================
// gsb_sample_router.sv : sample router netlist behind its RTL ports
// ============================================================================

module gsb_sample_router
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input gsb_commit_t             commit,
    input logic        [GEN_W-1:0] generation,
    input logic        [GEN_W-1:0] live_floor,
    input logic                    map_queued,

    // Correlator and probe samples
    input  logic        csmp_valid,
    input  gsb_sample_t csmp,
    output logic        csmp_ready,
    input  logic        psmp_valid,
    input  gsb_sample_t psmp,
    output logic        psmp_ready,

    // Histogram and DMA
    input  logic                          scan_busy,
    output logic                          hist_valid,
    output gsb_hist_req_t                 hist_req,
    output logic                          dma_valid,
    output gsb_dma_req_t                  dma_req,
    output logic          [NUM_SLOTS-1:0] busy_slot
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG) $fatal(1, "sample router netlist was synthesized at another size");
  end

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_sample_router_netlist u_netlist (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (reg_req),
      .reg_rsp   (reg_rsp),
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
      .busy_slot (busy_slot)
  );

endmodule
