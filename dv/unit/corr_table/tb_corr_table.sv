// ============================================================================
// tb_corr_table.sv : correlator table test at reduced sizes
// ============================================================================

module tb_corr_table;
  import gsb_pkg::*;

  corr_env #(.CFG(GSB_CFG_SMALL)) u_env ();

endmodule
