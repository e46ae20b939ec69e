// ============================================================================
// tb_top_sys.sv : reduced-size top level
// ============================================================================

// A separate macro from the design's own GSB_TOP_CFG, which gsb_top.sv sets
// to the full size whenever the command line leaves it out
`ifndef GSB_SYS_CFG
`define GSB_SYS_CFG GSB_CFG_SMALL
`endif

module tb_top_sys;

  import gsb_pkg::*;

  gsb_tb_harness #(.CFG(`GSB_SYS_CFG)) u_harness (.enable(1'b1));

endmodule
