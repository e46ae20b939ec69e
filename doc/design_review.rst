.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

##############################
Grassbird-XLM Design Review
##############################

.. sectnum::

Method
======

The architecture was reviewed before design work by reviewers who had no part
in it and who worked concrete cases through it: operations meeting on one
state, full queues, and errors and resets in mid-operation. A second reading
of the plan against the requirements added six cases. Each finding below
gives the failing case, its severity, the fix or the reason for none, and
the test or run that covers it. A test named here is in ``make test`` unless
stated otherwise, and every case except R8 has one.

First review
============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A port reset while a long tick's window has been delivered but its end
       record is still in the flushed FIFO leaves a PENDING entry and a ring
       entry without a verdict, and orders waiting on it block.
     - serious
     - A flush token behind the port's last delivered verdict retracts every
       outstanding frame of the port in order. Stale PENDING entries are
       freed as a counted error.
     - Unit tests ``port_reset`` (run ``flush_token``), ``cls_verdict`` and
       ``corr_table`` (flush with orders waiting). Top-level ``top_sys`` run
       ``flush``.
   * - 2
     - A port in reset when a commit is accepted misses T_c, so the barrier
       hangs or the port tags later frames with an old generation.
     - serious
     - The port counts as arrived while in reset and until it has its SYNC,
       and after reset accepts no SOF until it has the core's generation,
       epoch and time and no barrier is pending. The first design counted
       the port only while in reset (row C22).
     - Unit tests ``port_reset`` (run ``reset_around_commit``), ``cls_barrier``
       and ``time_base`` (SYNC held while a barrier is pending). Top-level
       ``top_sys`` runs ``commit_reset`` and ``release_commit``.
   * - 3
     - A core reset alone with entries in a port FIFO resets only the read
       pointer, so stale windows and verdicts replay.
     - serious
     - Each asynchronous FIFO resets as a whole when either side resets, and
       neither side accepts a transfer until both have left reset.
     - Unit tests ``prim_async_fifo`` (each side reset alone) and
       ``port_reset`` (run ``core_reset``). Top-level ``top_sys`` run
       ``core_reset``.
   * - 4
     - An order records one tick at lookup, and that copy is then freed as a
       duplicate or retracted while another copy remains, so the committed
       pair gives no sample.
     - serious
     - The order commit searches the bucket pair and stash again and takes
       the earliest candidate.
     - Unit test ``corr_table`` (feed copies, bad FCS on the recorded copy,
       order between two copies).
   * - 5
     - Keep-latest duplicate replacement frees a tick an order already
       matched and drops its matched flag, so first-match emits twice.
     - serious
     - The earliest SOF survives and takes the OR of both matched flags.
     - Unit test ``corr_table`` (survivor takes both matched flags, feed
       copies under first-match).
   * - 6
     - A shadow rule written between a commit's acceptance and the
       classifier's copy enters a generation it was never committed to.
     - serious
     - Shadow writes are held from the queueing of the commit until the
       classifier's copy.
     - Unit test ``ctrl_commit`` and proof ``commit_ctrl`` (shadow writes held
       until the barrier). Top-level ``top_sys`` run ``commit``.
   * - 7
     - Draining waited on table entries and DMA staging, so a commit could
       wait for an age limit or for ever behind a full ring.
     - serious
     - Deadlines are fixed at insert and DMA thresholds applied at entry, so
       neither holds settings. Four settings slots by generation.
     - Unit test ``ctrl_commit`` (three commits back to back, each within 64
       cycles). Top-level ``top_sys`` runs ``commit``, ``commit_busy`` and
       ``commit_b2b`` (two and three commits back to back under full load),
       and ``top_dma`` run ``full_commit`` (a commit while ring 0 is full,
       with exact DROP_FULL counts).
   * - 8
     - A sweeper alone reclaims too slowly, so the table fills and ticks are
       rejected at the worst case.
     - serious
     - Every operation frees reclaimable ways in its own write-back, and
       inserts treat them as empty.
     - Unit tests ``corr_table`` and ``corr_full`` (run ``stream``, 100 us age
       limit, table full and stash peak zero). Top-level ``top_sys`` run
       ``worst`` (about 10 us age limit, reduced table).
   * - 9
     - Separate start and end entries exceed the push rate for frames of 65
       to 123 bytes, so the frame-record FIFO overflows.
     - serious
     - End fields ride on the last data word, giving ceil(L/8) + 1 entries.
     - Unit test ``port_rx`` (runs ``push_rate_65_123`` and ``linerate``).
   * - 10
     - The PRBS lane saw only the words after the window, so short probes
       were never checked.
     - serious
     - Every word of a probe-EtherType frame goes to the lane.
     - Unit test ``probe_chk`` (run ``first_word``). Top-level ``top_probe``
       run ``first_word``.
   * - 11
     - All-match never set the matched flag, so every all-match tick was
       later counted as an unmatched expiry.
     - serious
     - Every order commit that emits a sample sets matched.
     - Unit test ``corr_table`` (all-match with expiry counting).
   * - 12
     - The first-match winner was decided by verdict order while a model
       would pick the earliest order.
     - minor
     - "First" is defined as the first order commit to reach the table, with
       an order-free interval.
     - Unit test ``corr_table`` (first-match with orders of different
       lengths).
   * - 13
     - The table load figure was understated.
     - minor
     - Figure corrected. The worst-case test reports measured bank
       utilization.
     - Unit test ``corr_full`` (run ``stream`` reports operations per bank).
   * - 14
     - The DMA peak rate fills the 128-bit write channel with no headroom.
     - minor
     - Stated as the peak rate, with drops counted.
     - Unit test ``dma`` (runs ``peak``, ``peak4`` and ``peak_slow``, which
       report records written and dropped). Top-level ``top_dma`` runs
       ``peak`` and ``overload``.

Second review
=============

