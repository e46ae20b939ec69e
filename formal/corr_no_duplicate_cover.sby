# ============================================================================
# corr_no_duplicate_cover.sby : reachability of the correlator check
# ============================================================================
# An order matched to a committed tick is reached at step 22 and the first
# duplicate resolution at step 28 of the bank harness, both inside the bound
# of corr_no_duplicate. The one-level selection tree of this size leaves a
# one-entry carry array, which the BTOR writer cannot take, so memories are
# mapped to flops first.
[options]
mode cover
depth 29
timeout 900

[engines]
btor btormc

[script]
read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv
prep -top gsb_corr_dup_fv
memory_map
opt -fast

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
