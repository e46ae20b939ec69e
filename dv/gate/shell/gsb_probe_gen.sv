// ============================================================================
// gsb_probe_gen.sv : probe generator netlist behind its RTL ports
// ============================================================================

module gsb_probe_gen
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

    input logic [NP-1:0] port_in_reset,

    output logic          ptx_valid[NP],
    output gsb_ptx_word_t ptx_word [NP],
    input  logic          ptx_ready[NP],

    output logic [NUM_SLOTS-1:0] busy_slot
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG)
      $fatal(1, "probe generator netlist was synthesized at another size");
  end

  // --------------------------------------------------------------------------
  // Unpacked arrays as netlist vectors
  // --------------------------------------------------------------------------

  // Synthesis lays element 0 of an unpacked array in the top bits, which is
  // the order of a left-to-right stream.
  logic [$bits(ptx_valid)-1:0] ptx_valid_bits;
  logic [ $bits(ptx_word)-1:0] ptx_word_bits;
  logic [$bits(ptx_ready)-1:0] ptx_ready_bits;

  assign {>>{ptx_valid}} = ptx_valid_bits;
  assign {>>{ptx_word}}  = ptx_word_bits;
  assign ptx_ready_bits  = {>>{ptx_ready}};

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_probe_gen_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .commit       (commit),
      .generation   (generation),
      .port_in_reset(port_in_reset),
      .ptx_valid    (ptx_valid_bits),
      .ptx_word     (ptx_word_bits),
      .ptx_ready    (ptx_ready_bits),
      .busy_slot    (busy_slot)
  );

endmodule