The cases of the second reading are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A commit in mid-interval changes a histogram map, so one bank holds
       bins of two maps and its quantiles are read with the wrong one.
     - serious
     - A commit that changes a router or histogram map swaps banks at its
       generation boundary. Older generations finish in the old bank.
     - Unit tests ``router_swap``, ``router_commit``, ``router_hist`` and
       ``hist_engine``. Top-level ``top_sys`` run ``map_commit``.
   * - S2
     - Stored ticks hold no generation, so a group reassigned to another
       venue matches the old venue's ticks.
     - serious
     - Entries keep the tick's generation. A group's RESTART bit sets its
       first-valid generation, and older ticks are excluded.
     - Unit test ``corr_table`` (RESTART case). Top-level ``top_sys`` run
       ``review``.
   * - S3
     - An order waits for one pending tick only, and when that copy is
       retracted a second pending copy is missed.
     - serious
     - After each resolved wait the order searches again and waits for the
       next pending candidate.
     - Unit test ``corr_table`` (second pending copy). Top-level ``top_sys``
       runs ``review`` and ``flush``.
   * - S4
     - A time step makes live ticks look expired or future, and keeps stale
       ones in the table.
     - serious
     - All internal times use the unstepped time U. Only reported times use
       wall time.
     - Unit tests ``time_base``, ``time_replica`` and ``corr_table`` (time
       step). Top-level ``top_sys`` run ``step``.
   * - S5
     - A backward step just after a commit delays T_c and stalls shadow
       writes for the size of the step.
     - serious
     - T_c is defined in U, which is never stepped.
     - Unit test ``time_base`` (commit time in U across a step). Top-level
       ``top_sys`` run ``step`` (backward step just after T_c).
   * - S6
     - An expired tick held for the guard swallows a fresh tick with the same
       key as its duplicate.
     - serious
     - A duplicate partner must not have expired at the new tick's SOF.
     - Unit test ``corr_table`` (expired partner held for the guard).
       Top-level ``top_sys`` run ``review``.

Code review
===========

