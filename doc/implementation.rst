.. ============================================================================
.. implementation.rst : measured results, synthesis, layout and gate level
.. ============================================================================

#######################################
Grassbird-XLM Implementation Results
#######################################

.. sectnum::

Configurations
==============

The block is built in four configurations, selected by the ``CFG`` parameter
of ``gsb_top``. Every configuration keeps the field widths and register
addresses of the full design. The configurations are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Configuration
     - Used by
     - Sizes
   * - ``GSB_CFG_FULL``
     - synthesis, ``top_full``, full-size unit tests
     - 8 ports, 256 rules, 1,024 buckets per half, 16 stash entries per bank,
       32 histograms, 8 probe streams
   * - ``GSB_CFG_SMALL`` (reduced)
     - top-level tests
     - 256 buckets per half, 4 stash entries per bank, 16 rules, 4
       histograms, 4 probe streams, an 8-sample probe checker buffer
   * - ``GSB_CFG_LAYOUT``
     - layouts of the units past about 40,000 cells
     - 2 ports and probe lanes, 2 probe streams, 16 rules, 4 key profiles, 4
       histograms, 256 buckets per half, 2 stash entries and a 4-entry
       operation queue per bank, 4-entry router input FIFOs, 4 pending probe
       frames per port, a 4-sample probe checker buffer, and port crossing
       FIFOs of 8 record, 4 time/control and 16 probe transmit entries
   * - ``GSB_CFG_GATE``
     - gate-level runs
     - 2 ports, probe lanes and probe streams, 2 stash entries per bank,
       shallower bank, sample, time/control and probe transmit queues, 8
       outstanding DMA bursts and 8 staged records per ring, and the table,
       rule and histogram sizes of the reduced configuration

The layout configuration keeps every datapath, counter and pipeline at its
full width and every RAM macro at its full size, so the paths inside a lane, a
histogram pipeline or a FIFO entry are those of the full design. The select
multiplexers in front of the replicated copies are shallower than at full
size, by two 2:1 levels where 8 lanes are cut to 2 or 16 FIFO entries or key
profiles to 4, and by one where 32 probe transmit entries are cut to 16. A
path through one of them is correspondingly shorter.

Every figure was taken on one 8-core machine shared with other builds and
layouts, so wall times are longer than on an idle machine. CPU time is the
user and system time of the target and its children, and memory is the peak
resident size of its largest process. A figure that is not of the present
RTL says so.

Simulation results
==================

The figures below are measured by ``make test``, each in the named test and
run. Each figure was read from its run when the run was recorded, and not
every figure has been read again on the present RTL, although every run in
the table passes in the last ``.ci/run`` (section 4.2).

