# ============================================================================
# corr_no_duplicate.sby : no duplicate table entry in a bank
# ============================================================================
# No two VALID live entries of one key, group and generation in the bucket
# pair written by an operation and the stash of a bank, checked after every
# write-back. One bank with four buckets a half, one stash entry and a
# one-entry queue, three ticks in flight over four keys. Task one_way has one
# way a half, the smallest size at which two inserts of one key collide, and
# task two_ways has two, which adds a choice of free way. Both have a
# two-level selection tree, so an operation passes six stages from issue to
# write-back and meets four pending slots.
#
# Every key of the harness maps to right bucket 0, and no operation holds the
# bucket pair. The first operation issues in cycle 3. A one-entry queue takes
# a push every other cycle at most, so operations issue every other cycle,
# and task one_way_queue2 has two entries so that they issue back to back.
# Clocked assertions and covers are sampled one cycle late in this flow. A
# duplicate resolution needs two inserts and two tick commits of one key, and
# the first one is checked at step 17 with one entry and at step 14 with two.
# A failed check needs an insert, a retract and a lookup behind them, and the
# replayed lookup writes back at step 21 with one entry and 19 with two (all
# reached by corr_no_duplicate_cover). The bounds of 22 steps hold the first
# duplicate resolution, a pending slot winning, a failed check and the
# replayed write-back. The duplicate check of that write-back falls at step
# 22, one step past the bound, because step 22 alone takes longer than the
# timeout. The bound of 17 steps of one_way_queue2 holds the first duplicate
# resolution and the failed check but not the replay, because step 17 alone
# takes longer than the timeout. The sweeper first issues in cycle 64,
# outside every bound.
#
# Memories are mapped to flops so that a counterexample of abc converts to a
# trace.
[tasks]
one_way
two_ways
one_way_queue2

[options]
mode bmc
one_way: depth 22
two_ways: depth 22
one_way_queue2: depth 17
timeout 3000

[engines]
abc bmc3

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
