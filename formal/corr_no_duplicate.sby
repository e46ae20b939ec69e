# No two VALID live entries of one key, group and generation in the bucket
# pair written by an operation and the stash of a bank, checked after every
# write-back. One bank with four buckets a half and one stash entry, three
# ticks in flight over four keys. Bounded proof, depth 33 cycles: reset,
# table clear and four operations on one bucket pair through the interlocked
# pipeline, which is the shortest path to a duplicate resolution and its
# check (the cover task shows the resolution is reached).
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 33
cover: mode cover
cover: depth 33

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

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