.. list-table::
   :header-rows: 1
   :widths: 26 16 36 22

   * - Quantity
     - Target
     - Measured
     - Test and run
   * - Replica timestamp error after lock, +/-100 ppm
     - within 1 ns
     - 139.8 ps worst
     - ``time_replica`` runs ``pos100``, ``neg100``, ``mixed``
   * - SOF error against the testbench's own time
     - within 1 ns
     - 0.138 ns worst, latency 0.208 ns
     - ``top_sys``, every run
   * - One-way probe latency through a fixed delay, ports at +100 and
       -100 ppm
     - within 1 ns
     - 0.438 ns worst against the programmed delay (receive start quantized
       to a 320 ps lane), 0.391 ns against the time on the wire
     - ``top_probe``, every run
   * - PRBS bit errors against injected errors in locked words
     - exact
     - exact on every lane, lock lost and regained after bursts
     - ``probe_chk`` run ``first_word``, ``top_probe`` runs ``bit_errors``
       and ``first_word``
   * - Probe loss, duplicate and reorder
     - as the cross-connect model injects
     - exact on every stream
     - ``top_probe`` run ``seq_faults``
   * - Commit write to generation boundary, full load
     - 64 core cycles
     - 35 cycles (register), 32.3 to 35.8 (frames), 36 with a DMA ring full
     - ``top_sys`` runs ``commit`` and ``commit_busy``, ``top_dma`` run
       ``full_commit``
   * - Map commit written while the scanner reads the frozen bank, reduced
       size
     - 64 core cycles (requirements), one scan plus 99 cycles, 2,223
       (specification)
     - 1,620 cycles behind a waiting command swap and 1,891 under a
       half-scan interval timer, so the requirements' target is missed
     - ``top_sys`` runs ``map_commit_queued`` and ``map_commit_interval``
   * - Orders for one key at line rate, 64-byte frames, one port (2,000
       orders), two ports and four ports (64 orders each)
     - nothing lost
     - 2,000, 128 and 256 samples, 0 ingress overruns, record FIFO peak 3
       of 128, at the reduced size and (one and two ports) at full size
     - ``top_sys`` runs ``one_key_rate``, ``one_key_ports`` and
       ``one_key_four``, ``top_full`` runs ``one_key_rate`` and
       ``one_key_ports``
   * - Age limits of 32,704, 32,740 and 32,767 units, orders 1.0 to 1.6 us
       after their ticks
     - one sample per order
     - 18 of 18 samples, 0 unmatched, at both sizes
     - ``top_sys`` and ``top_full`` run ``age_max``
   * - MAX_LENGTH lowered from 9,216 to 1,518 while a 3,356-byte tick
       arrives
     - the tick judged with the limit at its start
     - tick good and its sample given, a later 1,600-byte frame counted
       OVERSIZE, at both sizes
     - ``top_sys`` and ``top_full`` run ``max_length_in_frame``
   * - Eight ports of 64-byte frames at line rate for 14 us, 10 us age limit
     - nothing lost
     - 0 table full, 0 ingress overruns, stash peak 0, bank use 0.31 to 0.33
     - ``top_sys`` run ``worst``
   * - Longest reachable assembler waits at line rate, 64-byte and
       9,216-byte frames
     - nothing lost
     - 0 overruns, 0 cut frames, record FIFO peak 29 of 128
     - ``top_sys`` runs ``ingress_64`` and ``ingress_jumbo``
   * - Full-size table at full rate, 100 us age limit
     - nothing lost, about 30% load
     - 0 table full, stash peak 0, 0.28 to 0.30 operations per cycle per
       bank
     - ``corr_full`` run ``stream``
   * - Lookups into one bank at one per core cycle, results taken as they
       arrive
     - one operation per cycle per bank, no intake stall
     - 256 lookups in 256 cycles, 0 stall cycles, at full and reduced size
     - ``corr_table`` and ``corr_full`` run ``burst``
   * - Lookups into one bank at one per core cycle while the merge serves
       each other bank once
     - no intake stall
     - 48 lookups in 48 cycles, 0 stall cycles, with a four-entry bank queue
     - ``corr_mut_merge_wait`` run ``merge_wait``
   * - Results of one bank held behind a stalled sample output
     - none lost
     - 48 of 48 samples after a 3,000-cycle hold, 48 order verdicts taken
       during the hold
     - ``corr_table`` run ``held``
   * - DMA at one record every two cycles, 1 us memory latency
     - no drop
     - 20,000 written and 0 dropped with one ring and with four. At the top
       level 2,856 of 2,856 written at 0.495 records per cycle, 31 bursts
       outstanding at peak (address and response handshakes of one edge
       counted together)
     - ``dma`` runs ``peak`` and ``peak4``, ``top_dma`` run ``peak``
   * - Smallest ring that the specification gives for the peak rate at 1 us
       memory latency, 512 records
     - no drop
     - 20,000 written, 0 dropped, 32 bursts outstanding at peak
     - ``dma`` run ``peak_ring512``
   * - DMA at one record every two cycles, 2 us memory latency
     - at most 32 bursts outstanding, every drop counted
     - 32 bursts outstanding at the AXI4 ports for 4,400 cycles, never 33.
       1,630 of 2,856 records written in ring order, 1,226 counted in
       DROP_STAGING
     - ``top_dma`` run ``burst_limit``
   * - Histograms recomputed from the DMA records
     - exact
     - 0 differences in bins, count, minimum, maximum, sums and the four
       quantiles
     - ``top_dma`` run ``basic``
   * - C header register addresses against the design, reduced size
     - every header address answers OKAY, every probed word around them the
       specified error
     - 5,606 addresses OKAY, the 1,510 outside the frozen bins read again
       with no change outside the bits that move alone, 2,058 probed words
       (2,046 SLVERR, 12 DECERR) answered as specified to a read and a
       write, in 58,228 core cycles and 48.7 s CPU
     - ``top_sys`` run ``regmap``
   * - Design register map against the C header, reduced size
     - every aligned word of the mapped blocks answers OKAY exactly at a
       header address
     - 16,384 reads in each of the twelve mapped blocks, 5,606 OKAY (the
       header's register count) and SLVERR at every other word, 86 to 140 s
       CPU for each block
     - ``top_sys`` runs ``regmap_a`` to ``regmap_l``

Runs outside continuous integration
===================================

Model checks
------------

``make model`` runs the two Murphi models of the correlator with ``JOBS``
verifier threads. The results of ``make model JOBS=2`` on commit 0cf70d8,
run on two cores of a shared machine, are given below. The pipeline model
peaked at 2.1 GB of memory and reached each of its cover points.

==================  ==============  ============  =========  ============  ===============
Model               States          Rules fired   Time (s)   Limit (s)     Result
==================  ==============  ============  =========  ============  ===============
``corr_protocol``   445,505         1,777,527     5          300           no error found
``corr_pipeline``   11,836,087      17,967,021    142        300           no error found
==================  ==============  ============  =========  ============  ===============

Further seeds and the full-size run
-----------------------------------

The 20 seeds of ``make seeds N=20`` (1000 to 1019) ran on the RTL and
testbench of commit e9d1b64, split into seven streams of ``dv/top/seeds.sh``
with a first seed each, from one build, in 10 min of wall time. ``make
full_long`` ran on commit 920aa9d, whose RTL is the present RTL, with one
compile job. The results are given below.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Target
     - Result
     - Figures
   * - ``make seeds N=20``
     - pass
     - 20 of 20 seeds (1000 to 1019), 7,257 frames and 1,292 samples checked
   * - ``make full_long``
     - pass
     - ``worst_short`` and the long run. 35,712 frames in 120 us of traffic
       (58,124 core cycles, 229 us simulated) on eight ports of 64-byte
       frames with four distinct tick feeds and a 100 us age limit, 14,884
       distinct ticks within one age limit, 35,712 frames, descriptors and
       verdicts, 13,315 samples and histogram requests and 1,024 bins
       checked, 0 table full, 0 ingress overruns, stash peak 0, bank use
       0.319 to 0.325, 0 commits past 64 cycles. 760 s wall and 753 s CPU
       for build and both runs, 2.32 GB at most

Layout configuration
--------------------

``make layout_test`` builds the correlator unit testbench at
``GSB_CFG_LAYOUT``, with a four-entry bank queue and a four-entry sample
FIFO. Its results are given below.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Run
     - Target
     - Measured
   * - ``burst_matched``
     - no hang, every sample once, intake stalls that clear
     - 256 lookups on committed ticks in 260 cycles, 4 stall cycles (one per
       sweep), 256 of 256 samples, every counter as the model
   * - ``burst``
     - no intake stall
     - fails with 4 stall cycles, one per sweep, and every counter as the
       model (a listed known failure)

Continuous integration
======================

Test builds
-----------

The system, probe and DMA testbenches share one build of the reduced design
(``top_small``), which holds one ``gsb_top`` beside the three harnesses.
``+bench=<test>`` enables one harness, a multiplexer in ``tb_top_small``
passes its clocks, resets and inputs to the design, and the design outputs
go to all three. The idle harnesses keep their clocks stopped. The six
classifier tests at the reduced size (``cls_barrier``, ``cls_barrier_queue``,
``cls_profile``, ``cls_random``, ``cls_rate`` and ``cls_verdict``) share the
build ``cls_model`` in the same way, and the five port tests share
``port_env``. A test whose ``files.f`` is the single line
``-f <dir>/files.f`` runs on the build of ``<dir>``.

A run that uses 300 s of CPU time (``TEST_TIMEOUT``), or four times that in
wall-clock time, is stopped and fails. The CPU-time limit does not depend on
the load of the machine, and the cycle watchdog of each testbench stays the
limit its tests are written against.

Every test is built with line and cover-point coverage of ``rtl/``, without
the testbench lines. ``make coverage`` reports the last ``make test`` per
unit against the 90% target. It fails when the whole suite misses the target
or when a counted cover bin is not hit, unless the bin is listed in
``dv/known_failures.txt`` as ``cover/<bin name>`` with a reason.
``make mutants`` runs each mutant first against the run named for it in
``dv/mutants/first_runs.txt``, and against the whole test only if that run
does not kill it.

Last run
--------

The last ``.ci/run`` ran on commit fa717be, from a clean clone with an empty
HOME, on the 8-core machine, with the last unit runs of a stress test beside
it at the start. Lint, elaboration and the proofs run beside the tests. Its
phases are listed below.

==========  ==========  ========  =============================================
Phase       Wall (s)    CPU (s)   Result
==========  ==========  ========  =============================================
lint        99          54        clean
elab        180         135       clean
formal      1,477       1,716     every proof passes
test        1,584       7,496     320 of 320 runs passed
coverage    7           7         every target met (99.3% lines, 98.4%
                                  branches, 141 of 141 bins, 2 excluded)
mutants     1,669       9,498     65 of 65 killed
total       3,262       18,909    pass
==========  ==========  ========  =============================================

After this run the table model of the correlator unit testbench was changed
so that ready retry slots go ahead of the ring head, and ``corr_table`` and
``corr_full`` passed 40 of 40 runs on it. Otherwise only documents changed.

Coverage
--------

``make coverage`` over the 304 runs of the last ``.ci/run`` meets every
target. Its figures are given below.

=========================  ==========  ====================================
Quantity                   Target      Measured
=========================  ==========  ====================================
RTL lines                  90%         99.2%, every unit at least 98.6%
RTL branches               90%         98.3%, every unit at least 95.7%
test-plan cover points     every bin   143 of 143 bins
=========================  ==========  ====================================

No bin is excluded beyond the six header shapes that the parser cannot
produce (``ignore_bins``). The ``late[1]`` and ``late[2]`` bins of
``cg_sweep`` are hit by the ``top_sys`` run ``sweep_hold``.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 73 one-line RTL faults.
``make mutants`` in the last ``.ci/run`` killed all 55 that it held then.
Rows M044 to M060 were also run alone (``dv/mutants/run.sh <id>``), and each
was killed.

Rows M061 to M070 fault the bank pipeline, in which every operation on one
bucket pair issues each cycle. They were run alone with two job slots,
together with the older bank rows M031, M050 and M051, whose lines have moved
since they were drawn. All 13 were killed. The run that killed each row
still in the table is listed below, with the time from the copy to the
verdict. M066 is left out, because the present bank no longer fails by it
(see below).

=====  ================================================  ============================  ========
Row    Fault                                             Killing run                   Time (s)
=====  ================================================  ============================  ========
M061   no insert or tick commit ahead gives a pending    ``corr_table/one_key_mixed``  206
       slot
M064   way filled after the read counted as free         ``corr_table/one_key_mixed``  203
M065   way filled after the read still reclaimed         ``corr_table/refill``         200
M067   write-back in the cycle after the read not taken  ``corr_table/stream``         204
       with the read
M069   BANK_OPS counts replayed operations               ``corr_table/failed_insert``  221
=====  ================================================  ============================  ========

M065, M066 and M069 survived every earlier run of ``corr_table``, and
``corr_full`` and the top-level tests were not run against them. The runs
``refill`` and ``failed_insert`` were added for them (section "Unit runs for
specification figures" of the top-level test plan). The run ``stash_commit``
was added for the stash snapshot taken before the writes of the cycle after
the read (now M082). Under that fault the order commit of the stash case is
issued again every 13 core cycles without end, because it finds a PENDING
candidate each time, and the testbench time does not move in that case. The
20,000,000-cycle watchdog of the other correlator runs cannot fire within the
300 s CPU-time limit (``directed_d`` runs about 13,000 core cycles per
second), so only the tighter watchdog of ``stash_commit`` turns the hang into
a failure.

Once each retract and tick commit ahead masks its own entry at the flag
stage and a pending slot counts only when its tick is written, rows M062,
M063, M068 and M070 lost their lines and were moved to
``dv/mutants/removed.tsv``. M081 and M082 apply the faults of M068 and M070
again on the rewritten lines. Rows M071 to M080 fault the new logic. They
and M081 were run alone with two job slots on a machine shared with other
builds, so each time below includes a build of 370 s to 530 s and the whole
``corr_table`` test where no earlier run was known to kill the row.

=====  ================================================  ============================  ========
Row    Fault                                             Killing run                   Time (s)
=====  ================================================  ============================  ========
M071   stored own entry of an operation ahead not        none                          1,219
       masked
M072   pending own entry of an operation ahead not       none                          1,215
       masked
M073   mask takes the place written one cycle after      ``corr_table/one_tick4``      685
       the insert
M074   left ways masked without a shared bucket          ``corr_table/stream``         551
M075   pending slot counted without its tick written     ``corr_table/failed_insert``  760
M076   pending slot counted where its key does not fit   ``corr_table/alias``          692
M077   pending slot counted only with no stored          ``corr_table/key_random1``    828
       candidate
M078   nearest counted pending slot wins, not the        ``corr_table/key_random2``    792
       earliest
M079   expected tick of a pending winner taken from      none                          1,021
       the nearest write-back
M080   no replayed operation holds its buckets           none                          994
M081   own entry written by the insert ahead ignored     ``corr_table/stream``         416
=====  ================================================  ============================  ========

M071, M072, M079 and M080 passed every run of ``corr_table`` and
``corr_mut_merge_wait``. Each of them only adds replays. The operation that
fails its check is issued again and then decides as serial execution does,
so no sample or counter changes. No run has such a failure often enough to
exceed the intake wait of 20 core cycles, or a second failure among the
replayed operations, which assertion ``a_replay_never_fails`` would stop.
Every run prints the same figures under M072 and M080 as without them. Under
M071 (``directed_d``) and M079 (``directed_d``, ``directed_e`` and
``tag_gap``) only the final ``BANK_OPS`` of every bank is one higher. That is
one more sweep, since the run ran longer after a replay, and the directed
runs do not check these totals. A ``one_key_mixed`` run in which every tick
has a bad FCS stops M071 on ``a_replay_never_fails`` and leaves the intake
waits of the unmutated design at 0 cycles. That run is not in the
list, because its count checks assume good ticks.

M066 (replay issued without the hold rule) was run again. Its former killing
run ``failed_insert`` no longer kills it, because a failed insert no longer
makes a check fail, and it passed every ``corr_table`` run. Its
``corr_mut_merge_wait`` run was not finished. M082 and the older correlator
rows M027, M029, M031, M032, M033, M050, M051, M061, M064, M065, M067 and
M069 have not been run since this change. M027 and M032 were drawn on two
equal lines of the ring that are now one, so both apply the same fault.

Formal proofs
=============

The proofs run by ``make formal`` are listed below, each with one job slot on
the 8-core machine. Times are wall clock with CPU time in parentheses, and
each cover task reaches every cover point. Every proof passes.

.. list-table::
   :header-rows: 1
   :widths: 14 30 12 18 8 9 9

   * - Proof
     - Property
     - Engine
     - Size
     - Depth
     - Proof time
     - Cover time
   * - ``commit_ctrl``
     - a commit never takes a settings slot with items in flight, drain
       floor
     - smtbmc yices, k-induction
     - ``gsb_commit``
     - unbounded
     - 2 s (1 s)
     - 1 s (1 s)
   * - ``control_commit``
     - one commit per COMMIT write answered OKAY, a second one while queued
       answered SLVERR and dropped, no shadow write on the register bus from
       the queueing of a commit to its barrier, map swap carried by the next
       commit after a map register write, no unaligned request reaching a
       unit
     - smtbmc yices, k-induction
     - ``gsb_control`` with its AXI4-Lite slave, commit queue and interrupts
     - unbounded
     - 1 s (1 s)
     - 3 s (3 s)
   * - ``commit_router``
     - a sample is binned and filtered with the maps of its own generation
     - smtbmc bitwuzla
     - reduced router, 2-entry sample FIFO, one probe stream
     - 16
     - 249 s (118 s)
     - 24 s (11 s)
   * - ``corr_no_duplicate``
     - no two VALID live entries of one key, group and generation after a
       write-back
     - abc bmc3 (cover by btormc)
     - one bank, 4 buckets a half, 1 or 2 ways, 1 stash entry, 1-entry
       queue (2 entries in a third task with 1 way), 3 ticks in flight
       over 4 keys
     - 21 (1 way), 22 (2 ways), 16 (two-entry queue)
     - 1,010 s (928 s) for the three tasks in turn, of which the solver
       took 387 s with one way, 486 s with two ways and 72 s with the
       two-entry queue
     - 358 s (279 s)
   * - ``hist_no_lost_increment``
     - no lost histogram increment through forwarding and a bank swap
     - abc pdr
     - 2 banks of 2 words, 2-bit counts
     - unbounded
     - 1,231 s (314 s)
     - 2 s (0 s)

The selection tree of the bank takes the stored slots only. With one way a
half (three slots) it has one level, so an operation passes five stages from
issue to write-back and meets three pending slots. With two ways (five slots)
it has two levels, six stages and four pending slots. All keys of the
harness share right bucket 0. The first operation issues in cycle 3, and a
one-entry queue lets operations issue every other cycle. The third task has
a two-entry queue, so that they issue back to back. Clocked assertions and
covers are sampled one cycle after they occur. The steps at which the cover
run first reaches each point are given below.

=======================================  =======  ========  ===============
Cover point                              1 way    2 ways    2-entry queue
=======================================  =======  ========  ===============
order matched to a committed tick        14       15        12
duplicate resolution at its check        16       17        13
pending insert wins                      10       11        9
pending tick commit wins                 12       13        10
masked stored candidate                  11       12        11
masked pending candidate                 26       11        9
pending slot left uncounted              16       17        12
failed check, first replayed issue       18       19        14
replayed operation at its write-back     23       25        19
=======================================  =======  ========  ===============

A masked candidate is a slot that the mask of a retract or tick commit ahead
removes and that a second copy of the flag stage in the harness, without
masks, finds to be a candidate. An uncounted pending slot is one whose
operation ahead has not written its tick. A failed check needs two inserts of
one key, the tick commit of the later tick, then the tick commit of the
earlier tick, which frees the later one as its copy, and a lookup behind them
whose SOF is past the earlier tick's deadline under a short age limit. The
lookup and the operations behind it are then replayed. With one way and a
one-entry queue, a retract or tick commit is next to its own insert in the
pipeline only when the two are replayed back to back, so the masked pending
candidate comes late in that task.

The bounds hold the first duplicate resolution, the failed check with its
first replayed issue and every other cover point, except the masked pending
candidate with one way and the write-back of a replayed operation in every
task. The duplicate check of that write-back falls one step after the cover
point (steps 24, 26 and 20). Near the bounds each step takes several times
as long as the one before. Step 20 alone took 326 s with one way and
step 21 took 416 s with two ways, against 39 s and 49 s for the step before,
and step 15 took 69 s with the two-entry queue, against 2 s. Step 21 with one way did not
finish in 24 minutes and step 16 with the two-entry queue in 14 minutes, and
step 22 with two ways was not run. The time-out of 3,000 s counts from the
start of the file, so it covers the three tasks in turn.

One way a half is the smallest size at which two inserts of one key collide
and a third tick goes to the stash. Two ways add a choice of free way. The
harness keeps only the low 7 bits of its time count to keep full-width time
adders out of the solver, and an assertion of the harness checks that the
count cannot overflow within the bounds. The age limit of each group and
generation is chosen once during reset, as the deadline rule of the
Interface Specification (section "Times, deadlines and guard") requires. All
ticks are on port 0, and a tag is taken again only with a later SOF, so no
two ticks share port, tag and tick time. Ticks of generation 1 never have an
SOF before a tick of generation 0 (see below). Memories are mapped to flops
before the proof, so that a counterexample converts to a trace.

The proof runs at one and two ways a half, which the simulation assertion
``a_ways_are_four`` of ``gsb_corr_bank`` rejects. That assertion and the
other simulation assertions of the bank are outside the proof.

An unbounded proof of ``corr_no_duplicate`` would need invariants that bound
the age of every stored entry by the sweeper position, because deadlines
compare modulo 2^16 units, and none has been written. The sweeper first
issues in cycle 64, so sweeps are checked only in simulation (``corr_table``,
``corr_full``). The 16 cycles of ``commit_router`` hold reset, a map write,
two commits and one sample through the four-stage pipeline. Longer sequences
of commits and samples are checked only in simulation (``router_commit``,
``router_swap``, ``top_sys`` run ``map_commit``).

The properties of ``corr_no_duplicate`` and ``control_commit`` are also
concurrent assertions of their modules (``a_no_duplicate`` of
``gsb_corr_dup_check``, and the commit bookkeeping assertions at the end of
``gsb_control``), so every simulation of those units checks them.

Generations and SOF order
-------------------------

Without the restriction to generations in SOF order, all three tasks find
the following case. Ticks A (generation 0), B (generation 1) and C
(generation 1) of one key and group are inserted with SOF times C before A
and A not after B, after a commit that set RESTART for generation 1. A and B
commit first and are not copies, because A is older than the first-valid
generation of B. C then commits. Its earliest VALID copy is A, because C is
eligible under the first-valid generation 0 of A, so C survives and A is
freed as a duplicate, which leaves the copies B and C VALID. Serial
execution gives the same result, and the same stimulus fails on the RTL
before the pipeline change, at step 35. It needs a tick of the newer
generation with an SOF before a tick of the older one, which happens only
after a coarse set moves a replica back. The Interface Specification
(section "Candidates, duplicates and generations") allows two VALID copies
in that case, and the harness keeps generations in SOF order.

Synthesis and timing
====================

Method
------

``make synth UNIT=<unit>`` synthesizes one unit at full size with Yosys and
times it with OpenSTA at the ASAP7 slow corner, with the project SDC, ideal
clocks and no wires, so its slack is an estimate. ``make synth UNIT=gsb_top``
synthesizes each unit in its own Yosys run and reuses its netlist while the
unit's sources and the synthesis script are unchanged. The top-level glue
(core reset synchronizer, busy and interrupt ORs) is synthesized with the
units as black boxes, and one OpenSTA run times the assembled hierarchical
netlist, so every path between units is timed. The run also writes
``boundary.txt``, which lists for each unit instance every output bus driven
by logic and every input bus that passes through logic before its first flop,
with the latest arrival, the latest accepted arrival and the worst slack.

The SDC times every path between two clock domains against a maximum delay
of one period of the faster clock, counted on the data path alone, and leaves
hold between domains unchecked. Every ``make synth`` run writes
``crossings.txt`` beside its timing summary, with the crossing endpoints and
worst slack of each pair of clocks and the worst crossing path in full. A
crossing is flagged when it is not launched by a flop, when it reaches a
synchronizer (``gsb_sync``) through logic, or when it is neither a
synchronizer input nor a read of asynchronous FIFO storage. A flagged
crossing, or a design with two clocks and no timed crossing, fails the
target, and for ``gsb_top`` the flagged crossings are also listed in
``boundary.txt``. Only the worst path to each endpoint is classified, so a
second path to an endpoint that already has a worse one is not checked.

The synthesis figures below are of commit 920aa9d, whose RTL is the present
RTL. Each unit was timed alone by ``make synth UNIT=<unit>`` on the netlist
that the whole-design run synthesized.

Units
-----

The synthesis figures of each unit at full size are listed below. The setup
target is 420 ps (20% of the core period) in the core clock and 512 ps in the
port clock. Area is standard-cell area only, because the macro libraries
carry none. The port row is port 0. The other seven ports have their own
netlists, because the port index is folded into constants, and differ from
it by less than 0.5% in cells.

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 12 24 20

   * - Unit
     - Cells
     - Area (um2)
     - Flops
     - RAM macros
     - Worst setup slack (ps)
   * - gsb_port (one of eight)
     - 84,983
     - 13,062
     - 17,894
     - 2 fakeregfile_128x64
     - core +773, port clock +1,299
   * - gsb_time_base
     - 39,704
     - 6,247
     - 9,102
     - none
     - +553
   * - gsb_classifier
     - 830,993
     - 130,175
     - 200,646
     - 10 fakeregfile_128x64
     - +501
   * - gsb_correlator
     - 456,569
     - 70,493
     - 99,614
     - 64 fakeram7_256x256, 48 fakeregfile_128x64
     - +534
   * - gsb_control
     - 2,603
     - 363
     - 380
     - none
     - +763
   * - gsb_sample_router
     - 41,253
     - 6,401
     - 9,067
     - none
     - +481
   * - gsb_hist
     - 83,842
     - 11,583
     - 11,977
     - 266 fakeregfile_128x64
     - +613
   * - gsb_probe_gen
     - 53,425
     - 7,800
     - 8,913
     - none
     - +471
   * - gsb_probe_chk
     - 122,830
     - 17,992
     - 22,791
     - none
     - +520
   * - gsb_dma
     - 25,097
     - 3,922
     - 5,473
     - 8 fakeregfile_128x64
     - +624
   * - gsb_top, assembled
     - 2,336,746
     - 359,513
     - 511,131
     - 64 fakeram7_256x256, 348 fakeregfile_128x64
     - core +534, port clocks +1,240, crossings +1,003

Each port was also timed alone for its clock-domain crossings (``make synth
UNIT=gsb_port`` and ``UNIT=gsb_port_1`` to ``gsb_port_7``). The worst
crossing slack is +1,003 ps in port 0 and +1,006 to +1,196 ps in ports 1 to
7, each from the time/control FIFO storage to a register of the port clock
(the record FIFO storage or the generation register).
Each port has 4,207 crossing endpoints, and none is flagged.

Whole design
------------

The figures of ``make synth UNIT=gsb_top`` are given below against a target
of no negative slack. Every unit netlist was synthesized for this run, the
classifier on commit 686699f, whose classifier RTL is the present one,
because the first Yosys run of it stopped in a heap fault of the tool and
was repeated.

==============================  ===============================================
Quantity                        Measured
==============================  ===============================================
worst setup slack in a unit     +534 ps, in the correlator (bank stash write to
                                the event counters)
worst setup slack between       +716 ps, at ``ptx_ready`` of port 0
units
port clocks                     +1,240 ps
worst crossing slack            +1,003 ps, from the time/control FIFO storage
                                of port 0 to its record FIFO storage, 0
                                crossings flagged
unit buses with logic at the    226 of 289 (ASAP7 flops have no enable pin, so
boundary                        an input that reaches a flop through its
                                enable multiplexer counts as logic)
peak memory                     9.1 GiB in the OpenSTA run, 3.0 GiB in the
                                largest Yosys run (classifier)
run time                        OpenSTA 10 min. Yosys 17 min for the
                                classifier, 12 min for the correlator, 1.5 min
                                for a port and under 3 min for each other unit,
                                one Yosys run at a time
==============================  ===============================================

Every array over 4,096 bits is in macros except the classifier's rule tables
and their shadow copies (163,840 flops), which the architecture places in
flops. The largest other flop arrays are the correlator's bank queues (16
entries of 252 bits, 4,032 bits each), the port's record clock-crossing FIFO
(3,200 bits), the result queue of each correlator bank (12 entries of 176
bits, 2,112 bits) and its replay buffer (7 entries of 252 bits, 1,764 bits). The Interface Specification sizes that queue in its
section on the bank pipeline and result queue.

Gate-level runs
===============

Method
------

``make netlist_test`` synthesizes ASAP7 netlists one unit at a time at
``GSB_CFG_GATE``, checks the reset release from X in Icarus on the whole
netlist and on the units that drive the control outputs, and then runs each
unit netlist in turn inside the RTL top level in Verilator. The units run one
at a time because the whole ``GSB_CFG_GATE`` netlist (653,908 cells) does
not fit a Verilator build in the machine's memory. ``NETLIST_STEPS`` selects
steps, and ``NETLIST_MEM_GB`` caps each unit build and run (16 GB unless
given).

Each build takes the synthesized unit behind a shell in ``dv/gate/shell``
that carries the unit's RTL ports and parameters, and keeps every other unit
in RTL with its assertions on. The port build replaces port 0 only. The
system testbench runs ``basic`` at ``GSB_CFG_GATE`` for the control, time
base, port, classifier, correlator, sample router and histogram netlists. The
probe and DMA testbenches are written for the reduced configuration with
eight ports, so the probe generator, probe checker and DMA are synthesized at
``GSB_CFG_SMALL`` and run the probe run ``latency`` (the probe testbench has
no ``basic``) and the DMA run ``basic``.

A unit passes only if its run prints TEST PASSED and exactly the checked
totals of the same run on RTL: the system scoreboard totals, the per-stream,
per-lane and per-histogram probe counters, or the per-ring DMA counts with
the NumPy recomputation of the histograms. A build defines
``GSB_NETLIST_<UNIT>`` for its unit. The correlator build drops the
sweep-position probes of the system testbench, which read correlator
internals and only place frames and sample cover points.

The system testbench's ``basic`` run follows the configured port count. A
frame meant for an absent port p is sent on port p modulo the port count, the
port register loops cover the present ports only, and the XGMII lanes of
absent ports stay idle and are checked for idle on transmit. Several other
runs of that testbench address registers of ports 2 to 7 or expect four
stash entries, so they run only at the reduced and full sizes (at the layout
configuration, ``port_reset``, ``random_a``, ``ingress_jumbo``,
``sweep_hold``, ``flush`` and ``table_full`` fail for that reason).

Verilator takes the platform's combinational cell models and the project's
own models of the two flops that synthesis uses (``dv/gate/asap7_flops.sv``).
The platform models build each flop from a UDP table, which Verilator
updated before the RTL flops on the same clock edge had sampled it, so the
control netlist answered an AXI4-Lite read one cycle early. The reset check
from X in Icarus keeps all five platform model files.

Results
-------

The rows below come from four invocations of ``make netlist_test``. The
invocation on commit 920aa9d ran the correlator row (``NETLIST_STEPS``) with
one compile job, in 1 h 4 min and 4.5 GB. The invocation on commit 8d4acb9
ran the reset check from X, whose correlator netlist predates the ring's end
of a wait at the stale limit, and the control, sample router and probe
checker rows with two compile jobs, and passed in 1 h 43 min of wall time,
7,921 s of CPU and 7.7 GB at most (the Icarus build of the whole netlist). The invocation on
commit 29ec9b1 ran the time base, port and classifier rows. The DMA,
histogram engine and probe generator rows come from an earlier invocation of
every step with four compile jobs (3 h 38 min, 17,130 s of CPU), and those
three units have changed since only in assertions that synthesis leaves out.

The RTL reference runs are listed below.

====================  ==============  ==========  ==========  ============
Reference run         Configuration   Build (s)   Run (s)     Memory (GB)
====================  ==============  ==========  ==========  ============
system ``basic``      GSB_CFG_GATE    119         11          1.16
probe ``latency``     GSB_CFG_SMALL   218         26          1.6 at most
DMA ``basic``         GSB_CFG_SMALL   672         100         1.2 at most
====================  ==============  ==========  ==========  ============

The system reference checked 471 frames, 443 descriptors, 443 verdicts, 120
samples, 120 histogram requests and 1,024 bins.

The unit rows are listed below, smallest unit first. Each row is one
Verilator build of the top-level testbench with that unit's netlist and
every other unit in RTL, and one run.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 12 14 12 10

   * - Unit
     - Configuration
     - Run
     - Cells
     - Build
     - Run
     - Result
   * - gsb_control
     - ``GSB_CFG_GATE``
     - system ``basic``
     - 2,672
     - 126 s, 1.14 GB
     - 14 s, 0.03 GB
     - pass
   * - gsb_sample_router
     - ``GSB_CFG_GATE``
     - system ``basic``
     - 18,572
     - 168 s, 1.18 GB
     - 12 s, 0.03 GB
     - pass
   * - gsb_time_base
     - ``GSB_CFG_GATE``
     - system ``basic``
     - 22,119
     - 343 s, 1.14 GB
     - 13 s, 0.03 GB
     - pass
   * - gsb_dma
     - ``GSB_CFG_SMALL``
     - DMA ``basic``
     - 25,064
     - 839 s, 1.23 GB
     - 105 s, 0.03 GB
     - pass
   * - gsb_hist
     - ``GSB_CFG_GATE``
     - system ``basic``
     - 29,735
     - 239 s, 0.94 GB
     - 25 s, 0.03 GB
     - pass
   * - gsb_probe_gen
     - ``GSB_CFG_SMALL``
     - probe ``latency``
     - 53,988
     - 436 s, 1.31 GB
     - 84 s, 0.02 GB
     - pass
   * - gsb_port (port 0)
     - ``GSB_CFG_GATE``
     - system ``basic``
     - 70,913
     - 577 s, 1.53 GB
     - 16 s, 0.03 GB
     - pass
   * - gsb_probe_chk
     - ``GSB_CFG_SMALL``
     - probe ``latency``
     - 104,987
     - 1,086 s, 4.51 GB
     - 45 s, 0.02 GB
     - pass
   * - gsb_classifier
     - ``GSB_CFG_GATE``
     - system ``basic``
     - 157,050
     - 1,638 s, 3.08 GB
     - 22 s, 0.03 GB
     - pass
   * - gsb_correlator
     - ``GSB_CFG_GATE``
     - system ``basic``
     - 215,460
     - 3,232 s, 4.27 GB
     - 63 s, 0.03 GB
     - pass

The reset checks from X are listed below. The target is that every control
output is known from the first cycle after release, for at least 100
cycles, with the resets released together and staggered.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Netlist
     - Measured
     - Build and runs
   * - whole ``GSB_CFG_GATE`` netlist
     - all known through 186 core and 151 to 152 port cycles (together) and
       through 297 core and 151 to 288 port cycles (staggered, each port
       counted from its own release)
     - Icarus build 156 s in 7.38 GB, runs 183 s and 264 s in 2.80 GB, under
       the step's own limit (``NETLIST_RESET_MEM_GB``, 14 GB unless given)
   * - control, DMA, time base and port 0 netlists of ``GSB_CFG_GATE`` with
       idle inputs
     - all known through 186 core and 152 port cycles (together) and 192 and
       151 (staggered)
     - build 17 s in 1.40 GB, runs 36 s and 36 s in 0.54 GB

Place and route
===============

Method
------

The whole design (about 2.3 million cells) is past what the OpenROAD flow
handles on one machine, so ``make pnr`` lays it out unit by unit on the stock
OpenROAD flow scripts for ASAP7, from one flow configuration
(``syn/pnr/config.mk``) and the project SDC. A unit of up to about 40,000
cells is laid out at its full configuration, and a larger unit at
``GSB_CFG_LAYOUT``.

Each unit is timed at the slow corner (WC, 0.63 V, 100 C) and the fast
corner (BC, 0.77 V, 25 C) together, with parasitics extracted by OpenRCX.
The ports carry SDC delays of 30% of the period (maximum) and 3% (minimum),
so every output must also hold for 3% of the period after the clock edge,
which the flow meets with hold buffers. The flow repairs hold after global
routing, against estimated parasitics, to a margin of 15 ps
(``HOLD_SLACK_MARGIN``), because the detailed route can take a few
picoseconds back.

The port delays count from the clock's arrival at one of the unit's own
flops of that clock (``-reference_pin``), because the neighbouring blocks
that launch and capture them sit on the same balanced clock tree. Counted
from the clock source instead, the unit's whole clock insertion delay (306 to
423 ps at WC in ``gsb_cls_key``) appears as hold violation on every
registered input. With ideal clocks the two references are the same, so the
figures of ``make synth`` do not change (``gsb_control`` gives the same slack
with either).

