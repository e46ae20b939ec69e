// ============================================================================
// corr_env.f : correlator and its unit environment
// ============================================================================
rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/prim/gsb_sram_1rw.sv
rtl/prim/gsb_sram_1r1w.sv
-f rtl/corr/corr.f
+incdir+dv/unit/corr_table
dv/unit/corr_table/corr_env.sv
