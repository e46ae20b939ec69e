.. ============================================================================
.. verification.rst : top-level test plan and cover points
.. ============================================================================

#######################################
Grassbird-XLM Top-Level Test Plan
#######################################

.. sectnum::

Testbench
=========

The top-level testbench drives the reduced configuration of ``gsb_top``
(``GSB_CFG_SMALL``) from eight PCS models, each on its own port clock at a
fixed ppm offset (+100, -100, +37, -64, +81, -12, -93 and +55), and an
AXI4-Lite driver. The reference model predicts, from the stimulus and the
settings written by the testbench alone, the classification, key and
generation of every frame, every correlator outcome and counter, every sample,
and the histogram banks. The scoreboard compares the design with it.

Time is fixed without the design's descriptors. At bring-up the testbench
raises ``pps_in`` a quarter nanosecond after a core clock edge. The capture
registers then hold U of that edge, and U of any later instant follows from
the testbench's own core clock and the nominal increment. The expected SOF
timestamp is U of the port clock edge that starts the cycle in which the start
character is present on ``xgmii_rxd``, one port period before the edge that
samples it, plus 320 ps per lane. Every SOF timestamp is held to 1 ns of that
time while its replica is locked, and 8 ns otherwise.

A frame may carry either of two generations only if its SOF falls in the
64 core cycles (plus two for the replica error) after a COMMIT write was
answered. A commit held longer, which the specification allows while a slot
is busy or the scanner runs, has its window closed at the acceptance seen on
the internal commit channel, and the run reports how many commits were held.

The components are listed below.

===================  =======================================================
Component            Contents
===================  =======================================================
gsb_tb_pkg           PCS driver, AXI4-Lite driver, frame templates, CRC,
                     key hash, classification and bin map functions
gsb_regs_pkg         every register offset and field, checked against
                     ``sw/gsb_regs.h`` by the unit test ``reg_names``
gsb_tb_random        frame, settings and scenario items with constraints,
                     and the frame builder
gsb_tb_env           clocks and resets, host operations, time anchor
gsb_chan_monitor     descriptor, verdict, sample, histogram and commit
                     channels
gsb_model            generation and epoch of each frame, correlation
gsb_scoreboard       descriptors, verdicts, samples, counters, histograms
gsb_coverage         cover points of section 3
gsb_top_test         traffic patterns and scenarios
===================  =======================================================

The internal channels are sampled to compare each descriptor, verdict, sample
and histogram request with the model. Register read-back (counters, frozen
bins and statistics, capture registers) is checked as well, and the NumPy
script ``dv/scripts/hist_check.py`` recomputes every histogram and quantile
from the dumped requests.

Runs
====

The runs of ``dv/top/top_sys/runs`` are listed below. Each run checks every
frame, sample and counter of its traffic in addition to its own purpose.

=============  =============================================================
Run            Purpose
=============  =============================================================
basic          mixed ticks, copies and orders on every header shape of the
               frame set, with FCS, runt and code errors
worst          eight ports of 64-byte frames at line rate for 14 us with a
               10 us age limit, no table full and no ingress overrun
commit         a commit under full load and a shadow write right after it,
               commit latency against 64 core cycles
commit_b2b     two and three commits back to back under full load
commit_busy    eight commits under full load, each followed at once by a
               shadow write and measured in COMMIT_LATENCY against 64 core
               cycles, and COMMIT_COUNT
expiry         orders around the deadline and the reclaim of their ticks
swap           command swap inside a same-bin burst on all eight ports
step           two steps with ticks in flight, and a backward step right
               after a commit, with the step flag of every sample
port_reset     each port reset alone in mid-frame, a STATUS read in the
               first core cycle after it and a start character in the first
               port cycle after it, which is ignored
flush          port reset inside a long tick that an order waits for
core_reset     core reset alone in mid-traffic, an ID read in the first core
               cycle after it and a start character right after it, which is
               ignored, then GENERATION, COMMIT_COUNT, COMMIT_LATENCY_MAX,
               SCRATCH, shadow and active group settings and every
               correlator counter at their reset values
commit_reset   commit while an order port is in reset, and a port reset
               released during a barrier
review         restart generation, an order waiting on a retracted copy, and
               a fresh tick after an expired one
