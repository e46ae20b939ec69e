# ============================================================================
# corr_no_duplicate_cover.sby : reachability of the correlator check
# ============================================================================
# An order matched to a committed tick and the first duplicate resolution
# are reached at steps 20 and 25 with one way a half, and at steps 23 and 29
# with two, inside the bounds of corr_no_duplicate. The one-level selection
# tree of one way leaves a one-entry carry array, which the BTOR writer
# cannot take, so memories are mapped to flops first.
[tasks]
one_way
two_ways

[options]
mode cover
one_way: depth 27
two_ways: depth 31
timeout 900

[engines]
btor btormc

[script]
one_way: read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv
two_ways: read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv -G WAYS=2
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