A unit passes when every net is routed, the detailed router reports no DRC
violation and no setup or hold slack is negative at either corner.
``syn/pnr/report.py`` reads the flow's reports and fails on a missing report
or section, a line it cannot parse, or a violation. The flow reports the
worst slack over both corners, so the slack columns give that figure and
name the corner that sets it. ``report.py`` also prints the worst crossing
slack, from the path group of the crossing exception (``path delay``) in the
flow's final report, for the units with two clocks. These are ``gsb_port``
and the layouts of its two crossing FIFOs.

Layouts
-------

The layouts run by ``make pnr`` are listed below. The present SDC counts
port delays from the unit's own flop and repairs hold to the 15 ps margin.
A row with another SDC ran on an earlier one that counted port delays from
the clock source, with or without the margin. The run time is the sum of the
flow steps. Cells are placed standard cells without fill, and the area is
that of the core.

.. list-table::
   :header-rows: 1
   :widths: 12 14 5 12 8 7 6 9 5 10 5 6 11

   * - Unit
     - Configuration
     - Cores
     - SDC
     - Cells
     - Core area (um2)
     - Utilization
     - Worst setup slack (ps)
     - Setup TNS (ps)
     - Worst hold slack (ps)
     - Router DRC
     - Run time (min)
     - Result
   * - gsb_control
     - full
     - 2
     - own flop, 15 ps margin
     - 4,670
     - 1,400
     - 36%
     - +806.4 (WC)
     - 0
     - +11.0 (BC)
     - 0
     - 22
     - pass
   * - gsb_probe_gen
     - layout (2 lanes)
     - 4
     - clock source, no margin
     - 19,373
     - 4,826
     - 48%
     - +577.9 (WC)
     - 0
     - +37.1 (BC)
     - 0
     - 125
     - pass
   * - gsb_sample_router
     - layout (4 histograms, 2 probe lanes, 4-entry input FIFOs)
     - 4
     - own flop, 15 ps margin
     - 25,773
     - 7,015
     - 48%
     - +413.1 (WC)
     - 0
     - +10.4 (BC)
     - 0
     - 48
     - pass
   * - gsb_port_rx
     - layout (port sub-module, port clock)
     - 3
     - own flop, 15 ps margin
     - 13,467
     - 4,109
     - 48%
     - +539.6 (WC)
     - 0
     - +5.8 (BC)
     - 0
     - 29
     - pass
   * - gsb_port_tx
     - layout (port sub-module, port clock)
     - 4
     - clock source, no margin
     - 8,617
     - 2,399
     - 49%
     - +669.0 (WC)
     - 0
     - +24.2 (BC)
     - 0
     - 45
     - pass
   * - gsb_time_replica
     - layout (port sub-module, port clock)
     - 4
     - clock source, no margin
     - 15,083
     - 4,600
     - 50%
     - +1,087.6 (WC)
     - 0
     - +16.7 (BC)
     - 0
     - 59
     - pass
   * - gsb_dma
     - full
     - 4
     - clock source, no margin
     - 40,047
     - 14,133
     - 51%
     - +144.4 (WC)
     - 0
     - -2.2 (BC)
     - 0
     - 225
     - fail (hold)
   * - gsb_cls_key
     - layout (classifier sub-module, 4 key profiles)
     - 3
     - own flop, 15 ps margin
     - 29,697
     - 14,788
     - 27%
     - +331.4 (WC)
     - 0
     - +6.3 (BC)
     - 0
     - 64
     - pass
   * - gsb_cls_parse
     - layout (classifier sub-module)
     - 3
     - own flop, 15 ps margin
     - 17,591
     - 14,062
     - 19%
     - +724.5 (WC)
     - 0
     - +7.5 (BC)
     - 0
     - 117
     - pass
   * - gsb_port_regs
     - layout (port sub-module)
     - 3
     - own flop, 15 ps margin
     - 4,389
     - 1,150
     - 51%
     - +734.4 (WC)
     - 0
     - +11.2 (BC)
     - 0
     - 16
     - pass
   * - gsb_pnr_port_ptx_fifo
     - layout (port probe transmit crossing FIFO, 16 entries, both clocks)
     - 3
     - own flop, 15 ps margin
     - 6,665
     - 1,920
     - 47%
     - +782.5 (WC)
     - 0
     - +15.9 (BC)
     - 0
     - 21
     - pass, crossing slack +962.2 (WC)
   * - gsb_pnr_port_rec_fifo
     - layout (port record crossing FIFO, 8 entries, both clocks)
     - 3
     - own flop, 15 ps margin
     - 9,125
     - 2,676
     - 48%
     - +606.9 (WC)
     - 0
     - +8.1 (BC)
     - 0
     - 30
     - pass, crossing slack +1,104.1 (WC)
   * - gsb_port_rx_admit
     - layout (port sub-module, with its RAM FIFO and macro)
     - 2
     - own flop, 15 ps margin
     - 4,077
     - 2,263
     - 48%
     - +760.0 (WC)
     - 0
     - +13.0 (BC)
     - 0
     - 9
     - pass
   * - gsb_corr_ring
     - layout (correlator sub-module, port 0, with its 6 macros)
     - 3
     - own flop, 15 ps margin
     - 12,035
     - 6,884
     - 47%
     - +438.2 (WC)
     - 0
     - +12.7 (BC)
     - 0
     - 50
     - pass
   * - gsb_hist
     - layout (4 histograms, 42 macros), own clock-tree arguments
     - 4
     - own flop, 15 ps margin
     - 43,009 (placed, after repair)
     - 17,709
     - 47%
     - +403.3 (WC, after global routing)
     - 0
     - -311.2 (BC, after global routing and hold repair)
     - not reached
     - 69
     - fail: hold at the statistics RAMs' write data after global routing,
       stopped before detailed routing
   * - gsb_probe_chk
     - layout (2 lanes, 2 streams, 4 pending frames per port, 4 samples)
     - 3
     - own flop, 15 ps margin
     - 41,377
     - 12,147
     - 47%
     - +384.5 (WC)
     - 0
     - +14.6 (BC)
     - 0
     - 54
     - pass
   * - gsb_cls_exit
     - layout (classifier sub-module, with its 10 macros)
     - 3
     - own flop, 15 ps margin
     - 27,194
     - 13,180
     - 48%
     - +431.5 (WC)
     - 0
     - +15.9 (BC)
     - 0
     - 124
     - pass
   * - gsb_corr_regs
     - layout (correlator sub-module)
     - 2
     - own flop, 15 ps margin
     - 23,459
     - 5,942
     - 47%
     - +369.4 (WC)
     - 0
     - +7.5 (BC)
     - 0
     - 71
     - pass
   * - gsb_time_base
     - full
     - 6
     - own flop, 15 ps margin
     - 51,413
     - 14,716
     - 49%
     - +424.9 (WC)
     - 0
     - +11.5 (BC)
     - 0
     - 53
     - pass
   * - gsb_pnr_cls_match
     - layout (classifier rule match, 16 rules), pins on two layer pairs
     - 4
     - own flop, 15 ps margin
     - 28,604
     - 11,219
     - 33%
     - +598.1 (WC)
     - 0
     - +7.7 (BC)
     - 0
     - 93
     - pass
   * - gsb_port_asm
     - layout (port sub-module)
     - 2
     - own flop, 15 ps margin
     - 12,161
     - 5,326
     - 36%
     - +376.9 (WC)
     - 0
     - +12.1 (BC)
     - 0
     - 30
     - pass