map_commit     a commit that changes histogram maps in mid-interval
pps            ``pps_out`` at a whole second reached by a step, its width,
               and a ``pps_in`` edge detected in the apply cycle of a step
sweep_race     twelve ticks that become reclaimable 1 to 4 ns before the
               sweeper reaches their bucket pair, each with four orders
               aimed at that cycle, exact EXPIRED and UNMATCHED and no sample
random_a to c  constrained-random settings, scenario and frames, with a
               commit and a bank swap during the traffic
=============  =============================================================

``dv/top/seeds.sh N`` runs N further seeds of the random run and prints PASS
or FAIL for each.

The same harness also builds the full configuration (``GSB_CFG_FULL``: 32K
table entries, 256 rules, 32 histograms) as ``dv/top/top_full``. Its run
``worst_short`` drives eight ports of 64-byte frames at line rate for 3 us with
the 100 us age limit (1,563 units of 64 ns). The long case, which reaches steady
state, runs outside CI with the same simulator:
``build/test/top_full/obj_dir/sim +test=worst +seed=42 +age=1563
+traffic_ns=120000 +cycles=4000000``. Both require no table-full count, no
ingress overrun and no lost tick, order or histogram count.

Cover points
============

The cover points are listed below with the runs that hit them. They are
covergroups in ``gsb_coverage`` and are collected when the testbench is built
with ``--coverage-user``.

==================  =================================  =====================
Cover point         Hit by                             Runs
==================  =================================  =====================
cg_frame.x_shape    VLAN depth 0 to 2, IPv4, IPv4      basic, random_*
                    with options, IPv6, UDP and TCP
cg_frame.x_outcome  tick, order, ignored and demoted   basic, random_*
                    frames of each L3 type
cg_frame.cp_err     good, bad FCS, runt, code error,   basic, random_*
                    preamble error, truncated frame
cg_first_match      sample, unmatched order and        all runs with traffic
                    repeat under first-match
cg_all_match        sample and unmatched order under   all runs with traffic
                    all-match
cg_corr             expired tick, duplicate,           expiry, basic, worst
                    retract, stash use, table full,
                    order waiting on a PENDING tick
cg_reset            reset of each port and of the      port_reset, core_reset
                    core under traffic
cg_step             a flagged sample after a step      step
cg_pps              ``pps_in`` captured in the apply   pps
                    cycle of a step, old or new epoch
cg_swap             command swap between two           swap
                    same-bin samples
cg_sweep            order descriptor taken while the   sweep_race
                    sweeper is on its bucket pair,
                    timer 63 (in_cycle) and the three
                    cycles on either side
cg_commit           commit accepted while each unit    commit, commit_busy,
                    is busy (port in a frame, and a    commit_b2b
                    descriptor, verdict, sample or
                    histogram request in the 16 core
                    cycles before), and a commit
                    within 64 cycles of the previous
==================  =================================  =====================

The sweep race places each tick from the sweeper rule alone. The sweeper
stands on one bucket pair per bank for 64 core cycles, so the testbench reads
the sweep position of the tick's bank once, predicts the cycle at which the
pair is swept, and chooses a tick key whose cycle falls 1 to 4 ns after a
64 ns boundary of U. The tick's SOF is then set so that its deadline plus the
guard is that boundary. The orders start long after the deadline, so the
expected outcome does not depend on which of the order and the sweeper frees
the tick: four unmatched orders, one expired tick and no sample per trial.
The sweep position is an internal probe (``sweep_bucket_q`` and
``sweep_timer_q`` of each correlator bank). It places the frames and samples
``cg_sweep``, and no check depends on it. The ``in_cycle`` bin (timer 63
when the descriptor is taken) follows the alignment of the sweep collision
case in the correlator unit test.

The busy flags of ``cg_commit`` are taken from the internal channels, so a
unit counts as busy when traffic passed its output in the 16 core cycles
before the commit was accepted (descriptors for the classifier, verdicts for
the correlator, samples for the router and histogram requests for the
histogram engine).

A commit while a DMA ring is full is not covered in ``top_sys``, because the
record DMA is not present there. The stash and table-full bins are not
expected to be hit by correct operation at the reduced size.