Reviews of the landed RTL and tests found the cases below. C1 to C6 came
from the first code review, C7 to C13 from later code reviews of the units
and testbenches, C14 to C16 from the closing review, C17 from a later
reading of the port reset path, C18 and C19 from a review of the
correlator against its registers and retirement rules, C20 from a run of
the port benches with the classifier's ready timing of the specification,
C21 from a review of how a retract finds its entry after port resets,
C22 from a unit run of the port and time base with a commit right after a
port release, C23 from a check of the house rule of assertions at the
end of each module, C24 from a reading of ring retirement after a tag
restart, C25 to C27 from a review of the time base under short core
resets and of its capture count, C28 from a reading of the counts that
a port reset finds still waiting, C29 and C30 from top-level runs
written from the time format and PPS rules of the time base registers, and
C31 to C33 from a review of the probe checker against the probes chapter
and its registers, C34 from a reading of ring retirement after a coarse
set of a port replica, C35 from an analysis of waits between rings
after such a set, C36 from a review of the sample router and the
histogram engine against their chapters, C37 from a second review of the
probe generator and checker, C38 to C42 from reviews of the port, the
classifier, the commit logic and the record DMA against their chapters, and
C43 to C48 from top-level runs written from the interface specification. Each
fix of C1 to C3, C5, C6, C17 to C22 and C24 to C48 has a test that failed on
the earlier design. C4 needed no fix, and for
C7 to C16 and C23 the test or run named covers the case in the present
design. The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - Two commits accepted a few cycles apart reach a port after the first
       commit time, because a port held one pending commit. Frames are tagged
       one or two generations late.
     - serious
     - Each port holds four pending commit times, one per settings slot, and
       tags a frame with the newest generation whose commit time is not
       after its SOF.
     - Unit test ``port_commit``. Top-level ``top_sys`` run ``commit_b2b``.
   * - C2
     - The record FIFO can fill in mid-frame while the assembler waits on a
       classifier barrier or a verdict lane, and the loss is not counted.
     - serious
     - Every wait is bounded and stated in the specification, the buffering
       is sized from the bound, a frame that cannot be admitted whole is
       dropped at its start, and a frame cut by a full FIFO is counted.
     - Unit tests ``port_overrun``, ``cls_rate``, ``cls_barrier``.
   * - C3
     - The record FIFO is 128 entries of 201 bits in flops per port, over the
       limit above which arrays must be RAM macros.
     - serious
     - A 16-entry clock-crossing FIFO feeds a 128-entry 1R1W RAM FIFO of
       111-bit entries on the core side.
     - Unit tests ``prim_ram_fifo`` and the ``port_*`` tests. Synthesis
       of ``gsb_port`` (``make synth``) shows two RAM macros per port.
   * - C4
     - The copy check reads the first-valid generation of the stored tick's
       settings slot, which four commits could overwrite.
     - minor
     - No fault. The earlier copy is still in flight, so its slot cannot be
       reused. An assertion checks that no commit is accepted into a busy
       slot.
     - Unit test ``corr_table`` (run ``directed_e``, commits between copies).
   * - C5
     - Asynchronous FIFO assertions fire at time 0 on random initial state,
       so the top-level runs gated them off.
     - minor
     - Each assertion is disabled by its own domain's reset as seen at that
       point, and the gating is removed.
     - Unit test ``prim_async_fifo`` (runs with reset low from time 0).
       Every top-level run.
   * - C6
     - Three correlator faults (wrong port on a lookup result, wrong stash
       index on the second write-back, missing high-word latch) pass every
       test.
     - minor
     - New directed cases.
     - Unit test ``corr_table`` (run ``directed_e``).
   * - C7
     - An order waiting for a PENDING tick, a full ring or a full bank queue
       held the correlator's verdict input, so the verdict lane of every port
       stopped behind one port and the assembler's wait for verdict room had
       no bound.
     - serious
     - Verdicts and flush tokens go into a queue of eight per port and are
       applied to the ring in order. The correlator holds the verdict lane
       only during the flush walk after a port reset, for at most 129 core
       cycles.
     - Unit test ``corr_table`` (runs ``directed_d`` and ``directed_e``,
       flush of a waiting order and wait record per port, and run
       ``reset``). Top-level ``top_sys`` runs ``flush``, ``port_reset`` and
       ``worst``.
   * - C8
     - ``rst_core_n`` drove the asynchronous resets of the core directly, so
       its release was not synchronous to ``clk_core`` and flops could leave
       reset in different cycles.
     - serious
     - The core reset is released through a two-stage reset synchronizer.
       Its output is ANDed with the raw reset, so assertion is still
       immediate.
     - Top-level ``top_sys`` run ``core_reset`` (ID read in the first core
       cycle after the reset) and ``top_dma`` run ``core_reset``. The
       top-level assertions on quiet outputs in reset run in every top-level
       run.
   * - C9
     - The outcome of an AXI4-Lite access accepted before a core reset and
       not yet answered was not specified.
     - minor
     - The access is abandoned without a response. The host must reset its
       AXI4-Lite master with the core or have no access outstanding.
     - Unit test ``dma`` (runs ``reset_access_1`` and ``reset_access_2``,
       register read held across a core reset in traffic). Top-level
       assertions ``a_lite_write_answered`` and ``a_lite_read_answered`` in
       every top-level run.
   * - C10
     - The classifier's two descriptor queues were flop arrays over the
       4,096-bit limit above which arrays must be RAM macros.
     - serious
     - Each queue keeps its entries in a 1R1W RAM behind a three-entry
       output stage, which adds no latency while the consumer keeps up.
     - Unit test ``cls_desc_queue`` (runs ``balanced``, ``filling``,
       ``draining`` and ``sparse``). Unit test ``cls_random`` (run
       ``backpressure``).
   * - C11
     - The order in which several ready retry slots of a port are issued
       again was not specified, so the reference model and the RTL could
       pick different orders.
     - minor
     - Ready retry slots are issued in the order in which they were taken,
       ahead of the ring head, from a slot order matrix.
     - Unit test ``corr_table`` (runs ``random1``, ``random2`` and
       ``stream``).
   * - C12
     - The testbench cross-connect forwarded each frame only after it had
       ended, so the modeled delay was not SOF to SOF. It could also place a
       start in a word holding a terminate, which the port discards, and
       passed a cut frame on without an error block.
     - serious
     - The cross-connect cuts through at the programmed SOF-to-SOF delay,
       never starts a frame beside a terminate, and ends a cut frame with an
       error character.
     - Top-level ``top_probe`` runs ``latency``, ``mixed``, ``bit_errors``
       and ``port_reset``.
   * - C13
     - A write response from before a core reset that arrives after the host
       has enabled its ring again is taken as the response of a new burst.
     - minor
     - No RTL fix. The specification requires the AXI interconnect and
       memory to be reset with the core, and a response that finds no burst
       outstanding is counted in STRAY_RESPONSES. The case remains a known
       issue.
     - Unit test ``dma`` (run ``reset``). Top-level ``top_dma`` run
       ``core_reset``, with the memory model reset with the core.
   * - C14
     - A marker held until the end of a frame longer than its header window
       passed every test (mutant M020), because no test timed the marker.
     - minor
     - No RTL change. The marker run now checks that every marker leaves at
       most 25 core cycles (one window, the cycle in which it is taken and one
       cycle of crossing) later than the fastest marker of the run.
     - Unit test ``port_rx`` (run ``marker``).
   * - C15
     - The top level carried no assertions, so a fault on the AXI4 or
       AXI4-Lite ports was seen only by the testbench's memory and host
       models.
     - minor
     - Assertions at the end of ``gsb_top`` check that AW and W hold valid
       and payload until ready, that no data beat leads its address, that
       ``wlast`` marks exactly the last beat, that at most 32 bursts are
       outstanding, that no AXI4-Lite response comes without an accepted
       request, and that the bus outputs and ``irq`` are quiet while the core
       is in reset.
     - Every run of ``top_sys``, ``top_probe``, ``top_dma`` and ``top_full``.
       Each assertion fired on a planted fault.
   * - C16
     - A commit time that falls inside a long probe-EtherType frame holds the
       port's marker until the frame ends, up to 1,152 port cycles for 9,216
       bytes, because every data word of a probe frame takes the record push
       slot. The one-window marker skew in the barrier wait does not hold,
       and ports at full rate can overrun their record FIFOs while their new
       windows wait at the barrier.
     - serious
     - A marker due past the window of a probe frame is carried on the data
       entry of that cycle, as a flag and the generation in fields that data
       entries do not use. Record admission keeps it on a cut END, or turns
       it into a MARKER entry when the word is discarded, and the assembler
       emits it in the cycle it passes the word on. Probe words keep one
       entry per port cycle and no extra entry is pushed. The record FIFO
       entry grows from 105 to 111 bits, within its two RAM tiles. An
       assertion in the receiver bounds every marker wait to one window and
       the START pipeline.
     - Unit test ``port_rx``. Run ``marker_probe`` failed on the earlier
       design with markers up to 2,392 ns after T_c against 27.6 ns from an
       idle port. Run ``marker_probe_cut`` carries markers on frames that the
       assembler drops, on the word that a cut replaces and on discarded
       words.
   * - C17
     - A port reset that lands while a complete header window is held back by
       classifier arbitration or credit hangs the port. The assembler kept
       the window for delivery and sent its flush token only once no window
       was waiting, while the classifier takes no window of the port from the
       reset until the token has left. The port and any later barrier wait
       forever.
     - serious
     - The assembler drops every window not taken when the reset begins, as
       the reset rules require, and discards the verdicts of their frames
       before the flush token. Those verdicts lie behind every verdict of a
       delivered window, so they are the ones left when no delivered window
       lacks a verdict.
     - Unit test ``port_reset`` (run ``reset_ready_window``), which failed on
       the earlier design with no flush token 2,000 core cycles after the
       reset.
   * - C18
     - A port carries 128 or more frames that never reach the correlator
       (ignored or probe frames) between a retired tick and a long tick, and
       an order of another port finds the long tick PENDING. The rings judged
       retirement from the port's last retired tag modulo 256, so the PENDING
       tick read as retired. The order issued its commit at once and then
       reissued it from a retry slot every few cycles until the tick's
       verdict came, taking bank cycles from every other operation.
     - serious
     - A tick has retired when its port's ring is empty or its tag lies
       outside the span from the last retired tag to the newest pushed one.
       A frame pushed into a ring that is left empty sets the last retired
       tag to the one before its own, which also covers the tag restart
       after a port reset. Row C24 later replaced the tags with SOF times.
     - Unit test ``corr_table`` (run ``tag_gap``), which timed out on the
       earlier design because the banks never went quiet.
   * - C19
     - Software reads SAMPLES_LO, then CYCLES_LO or a BANK_OPS_LO, then
       SAMPLES_HI. The correlator kept one high-word latch for all its 64-bit
       counters, so SAMPLES_HI returned the high word of the other counter.
     - minor
     - Each 64-bit counter has its own high-word latch, loaded by a read of
       its LO word.
     - Unit test ``corr_table`` (run ``directed_e``, counter high word case),
       which failed on the earlier design.
   * - C20
     - A window lane stall longer than the record FIFO covers cuts a frame
       whose START is still in the FIFO. When the stall ends, that START can
       reach the head while both window buffers are taken and 8 or fewer
       entries are free, and the assembler drops it. The frame counts as cut
       and as an overrun, and its window and bad verdict are never delivered.
     - serious
     - The START of a cut frame is kept from the assembler's drop and waits
       for a window buffer. No START is admitted behind it until it has left
       the record FIFO, so counts of STARTs written and read identify it. A
       cut of a frame whose START the assembler has already dropped is not
       counted, so that frame counts only as the overrun.
     - Unit test ``port_overrun`` (run ``marker_stall``), which failed on the
       earlier design with tags 8 to 11 counted as 4 overruns, tag 8 also
       counted in INGRESS_TRUNCATED, and no verdict with the truncated flag.
   * - C21
     - Port 5 is reset, and its first order waits at the ring head on a long
       tick of port 0. A tick of port 5 with key K is cut by a second reset,
       so its retract stays behind the order while the next tick of port 5
       with key K takes the same tag after the tag restart. Both entries are
       PENDING, and the retract freed the one in the lower slot, which was
       the new tick's. The new tick's commit then validated the cut tick's
       entry, and a later order sampled it 600 ns off.
     - serious
     - A tick commit or retract matches its own entry on the stored tick time
       as well as key, group, port and tag. Two PENDING entries of one port
       always differ in SOF time, and a PENDING entry goes stale long before
       the 31-bit time wraps. The compare runs beside the key compare in the
       flag stage, so the bank pipeline keeps its depth.
     - Unit test ``corr_table`` (run ``tag_reuse``), which failed on the
       earlier design with a latency of 3,600 ns instead of 3,000 ns.
   * - C22
     - A commit accepted after a port's reset ends but before the core sends
       the port its SYNC is not announced to the port, yet its barrier waits
       for the port's marker because the port is no longer in reset. The SYNC
       is held while the barrier is pending, so the barrier, the SYNC, the
       shadow-write hold and every later commit wait for ever. A commit in
       the first core cycle after the release, or one accepted while an
       earlier barrier holds the SYNC back, hits it.
     - serious
     - The time base exports each port's SYNC-needed flag, and the classifier
       counts a port in reset or without its SYNC as arrived. The flag is
       used in the commit cycle without a register stage, because a SYNC is
       never loaded in a commit cycle or the three after it.
     - Unit test ``port_sys`` (run ``release_commit``), which hung on the
       earlier design, and top-level ``top_sys`` run ``release_commit``.
   * - C23
     - The histogram map, the square of the statistics path and the DMA
       record format carried no assertions, so a fault in them was seen only
       when the testbench compared bins, sums or records.
     - minor
     - Assertions at the end of each module, under the guard of their units:
       ``a_bin_log_linear`` and ``a_bin_linear`` compare the bin with the map
       definition applied to the input three cycles earlier, ``a_square``
       compares the square with the input four cycles earlier, and
       ``a_record_latency``, ``a_record_fields`` and ``a_record_wall_time``
       compare the record valid, its fields and its wall time with the
       request four cycles earlier. Synthesis does not see them.
     - Unit tests ``hist_engine``, ``hist_engine_full`` and ``dma``. Each
       assertion fired on a planted fault.
   * - C24
     - Port 5 is reset twice, and its first order waits at the ring head on
       a long tick of port 0, so a tick of port 5 cut by the second reset
       stays in the ring behind it. The next tick of port 5 takes the cut
       tick's tag after the tag restart, and an order of port 6 finds it
       PENDING. Once the cut tick retired, the tag span read the new tick
       as retired, so the order issued its commit at once and reissued it
       from a retry slot about every 11 core cycles until the tick's
       verdict. The sample was right, but each reissue took a bank cycle
       and counted in WAITS.
     - serious
     - A wait names its tick by port and stored tick time, and each ring
       keeps the SOF time of the last frame it retired in place of its tags.
       A tick has retired when its port's ring is empty or its time is not
       after that one. A frame pushed into a ring that is left empty sets
       the time to one unit before its own, and the time otherwise never
       moves back. The compare stays in the registered stage ahead of the
       retry slots and the ring head, where one 31-bit subtract replaces
       two 8-bit subtracts and a compare. The wait record grows from 12 to
       35 bits within its RAM tile.
     - Unit test ``corr_table`` (run ``tag_restart``), which failed on the
       earlier design with WAITS at 43 instead of 2 and 41 order commits
       more than the model in the tick's bank during the 950 ns wait. Runs
       ``tag_gap`` and ``tag_reuse`` cover the cases of C18 and C21.
   * - C25
     - A core reset that spans two clock edges, the shortest that the reset
       synchronizer releases, leaves the last stage of the unreset wall-time
       pipeline (U, epoch and the three-stage W adder) holding the time from
       before the reset. After W had passed a whole second, the first
       U_NS_LO read returned the old U, and the PPS compare fired at once,
       raising ``pps_out`` with EVENT.PPS_OUT and a ``time_event`` pulse.
     - serious
     - The wall-time pipeline is reset. The adder takes a reset option that
       only this instance uses, so the other wide adders keep their plain
       flops, and no gate is added to the adder or compare paths.
     - Unit test ``time_base`` (run ``short_reset``), which failed on the
       earlier design with a U_NS_LO of 30,002 ns, ``pps_out`` high for the
       whole window and EVENT 0x8.
   * - C26
     - ``now.u`` stood still at zero for seven cycles after every core reset,
       because the counter's resolve stages and the apply-compare delay
       restarted from zero. A TC_SYNC loaded in those cycles carried a U
       that the core reached only later, so its replica started up to seven
       increments ahead of the core.
     - minor
     - The stages from the accumulator to ``now`` reset to the multiples of
       the nominal increment that lead zero, which are constants. ``now.u``
       is zero until the first edge after the reset and advances by the
       increment at every edge from then on, as the time register section
       states.
     - Unit test ``time_base`` (run ``reset_count``), which failed on the
       earlier design with U unchanged in cycles 1 to 7.
   * - C27
     - A CTRL.CLEAR write accepted in the cycle in which a ``pps_in`` edge is
       captured zeroed CAP_COUNT and lost that edge, while the capture
       registers and EVENT.PPS_CAPTURED showed it.
     - minor
     - The clear takes effect first and the capture of that cycle is
       counted after it, so CAP_COUNT reads 1. The PPS section of the time
       register chapter states the rule.
     - Unit test ``time_base`` (run ``cap_clear``), which failed on the
       earlier design with CAP_COUNT 0 for the capture in the write's cycle.
   * - C28
     - The window lane is held, the assembler drops a frame at its START and
       carries the gap errors reported with it, and the port is reset before
       the next frame reaches the assembler. The gap errors of the frame
       waiting in the record FIFO and those waiting in the port domain were
       discarded with the reset, but the carried count was kept and added
       to GAP_ERRORS with the first frame after it.
     - minor
     - A port reset clears the carried count, so every count not yet added
       to the counters when the reset is seen in the core domain is
       discarded, as the port reset rules now state.
     - Unit test ``port_reset`` (run ``reset_carry``), which failed on the
       earlier design with GAP_ERRORS moved by 8 for the 2 gap error words
       sent after the reset.
   * - C29
     - CAP_U was formed by taking two increments off the ``now.u`` of the
       detecting cycle after that U had been truncated to 16 fraction bits.
       In two of three cycles it read one fraction bit (2^-16 ns) above the
       ``now.u`` of the core edge before the input edge.
     - minor
     - The capture takes the ``now.u`` of the cycle two before the detecting
       cycle from a delay line, in place of the subtracting adder. The delay
       matches the adder's, so the capture timing and CAP_W are unchanged,
       and no logic is added to a core path.
     - Unit test ``time_base`` (run ``cap_exact``), which failed on the
       earlier design with 19 of 24 captures one fraction bit high, and
       top-level ``top_sys`` runs ``rate`` and ``wall_negative``.
   * - C30
     - The search for the next whole second after a step and the per-cycle
       compare took W as unsigned. After a step below zero ``pps_out`` gave
       no pulse at -1 s or 0 s and a spurious one at the end of the search.
     - serious
     - The restoring divide starts with a remainder of PERIOD_NS - 1 when W
       is negative, so its sign bit counts as -2^63 and the remainder is
       taken toward minus infinity, with no added step. The upper half of
       the compare is signed.
     - Unit test ``time_base`` (run ``pps_negative``), which failed on the
       earlier design with no pulse at -20,000 ns, 0 or 20,000 ns of its
       shortened second and ``pps_out`` high for 2,900 cycles from the end
       of the second search, and top-level ``top_sys`` run ``wall_negative``.
   * - C31
     - LOCK_RUN is lowered while a lane acquires lock on a new chain. The
       match stage judges a word's match run against the old value and lets
       the reference run on, while the lock stage, three cycles later, judges
       the same word's lock run against the new value and locks the lane.
       The following words are checked against a reference off the received
       sequence, so error bits are counted on an error-free chain and the
       lane loses lock again at once.
     - minor
     - The match stage passes its run target and its reload down to the lock
       stage with the word, so both runs of a word use one LOCK_RUN value,
       and an assertion requires every lock gain to fall on a reload. The
       PRBS lock section states the rule.
     - Unit tests ``probe_chk`` and ``probe_chk_full`` (run
       ``lock_run_write``), which failed on the earlier design from the
       eighth frame on, with 29 error bits and one extra lock gain and
       loss in that frame.
   * - C32
     - A CONTROL.RESTART write is taken while good verdicts of the stream
       arrive one per cycle. The frame in stage 1 of the sequence part has
       read STARTED before it was cleared, and every later frame takes the
       flag forwarded from the frame ahead of it, so the restart is ignored
       until the run of verdicts breaks. Those frames count LOST against the
       old expected number, and STARTED reads 0 while the stream is tracked.
     - minor
     - The restart also clears the flag of the frame in stage 1. It then
       applies to every frame whose verdict is taken from the third cycle
       before the write is taken, which the sequence tracking section now
       states.
     - Unit tests ``probe_chk`` and ``probe_chk_full`` (run
       ``restart_edge``), which failed on the earlier design at 12 of
       its 18 write offsets, with STARTED reading 0 and LOST two too high.
   * - C33
     - A write with CLEAR and RESTART set is taken while verdicts of the
       stream arrive one per cycle. The clear acted at the edge that took
       the write, so the frame whose verdict was taken four cycles before
       it, which the restart leaves on the old expected number, counted its
       sequence outcome after the clear. The register chapter gave no
       timing for the clear.
     - minor
     - The clear is registered and acts one edge later, so a clear and a
       restart in one write divide the frames of a stream at the same
       verdict, and the fan-out of the clear to every counter starts at a
       flop. The probe checker register section states the rule.
     - Unit tests ``probe_chk`` and ``probe_chk_full`` (run
       ``restart_clear``), which failed on the design with only the
       C32 fix at 12 of its 18 write offsets, with RECEIVED one and LOST
       two too high.
   * - C34
     - An order of port 0 holds its ring head on a long tick of port 1, and
       a coarse set moves the replica of port 0 back by 2 us, so the next
       tick of port 0 waits behind the order with an earlier SOF. An order
       of port 6 finds that tick PENDING. The ring of port 0 had taken the
       order's SOF as its last retired time, so the tick read as retired,
       and the order of port 6 issued its commit at once and reissued it
       from a retry slot until the tick's verdict. In a second case the tick
       retired and its ring emptied before a 4 us step, and a long frame
       with an earlier SOF then kept the tick reading as not retired. The
       order waited until that frame ended, by which time the tick had been
       reclaimed, so the sample was lost.
     - serious
     - Each ring numbers the frames it takes with a 12-bit sequence number
       and keeps, under the seven low tag bits, a mark with the tag, tick
       time and sequence number of the last tick it took. A waiting result
       reads the mark of its tick, and while the mark still holds the tick,
       the wait names the tick by its sequence number and ends when the
       tick's ring retires past it. The read and the compare are registered,
       so the rings take results two core cycles later. The marks are 44-bit
       words in one RAM tile per ring, and the wait record grows from 35 to
       36 bits within its tile. A tick whose mark a later tick of its port
       has taken keeps the time rule, which stays a known issue across a
       coarse set.
     - Unit test ``corr_table`` (run ``step_back``), which failed on the
       earlier design with WAITS at 119 instead of 2 and 117 order commits
       more than the model in the tick's bank, and in the second case with
       no sample, the order counted unmatched and the tick expired. Run
       ``mark_taken`` covers a tick whose mark was taken.
   * - C35
     - A long bad tick of port 2 holds the ring of port 0, and five orders
       and a tick of port 0 queue behind it. An order of port 1 finds that
       tick PENDING and holds its ring. A coarse set then moves the replica
       of port 1 back by 1.5 us, so its next four ticks carry SOFs before
       the first four orders of port 0. Once the long tick is retracted,
       those orders take every retry slot of port 0 waiting on the four
       ticks, the fifth order waits for a slot, and neither ring retires
       again.
     - serious
     - A wait at a ring head or in a retry slot also ends once the
       waited-for tick is stale. The ring compares the tick time in 256 ns
       units, rounded up, so the order commit issued then no longer finds
       the tick. A named wait keeps the tick time above its sequence number
       for the compare. The orders of the slots count as unmatched, and the
       four ticks as stale and table full.
     - Unit test ``corr_table`` (run ``slots_full``), which failed on the
       earlier design with both rings still holding entries 1,000 core
       cycles after the time passed the stale limit, and without the
       samples of the fifth order and of the order of port 1.
   * - C36
     - In the reduced build, router MAP of source 0 is written with a HIST
       value of 4 or more, which is legal and sends no histogram request,
       and committed into settings slot 0. A bank token carries an empty
       sample of source 0 and generation 0, so the next freeze or open
       reaches the engine with that HIST value and fails its range
       assertion, which stops every simulation with assertions on.
     - minor
     - A token carries histogram 0. The engine does not use the field of
       a token, so the fault showed only in simulation.
     - Unit test ``router_hist`` (run ``past_count``), which failed on the
       earlier design at the first swap after generation 4.
   * - C37
     - A probe frame of a stream bound to another port is cut at admission,
       so it reaches the PRBS lane of its port with a truncated END entry.
       The lane ended its chain on every cut frame, also on one that it
       counted as MISROUTED, so the next frame of its own stream reseeded and
       the locked lane lost lock, although a misrouted frame must not change
       the lane.
     - minor
     - A cut frame ends the chain only when the lane checks it, as a frame
       ended by another frame error does.
     - Unit tests ``probe_chk`` and ``probe_chk_full`` (run ``cut``), which
       failed on the earlier design with four reseeds and one lock loss too
       many and 944 payload bits counted unlocked instead of checked.
   * - C38
     - The window lane is held while 64-byte frames arrive back to back, and
       the first frame after a commit's T_c carries the generation marker on
       its START. The record FIFO refuses that START for lack of room, and
       the marker went with it, so windows of the new generation left without
       their marker and the classifier barrier never completed.
     - serious
     - Admission writes the markers of a refused START as one MARKER entry
       that keeps their count, from the room kept for markers, and the
       assembler sends each of them in order.
     - Unit test ``port_overrun`` (run ``marker_refused_start``), which
       failed on the earlier design with the marker missing.
   * - C39
     - A start character, up to six preamble bytes and a terminate arrive in
       one XGMII word, and a frame starts in the next word. The empty frame
       needed a START and an END entry in two port cycles, so the next
       frame's START found its entry slot taken and that frame was ignored
       without any count.
     - minor
     - A start whose terminate falls in its own word before the SFD begins
       no frame, and the word counts as one gap error.
     - Unit test ``port_rx`` (run ``preamble_cut_b2b``), which failed on the
       earlier design with the second frame missing.
   * - C40
     - A port's flush token is still offered to the classifier when a second
       reset of the port begins, and is taken while the port is in reset.
       The flush hold ended on that token, so a window of the port was taken
       while the token owed for the second reset could still retract a frame
       from after it.
     - minor
     - The classifier takes no flush token from a port while the port is in
       reset, so a token held over a second reset serves both.
     - Unit test ``cls_verdict`` (run ``held_flush``), which failed on the
       earlier design.
   * - C41
     - A queued commit is accepted at the edge at which a CLEAR of the commit
       statistics takes effect. COMMIT_COUNT read 0 while COMMIT_LATENCY_MAX
       held that commit's latency.
     - minor
     - That commit is counted after the clear in both registers.
     - Unit test ``ctrl_commit`` (CLEAR phase), which failed on every seed of
       the earlier design.
   * - C42
     - A ring with IRQ_TIMEOUT set has records counted when ENABLE is
       cleared, and ENABLE is set again later. The moderation event was gated
       on ENABLE, so no timer event came while the ring was disabled, and a
       spurious event and interrupt came at the write that set ENABLE.
     - minor
     - The event is held only in the cycle in which ENABLE is being set,
       which also clears the moderation state.
     - Unit test ``dma`` (run ``moderation_disable``), which failed on the
       earlier design with four errors.
   * - C43
     - A group with an age limit above 32,703 units. The reclaim point, the
       deadline plus the guard, lies more than half the 16-bit serial range
       after the tick, so the reclaim compare read it as passed at once and
       the order's own lookup freed the VALID tick. The order counted as
       unmatched.
     - serious
     - A way or stash entry is reclaimable only when its deadline has passed
       as well as its deadline plus the guard.
     - Unit test ``corr_table`` (run ``age_top``), which failed on the
       earlier design with 7 of 10 samples missing, and ``top_sys`` and
       ``top_full`` run ``age_max``, which gave 6 of 18 samples.
   * - C44
     - Orders for one key at line rate, 64-byte frames on one port or on
       four. Every operation waited while any operation in the pipeline used
       its buckets, so operations on one bucket pair issued once in P + 1
       cycles, and an order (lookup and order commit) took 16 cycles at full
       size against a frame every 12.9 cycles. The bank queue filled, the
       intake waited past its budget of 20 cycles and port record FIFOs
       overflowed.
     - serious
     - Only inserts, tick commits and retracts hold their buckets, up to
       their write-back. The write-backs of other operations are forwarded
       as state and matched flags to the later operations on the same rows,
       so operations on one bucket pair issue one per cycle. C47 removed
       the remaining holds.
     - Unit tests ``corr_table`` and ``corr_full`` (runs ``one_key`` and
       ``one_key4``), which failed on the earlier design with descriptors
       up to 52 us behind the line rate and waits of up to 78 cycles, and
       ``top_sys`` runs ``one_key_rate``, ``one_key_ports`` and
       ``one_key_four`` (also the first two in ``top_full``), which lost 79,
       14 and 110 orders to INGRESS_OVERRUNS at the reduced size.
   * - C45
     - A map commit written while a command or timer swap waits for the
       scanner. The waiting swap was issued at the first free scanner cycle
       and started a new scan, which held the map commit for a second whole
       scan (COMMIT_LATENCY 3,758 against a bound of 2,223 at the reduced
       size). With INTERVAL_PERIOD under one scan the commit was never
       accepted, and every later shadow write waited without a response.
     - serious
     - The control unit tells the router that a map commit is queued, and
       the router then issues no timer or command swap, so the map commit
       takes the scanner's next free cycle and its map swap serves the
       waiting swap.
     - Unit test ``router_hist`` (runs ``swap_wait`` and
       ``short_interval``) and ``top_sys`` runs ``map_commit_queued`` and
       ``map_commit_interval``, which failed on the earlier design.
   * - C46
     - MAX_LENGTH lowered, with RX_ENABLE clear as the port registers
       require, while a long frame is still arriving. The receiver compared
       every word of the frame with the setting as it crossed into the port
       clock, bit by bit, so the frame was cut as oversize by a limit set
       after its start, and for one port cycle by a mix of old and new bits.
       PROBE_ETHERTYPE had the same fault at the second word.
     - serious
     - The receiver takes MAX_LENGTH and PROBE_ETHERTYPE at an accepted
       start character and judges the whole frame with them.
     - Unit test ``port_rx`` (run ``settings_in_frame``) and ``top_sys``
       and ``top_full`` run ``max_length_in_frame``, which failed on the
       earlier design with the tick cut at 1,520 bytes and its sample lost.
   * - C47
     - Ticks for one key at line rate, 64-byte frames on one port, or on two
       or four ports at once. An insert, tick commit or retract held its
       bucket pair up to its write-back, so one key took one tick per 2P
       cycles (14 core cycles at full size, 12 reduced) against a tick every
       12.9 cycles from each port. The bank queue filled, the intake waited
       past its budget of 20 cycles and port record FIFOs overflowed.
     - serious
     - No operation holds its buckets. Write-backs are forwarded as whole
       rows, each insert and tick commit ahead of an operation is a pending
       slot of its selection tree, and the decision checks that the
       earliest candidate is still stored. When it is not, the operation
       and those behind it are replayed under the earlier hold rule. The
       stash judges its own reclaims P cycles late, so it never frees a
       tick that an operation in the pipeline judged present.
     - Unit tests ``corr_table`` (runs ``one_tick4``, ``one_key_mixed`` and
       ``one_tick_bad``) and ``corr_full`` (runs ``one_tick`` and
       ``one_tick4``), which failed on the earlier design with intake waits
       of 24 to 33 cycles and descriptors up to 45 us behind, and
       ``top_sys`` runs ``one_tick_rate`` and ``one_tick_four`` and
       ``top_full`` run ``one_tick_rate``, which lost 12, 1,374 and 160
       ticks to INGRESS_OVERRUNS.
   * - C48
     - Bad ticks of one key at line rate beside orders of that key, and
       ticks of one key on a full bucket pair and stash. A lookup took the
       key's latest bad tick as its earliest candidate although the tick's
       retract was among the operations ahead of it, so its decision check
       failed, and every failure replayed the pipeline under the hold rule
       for about 30 cycles. Failed inserts and duplicate tick commits that
       won as pending slots did the same. The bank queue filled, the intake
       waited past its budget and ticks and orders were lost at the ingress.
     - serious
     - Each retract and tick commit ahead of an operation masks its own
       entry at the operation's flag stage. Pending slots are kept out of
       the selection tree and count at the decision only once their tick is
       written where the key compares equal. A check now fails only for a
       later copy freed by a tick commit whose own tick is no candidate, and
       a replay waits only behind tick commits on its buckets.
     - ``top_sys`` runs ``bad_ticks_a``, ``bad_ticks_b`` and
       ``full_pair_ticks`` and ``top_full`` runs ``bad_ticks_a``,
       ``bad_ticks_b`` and ``bad_ticks_offsets``, which failed on the
       earlier design with 258 of 3,000, 412 of 6,000, 48 of 240, 532 and
       167 of 3,000 and 672 of 16,000 frames lost to INGRESS_OVERRUNS.
       Unit tests ``corr_table`` (runs ``bad_ticks_a``, ``bad_ticks_b``,
       ``bad_ticks8``, ``full_pair``, ``full_pair2`` and ``line_random1``)
       and ``corr_full`` (runs ``bad_ticks_a``, ``bad_ticks_b``,
       ``full_pair`` and ``line_random``), which failed on the earlier
       design with intake waits of 33 to 82 cycles.

