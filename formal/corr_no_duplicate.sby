# ============================================================================
# corr_no_duplicate.sby : no duplicate table entry in a bank
# ============================================================================
# No two VALID live entries of one key, group and generation in the bucket
# pair written by an operation and the stash of a bank, checked after every
# write-back. One bank with four buckets a half, one stash entry and a
# one-entry queue, three ticks in flight over four keys. Task one_way has one
# way a half, the smallest size at which two inserts of one key collide, and
# task two_ways has two, which adds a choice of free way. The selection tree
# takes the stored slots only, so one_way has one level, five stages from
# issue to write-back and three pending slots, and two_ways has two levels,
# six stages and four pending slots.
#
# Every key of the harness maps to right bucket 0, and the first operation
# issues in cycle 3. A one-entry queue takes a push every other cycle at most,
# so operations issue every other cycle, and task one_way_queue2 has two
# entries so that they issue back to back. Clocked assertions and covers are
# sampled one cycle late in this flow. A failed check needs two inserts of one
# key, the tick commit of the later tick, the tick commit of the earlier one,
# which frees the later as its copy, and a lookup behind them that finds the
# earlier tick past its deadline. The steps at which corr_no_duplicate_cover
# first reaches each point are listed there.
#
# The bounds hold the first duplicate resolution, every pending-slot and
# mask cover but the masked pending slot of one_way, and the failed check with
# its first replayed issue (steps 18, 19 and 14). They do not hold the
# write-back of a replayed operation (steps 23, 25 and 19) or its duplicate
# check one step later. Near the bounds each step takes several times as
# long as the one before. Step 21 of one_way did not finish in 24 minutes
# and step 16 of one_way_queue2 in 14 minutes, and step 22 of two_ways was
# not run. The timeout counts from the start of the file, so it covers the
# three tasks in turn. The sweeper first issues in cycle 64, outside every
# bound.
#
# Memories are mapped to flops so that a counterexample of abc converts to a
# trace.
[tasks]
one_way
two_ways
one_way_queue2

[options]
mode bmc
one_way: depth 21
two_ways: depth 22
one_way_queue2: depth 16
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
