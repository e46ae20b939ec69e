// ============================================================================
// tb_top_sys.sv : reduced-size top level
// ============================================================================

`ifndef GSB_TOP_CFG
`define GSB_TOP_CFG GSB_CFG_SMALL
`endif

module tb_top_sys;

  import gsb_pkg::*;

  gsb_tb_harness #(.CFG(`GSB_TOP_CFG)) u_harness ();

endmodule