Specification review
====================

A review of the time base, histogram engine and record DMA chapters of the
interface specification against the RTL found the passages below wrong or
unclear, and a later reading of the commit and sample router sections added
R12 and R13. A reading of the record DMA write channel against AXI4 added
R14, and a review of the probes chapter against the exact bit-error count of
the probe checker added R15. The RTL was kept in each case except R9, where a
register write could misfile samples, R12 and R13, where the RTL did not
follow the rule of the specification, R14, where the specification broke a
rule of AXI4, and R15, where the rule itself gave an inexact count, and in
these cases the rule and the RTL were changed together. Each row except R8
names the test that shows the corrected statement. The passages are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A single ring of 64 records, fed at the peak rate with every write
       response 1 us after its last beat, loses records in DROP_FULL,
       although the DMA chapter said it would not. A record counts against
       the ring until the host returns its slot, and 32 bursts (256 records)
       are outstanding at the peak. Rings of 128 and 256 records drop as
       well.
     - minor
     - The sizing rule is stated (records accepted over the memory round
       trip at the peak rate, plus the staging, plus the host's delay), with
       512 records as the smallest ring at 1 us.
     - Unit test ``dma`` (run ``peak_ring512``, no drop in a ring of 512
       records).
   * - R2
     - At every timer or command swap the router sends the open of the other
       bank one cycle after the freeze, while SCAN_BUSY is already set, so
       the request stream broke the stated rule that no open of the frozen
       bank arrives while SCAN_BUSY is set.
     - minor
     - The rule is restated as the assertion ``a_no_open_during_scan`` has
       it: no open of the bank being scanned from ``hist_swap`` to
       ``quantile_ready``. An open of the previously frozen bank while the
       freeze is pending is allowed.
     - Unit test ``router_hist``, whose last interval closes by a command
       swap, and unit test ``hist_engine``, with the assertion on.
   * - R3
     - The commit hold behind a running scan was bounded by one scan time,
       but host bin reads take the bin read port ahead of the scanner and
       lengthen the scan.
     - minor
     - The bound is given without host reads, exactly CFG.num_hists x
       (CFG.num_bins + 19) cycles from ``hist_swap`` to ``quantile_ready``,
       and each bin read that meets the walk adds one cycle.
     - Unit test ``hist_engine`` (every scan timed against the bound and the
       bin reads that overlap it).
   * - R4
     - EVENT.PPS_OUT and ``time_event`` fire at every whole second with
       PPS_OUT_EN clear, which the register table did not say.
     - minor
     - Stated. PPS_OUT_EN gates only the pin.
     - Unit test ``time_base`` (whole seconds with PPS_OUT_EN clear).
   * - R5
     - OKAY responses that arrive after ENABLE is cleared or after an error
       stop count neither in WRITTEN nor in the moderation count, which the
       DMA chapter left open.
     - minor
     - Stated in the ring, error and moderation sections.
     - Unit test ``dma`` (runs ``late_okay`` and ``errors``).
   * - R6
     - U_apply was said to use the epoch in force at the ARM write, but it
       uses the epoch of the cycle after the write is accepted, so a step
       that applies in that cycle is included.
     - minor
     - Stated exactly, with the case of a step that applies while a rate
       change is being armed.
     - Unit test ``time_base`` (rate changes armed at ten cycle offsets
       around a step of 3,000 ns).
   * - R7
     - A step re-armed in the cycles around its apply time is skipped by the
       core, while the replicas, which learn of the replacement later, enter
       the new epoch at the old apply time and carry it until the new one.
     - minor
     - First stated as a software rule, then fixed in the RTL (R9).
     - See R9.
   * - R8
     - A replica error of exactly -256 ns does not cause a coarse set while
       +256 ns does, and the text gave the rule as symmetric.
     - minor
     - The range is stated as the RTL holds it, a 25-bit two's-complement
       error from -256 ns up to but not including +256 ns. The difference
       is one count of 2^-16 ns.
     - Not covered by a test.
   * - R9
     - A register write could still cause R7, and the same for a rate
       change, where a replica takes the old increment at the old apply
       time while the core never does. Samples of that port then carry the
       wrong wall time or rate until the new announcement arrives. A write
       just after the core had applied a change was not covered either: a
       replica running behind the core received the new announcement before
       it had applied the old one and skipped it.
     - serious
     - An ARM write is refused with SLVERR while a change of its kind is
       armed and due within 1,024 ns, or applied in the core less than
       1,024 ns before. That is more than twice the longest delay from the
       write to the new announcement taking effect in a replica, and more
       than the largest replica lag plus that delay. The armed change then
       applies everywhere as announced.
     - Unit tests ``time_base`` (SLVERR boundary to the cycle for steps and
       rate changes, before the apply and after it) and ``time_replica``
       (re-arms just outside and inside the guard on both sides of the
       apply, in the apply cycles, and with port 0 held about 180 ns behind
       the core, where no replica may apply a change that the core replaced
       or miss one that it applied). The tests before
       the apply failed on the design without the guard.
   * - R10
     - A CONTROL.CLEAR write taken at the edge at which a drop, an error
       response or a stray response is counted clears that event with the
       earlier counts, and the DMA register chapter did not give the
       outcome.
     - minor
     - No RTL change. The chapter gives the edge at which each event is
       counted and states that the clear wins at its own edge, so every
       event is either cleared or counted.
     - Unit test ``dma`` (run ``clear_edge``). Top-level ``top_dma`` run
       ``clear_edge`` checks at the block's ports that every event is
       cleared or counted, to within the span of each CLEAR write.
   * - R11
     - A record whose ring check falls at the edge after a write that sets
       ENABLE is dropped and counted in DROP_STOPPED, while STATUS.ENABLED
       already reads 1.
     - minor
     - No RTL change. The ring resets its indexes at that edge and takes
       records from the second edge after the write, which the DMA register
       chapter now states together with the edges around a write that
       clears ENABLE.
     - Unit test ``dma`` (run ``enable_edge``). Top-level ``top_dma`` run
       ``enable_edge`` checks the rule at the block's ports, to within the
       span of each ENABLE write.
   * - R12
     - A commit after a write of a router THRESHOLD or a QUANTILE_FRACTION
       alone swapped histogram banks, cutting the interval short, and waited
       behind a running scan (up to about 17,000 cycles), because MAP_DIRTY
       was set by every OKAY write to a shadow register of the router or the
       histogram engine. The commit and bank swap sections said that only a
       map change swaps, and the control register chapter said otherwise.
     - serious
     - MAP_DIRTY is set only by an OKAY write to a map register (router MAP,
       histogram MAP_CONFIG and MAP_OFFSET), decoded by address, so a write
       of the value already held still counts. The control register chapter
       lists every shadow register of both units with its effect, and the
       commit and bank swap sections give the same rule.
     - Unit test ``ctrl_commit`` (map decode phase) and run
       ``top_sys/no_map_swap``. Both failed on the design before the fix.
   * - R13
     - In the reduced build (8 probe lanes, 4 probe streams) router MAP and
       MAP_ACTIVE of sources 20 to 23, streams that the build does not have,
       answered OKAY and stored, because the router sized its sources by the
       lane count. The register map rule gives SLVERR at an index past the
       build's count.
     - minor
     - The router has 16 + CFG.probe_streams sources. A probe sample has
       source 16 + stream and the checker sends samples of tracked streams
       only, so every probe sample keeps its map. The testbench register list
       uses 16 + streams sources.
     - Unit test ``router_merge`` and runs ``top_sys/regmap`` and
       ``top_sys/regmap_f``. All three failed on the design before the fix.
   * - R14
     - A memory that holds ``awready`` low until it sees ``wvalid``, which
       AXI4 allows, never takes a burst, because the DMA offered a burst's
       data only after its address handshake, as the DMA chapter required.
       The write channel stops for good.
     - serious
     - A chosen burst enters the data queue one cycle after its choice, in
       address order, and its beats no longer wait for the address. The
       chapter allows data ahead of its address (at most eight bursts),
       states that the interconnect may wait for ``wvalid``, and gives the
       records that the write channel reads ahead of ``wready``.
     - Unit test ``dma`` (runs ``data_first_valid`` and
       ``data_first_burst``). Both stopped at the watchdog on the design
       before the fix.
   * - R15
     - A locked lane (LOCK_RUN 0 or 1) receives one bit error in the last bit
       of the last full payload word of a frame whose partial last word has
       fewer valid bits than the PRBS order (PRBS31 with 1 to 3 bytes, PRBS23
       with 1 to 2, PRBS15 with 1). The partial word matched
       the continuation of the errored word, so the reference was reloaded
       from it, and ERROR_BITS counted 15, 12 and 21 with one lock loss
       instead of 1 and none.
     - serious
     - A partial word matches only when the word before it in its chain
       matched as well. The first word of a chain never matches, so a
       partial first word needs no rule of its own. The lane, the unit model
       and the top-level lane model follow the rule.
     - Unit tests ``probe_chk`` and ``probe_chk_full`` (run
       ``partial_tail``), which failed on the design before the fix.
