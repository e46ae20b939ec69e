// Correlator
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
