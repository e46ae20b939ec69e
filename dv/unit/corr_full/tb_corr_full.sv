// ============================================================================
// tb_corr_full.sv : correlator table test at full size
// ============================================================================

module tb_corr_full;
  import gsb_pkg::*;

  corr_env #(.CFG(GSB_CFG_FULL)) u_env ();

endmodule
