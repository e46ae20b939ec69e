// ============================================================================
// tb_probe_chk_full.sv : probe checker testbench at full size
// ============================================================================

module tb_probe_chk_full;

  import gsb_pkg::*;

  tb_probe_chk #(.CFG(GSB_CFG_FULL)) u_bench ();

endmodule
