// ============================================================================
// gsb_time_base.sv : time base netlist behind its RTL ports
// ============================================================================

module gsb_time_base
  import gsb_pkg::*;
#(
    parameter  gsb_cfg_t                    CFG           = GSB_CFG_FULL,
    parameter  type                         reg_req_t     = gsb_reg_req_t,
    parameter  type                         reg_rsp_t     = gsb_reg_rsp_t,
    parameter  logic        [TIME_NS_W-1:0] PPS_PERIOD_NS = 64'd1_000_000_000,
    localparam int unsigned                 NP            = CFG.num_ports
) (
    input logic clk,
    input logic rst_n,

    // Register bus
    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    // Commit
    input gsb_commit_t commit,

    input logic [GEN_W-1:0] generation,
    input logic             barrier_pending,

    // Ports
    input  logic        [NP-1:0] port_in_reset,
    output logic                 tc_valid     [NP],
    output gsb_tc_msg_t          tc_msg       [NP],
    input  logic                 tc_ready     [NP],
    output logic        [NP-1:0] port_unsynced,

    // Time
    output gsb_ts_t      now,
    output gsb_time_t    wall_offset[2**EPOCH_W],
    input  logic         pps_in,
    output logic         pps_out,
    output gsb_irq_src_t irq_src
);

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  initial begin
    if (CFG != `GSB_NETLIST_CFG || PPS_PERIOD_NS != 64'd1_000_000_000)
      $fatal(1, "time base netlist was synthesized at another size or PPS period");
  end

  // --------------------------------------------------------------------------
  // Unpacked arrays as netlist vectors
  // --------------------------------------------------------------------------

  // Synthesis lays element 0 of an unpacked array in the top bits, which is
  // the order of a left-to-right stream.
  logic [   $bits(tc_valid)-1:0] tc_valid_bits;
  logic [     $bits(tc_msg)-1:0] tc_msg_bits;
  logic [   $bits(tc_ready)-1:0] tc_ready_bits;
  logic [$bits(wall_offset)-1:0] wall_offset_bits;

  assign{>>{tc_valid}} = tc_valid_bits;
  assign{>>{tc_msg}} = tc_msg_bits;
  assign tc_ready_bits = {>>{tc_ready}};
  assign{>>{wall_offset}} = wall_offset_bits;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------

  gsb_time_base_netlist u_netlist (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req        (reg_req),
      .reg_rsp        (reg_rsp),
      .commit         (commit),
      .generation     (generation),
      .barrier_pending(barrier_pending),
      .port_in_reset  (port_in_reset),
      .tc_valid       (tc_valid_bits),
      .tc_msg         (tc_msg_bits),
      .tc_ready       (tc_ready_bits),
      .port_unsynced  (port_unsynced),
      .now            (now),
      .wall_offset    (wall_offset_bits),
      .pps_in         (pps_in),
      .pps_out        (pps_out),
      .irq_src        (irq_src)
  );

endmodule
