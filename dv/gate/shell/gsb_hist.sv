// ============================================================================
// gsb_hist.sv : histogram engine netlist behind its RTL ports
// ============================================================================

module gsb_hist
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  reg_req_t                      reg_req,
    output reg_rsp_t                      reg_rsp,
    input  gsb_commit_t                   commit,
    input  logic                          hist_valid,
    input  gsb_hist_req_t                 hist_req,
    output logic                          scan_busy,
    output logic          [NUM_SLOTS-1:0] busy_slot,
    output gsb_irq_src_t                  irq_src
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG) $fatal(1, "histogram netlist was synthesized at another size");
  end

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_hist_netlist u_netlist (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (reg_req),
      .reg_rsp   (reg_rsp),
      .commit    (commit),
      .hist_valid(hist_valid),
      .hist_req  (hist_req),
      .scan_busy (scan_busy),
      .busy_slot (busy_slot),
      .irq_src   (irq_src)
  );

endmodule
