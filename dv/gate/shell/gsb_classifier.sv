// ============================================================================
// gsb_classifier.sv : classifier netlist behind its RTL ports
// ============================================================================

module gsb_classifier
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

    input  gsb_commit_t commit,
    output logic        barrier_done,

    // Ports
    input  logic                  win_valid    [NP],
    input  gsb_window_t           win          [NP],
    output logic                  win_ready    [NP],
    input  logic                  vrd_valid    [NP],
    input  gsb_verdict_t          vrd          [NP],
    output logic                  vrd_ready    [NP],
    input  logic         [NP-1:0] port_in_reset,
    input  logic         [NP-1:0] port_unsynced,

    // Tick and order frames
    output logic         cdesc_valid,
    output gsb_desc_t    cdesc,
    input  logic         cdesc_ready,
    output logic         cvrd_valid,
    output gsb_verdict_t cvrd,
    input  logic         cvrd_ready,

    // Probe frames
    output logic         pdesc_valid,
    output gsb_desc_t    pdesc,
    input  logic         pdesc_ready,
    output logic         pvrd_valid,
    output gsb_verdict_t pvrd,
    input  logic         pvrd_ready,

    output logic         [NUM_SLOTS-1:0] busy_slot,
    output gsb_irq_src_t                 irq_src
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG) $fatal(1, "classifier netlist was synthesized at another size");
  end

  // --------------------------------------------------------------------------
  // Unpacked arrays as netlist vectors
  // --------------------------------------------------------------------------

  // Synthesis lays element 0 of an unpacked array in the top bits, which is
  // the order of a left-to-right stream.
  logic [$bits(win_valid)-1:0] win_valid_bits;
  logic [      $bits(win)-1:0] win_bits;
  logic [$bits(win_ready)-1:0] win_ready_bits;
  logic [$bits(vrd_valid)-1:0] vrd_valid_bits;
  logic [      $bits(vrd)-1:0] vrd_bits;
  logic [$bits(vrd_ready)-1:0] vrd_ready_bits;

  assign win_valid_bits = {>>{win_valid}};
  assign win_bits = {>>{win}};
  assign{>>{win_ready}} = win_ready_bits;
  assign vrd_valid_bits = {>>{vrd_valid}};
  assign vrd_bits = {>>{vrd}};
  assign{>>{vrd_ready}} = vrd_ready_bits;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_classifier_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_req      (reg_req),
      .reg_rsp      (reg_rsp),
      .commit       (commit),
      .barrier_done (barrier_done),
      .win_valid    (win_valid_bits),
      .win          (win_bits),
      .win_ready    (win_ready_bits),
      .vrd_valid    (vrd_valid_bits),
      .vrd          (vrd_bits),
      .vrd_ready    (vrd_ready_bits),
      .port_in_reset(port_in_reset),
      .port_unsynced(port_unsynced),
      .cdesc_valid  (cdesc_valid),
      .cdesc        (cdesc),
      .cdesc_ready  (cdesc_ready),
      .cvrd_valid   (cvrd_valid),
      .cvrd         (cvrd),
      .cvrd_ready   (cvrd_ready),
      .pdesc_valid  (pdesc_valid),
      .pdesc        (pdesc),
      .pdesc_ready  (pdesc_ready),
      .pvrd_valid   (pvrd_valid),
      .pvrd         (pvrd),
      .pvrd_ready   (pvrd_ready),
      .busy_slot    (busy_slot),
      .irq_src      (irq_src)
  );

endmodule
