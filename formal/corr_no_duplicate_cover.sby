# ============================================================================
# corr_no_duplicate_cover.sby : reachability of the correlator check
# ============================================================================
# An order matched to a committed tick, reached at step 25 of the bank
# harness. The earlier steps are skipped to keep the run short.
[options]
mode cover
depth 32
skip 24
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv
prep -top gsb_corr_dup_fv

[files]
rtl/pkg/gsb_pkg.sv
rtl/prim/gsb_fifo.sv
rtl/prim/gsb_sram_1rw.sv
rtl/corr/gsb_corr_pkg.sv
rtl/corr/gsb_corr_min_tree.sv
rtl/corr/gsb_corr_stash.sv
rtl/corr/gsb_corr_flags.sv
rtl/corr/gsb_corr_decide.sv
rtl/corr/gsb_corr_dup_check.sv
rtl/corr/gsb_corr_bank.sv
formal/gsb_corr_dup_fv.sv