Every passing layout is of the present RTL of its unit except that of
``gsb_cls_exit``, whose classifier RTL has had a small logic fix since
(design review C40). The runs were recorded as follows:

* The ``gsb_control`` and ``gsb_sample_router`` layouts ran on commit
  d59a32c, side by side, with two and four cores, in 22 min and 3.6 GB and
  in 48 min and 8.0 GB.
* The ``gsb_port_rx`` layout ran on commit 32afbfe, with three cores, in
  29 min and 4.7 GB.
* The ``gsb_port_tx`` and ``gsb_time_replica`` layouts ran with four cores,
  in 49 and 63 min and 3.3 and 4.8 GB.
* The ``gsb_dma`` layout ran with four cores, in about 3 h 45 min and
  11.8 GB.
* The ``gsb_cls_parse``, ``gsb_port_regs``, ``gsb_pnr_port_ptx_fifo`` and
  ``gsb_pnr_port_rec_fifo`` layouts ran on commit 7bb706d, with three cores,
  in 1 h 59 min, 18 min, 24 min and 32 min and 9.5, 3.9, 2.9 and 3.6 GB.
* The ``gsb_port_rx_admit`` layout ran on commit fe1650e, with two cores, in
  10 min and 2.0 GB.
* The ``gsb_corr_ring`` layout ran on commit 0f35177, with three cores, in
  52 min and 6.1 GB.
