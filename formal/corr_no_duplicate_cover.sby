# ============================================================================
# corr_no_duplicate_cover.sby : reachability of the correlator check
# ============================================================================
# Steps at which each cover is first reached are listed below, against the
# bounds of corr_no_duplicate (21, 22 and 16). One-entry arrays of the small
# configuration give zero-width addresses, which btormc cannot parse, so
# memories are mapped to flops first.
#
#   cover                                one_way  two_ways  one_way_queue2
#   order matched to a committed tick    14       15        12
#   duplicate resolution at its check    16       17        13
#   pending insert wins                  10       11         9
#   pending tick commit wins             12       13        10
#   masked stored candidate              11       12        11
#   masked pending candidate             26       11         9
#   pending slot left uncounted          16       17        12
#   failed check, first replayed issue   18       19        14
#   replayed operation at its write-back 23       25        19
#
# With one way a half and a one-entry queue, a retract or tick commit is
# never next to its own insert in the pipeline unless the two are replayed
# back to back, so the masked pending candidate of one_way needs a replay.
[tasks]
one_way
two_ways
one_way_queue2

[options]
mode cover
one_way: depth 27
two_ways: depth 26
one_way_queue2: depth 20
timeout 900

[engines]
btor btormc

[script]
one_way: read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv
one_way_queue2: read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv -G QUEUE_DEPTH=2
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
