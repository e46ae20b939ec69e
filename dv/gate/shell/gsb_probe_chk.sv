// ============================================================================
// gsb_probe_chk.sv : probe checker netlist behind its RTL ports
// ============================================================================

module gsb_probe_chk
  import gsb_pkg::*;
#(
    parameter  gsb_cfg_t    CFG       = GSB_CFG_FULL,
    parameter  type         reg_req_t = gsb_reg_req_t,
    parameter  type         reg_rsp_t = gsb_reg_rsp_t,
    localparam int unsigned NP        = CFG.num_ports
) (
    input logic clk,
    input logic rst_n,

    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    input gsb_commit_t             commit,
    input logic        [GEN_W-1:0] generation,
    input logic        [   NP-1:0] port_in_reset,

    input  logic         pdesc_valid,
    input  gsb_desc_t    pdesc,
    output logic         pdesc_ready,
    input  logic         pvrd_valid,
    input  gsb_verdict_t pvrd,
    output logic         pvrd_ready,

    input logic            pword_valid[NP],
    input gsb_probe_word_t pword      [NP],

    output logic        psmp_valid,
    output gsb_sample_t psmp,
    input  logic        psmp_ready,

    output logic         [NUM_SLOTS-1:0] busy_slot,
    output gsb_irq_src_t                 irq_src
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG) $fatal(1, "probe checker netlist was synthesized at another size");
  end

  // --------------------------------------------------------------------------
  // Unpacked arrays as netlist vectors
  // --------------------------------------------------------------------------

  // Synthesis lays element 0 of an unpacked array in the top bits, which is
  // the order of a left-to-right stream.
  logic [$bits(pword_valid)-1:0] pword_valid_bits;
  logic [      $bits(pword)-1:0] pword_bits;

  assign pword_valid_bits = {>>{pword_valid}};
  assign pword_bits = {>>{pword}};

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_probe_chk_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .commit       (commit),
      .generation   (generation),
      .port_in_reset(port_in_reset),
      .pdesc_valid  (pdesc_valid),
      .pdesc        (pdesc),
      .pdesc_ready  (pdesc_ready),
      .pvrd_valid   (pvrd_valid),
      .pvrd         (pvrd),
      .pvrd_ready   (pvrd_ready),
      .pword_valid  (pword_valid_bits),
      .pword        (pword_bits),
      .psmp_valid   (psmp_valid),
      .psmp         (psmp),
      .psmp_ready   (psmp_ready),
      .busy_slot    (busy_slot),
      .irq_src      (irq_src)
  );

endmodule