Coverage is collected by building with ``--coverage-user`` and running each
run with ``+verilator+coverage+file+<file>``. The files are merged and read
with ``verilator_coverage --write merged.dat <files>`` and
``verilator_coverage --annotate <folder> merged.dat``, because
``get_coverage()`` returns 0 in Verilator.

Probe and record DMA runs
=========================

Testbench
---------

The probe and DMA testbenches (``dv/top/top_probe`` and ``dv/top/top_dma``)
use the same reduced top, port clocks and PCS models, and add three
components of ``gsb_tb_io_pkg``. They observe only the top-level ports and
the registers.

===================  =======================================================
Component            Contents
===================  =======================================================
gsb_axi_mem          AXI4 write memory on ``m_axi_*``: random ready and
                     response timing, programmed latency, responses out of
                     order across IDs, error responses on request, and the
                     checks below, with the memory image
gsb_xconnect         loops a port's ``xgmii_txd`` into another port's
                     receive PCS after a fixed delay, and drops, duplicates,
                     reorders or flips chosen bits of whole frames
gsb_io_model         bit-serial PRBS, the probe frame check, the sequence
                     and PRBS lane models of the checker, and the record
                     fields
===================  =======================================================

The memory checks every burst for INCR bursts of 16-byte beats, at most 16
beats, no 4 KB or 256-byte crossing, whole strobes, ``wlast`` on the last
beat only, no data beat ahead of its address, stable payload while stalled,
at most 32 bursts outstanding and no valid during reset. It is reset with the
core, as the record DMA section requires.

The cross-connect takes the transmit SOF time as the port clock edge that
samples the start character on ``xgmii_txd`` plus 320 ps per lane, and the
receiving PCS places the start character in the first lane at or after that
time plus the delay. The probe latency target is checked against the
programmed delay, and every sample is also held to 1 ns of the time measured
between the two lanes. A frame cut by a transmit reset is passed on with the
bytes sent and a terminate, so the receiver sees a bad FCS where a real PCS
would send an error block.

The checker model follows the chain, match, reference and window rules of
the probe section bit by bit, so every stream and lane counter is compared
exactly. Probe samples are counted in the histograms (linear map, shift 0)
and their minimum and maximum give the worst latency error. When the DMA is
present, every record is also matched to its received frame. Correlator
records are matched to the order and tick frames by port and frame tag, and
the NumPy script ``dv/scripts/hist_records.py`` recomputes each frozen
histogram, its statistics and its quantiles from the records of its interval.

Runs
----

The runs of ``dv/top/top_probe/runs`` and ``dv/top/top_dma/runs`` are
listed below.

=========================  ==================================================
Run                        Purpose
=========================  ==================================================
top_probe/latency          four links, ports 0 (+100 ppm) and 1 (-100 ppm)
                           both ways, 64 to 1,500-byte probes, every latency
                           within 1 ns of the delay
top_probe/bit_errors       single errors, a random error rate and two bursts
                           that break lock, exact error, checked and
                           unlocked bit counts and relock
top_probe/seq_faults       drops, duplicates and reordering, exact stream
                           counters and reseeds
top_probe/first_word       errors in the first payload word of 64-byte and
                           9,216-byte probes
top_probe/mixed            two probe links among tick and order frames on
                           every port, every probe sample in its histogram
top_probe/commit_lane      a commit that changes a probe length and interval
                           in mid-stream
top_probe/port_reset       reset of the transmit port and then the receive
                           port in mid-probe, and a register read as the port
                           leaves reset
top_dma/basic              four rings of 16 to 128 records, random ready and
                           latency, wraps and read index updates, NumPy
                           recomputation of every histogram
top_dma/peak               seven order ports at 0.49 records per core cycle,
                           1 us response latency, no record dropped
top_dma/overload           the same at 0.54 records per cycle, records
                           written and dropped reported
top_dma/full_commit        a commit while ring 0 is full, exact DROP_FULL,
                           then the host drains the ring
top_dma/threshold          three threshold changes by commit
top_dma/errors             a SLVERR response stops ring 1, which the host
                           restarts
top_dma/core_reset         core reset with a burst on the write channel, a
                           register read in the first cycle after it
=========================  ==================================================
