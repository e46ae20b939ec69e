// ============================================================================
// tb_hist_engine_full.sv : histogram engine testbench at full size
// ============================================================================

module tb_hist_engine_full;

  import gsb_pkg::*;

  tb_hist_engine #(.CFG(GSB_CFG_FULL)) u_bench ();

endmodule
