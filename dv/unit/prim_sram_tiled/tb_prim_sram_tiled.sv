// ============================================================================
// tb_prim_sram_tiled.sv : RAM wrapper test on the macro tiling
// ============================================================================

module tb_prim_sram_tiled;

  tb_prim_sram u_test ();

endmodule
