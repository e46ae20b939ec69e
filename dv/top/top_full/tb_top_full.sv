// ============================================================================
// tb_top_full.sv : full-size top level
// ============================================================================

module tb_top_full;

  import gsb_pkg::*;

  gsb_tb_harness #(.CFG(GSB_CFG_FULL)) u_harness (.enable(1'b1));

endmodule
