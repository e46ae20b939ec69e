// ============================================================================
// tb_top_sys.sv : reduced-size top level
// ============================================================================

module tb_top_sys;

  import gsb_pkg::*;

  gsb_tb_harness #(.CFG(GSB_CFG_SMALL)) u_harness (.enable(1'b1));

endmodule
