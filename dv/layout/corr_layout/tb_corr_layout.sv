// ============================================================================
// tb_corr_layout.sv : correlator at the layout configuration
// ============================================================================

module tb_corr_layout;
  import gsb_pkg::*;

  corr_env #(.CFG(GSB_CFG_LAYOUT)) u_env ();

endmodule