* The ``gsb_hist`` layout ran on commit 29ec9b1, with four cores, and was
  stopped after 69 min.
* The ``gsb_corr_regs`` layout ran on commit 29ec9b1, with two cores, in
  1 h 14 min and 6.8 GB.
* The ``gsb_port_asm`` and ``gsb_probe_chk`` layouts ran on commit 284430a,
  side by side, with two and three cores, in 30 and 54 min and 5.1 and
  12.4 GB.
* The ``gsb_time_base`` layout ran on commit 964871f, with five cores up to
  global routing and six in detailed routing. Its detailed routing was stopped
  once for memory and rerun from the saved global route, and then took 36 min
  and 15.9 GB.
* The ``gsb_pnr_cls_match`` layout ran on commit 964871f with the flow
  configuration of commit 655712a, with two cores up to global routing and
  four in detailed routing, which took 56 min and 10.8 GB. Its first run, on
  a die of 2% utilization with its pins on one layer pair, needed more than
  20 GB in detailed routing and was stopped.
* The ``gsb_cls_key`` layout ran on commit f5d1357, whose key stage RTL is
  the present one, with two cores up to global routing and three in detailed
  routing, which took 49 min and 11.7 GB. Its first attempt, with port delays
  counted from the clock source, stopped in clock-tree synthesis at the
  flow's limit of hold buffers, because the clock insertion delay appeared as
  hold violation on every registered input (section 8.1).
