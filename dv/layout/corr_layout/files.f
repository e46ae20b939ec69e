rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_rr_arbiter.sv
rtl/prim/gsb_sram_1rw.sv
rtl/prim/gsb_sram_1r1w.sv
rtl/corr/gsb_corr_pkg.sv
rtl/corr/gsb_corr_min_tree.sv
rtl/corr/gsb_corr_stash.sv
rtl/corr/gsb_corr_flags.sv
rtl/corr/gsb_corr_decide.sv
rtl/corr/gsb_corr_dup_check.sv
rtl/corr/gsb_corr_bank.sv
rtl/corr/gsb_corr_ring.sv
rtl/corr/gsb_corr_regs.sv
rtl/corr/gsb_correlator.sv
dv/unit/corr_table/corr_env.sv
dv/layout/corr_layout/tb_corr_layout.sv
