# ============================================================================
# corr_no_duplicate.sby : no duplicate table entry in a bank
# ============================================================================
# No two VALID live entries of one key, group and generation in the bucket
# pair written by an operation and the stash of a bank, checked after every
# write-back. One bank with four buckets a half, one stash entry and a
# one-entry queue, three ticks in flight over four keys. Task one_way has one
# way a half, the smallest size at which two inserts of one key collide.
# Task two_ways has two, which adds a second level to the selection tree and
# a choice of free way.
#
# Every key of the harness maps to right bucket 0. An insert, tick commit or
# retract holds the bucket pair up to its write-back, five cycles with one way
# and six with two, and a lookup or order commit holds nothing, its
# write-back forwarded. The first operation issues in cycle 3.
# Clocked assertions and covers are sampled one cycle late in this flow. A
# duplicate resolution needs two inserts and two tick commits of one key, so
# the first one is checked at step 25 with one way and step 29 with two (both
# reached by corr_no_duplicate_cover), and the bounds of 27 and 31 hold it
# and run every operation before it through the whole pipeline. The sweeper
# first issues in cycle 64, outside both bounds. A one-entry queue takes a
# push every other cycle at most, so task one_way_queue2 has two entries and
# lets lookups and order commits issue in consecutive cycles.
[tasks]
one_way
two_ways
one_way_queue2

[options]
mode bmc
one_way: depth 27
one_way_queue2: depth 27
two_ways: depth 31
timeout 900

[engines]
abc bmc3

[script]
one_way: read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv
one_way_queue2: read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv -G QUEUE_DEPTH=2
two_ways: read_slang -D FORMAL -D SYNTHESIS gsb_pkg.sv gsb_fifo.sv gsb_sram_1rw.sv gsb_corr_pkg.sv gsb_corr_min_tree.sv gsb_corr_stash.sv gsb_corr_flags.sv gsb_corr_decide.sv gsb_corr_dup_check.sv gsb_corr_bank.sv gsb_corr_dup_fv.sv --top gsb_corr_dup_fv -G WAYS=2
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