* The ``gsb_cls_exit`` layout ran on commit 46d250c, whose classifier RTL
  is the present one, with four cores up to global routing and three cores
  in detailed routing, which was resumed from the saved global route. Detailed
  routing took 1 h 46 min and 10.2 GB.

Detailed routing set the peak memory of the ``gsb_dma``,
``gsb_sample_router``, ``gsb_port_rx``, ``gsb_port_tx`` and
``gsb_time_replica`` layouts.

Failed layouts
--------------

The ``gsb_dma`` layout routes with 0 DRC and meets setup, but after the
flow's hold repair one hold path misses by 2.2 ps at BC. It ran with the
earlier SDC, whose hold repair had no margin. A second attempt with the
present SDC has not been run.

The ``gsb_hist`` layout meets setup after global routing but fails hold at the write-data pins of
its statistics RAMs. The flow configuration gives the unit its own
clock-tree arguments (one cluster per RAM, buffers allowed over the RAM rows,
a buffer every 40 um), because the default tree clocked the statistics RAMs
about 190 ps after the flops that write them. With these arguments
clock-tree synthesis meets hold after repair with 1,667 hold buffers. After
global routing, the leaf nets from the clock buffers to the 84 RAM clock pins
carry up to 405 ps of wire delay (960 ps slew at the write clock of a
statistics RAM), and hold repair against the global-route parasitics
inserted 123 more buffers and left 883 endpoints at the RAM write-data pins
failing. The run was stopped at the start of detailed routing, because the
unit could no longer pass. The probable cause, not confirmed by a run, is
that with obstruction awareness off the clock tree placed its buffers over
the RAMs, and placement legalization moved them off the macros, which
lengthened the leaf nets. An obstruction-aware tree with a buffer beside each
RAM clock pin has not been tried.

