// ============================================================================
// gsb_correlator.sv : correlator netlist behind its RTL ports
// ============================================================================

module gsb_correlator
  import gsb_pkg::*;
#(
    parameter gsb_cfg_t CFG       = GSB_CFG_FULL,
    parameter type      reg_req_t = gsb_reg_req_t,
    parameter type      reg_rsp_t = gsb_reg_rsp_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  reg_req_t                     reg_req,
    output reg_rsp_t                     reg_rsp,
    input  gsb_commit_t                  commit,
    input  gsb_ts_t                      now,
    input  logic                         desc_valid,
    input  gsb_desc_t                    desc,
    output logic                         desc_ready,
    input  logic                         vrd_valid,
    input  gsb_verdict_t                 vrd,
    output logic                         vrd_ready,
    output logic                         smp_valid,
    output gsb_sample_t                  smp,
    input  logic                         smp_ready,
    output logic         [NUM_SLOTS-1:0] busy_slot,
    output gsb_irq_src_t                 irq_src
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG) $fatal(1, "correlator netlist was synthesized at another size");
  end

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_correlator_netlist u_netlist (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req   (reg_req),
      .reg_rsp   (reg_rsp),
      .commit    (commit),
      .now       (now),
      .desc_valid(desc_valid),
      .desc      (desc),
      .desc_ready(desc_ready),
      .vrd_valid (vrd_valid),
      .vrd       (vrd),
      .vrd_ready (vrd_ready),
      .smp_valid (smp_valid),
      .smp       (smp),
      .smp_ready (smp_ready),
      .busy_slot (busy_slot),
      .irq_src   (irq_src)
  );

endmodule