The correlator bank (``gsb_corr_bank``) has not been laid out. Its detailed
routing outgrows the machine's memory in the first pass, on 256-word RAM tiles
and on 64-word ones alike, although global routing ends without overflow and
with positive slack. Section 8.4 gives the four attempts with their figures.

Sub-module layouts
------------------

One layout fits the machine up to about 55,000 cells in the flow's
synthesis. The correlator (244,390 cells), the classifier (132,691 cells)
and the port (66,170 cells) are past that even at the layout configuration,
so each is laid out as its sub-modules. Every sub-module takes the unit's
file list, the layout configuration, the flow configuration and the SDC of
the units, with the same port budgets. A sub-module that the unit
instantiates several times with the same parameters is laid out once.
``make pnr UNIT=<unit>`` runs the layouts of one unit one after another. The
unit's own logic between its sub-modules (the "not covered" rows below) gets
no layout and is timed only by ``make synth``.

The sub-modules differ from the units in three ways:

* ``gsb_cls_match`` and the port's crossing FIFOs take their side and entry
  types as type parameters, which the flow's slang frontend cannot set. Each
  is laid out through a top in ``syn/pnr/`` that instantiates it with the
  type that its unit gives it. The frontend also ignores a top parameter that
  the module does not declare, so the cells of each sub-module alone were
  checked against its cells in the netlist of the whole unit (tables below).
* The receive and transmit paths and the time replica of the port run on the
  port clock but name their clock pin ``clk``. The flow configuration sets
  ``GSB_PORT_CLOCK`` for them, and the SDC then creates the 2,560 ps port
  clock on that pin and times every pin against it. The crossing FIFOs carry
  both clocks, and ``GSB_PORT_PINS`` names the pins of their port side.
* A sub-module has far more pins per cell than a unit. Where the default
  utilization (45%) would leave too few pin slots on the die edge (about ten
  per micron), a lower one is set so that the pins take a little over half of
  them. The detailed router needs about half a GB per 1,000 um2 of core, so
  the match stage, whose 8,013 pins would need a die of 2% utilization, places
  its pins on two layer pairs one track apart (about 36 slots per micron) and
  runs at 25%.

The correlator sub-modules are listed below, with their cells in the netlist
of the whole correlator at the layout configuration (``make pnr_synth
UNIT=gsb_correlator``) and alone (``make pnr_synth UNIT=<top>``). The four
banks are copies of one module, and the two rings differ only in the port
index that each compares.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 8 10 8 12

   * - Sub-module (instance)
     - Layout top
     - Cells in the unit
     - Share
     - Cells alone
     - Pins
     - Utilization
   * - ``gsb_corr_bank`` (``g_bank[0..3].u_bank``, each with its pipeline,
       flags, selection tree, stash, operation and result queues and 16 RAM
       tiles)
     - ``gsb_corr_bank``
     - 199,522 (49,833 to 49,943 each)
     - 81.6%
     - 80,488
     - 1,062
     - 50%
   * - ``gsb_corr_regs`` (``u_regs``)
     - ``gsb_corr_regs``
     - 16,813
     - 6.9%
     - 17,001
     - 1,732
     - 40%
   * - ``gsb_corr_ring`` (``g_ring[0..1].u_ring``, with 2 macros each)
     - ``gsb_corr_ring`` (port 0)
     - 15,008 (7,519 and 7,489)
     - 6.1%
     - 7,460
     - 889
     - 45%
   * - not covered: descriptor intake, retirement arbiter, result merge and
       generation tokens of ``gsb_correlator``
     - none
     - 13,047
     - 5.3%
     -
     -
     -

The ring row predates the tick marks, which give each ring a further RAM
macro (6 in the ring of the layout table, 5 before). The cells in the unit
predate the bank's write-back forwarding, pending slots, masks and replay,
which took the bank alone from 50,633 to 82,753 cells (flow synthesis, 16
RAM tiles). Its two layout attempts on 256-word tiles, of the bank before
the masks, both failed:

* The first ran on commit f5ff609 at 45% utilization (124,798 um2 of core,
  most of it the RAM tiles, which are three quarters empty at the layout
  size) with four cores. After global routing the worst slack was +22.1 ps
  of setup at WC and +14.6 ps of hold at BC, on the issue path from the
  bank queue's read pointer through the same-row compare to the RAM
  enables. The detailed router was stopped by the machine's memory limit
  at 24.3 GB, 22 min into its first pass.
* The second ran on commit 4f978fc, with the issue path shortened, at 70%
  utilization (80,250 um2). After clock-tree synthesis the worst setup
  slack was +194.6 ps at WC with no hold violation, but global routing did
  not remove its overflow in 30 extra iterations, nor in a second round
  with the clock nets' wide-wire rule dropped, and was stopped after 55
  min.

The RAM wrapper now places an array of at most 64 words on
``fakeram7_64x256``, which cuts the bank's 16 tiles from 44,688 to 24,898 um2.
The present bank (82,753 cells, 36,090 um2 of design area) was laid out twice
on these tiles:

* The first ran on commit 029f6f1 at 50% utilization (73,075 um2 of core),
  with the tiles placed by the macro placer and four cores. Global routing
  ended with no overflow (1.43 m of wire) at +89.6 ps of setup at WC and
  +15.0 ps of hold at BC, the setup path running from the stash entries
  through the winner's slot to a stash write. The detailed router grew from
  3.2 GB to 10.1 GB by 10% of its first pass, in 3 min, and to 22 GB about
  27 min later without reaching 20%, and was stopped before the machine's
  memory ran out.
* The second ran on commit 32d85fa on a die of 190 by 400 um (76,058 um2),
  with the tiles in two columns on the left and right edges, their pin edges
  facing the logic, and the ports on the top and bottom edges only. After
  clock-tree synthesis the worst setup slack was +214.6 ps at WC, and global
  routing ended with no overflow (1.64 m of wire) at +190.6 ps of setup (WC)
  and +14.9 ps of hold (BC). With six threads the detailed router was killed
  by the machine's memory limit at 24.3 GB after 9 min 48 s. Rerun from the
  saved global route with two threads, it again reached 9.6 GB at 10% of its
  first pass, and was stopped at 19.4 GB.

The router's memory grows with its progress through the first pass, not
with its threads. A layout of the bank in parts has not been tried.

The bank queue is cut to 4 entries and the stash to 2 because with 16 and 4
each bank is 69,911 to 70,308 cells (flow synthesis of the whole correlator,
325,987 cells), past the size of one layout.

The classifier sub-modules are listed below in the same way (``make
pnr_synth UNIT=gsb_classifier``).

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 8 10 8 12

   * - Sub-module (instance)
     - Layout top
     - Cells in the unit
     - Share
     - Cells alone
     - Pins
     - Utilization
   * - ``gsb_cls_parse`` (``u_parse``)
     - ``gsb_cls_parse``
     - 13,043
     - 9.8%
     - 13,147
     - 2,698
     - 16%
   * - ``gsb_cls_match`` (``u_match``)
     - ``gsb_pnr_cls_match``
     - 17,104
     - 12.9%
     - 17,104
     - 8,013
     - 25%
   * - ``gsb_cls_key`` (``u_key``)
     - ``gsb_cls_key``
     - 26,788
     - 20.2%
     - 27,037
     - 2,790
     - 25%
   * - ``gsb_cls_regs`` (``u_regs``)
     - ``gsb_cls_regs``
     - 48,822
     - 36.8%
     - 48,818
     - 6,623
     - 9%
   * - ``gsb_cls_exit`` (``u_exit``, verdict lane and both descriptor queues
       with their 2 macros)
     - ``gsb_cls_exit``
     - 22,085
     - 16.6%
     - 22,585
     - 1,087
     - 45%
   * - not covered: window arbiter, commit barrier and pipeline entry of
       ``gsb_classifier``
     - none
     - 4,849
     - 3.7%
     -
     -
     -

The flow merges the own logic of ``gsb_cls_exit`` (about 500 cells) into the
classifier's top, so it is counted in the last row of the unit and in the
exit's layout alone. The key profiles are cut to 4 because each profile adds
about 2,750 cells of shadow and active registers to ``gsb_cls_regs``, which
is 81,837 cells at 16 profiles.

The port sub-modules are listed below in the same way (``make pnr_synth
UNIT=gsb_port``).

.. list-table::
   :header-rows: 1
   :widths: 30 14 6 12 8 10 8 12

   * - Sub-module (instance)
     - Layout top
     - Clock
     - Cells in the unit
     - Share
     - Cells alone
     - Pins
     - Utilization
   * - ``gsb_port_rx`` (``u_rx``, with realignment, generation marks and FCS
       check)
     - ``gsb_port_rx``
     - port
     - 11,643
     - 17.6%
     - 11,612
     - 497
     - 45%
   * - ``gsb_port_tx`` (``u_tx``, with FCS insertion)
     - ``gsb_port_tx``
     - port
     - 7,037
     - 10.6%
     - 7,088
     - 235
     - 45%
   * - ``gsb_time_replica`` (``u_replica``, with its time counter)
     - ``gsb_time_replica``
     - port
     - 11,949
     - 18.1%
     - 11,882
     - 240
     - 45%
   * - ``gsb_port_rx_admit`` (``u_admit``, with its RAM FIFO and macro)
     - ``gsb_port_rx_admit``
     - core
     - 2,933
     - 4.4%
     - 2,980
     - 430
     - 45%
   * - ``gsb_port_asm`` (``u_asm``)
     - ``gsb_port_asm``
     - core
     - 11,148
     - 16.8%
     - 10,260
     - 1,638
     - 35%
   * - ``gsb_port_regs`` (``u_regs``)
     - ``gsb_port_regs``
     - core
     - 3,372
     - 5.1%
     - 3,277
     - 177
     - 45%
   * - ``gsb_async_fifo`` (``u_rec_fifo``, 8 records)
     - ``gsb_pnr_port_rec_fifo``
     - both
     - 8,599
     - 13.0%
     - 8,553
     - 416
     - 45%
   * - ``gsb_async_fifo`` (``u_ptx_fifo``, 16 probe words)
     - ``gsb_pnr_port_ptx_fifo``
     - both
     - 6,470
     - 9.8%
     - 6,420
     - 153
     - 45%
   * - not covered: 4-entry time/control FIFO, reset and setting
       synchronizers, settle counter and lock status of ``gsb_port``
     - none
     - both
     - 3,019
     - 4.6%
     -
     -
     -

Units without a passing layout
------------------------------

The units below have no passing layout. Their cell counts are those of the
flow's own synthesis, which ``make pnr_synth UNIT=<unit>`` runs alone. A
layout stopped unfinished is not counted as an attempt.

.. list-table::
   :header-rows: 1
   :widths: 16 26 14 44

   * - Unit
     - Configuration
     - Cells
     - Reason
   * - gsb_dma
     - full
     - 28,513
     - Misses hold at BC (section 8.3).
   * - gsb_time_base
     - full
     - 42,142
     - The layout of the present RTL has not been run. A layout of an
       earlier RTL, before the CAP_U and negative wall time fixes, was
       stopped in its second detailed-routing pass at 14.2 GB to keep memory
       for the test runs beside it. It had 48,441 placed cells on 7,139 um2
       (49%), met hold after clock-tree synthesis with 14 hold buffers, and
       had +449.8 ps setup slack at WC after global routing.
   * - gsb_hist
     - layout (4 histograms, 42 macros)
     - 36,287
     - Misses hold at the write-data pins of its RAMs (section 8.3).
   * - gsb_port
     - layout, as 8 sub-modules
     - 66,170
     - Every sub-module passes (``gsb_port_rx``, ``gsb_port_tx``,
       ``gsb_time_replica``, ``gsb_port_regs``, ``gsb_port_rx_admit``,
       ``gsb_port_asm`` and the two crossing FIFOs), and the port's own
       logic between them gets no layout. At full size the unit is 90,474
       cells, 43,217 of them in its three clock-crossing FIFOs.
   * - gsb_correlator
     - layout, as 3 sub-modules
     - 244,390
     - ``gsb_corr_ring`` and ``gsb_corr_regs`` pass. Every layout attempt
       of the bank failed, in detailed routing for memory or in global
       routing for congestion (section 8.4). The flow's synthesis
       passes, with 1,936 bits in each bank's result queue as the largest
       inferred memory.
   * - gsb_classifier
     - layout, as 5 sub-modules
     - 132,691
     - ``gsb_cls_parse`` and ``gsb_cls_exit`` pass, and ``gsb_cls_key``
       stopped in clock-tree synthesis (section 8.3). The match stage and
       rule registers have not been laid out, for lack of machine time.
