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
gsb_ingress_test     record buffering at the longest legal waits
gsb_stress_test      table overflow, stash reclaim and header shapes
gsb_access_test      register access rules
gsb_regmap_test      header register addresses against the design's answers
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

======================  =============================================================
Run                     Purpose
======================  =============================================================
basic                   mixed ticks, copies and orders on every header shape of the
                        frame set, with FCS, runt and code errors
worst                   eight ports of 64-byte frames at line rate for 14 us with a
                        10 us age limit, no table full and no ingress overrun
commit                  a commit under full load and a shadow write right after it,
                        commit latency against 64 core cycles
commit_b2b              two and three commits back to back under full load
commit_busy             eight commits under full load, each followed at once by a
                        shadow write and measured in COMMIT_LATENCY against 64 core
                        cycles, and COMMIT_COUNT
expiry                  orders around the deadline and the reclaim of their ticks
swap                    command swap inside a same-bin burst on all eight ports
step                    two steps with ticks in flight, and a backward step right
                        after a commit, with the step flag of every sample
port_reset              each port reset alone in mid-frame, a STATUS read in the
                        first core cycle after it and a start character in the first
                        port cycle after it, which is ignored
flush                   port reset inside a long tick that an order waits for
backstep                the core clock held for 1.25 us while orders of one port
                        wait on long ticks of two others, so that every replica is
                        set back. An order taken during the hold waits in a retry
                        slot for a tick with an earlier SOF taken after the set, and
                        the next order of its ring carries an earlier SOF than it.
                        The correlator counters must match exactly, LOCKED must be
                        clear on every port, and the frozen histogram is read back,
                        all within a 100,000-cycle watchdog
core_reset              core reset alone in mid-traffic, an ID read in the first core
                        cycle after it and a start character right after it, which is
                        ignored, then GENERATION, COMMIT_COUNT, COMMIT_LATENCY_MAX,
                        SCRATCH, shadow and active group settings and every
                        correlator counter at their reset values
commit_reset            commit while an order port is in reset, and a port reset
                        released during a barrier
release_commit          a commit swept across the first core cycles after a port
                        release, and a second commit after a release while the
                        barrier of a commit issued during the reset holds the SYNC
                        back, each barrier within the ``wait_barrier`` bound
reset_storm_a           13 constrained-random port resets under traffic, each
                        placed in a frame's header window, past it, at its end,
                        between frames, near a commit or on a sweep cycle, with
                        exact correlator counters, a flush token per reset and a
                        tick and order pair through the port after each one
reset_storm_b           the same with another seed
review                  restart generation, an order waiting on a retracted copy, and
                        a fresh tick after an expired one
map_commit              a commit that changes histogram maps in mid-interval
pps                     ``pps_out`` at a whole second reached by a step, its width,
                        and a ``pps_in`` edge detected in the apply cycle of a step
sweep_race              twelve ticks that become reclaimable 1 to 6.5 ns before the
                        sweeper reaches their bucket pair, each with four orders
                        aimed at that cycle, exact EXPIRED and UNMATCHED and no sample
random_a to c           constrained-random settings, scenario and frames, with a
                        commit and a bank swap during the traffic
ingress_64              line rate on every port with bursts of four commits, exact
                        port counters, no overrun and no cut frame
ingress_jumbo           9,216-byte ticks and orders among 64-byte frames with commit
                        bursts while jumbo frames are in flight
table_full              40 ticks on one bucket pair, exact TABLE_FULL, STASH_PEAK,
                        EXPIRED after one sweep, and a refill after the sweep
shapes                  non-IP ticks and orders with 0 to 2 VLAN tags, ICMP ticks,
                        demoted non-IP ticks, IPv4 fragments and other L4 protocols
ip_options              ICMP ticks with IPv4 options (IHL 6, 8 and 14) and 0 to 2
                        VLAN tags in group 1, answered by TCP orders, so every sample
                        depends on the payload offset behind the options
sweep_wide              the sweep race with the four orders of each trial aimed from
                        four cycles before the sweep cycle to three after it, 16
                        trials
sweep_hold              ticks on a bucket pair placed 22 to 1 cycles before its sweep
                        cycle, half of them with a bad FCS, around the sweep
                        issue, and three
                        orders aimed 1 to 3 cycles after it, 44 trials with exact
                        SAMPLES, UNMATCHED, EXPIRED, RETRACTS and FCS_ERRORS
pps_epoch               ``pps_in`` detected from one cycle before a step's apply
                        cycle to two cycles after it, over four forward and four
                        backward steps, with CAP_U, CAP_W and CAP_EPOCH
unaligned               one write and one read with address bits 1:0 set in every
                        block, each port included, after traffic and a bank swap
regmap                  every register address of ``sw/gsb_regs.h`` at the reduced
                        sizes answers OKAY, and the words around the registers answer
                        the error of the specification
regmap_a to l           one read of every aligned word of one mapped block per run
                        (blocks 0x0 to 0xB), OKAY exactly at the header addresses and
                        the error of the specification with zero data elsewhere
port_counters           frames with FCS, runt, code, preamble and oversize errors and
                        gap error words on every port, each port with its own
                        MAX_LENGTH, exact port and classifier counters
irq_sources             each interrupt source of the control unit that ``top_sys``
                        can raise, twice, seen in IRQ_STATUS and on ``irq``, masked by
                        IRQ_ENABLE and cleared by writing 1
rate                    a rate change armed in wall time, PPS captures before and
                        after it against the programmed increments, then traffic
                        timed at the new rate
interval_swap           interval timer swaps across traffic, the spacing of the
                        frozen intervals against INTERVAL_PERIOD, SWAPS, and every
                        sample counted in exactly one interval
wall_negative           steps that take W below -1 s and below 0, ``pps_out`` at both
                        whole seconds, a step armed at a STEP_TIME below zero, the
                        snapshot, CAP_U and CAP_W in two's complement
no_map_swap             commits of ring thresholds and quantile fractions alone, one
                        of them during a scan, keep the interval and are not held,
                        then a MAP written with its own value swaps the banks
map_commit_queued       a map commit written behind a command swap that waits for
                        the scan of the bank frozen by a first command swap. The
                        commit must be accepted, and COMMIT_LATENCY must read,
                        within the map commit bound, the map swap must serve the
                        waiting swap, and every sample must be counted once
map_commit_interval     a map commit written during a scan while INTERVAL_PERIOD
                        is half a scan, accepted within the map commit bound,
                        and a shadow write right behind it that must be answered
max_length_in_frame     MAX_LENGTH lowered from 9,216 to 1,518 with RX_ENABLE
                        clear while a 3,356-byte tick arrives, which must end
                        good and give its sample, and the frames after it
                        judged by the new limit
age_max                 ticks of a first-match and an all-match group at AGE_LIMIT
                        32,767, 32,740 and 32,704, each answered by one order 1.0,
                        1.3 or 1.6 us later, one sample per order with the latency
                        of the model in SAMPLES and the frozen bins, no UNMATCHED
                        and no EXPIRED
one_key_rate            one tick of an all-match group answered by 2,000 64-byte
                        orders of its key back to back at line rate on port 1, no
                        INGRESS_OVERRUNS on any port and 2,000 samples
one_key_ports           the same with 64 orders on each of ports 1 and 2 at once
one_key_four            the same with 64 orders on each of ports 4 to 7 at once
one_tick_rate           2,000 64-byte ticks of one key of an all-match group back
                        to back at line rate on port 0, 64 more on each of ports
                        1 and 2 at once 1 us later, then one order on port 4,
                        no INGRESS_OVERRUNS on any port, DUPLICATES 2,127 and
                        one sample
one_tick_four           500 such ticks on each of ports 0 to 3 at once, their
                        SOFs 3 ns apart, then one order, DUPLICATES 1,999 and
                        one sample
bad_ticks_a             1,000 64-byte ticks of one key with a bad FCS back to back
                        at line rate on each of ports 0 and 1, half a frame
                        (13.44 ns) apart, and 1,000 good orders of the key on
                        port 4 from 4 ns after the first tick, no INGRESS_OVERRUNS
                        on any port, RETRACTS 2,000, UNMATCHED 1,000 and no sample
bad_ticks_b             the same key pattern with 2,000 bad ticks on port 0 and
                        2,000 good orders on each of ports 4 and 5, 4 ns and
                        17.44 ns after the first tick, RETRACTS 2,000 and
                        UNMATCHED 4,000
bad_ticks_offsets       1,000 bad ticks on port 0 and 1,000 orders on port 4 for
                        each of eight order offsets across the frame period (0 to
                        23.52 ns in steps of 3.36 ns), a new key each time, no
                        INGRESS_OVERRUNS, RETRACTS and UNMATCHED 8,000
full_pair_ticks         AGE_LIMIT 3. The first tick of a key and its 11 copies on
                        ports 0 and 1, then 11 ticks of colliding keys that fill
                        the eight ways of the pair and the four stash entries,
                        then 80 ticks of the key on each of ports 0 and 1 and 80
                        orders on port 4 at line rate. Every late tick must count
                        in TABLE_FULL (160), with DUPLICATES 11, UNMATCHED 80, no
                        sample, STASH_PEAK 4 and no INGRESS_OVERRUNS
======================  =============================================================

The ``backstep`` run sets the replicas back by holding ``clk_core`` low for
600 cycles. A replica is set back only when it leads U by 256 ns or more at a
sample, and while the core clock runs a sample arrives every 64 core cycles,
so a replica that leads by that much is set back within 64 core cycles. Note
that all eight replicas are set back, not one. The record clock-crossing FIFO
of a port is not drained during the hold, so each port takes at most one
64-byte frame in it. The cycle of waits between two rings described in the
section "Rings, waiting and flush tokens" of the interface specification
needs four orders of one port taken ahead of the set, so it is placed only by
the unit run ``corr_table/slots_full``.

The ``table_full`` run uses the key hash being linear over GF(2). The
testbench finds the numbers whose keys agree with a base key in bits [21:0]
by elimination on the hash of each single bit, so every tick of the run has
the same bank and bucket pair at any table size (the interface
specification gives the bucket bits of both sizes). With the bank otherwise
empty, the first 12 good ticks take the eight ways of the pair and the four
stash entries of the reduced size, and every later good tick counts once in
TABLE_FULL. The model receives these ticks as lost, so their orders count as
unmatched. Two bad ticks are placed after the overflow, because a retract
before it would free an entry at a time the testbench does not control. Four
ticks get no order, and the two of them that were stored must count in
EXPIRED after their deadline, the
guard and one whole sweep, after which more ticks of the same pair must
again fill exactly 12 entries.

The ``full_pair_ticks`` run fills a pair with colliding keys in the same way.
The key's own ticks would also fill it at line rate with AGE_LIMIT 3, one new
entry every 256 ns until the first one is reclaimable, but whether a copy
still PENDING takes the last free entry then depends on the order of one
tick's commit and a later tick's insert. The specification leaves that order
free, so TABLE_FULL and DUPLICATES would not be exact. The copies of the
first tick end 148 ns after it and the colliding keys start 600 ns after it,
so every copy has committed before the fill. The last late tick must start at
least 12 units (768 ns) before the first entry becomes reclaimable, and the
run fails otherwise, so no entry is freed while the late ticks arrive.

The ``reset_storm`` runs draw each reset from ``gsb_reset_item``. Its
fields are the target port, the anchor, the offset from it, the duration in
port cycles, the phase of assertion and release against the port clock, and
what else lands with the reset. The anchor is a frame aimed at the port
(a byte inside or past its header window, a port cycle near its terminate
or after it), a commit write, or one value of a bank's sweep timer. Around
the reset there may be a commit that changes the age and possibly the policy
of group 1, a command swap, a reset of a second port, frames started during
the reset, a start character in the first port cycle after the release, and
a STATUS read in the first core cycle after it. The frame aimed at has
partners on other ports, so its fate shows in the correlator. After each
release the testbench polls the port's STATUS until IN_RESET is clear and
SYNCED is set, waits 24 port cycles for the replica, and only then lets the
port send again. A port without SYNC 6,000 core cycles after its release,
or without a flush token 4,000 core cycles after its reset began, fails the
run, and the cycle watchdog catches any other hang. Each reset is followed
by a tick and an order through the port, which must give exactly one
sample.

The anchor kind and the reset length are drawn with the weights in the table
below. The item draws both in ``post_randomize`` from a randomized pick into
a bag that holds each kind as often as its weight and is refilled when empty,
instead of with ``dist`` constraints. The 13 resets of a run therefore take
every anchor kind exactly as often as its weight, whereas independent draws
would miss a kind of weight 1 in most runs of this length. The run prints the count of each kind and fails if a kind with
a nonzero weight was never drawn.

===============================  ======
Kind                             Weight
===============================  ======
anchor inside a header window    3
anchor past a header window      3
anchor at a frame's terminate    3
anchor between frames            1
anchor at a commit write         2
anchor on a sweep timer value    1
reset of one port cycle          2
reset of 2 to 8 port cycles      2
reset of 9 to 100 port cycles    3
reset of 101 to 400 port cycles  1
===============================  ======

The scoreboard sorts every frame of a reset port into three classes. A frame
that ended more than 1.5 us before the reset began is checked as if there
had been no reset. A frame whose start character came after the reset began
and before the port was ready must have no descriptor. A frame in progress
at the reset, or ended just before it, may be dropped without a descriptor,
retracted by the flush token or given its verdict, and that verdict must be
bad when the reset cut the frame. The fate seen on the channels is then
given to the model, so a retracted tick counts in RETRACTS and is never a
candidate, and every sample and correlator counter of the run is predicted
exactly, within the order-free intervals of the specification. Each reset
must be followed by exactly one flush token of its port, and no flush token
may appear without a reset. After the storm four more commits must
complete, LIVE_FLOOR must equal GENERATION, and once every tick has passed
its deadline, the guard and one whole sweep, EXPIRED must equal the model's
count. The port counters FRAMES, GOOD_FRAMES and BYTES are held to a range,
because the specification does not say whether a frame in progress at a
reset is counted. INGRESS_OVERRUNS and INGRESS_TRUNCATED must stay at zero.
Core resets and port disables are not part of the storm, and neither are
probe frames or records, because ``top_sys`` has no cross-connect and no
enabled ring. In the runs with seeds 51 and 52 (``make test``) the longest
wait from a release to SYNCED was 398 core cycles, and the longest from a
reset to its flush token 482.

The ``unaligned`` run holds every block to the rule of the interface
specification (Top-level ports) that an access with address bit 0 or 1 set is
answered SLVERR, returns zero read data and changes nothing. Each write must
get SLVERR and leave the aligned word as it read before. Every write targets a
writable register whose value differs from the data written, except in the
histogram bins, which are read-only, and at COMMIT, where GENERATION is read
back instead and no commit may follow. Each read must get SLVERR with zero
data, and its aligned word must read non-zero beforehand, so that a read
answered as the aligned word would show. A second unaligned read of
``U_NS_LO`` must leave the time snapshot taken before it. All three values of
bits 1:0 are used for reads and for writes, and one write and one read go to
each of two unmapped blocks, which must also answer SLVERR. ERROR_STATUS and
IRQ_STATUS are cleared first. Every readable register that holds still
without traffic, the two status registers included, is then read before and
after the accesses and must not change. The time snapshot, CYCLES, BANK_OPS
and the correlator's IDLE bit are left out, because they move on their own.

The ``regmap`` run holds the register map of the design to the C header.
A DPI function compiled with ``sw/gsb_regs.h`` evaluates the header's address
macros at the reduced sizes of the interface specification (8 ports, 16
rules, 16 profiles, 16 groups, 4 histograms, 4 probe streams, 8 probe lanes
and 4 rings, so 20 router sources), so the list of addresses is the header's
own rather than a copy.
The run first requires CONFIG0, CONFIG1, the classifier's SIZES and the probe
checker's stream count to report those sizes. Every header address must be
aligned and given once, and an aligned read of it must answer OKAY. The
other words are then probed, each with one read and one write of all ones:

* every word of each 256-byte page that holds a header register,
* the element one past the end of each register array in each dimension,
  where no other register lies (rule 16, histogram 4, probe stream 4, router
  source 20, port 8 at 0x22000 and so on),
* the first word of the upper half of the control, time base, port and DMA
  blocks, which have no shadow registers, the words at offsets 0x0000,
  0x8000 and 0xFFFC of every block where no register lies, the last word of
  each port's 1 KiB, and the first and last word of 0x90000, whose bins
  belong to histograms 16 to 31.

Each probe must get the response that the first matching row of the
response table in the control register section gives: DECERR in blocks 0xC
to 0xF and SLVERR elsewhere, with zero read data. After the probes of each
block ERROR_STATUS must not show TIMEOUT, because a unit that does not answer
also gives SLVERR, and it must show UNIT_ERROR in blocks 0x1 to 0xB and
DECODE in the unmapped blocks. It is then cleared. Finally every header
register outside the frozen bins, which are read-only, is read again and must
hold the value of the first pass, except the time snapshot, CYCLES,
BANK_OPS, the correlator's IDLE bit, the replica LOCKED bits, IRQ_STATUS and
ERROR_STATUS, which move without a write. A register missing from the design fails its
OKAY read, a register in the design at an address that the header does not
give fails the probe of its word when it lies in a probed page or just past
an array, and a register missing from the header stops the build of the DPI
function. The probe set alone is not a sweep of the whole address space.

The ``regmap_a`` to ``regmap_l`` runs sweep the twelve mapped blocks
(0x00000 to 0xBFFFF), one block per run, because one read takes four to six
core cycles and a block of 16,384 words already takes 86 s to 140 s of CPU
on a loaded machine. Each run brings the design up and builds the header list as
``regmap`` does, then reads every aligned word of its block once. A read must
answer OKAY exactly where the header lists a register, and everywhere else
the response that the first matching row of the response table gives, with
zero read data. At the reduced sizes every port is present, so that response
is SLVERR throughout the mapped blocks. ERROR_STATUS is then checked and
cleared as after the probes. The sweep reads only, because a read of an
unlisted word has no side effect and each header register is read once, so
a register that the design decodes at an address that the header does not
give fails wherever it lies in a mapped block. A write decoded at such an
address is caught only where ``regmap`` probes it. Each run prints the
number of words read and of OKAY, SLVERR and DECERR answers beside the
numbers that the header gives, and fails if a count is zero that the header
makes nonzero.

The ``port_counters`` run draws for every port a MAX_LENGTH from 256 to 2,000
bytes and 30 to 50 frames, each good or with one error (bad FCS, a runt of 20
to 63 bytes with a good FCS, an error character, a bad preamble byte, or a
length up to 600 bytes past MAX_LENGTH), with up to 20 gap error words ahead
of it. Half of the oversize frames end 0 to 15 bytes past the end of the word
in which they pass MAX_LENGTH, so that the terminate of many of them falls in
the XGMII word after the one in which the frame is ended, and the run fails if
no frame does so. The PCS model places each gap error word as an error
character in lane 0 of an otherwise idle word, and every port ends with a good
frame, because a gap count is reported with the next frame. The expected
counts come from the stimulus and the port rules of the interface
specification (Port registers, Frame rules), so the rest of an oversize frame
adds no gap error, and a frame with an error character adds the bytes before
it to BYTES. TICK_COUNT, ORDER_COUNT, IGNORE_COUNT, MISS_COUNT and
DEMOTE_COUNT come from the classification function of the testbench under the
committed rules. The run checks no correlator outcome, because the reference
model has no oversize frame or gap error.

The ``port_counters`` and ``random_a`` to ``c`` runs draw their weighted
fields from bags in the same way, one bag per field, with the weights in the
table below. Every item is created once per run, and its bags are refilled
whenever they run empty. The draws of a run outnumber the total weight of
every bag, so each kind with a weight is drawn at least once. Each run prints
the count of every kind and fails if a kind with a weight was never drawn. The
``port_counters`` run takes the frame length and error from its own error
item, so the frame item's length and error bags are checked in the random
runs alone. A kind that is a range takes a uniform value within it.

======================  ====================  ======
Field                   Kind                  Weight
======================  ====================  ======
frame kind (counters)   good                  40
frame kind (counters)   bad FCS               12
frame kind (counters)   runt                  10
frame kind (counters)   error character       12
frame kind (counters)   bad preamble          10
frame kind (counters)   past MAX_LENGTH       16
gap errors (counters)   none                  6
gap errors (counters)   1 to 4 words          3
gap errors (counters)   5 to 20 words         1
frame length (random)   64 to 127 bytes       55
frame length (random)   128 to 1,518 bytes    40
frame length (random)   1,519 to 9,216 bytes  5
frame error (random)    none                  88
frame error (random)    bad FCS               4
frame error (random)    bad preamble          3
frame error (random)    error character       3
frame error (random)    truncated             2
VLAN tags               none                  6
VLAN tags               one                   3
VLAN tags               two                   1
L3 header               IPv4                  5
L3 header               IPv4 with options     2
L3 header               IPv6                  3
idle bytes ahead        12                    8
idle bytes ahead        13 to 64              2
key field mask          all ones              3
key field mask          random, bit 0 set     1
======================  ====================  ======

The ``irq_sources`` run clears IRQ_STATUS after bring-up and then raises each
source twice in random order: a commit (COMMIT_DONE), a command swap and its
scan (HIST_SWAP and QUANTILE_READY), a ``pps_in`` edge (TIME_EVENT), a port
reset and the relock of its replica (LOCK_CHANGE), a DECERR read and a write
to a read-only register (ERROR). IRQ_STATUS must then hold exactly the bits of
that source. With IRQ_ENABLE set ``irq`` must be high, and with it clear
``irq`` must stay low until the bits are enabled and then rise within 12 core
cycles. A write of 1 to the other bits must leave the status and ``irq``
unchanged, and a write of 1 to the bits must clear them and drop ``irq``
within 12 core cycles. PROBE_EVENT and DMA_RING cannot be raised in
``top_sys``, and TABLE_FULL is read in IRQ_STATUS by the ``table_full`` run.

The ``rate`` run draws a rate of 20 to 150 ppm either way and arms it 3 to 12
us ahead in wall time. U counts from zero at the core reset, so the U of core
cycle c is c x INCR truncated to 16 fraction bits, and the testbench finds c
for each capture from its estimate of U, which is off by far less than one
cycle. The bring-up capture must equal the U of its cycle, which also gives
the 24 fraction bits that the capture does not show. A capture 0.3 to 1.5 us
before U_apply must then equal exactly the U of c plus the nominal increment
for every core cycle between the two edges, and a capture 100 to 2,000 cycles
after it must follow the time register rule that cycle k and the seven cycles
after it advance by the old increment and later cycles by the new one. INCR,
STATUS.RATE_ARMED and EVENT.RATE_APPLIED are checked on either side. The time
anchor is then moved to the second capture at the new rate, and 40 tick groups
of ``basic`` traffic must pass every check of the scoreboard with every
replica still locked.

The ``wall_negative`` run steps W after bring-up to 8 us before -1 s, and once
that second has passed, with a step armed at a STEP_TIME below zero, to 6 us
before 0. ``pps_out`` must rise exactly twice, 5 core cycles after the first
cycle at or past -1 s and 0 s, and the time STATUS must show the second step
armed 40 cycles before its U_apply and applied 40 cycles after it. OFFSET[1]
and every snapshot and capture are compared as 80-bit values: W must equal U
plus the offset of the epoch modulo 2^80 and lie below zero. Each CAP_U must
also equal the U of its core cycle as in the ``rate`` run, and ``pps_in``
edges are placed until two captures have been taken in cycles whose CAP_U
would be one fraction bit higher had the U of the detecting cycle been
truncated before the two increments were taken off.

The ``interval_swap`` run sets INTERVAL_PERIOD to 3,000 to 4,500 core cycles
and sends 80 to 110 tick groups 300 to 400 ns apart. FROZEN_INTERVAL is polled
every 24 cycles, and each frozen interval must follow the previous one by one
and at the programmed period within 100 cycles. Its COUNT of every histogram
is read at once and added up. After the timer is turned off no interval may
freeze, SWAPS must equal the timer swaps seen, and a command swap closes the
last interval. The counts over all intervals must then equal the correlator's
SAMPLES and the model's sample count, histograms 2 and 3 must stay empty, and
the last frozen bank must match the model.

The ``no_map_swap`` run writes every ring THRESHOLD and QUANTILE_FRACTION
between two bursts of traffic, and COMMIT_STATUS must show MAP_DIRTY clear
before the commit. After the commit GENERATION must have moved by one while
the router's INTERVAL, ACTIVE_BANK, SPLIT_ACTIVE and SWAPS and the engine's
FROZEN_INTERVAL keep their values, also after the second burst. A command swap
must then freeze the interval that was active before the commit, and the COUNT
of its histograms must add up to the correlator's SAMPLES, so both generations
were counted in one interval. A second command swap starts a scan, and the
same writes and a commit issued during it must be accepted within 100 core
cycles, with COMMIT_LATENCY at most 64, no HELD_SCAN and no swap. Finally MAP
of source 1 is written with the value it holds, which must set MAP_DIRTY, and
its commit must increment SWAPS and INTERVAL, flip ACTIVE_BANK, set SPLIT_GEN
to the new generation and freeze the previous interval. A third burst is then
checked against the model.

The map commit bound is one scan (NUM_HISTS x 531 core cycles, 2,124 in the
reduced build), plus the 64 cycles that the interface specification allows a
map commit held by the scanner beyond it, plus the 35 cycles from the COMMIT
write to T_c of a commit with a free slot and no hold. It is 2,223 core cycles
in the reduced build and 17,091 at full size. Both map commit runs take the
histogram count from CONFIG0.

The ``map_commit_queued`` run waits for idle banks and sends 70 tick groups
300 ns apart. After 1,500 core cycles a command swap freezes the first
interval and starts a scan, and a quarter scan later a second command swap
must show SWAP_PENDING. MAP of source 1 is then moved to histogram 2 and
COMMIT is written, which must be answered OKAY. GENERATION is polled until it
moves, which must happen within the bound, and COMMIT_LATENCY and
COMMIT_LATENCY_MAX must not exceed it. Right after acceptance SWAP_PENDING
must be clear and SPLIT_GEN must hold the new generation. After the traffic
has drained, SWAPS and INTERVAL must have moved by two, FROZEN_INTERVAL must
name the interval after the one active at the start, and COMMIT_COUNT must be
one. The interval of the old map and the last interval must each match the
model bin by bin.

Both map commit runs poll FROZEN_INTERVAL every 24 cycles. Each frozen
interval must follow the previous one by one, and a read of any other number
fails the run. The COUNT of every histogram is read as soon as its interval
is seen frozen, and the sums over all intervals must equal, per histogram,
the samples that the map of their generation sends there, and in all the
correlator's SAMPLES, the router's HIST_SAMPLES and the model's count. SWAPS
must equal the intervals frozen, and SWAP_CONFLICTS must stay zero.

The ``map_commit_interval`` run sets INTERVAL_PERIOD to half a scan, which
starts a timer swap and its scan at once, and writes MAP and COMMIT an eighth
of a scan later. A write of THRESHOLD 0 is issued on its own thread right
after the COMMIT write. The commit must be accepted within the bound, and the
threshold write must be answered within the bound plus 200 cycles for the
classifier copy. An unanswered write ends the run, because it holds the
write channel. Otherwise the traffic drains, the timer is turned off and a
command swap closes the last interval. The run has a watchdog of 150,000 core
cycles.

The ``max_length_in_frame`` run sets MAX_LENGTH to 9,216 on every port with
RX_ENABLE clear and sends a good 3,356-byte tick on port 0, with its order on
port 4 after the tick. 150 ns after the tick's SOF the host writes
CONTROL = 2, MAX_LENGTH = 1,518 and CONTROL = 3 to port 0, and the tick must
still be on the wire when the last write is answered. The tick must end good,
and its order must give one sample with the model's latency. A 1,518-byte
and a 1,600-byte frame and a 64-byte tick, with its order on port 5, follow
on port 0. Port 0 must count four frames, three of them good and one
OVERSIZE, and the 1,600-byte frame adds the 1,520 bytes up to the end of the
word in which it passed the limit. The probe EtherType is not changed during
a frame in this run, because the words of a probe frame reach only the probe
checker, whose stimulus and model belong to ``top_probe``.

The ``age_max`` run commits each age limit to groups 1 and 2 and reads it back
from GROUP_ACTIVE before any tick is sent. The deadline d64(tick) + A + 1 lies
2.09 ms after the tick at the largest limit, so every order of the run is a
candidate and must give one sample. The three ``one_key`` runs program group 0
as all-match with AGE_LIMIT 3,000 (192 us), one tick rule and one order rule,
and map it to histogram 0 as a linear map of 128 ns bins, so the 54 us burst
of ``one_key_rate`` spreads over about 420 bins. Each order frame takes 84
bytes on the wire (start and preamble, 64 bytes, terminate and 11 idles), one
frame every 26.88 ns. The specification puts no limit on the number of orders
of one key, and the ingress must take them all.

The two ``one_tick`` runs use the same settings with a burst of ticks in
place of the orders. Each round of ticks starts 1 us after the ports fall
idle, and the order on port 4 follows 1 us after the last tick. Every tick
after the first is a copy of a VALID tick, so DUPLICATES must equal the number
of ticks sent less one whichever copy commits first. The order must give one
sample with the latency from the tick of earliest SOF, which is the copy that
survives. The number of ticks of one key is not limited either.

These runs check their outcome at the ports as well as on the channels. SAMPLES
must equal the number of orders sent, UNMATCHED, REPEATS, EXPIRED, TABLE_FULL
and RETRACTS must be zero, DUPLICATES must be zero outside the ``one_tick``
runs, and the port counters must show every frame sent and no overrun. The
frozen bank of each mapped histogram must hold one count per order. Each bin
must hold at least the samples whose model latency, widened by 1 ns and one
sample unit, falls inside it, and at most those that may fall inside it.


A histogram index at or past the reduced build's histogram count is expected
to answer SLVERR, as the register map section of the interface specification
gives for every index past the build's count.

``make seeds N=<count>`` runs further seeds of the random run and prints
PASS or FAIL for each.

The same harness also builds the full configuration (``GSB_CFG_FULL``: 32K
table entries, 256 rules, 32 histograms) as ``dv/top/top_full``. Its run
``worst_short`` drives eight ports of 64-byte frames at line rate for 3 us with
the 100 us age limit (1,563 units of 64 ns). The long case runs outside CI
as ``make full_long`` on the same build, with 120 us of traffic from four
distinct tick feeds, so that it reaches steady state over more than one age
limit. Both require no table-full count, no ingress overrun and no lost
tick, order or histogram count. The runs ``age_max``, ``one_key_rate``,
``one_key_ports``, ``one_tick_rate``, ``max_length_in_frame``,
``bad_ticks_a``, ``bad_ticks_b`` and ``bad_ticks_offsets`` of ``top_sys``
also run on this build, with the same checks. There ``bad_ticks_b`` sends
1,000 frames a port.

Cover points
============

The cover points are covergroups of ``gsb_coverage``, collected when the
testbench is built with ``--coverage-user``. Every bin is listed below with
the runs that hit it. Verilator ignores ``binsof`` in a cross, so the
header shape is one coverpoint whose value is 12 x VLAN depth plus 3 x L3
type plus L4 type (L3 type 0 none, 1 IPv4, 2 IPv4 with options, 3 IPv6, and
L4 type 0 none, 1 UDP, 2 TCP).

=========================  =================================  ================
Cover point                Bins                               Runs
=========================  =================================  ================
cg_frame.cp_vlan           depth 0, 1 and 2                   basic, random_*
cg_frame.cp_l3             none, IPv4, IPv4 with options,     basic, random_*
                           IPv6
cg_frame.cp_l4             none, UDP, TCP                     basic, random_*
cg_frame.cp_outcome        tick, order, ignored, demoted      basic, random_*
cg_frame.cp_err            good, bad FCS, runt, code error,   basic, random_*
                           preamble error, truncated
cg_frame.cp_shape          the 30 shapes an Ethernet parser   random_*, shapes,
                           can produce (``untagged``,         ip_options
                           ``one_tag``, ``two_tags``, ten
                           each)
cg_frame.x_outcome         each L3 type crossed with each     basic, random_*,
                           outcome (16)                       shapes
cg_first_match.cp_outcome  sample, unmatched order, repeat    all runs with
                                                              traffic
cg_all_match.cp_outcome    sample, unmatched order            all runs with
                                                              traffic
cg_corr.cp_event           expired tick, duplicate,           expiry, basic,
                           retract, stash use, table full,    table_full
                           order waiting on a PENDING tick
cg_reset.cp_domain         reset of port 0 to 7 and of the    port_reset,
                           core under traffic                 core_reset
cg_pps.cp_pps_step         ``pps_in`` detected in or after    pps, pps_epoch
                           the apply cycle of a step, old or
                           new epoch captured
cg_step.cp_step_flag       a flagged sample after a step      step
cg_swap.cp_split           command swap between two           swap
                           same-bin samples
cg_sweep.cp_timer          order descriptor taken while the   sweep_race,
                           sweeper is on its bucket pair,     sweep_wide,
                           timer 63 (``in_cycle``) and the    sweep_hold
                           three cycles on either side
cg_commit.cp_port          commit accepted while a port is    commit,
                           in a frame                         commit_busy,
                                                              commit_b2b
cg_commit.cp_classifier    commit accepted with a descriptor  as above
                           in the 16 core cycles before
cg_commit.cp_correlator    the same with a verdict            as above
cg_commit.cp_router        the same with a sample             as above
cg_commit.cp_histogram     the same with a histogram request  as above
cg_commit.cp_back_to_back  a commit within 64 cycles of the   commit_b2b
                           previous one
cg_reset_storm.cp_anchor   reset in a header window, past     reset_storm_*
                           it, at a frame's end, between
                           frames, near a commit, on a
                           sweep timer value
cg_reset_storm.cp_fate     frame in progress at a reset       reset_storm_*
                           dropped, retracted by the flush
                           token, given its verdict
cg_reset_storm.cp_commit   commit accepted while a port is    reset_storm_*
                           in reset, and after its release
                           before it is ready
cg_reset_storm.cp_length   reset of one port cycle, and       reset_storm_*
                           longer
cg_reset_storm.cp_ports    one port in reset, two at once     reset_storm_*
=========================  =================================  ================

In each of ``untagged``, ``one_tag`` and ``two_tags``, bin 0 is a frame
without an IP header, and bin 3 x (L3 type - 1) + L4 type + 1 covers the IP
shapes (bin 1 IPv4 without UDP or TCP, bin 9 IPv6 with TCP).

The shape values 1, 2, 13, 14, 25 and 26 are the ``ignore_bins``
``l4_without_ip``. They would be L4 ports without an IP header, which the
parser never produces because the L4 header is parsed only after IPv4 or
IPv6. They are not counted in the target.

The sweep race places each tick from the sweeper rule alone. The sweeper
stands on one bucket pair per bank for 64 core cycles, so the testbench reads
the sweep position of the tick's bank once, predicts the cycle at which the
pair is swept, and chooses a tick key whose cycle falls 1 to 6.5 ns after a
64 ns boundary of U. The tick's SOF is then set so that its deadline plus the
guard is that boundary. The orders start long after the deadline, so the
expected outcome does not depend on which of the order and the sweeper frees
the tick: four unmatched orders, one expired tick and no sample per trial.
The sweep position is an internal probe (``sweep_bucket_q`` and
``sweep_timer_q`` of each correlator bank). It places the frames and samples
``cg_sweep``, and no check depends on it. The ``in_cycle`` bin (timer 63
when the descriptor is taken) follows the alignment of the sweep collision
case in the correlator unit test.

The ``sweep_wide`` run places 16 trials in the same way and spreads the four
orders of each trial over the eight cycles from four before the sweep cycle
to three after it, each offset twice in every four trials. The descriptor
latency of each order port is measured once, and an order's descriptor moves
by about one core cycle with the phase of its port clock, so each offset also
reaches the timer values next to it. Both runs measure the latency with one
order per port, 200 ns apart. Orders that arrive together are taken by the
classifier one per cycle, and the wait would otherwise be counted in the
latency of every port but the first.

The ``late`` bins need a sweep that is issued after its cycle. No operation
holds its bucket pair, so a sweep waits past its cycle only for a write-back
to its sub-array, for result credits or for a replay. Bins ``late[1]`` and
``late[2]`` are therefore excluded from the coverage targets, and ``late[0]``
is hit. The ``sweep_hold`` run was written for the earlier bank, in which an
insert, tick commit or retract held the sweep. Each trial sends a tick of the trial's bank and left
bucket on port 4. Its insert is issued when its descriptor is taken, and its
tick commit, or its retract when its FCS is bad, after its verdict. The
specification does not give the delay from the descriptor to either issue, so
the holding tick's descriptor is aimed at one of the 22 cycles before the
sweep cycle, each once with a good FCS and once with a bad one. Three orders
of the trial's key are aimed at 1, 2 and 3 cycles after the sweep cycle.

Every order matches a live tick of group 2 (all-match) sent 600 ns before, so
each gives one sample. A lone tick of the same bank and left bucket is
never ordered and becomes reclaimable two to three 64 ns units before the
sweep cycle. EXPIRED is read after the last trial's sweep cycle and before any
trial pair is swept again, and it must equal the number of trials whichever
operation frees each tick. The good holding ticks are not ordered either and
expire at the next visit of their pairs, which the run waits for. The
counters at the end of the run must then hold the values below.

==============  ========  ================================================
Counter         Expected  Source
==============  ========  ================================================
SAMPLES         132       three orders in each of the 44 trials
UNMATCHED       4         the four orders that measure the port latency
EXPIRED         66        a lone tick per trial and the 22 good holding
                          ticks
RETRACTS        22        the bad holding ticks
FCS_ERRORS      22        port 4, and 0 on every other port
==============  ========  ================================================

The run also prints, from the sweep position probe, the cycle at which each
holding tick's descriptor was taken and the timer of the last cycle each
sweeper spent on its trial pair. No check depends on either. On the earlier
bank, in the run with seed 49 the holding descriptors were taken from 21 cycles before the sweep
cycle to the sweep cycle itself, and the sweepers left 23 trial pairs at
timer 0 and 21 at timers 1 to 5, so those sweeps were held for 1 to 5 cycles.

The hits of ``cg_sweep`` in the three sweep runs with their fixed seeds, on
the earlier bank, are listed below.

==========  ==========  ==========  ==========
Bin         sweep_race  sweep_wide  sweep_hold
==========  ==========  ==========  ==========
early[0]    0           5           0
early[1]    5           8           0
early[2]    12          8           0
in_cycle    12          9           0
late[0]     11          8           28
late[1]     0           0           21
late[2]     0           0           11
==========  ==========  ==========  ==========

The ``pps_epoch`` run places a ``pps_in`` edge so that it is detected in the
cycle before a step's apply cycle, in the apply cycle, or one or two cycles
after it, twice each, over four forward and four backward steps. The
captured U lies two increments before the detecting cycle, so an edge
detected up to the cycle after the apply cycle has a captured U before
U_apply, and one detected two cycles after it has a captured U at or after
U_apply. CAP_EPOCH must be the epoch in force at the captured U, which is
the old epoch in the first three cases and the new one in the last, and
CAP_W must be the captured U plus the offset of that epoch. The edges
detected in or after the apply cycle sample ``cg_pps``.

The busy flags of ``cg_commit`` are taken from the internal channels, so a
unit counts as busy when traffic passed its output in the 16 core cycles
before the commit was accepted (descriptors for the classifier, verdicts for
the correlator, samples for the router and histogram requests for the
histogram engine).

A commit while a DMA ring is full is covered by ``gsb_dma_coverage`` in
``top_dma``, because the record DMA is not present in ``top_sys``.

Every test is built with ``--coverage-line`` and ``--coverage-user``, and
every run writes its own coverage file, because ``get_coverage()`` returns 0
in Verilator. ``make coverage`` merges the files of the last ``make test``
with ``verilator_coverage --write`` and reads the merged database. Line
points are statement blocks, including each case item and else-if arm.
Branch points are both arms of every ``if`` (an implicit ``else`` included)
and both sides of every ``?:``. Code points are counted in ``rtl/`` only and
merged over instances and runs, so a point counts as hit when any instance
hit it in any run. Lines and branches are reported per unit and in total
against the 90% target. ``dv/coverage_exclusions.txt`` lists every excluded
point with its reason (the simulation models of the RAM macros, and constant
functions evaluated only at elaboration). A run without a coverage file
fails the target, unless it is a listed known failure that stopped on
``$fatal``.

The cover points of this plan are the points of the merged database whose
page is ``v_covergroup``. Points with a ``bin_type`` of ``ignore`` or
``illegal`` are exclusions and are not counted, and a bin is hit when its
count is not zero. The RTL's own cover properties are not cover points of
this plan.

Over every top-level test (``top_sys``, ``top_probe``, ``top_dma``,
``top_full`` and ``top_env``), with their fixed seeds, the 128 bins of this
plan outside ``cg_reset_storm`` and of the probe and DMA cover points below
must be hit (``make coverage TESTS="top_sys top_probe top_dma top_full
top_env"``). The 15 bins of ``cg_reset_storm`` are hit by the two
``reset_storm`` runs, read from their own coverage files, and ``make
coverage`` over the whole suite must hit all 143 bins. The unit tests hold
no cover points.

Probe and record DMA runs
=========================

Testbench
---------

The probe and DMA testbenches (``dv/top/top_probe`` and ``dv/top/top_dma``)
use the same reduced top, port clocks and PCS models, and add three
components of ``gsb_tb_io_pkg``, listed below. They observe only the
top-level ports and the registers.

===================  =======================================================
Component            Contents
===================  =======================================================
gsb_axi_mem          AXI4 write memory on ``m_axi_*``: random ready and
                     response timing, programmed latency, responses out of
                     order across IDs, error responses on request for every
                     ID or one, stray responses on an ID with no burst in
                     the memory, and the checks below, with the memory
                     image
gsb_xconnect         loops a port's ``xgmii_txd`` into another port's
                     receive PCS after a fixed delay, and drops, duplicates,
                     holds back behind a chosen number of later frames or
                     flips chosen bits of whole frames
gsb_io_model         bit-serial PRBS, the probe frame check, the sequence
                     and PRBS lane models of the checker, and the record
                     fields
===================  =======================================================

The memory checks every burst for INCR bursts of 16-byte beats, at most 16
beats, no 4 KB or 256-byte crossing, whole strobes, ``wlast`` on the last
beat only, stable payload while stalled, at most 32 bursts outstanding and no
valid during reset. Data beats that arrive before their address are held and
given to the next addresses in order, with data of at most eight bursts
ahead. The outstanding
count is address handshakes minus write responses, and the response of an
edge is taken before its address handshake, because the record DMA counts a
burst from its choice and a burst accepted in that edge was chosen before. It is reset with the
core, as the record DMA section requires.

The cross-connect takes the transmit SOF time as the port clock edge that
samples the start character on ``xgmii_txd`` plus 320 ps per lane, and the
receiving PCS places the start character in the first lane at or after that
time plus the delay. The delay is SOF to SOF, as the probe latency is.
Frames cut through, and each byte is passed on once four more have been
captured, so frames of any length keep the delay with the port clocks at
independent offsets. A start is never placed in a word that holds a
terminate, because the port discards such a start. A frame cut by a transmit
reset is passed on with the bytes sent, an error character and a terminate.
The probe latency target is checked against the programmed delay for every
frame that the cross-connect did not hold, duplicate or queue behind those,
and every sample is also held to 1 ns of the time measured between the two
lanes.

The checker model follows the chain, match, reference and window rules of
the probe section bit by bit, so every stream and lane counter is compared
exactly. Probe samples are counted in the histograms (linear map, shift 0)
and their minimum and maximum give the worst latency error. When the DMA is
present, every record is also matched to its received frame. Correlator
records are matched to the order and tick frames by port and frame tag, and
the NumPy script ``dv/scripts/hist_records.py`` recomputes each frozen
histogram, its statistics and its quantiles from the records of its interval.

The ``bit_errors`` run reads PROBE_EVENT in IRQ_STATUS and the LOCKED bits
of the checker's STATUS at fixed points: before the first probe, after the
first lock, after the single errors, after the two bursts, at the end, and
around a third burst in word 178 of a 1,500-byte probe, which makes lane 1
lose lock in one frame and relock in the next, 3.3 us later. The lane model
names the payload word that decides each lock change, and the change is
placed from the receive edge of that word's last valid byte to 64 core
cycles later, as the probes section bounds it. A word received from 64
cycles before a commit barrier to 600 cycles after it gets 130 more cycles
for the assembler's wait (four barriers in a row). A wait leaves up to 106
records in the record FIFO, and they drain at 0.186 per core cycle while a
probe frame arrives, so a word that follows the wait can be late too.
PROBE_EVENT must be set when a lock change lies wholly between the last write
of 1 to the bit and the read, and clear when none can, and each point must see
the changes it is placed for (gains only, losses only, both or none). LOCKED
must equal the lane state of the model. Around the third burst both registers
are read in turn from the receive SOF of the frame, and a change seen in one
must show in the other 12 core cycles later. IRQ_ENABLE holds PROBE_EVENT
alone. ``irq`` is sampled 12 core cycles after every access, and it is also
recorded at every core cycle and held to the model between every two
instants at which either may change, except within 12 core cycles of a write
to IRQ_STATUS or IRQ_ENABLE and within the bound of a lock change.

The ``lock_random`` run draws both links (PRBS order and a length of 400 to
1,500 bytes) and three sets of LOCK_RUN (96 to 200 words), LOCK_WINDOW (24
to 400 words) and LOCK_THRESHOLD (0 to 10 bits). Each set is written while no
probe is on a link. After the second and third the next frame of each link is
dropped, so both lanes start a new chain under the new settings. Each set is followed by ten
bursts of bit errors, drawn as a ``lock_burst_item``: the link, the frame,
one to six payload words over a span of up to 120 words, and from one error
below the threshold to three above it. STATUS and IRQ_STATUS are read in
turn for the whole run, and every read is checked as above. PROBE_EVENT is
cleared once the bound of the change that set it has passed. Every lock
change that no other change of its lane comes near must have a LOCKED read
that ends within one poll before its window and another that starts within
one poll after it. Where no change of another lane comes near either, a
change seen in one register must show in the other 12 core cycles later, as
around the third burst of ``bit_errors``. ``irq`` is held to the model over
the whole run. The long lock runs keep each relock well clear of its loss,
so the two are told apart.

The ``lock_commit`` run places lock changes inside commit barriers. Port 0
sends 1,500-byte PRBS31 probes to port 1 every 3.3 us, port 1 sends 256-byte
PRBS15 probes back every 625 ns, and LOCK_RUN (40 to 120 words) and
LOCK_THRESHOLD (2 to 6 bits) are drawn once. Twelve rounds each flip one to
four bits more than the threshold in one payload word of a frame, on the
two links in turn, and write one to three commits in a row. The first
commit write starts 10 to 100 ns per commit ahead of the loss, or in every
fourth round ahead of the relock that follows it. Three of these rounds
write a single map commit. Three more rounds disable a stream in the
checker for one generation and enable it again with T_c 15 ns ahead of the
receive SOF of a frame, which then starts a new chain and must lose lock at
its first payload word. Every commit is timed from COMMIT_LATENCY, which
must place the acceptance between the write and the COMMIT_COUNT read that
shows it. A frame takes the generation of the last T_c at or before its
receive SOF, and one within 5.7 ns of a T_c may take either. STATUS,
COMMIT_STATUS and IRQ_STATUS are read in turn for the whole run,
PROBE_EVENT is cleared as in ``lock_random``, and every read and ``irq``
are held to the model as there. COMMIT_STATUS is also read back to back
from each commit write until the barrier has completed. The stream and lane
counters, the generation of every probe record, and the count and latency
range of each histogram interval closed by a map commit are compared with
the model. At least four losses and two gains must be decided inside a
barrier, from a COMMIT write to the last read that still shows it.

The ``lock_window`` run writes LOCK_WINDOW and LOCK_THRESHOLD between two
frames of a chain, in the middle of a window, on each lane in turn
(1,500-byte PRBS31 and 1,000-byte PRBS7 probes, LOCK_RUN 100). Its steps are
listed below. Each sets up a window whose outcome under the new values
differs from the outcome under the old ones, and the lane model, which
judges each word with the values in force, must show the outcome given.
The counters, LOCKED, PROBE_EVENT and ``irq`` are then checked as in
``lock_random``.

===========================  ===========================  ====================
Write                        Errors in the next frame     Outcome
===========================  ===========================  ====================
LOCK_WINDOW 64 to 1,000      3 in the word that ends the  loss at the second
                             old window, 2 three words    word
                             later
none (LOCK_THRESHOLD 4)      3 in the last full word      no loss
LOCK_THRESHOLD 4 to 2        none                         loss at word 0
LOCK_THRESHOLD 2 to 8, in a  6 in word 30                 no loss
window without errors
LOCK_WINDOW 1,000 to 100,    5 in word 40, 4 in word 95   loss at word 95
more than 100 words counted
===========================  ===========================  ====================

The ``lock_in_frame`` run writes LOCK_WINDOW and LOCK_THRESHOLD while a
probe frame reaches the lane, with one link sending at a time (2,000-byte
PRBS31 probes from port 0, then 1,700-byte PRBS7 probes from port 1). A
register write takes effect at an edge of its span, from the edge that
completes both handshakes to the edge of its response, and a payload word is
checked between the receive edge of its last valid byte and its lock change
bound. The first word that takes the new value can therefore be any word
from the first whose bound reaches the write span to the first received
after the response, about 57 words. The lane model is run once for each of
them, with the new value from that word on. The lane counters and LOCKED,
read once the link is quiet, must equal the outcome of one of these words,
and that word then stands for the rest of the run, including the timing of
its lock changes. The write must fall inside the frame, and a write held
over to the next frame must give an outcome that differs from every allowed
one. The steps are listed below. LOCK_RUN is 100, except in the second step,
where 200 keeps the relock out of the frame so that the counters show the
word.

===========================  ===========================  ====================
Write                        Errors in the frame          Outcome
===========================  ===========================  ====================
LOCK_WINDOW 100 to 1,000,    3 in the word 90 words       loss at the second
20 words before the old      before the old end, 2 three  word
window end                   words after it
LOCK_THRESHOLD 4 to 2, at    3 in word 20                 loss at the first
word 130                                                  word that takes the
                                                          write
LOCK_WINDOW 65,535 to 20,    3 in word 10, 3 in word 160  no loss
at word 100
LOCK_THRESHOLD 4 to 8, at    3 in word 10, 4 in word 160  no loss
word 100
===========================  ===========================  ====================

The ``lock_barriers`` run reaches the limit of three pending barriers while
the lanes lose and gain lock. Its links and drawn lock settings are those of
``lock_commit``. Each of twenty rounds flips one to four bits more than the
threshold in one payload word and, 40 to 56 ns ahead of the loss or, in
every fourth round, of the relock after it, writes a train of four to six
commits back to back. A COMMIT write refused with SLVERR is repeated at
once. A refused write shows the previous commit still queued at its
handshake, and an accepted one shows it accepted by its response, which
brackets every acceptance and so every T_c. A barrier cannot complete before
its T_c, so three barriers are certainly pending from the latest acceptance
of the third commit of a train to the earliest T_c of the first. A commit
accepted before the earliest T_c of the commit three places before it
breaks the limit. Every COMMIT_STATUS read must show BARRIER set exactly
when BARRIERS is not 0, and BARRIERS no lower than the number of commits
certainly between acceptance and T_c. COMMIT_COUNT and GENERATION are read
after each train. A frame may carry any generation from that of the last T_c
certainly before its receive SOF to that of the last one possibly before
it, within 5.7 ns. LOCKED, PROBE_EVENT, ``irq``, the stream and lane
counters and the generation of every record are checked as in
``lock_commit``, and every loss that a round places must be found at its
word in the model. At least four losses and two gains must be decided while
three barriers are certainly pending, and a COMMIT_STATUS read must fall
there too.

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
top_probe/bit_errors       single errors, a random error rate and three
                           bursts that break lock, exact error, checked and
                           unlocked bit counts and relock, PROBE_EVENT,
                           LOCKED and ``irq`` held to 64 core cycles from
                           the deciding word of each lock change
top_probe/lock_random      random lock settings in three phases and 30
                           random bursts around the threshold, LOCKED,
                           PROBE_EVENT and ``irq`` read throughout and held
                           to 64 core cycles from every deciding word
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
top_probe/stray            a probe held back while 63, 64 and 80 later
                           frames of its stream pass (one reordered, two
                           late), and a stream delivered for 5 us to a port
                           it is not bound to, with exact MISROUTED, LOST and
                           RESEEDS
top_probe/lock_commit      lock losses and relocks inside one to three
                           commit barriers, map commits and a stream
                           disabled for one generation, with the generation
                           of every record and each histogram interval
top_probe/lock_window      LOCK_WINDOW and LOCK_THRESHOLD raised and lowered
                           in mid-window on both lanes
top_probe/lock_in_frame    LOCK_WINDOW and LOCK_THRESHOLD written while a
                           probe frame reaches the lane, each outcome that
                           of a word the write span allows
top_probe/lock_barriers    trains of four to six commits back to back, three
                           barriers pending at lock losses and relocks, the
                           commit limit and BARRIERS checked
top_dma/basic              four rings of 16 to 128 records, random ready and
                           latency, wraps and read index updates, NumPy
                           recomputation of every histogram
top_dma/peak               seven order ports at 0.49 records per core cycle,
                           1 us response latency, no record dropped
top_dma/overload           the same at 0.54 records per cycle, records
                           written and dropped reported
top_dma/burst_limit        the peak traffic with every write response 2 us
                           (960 core cycles) after its last beat, so the
                           limit of 32 outstanding bursts binds. The count
                           at the AXI4 ports reaches 32 and never 33, every
                           written record is checked in ring order, and the
                           drops equal the records offered minus those
                           written, all at the staging.
top_dma/full_commit        a commit while ring 0 is full, exact DROP_FULL,
                           then the host drains the ring
top_dma/threshold          three threshold changes by commit, none of which
                           opens a new histogram interval
top_dma/errors             a SLVERR and then a DECERR response each stop
                           ring 1, which the host restarts
top_dma/core_reset         core reset with a burst on the write channel and
                           the host stopped first, a register read in the
                           first cycle after it, every ring register read
                           back at its reset value
top_dma/moderation         IRQ_COUNT 16 on ring 0 and IRQ_TIMEOUT 3,000 on
                           ring 1 (IRQ_COUNT 64), each event seen on ``irq``
                           and both IRQ_STATUS registers and cleared by
                           writing 1, no event without records
top_dma/step               a forward step of 1 us to 2 ms or a backward step
                           of 1 to 10 us while 300 pairs are in flight, the
                           step flag, order epoch and wall time of every
                           record
top_dma/clear_edge         sixteen CLEAR writes, each at a random time or
                           aimed at a due write response, among records
                           written (ring 0), staging drops behind held
                           write channels (ring 1), SLVERR stops and
                           stopped drops (ring 2), and full drops and stray
                           responses (ring 3), with every counter and
                           pointer read after each
top_dma/enable_edge        ring 0 enabled and disabled ten times at random
                           against its records while ring 1 runs, some
                           disables aimed at a due write response, STATUS
                           read around each enabling write, the pointers
                           after each write, ENABLE refused while BUSY and
                           RING_SIZE while enabled, and the fate of every
                           sample
=========================  ==================================================

The ``step`` run of ``top_dma`` arms the step 12 to 30 us after a snapshot
of U, so that about half of the 300 pairs lie on each side of it. The apply
time on the testbench clock is taken from the snapshot read and is known to a
few core cycles. A record whose tick or order starts within 40 ns of it is
not checked for its flag and epoch. For every other record the step flag must
be set exactly when the tick and the order lie on different sides, the order
epoch must be 1 after the step and 0 before it, and the wall time must be the
order's U plus the step for epoch 1. At least one record must carry the flag.

The ``clear_edge`` and ``enable_edge`` runs check the edge rules of the
record DMA registers at the ports. A register write takes effect at an edge
between its handshakes and its response (Control registers), so the model
tries every edge of that span, and the rule holds when one edge explains
every reading. Write responses are seen at the AXI4 ports, so WRITTEN,
ERRORS, STRAY_RESPONSES and the write index are predicted exactly for each
edge. The ring check of a record is not seen at the ports. The model places
it between the end of the order frame and 1 us later, a bound of the
testbench's own, so drop counts and RECORD_NUMBER are held to a range, and a
sample whose range meets an edge may fall either way. Every record of every
burst, including failed bursts and bursts answered after a disable, is
matched to its sample and checked for its record number and address.

In ``clear_edge`` the counters read after each phase must equal, for one edge
of the CLEAR span, the events counted after that edge, and the pointers must
equal the records seen and the host's read index. In ``enable_edge`` a
STATUS read answered before the enabling write's span must show ENABLED
clear and one started after it set. A sample whose ring check lies inside an
enable period for every edge of the two spans must have a record or be one
of the staged records discarded at the disable (RECORD_NUMBER minus the
records seen), and a sample outside every period must have none. The samples
without a record must equal DROP_STOPPED plus the discarded records, and
the write index and WRITTEN must stop at one edge of each disabling write.

Cover points
------------

The probe and DMA cover points are the classes ``gsb_probe_coverage`` and
``gsb_dma_coverage`` of ``dv/top/env/gsb_io_coverage.sv``. Their sample
functions take plain counts and addresses, and each is called after the
testbench has compared those counts with its model, so a bin is hit only by
a checked outcome. The bins are listed below.

==========================  ============================================  =====================
Cover point                 Bins                                          Intended runs
==========================  ============================================  =====================
cg_prbs_lane.cp_order       PRBS7, PRBS15, PRBS23, PRBS31                 top_probe/latency,
                                                                          top_probe/mixed
cg_prbs_lane.cp_lock        a lane gained lock                            every probe run
cg_prbs_lane.cp_loss        a lane lost lock                              top_probe/bit_errors,
                                                                          top_probe/lock_random
cg_prbs_lane.cp_relock      a lane gained lock again after a loss         top_probe/bit_errors,
                                                                          top_probe/lock_random
cg_prbs_lane.cp_bit_errors  ERROR_BITS counted                            top_probe/bit_errors,
                                                                          top_probe/first_word
cg_prbs_lane.cp_misrouted   MISROUTED counted                             top_probe/stray
cg_stream.cp_lost           LOST counted                                  top_probe/seq_faults
cg_stream.cp_duplicate      DUPLICATE counted                             top_probe/seq_faults
cg_stream.cp_reorder        REORDERED counted                             top_probe/seq_faults
cg_stream.cp_late           LATE counted                                  top_probe/stray
cg_ring.cp_written          records written                               every DMA run but
                                                                          top_dma/errors
cg_ring.cp_drop_full        DROP_FULL counted                             top_dma/full_commit
cg_ring.cp_drop_staging     DROP_STAGING counted                          top_dma/overload
cg_response.cp_resp         OKAY, SLVERR, DECERR                          top_dma/errors
cg_burst.cp_end             a burst up to the 256-byte boundary, and a    top_dma/basic
                            burst that stops short of it, which only the
                            flush timer issues
cg_irq.cp_cause             moderation event by IRQ_COUNT and by          top_dma/moderation
                            IRQ_TIMEOUT
cg_commit.cp_ring_full      a commit while a ring is full                 top_dma/full_commit
cg_limit.cp_peak            32 bursts outstanding at the AXI4 ports       top_dma/burst_limit
==========================  ============================================  =====================

The probe testbench constructs ``gsb_probe_coverage`` and samples it after
its counter checks. The DMA testbench samples ``cg_ring`` for each ring once
its WRITTEN count equals the records the host checked and its drops equal
the samples without a record, ``cg_commit`` once DROP_FULL and the commit
latency of the full ring are checked, ``cg_irq`` once a moderation event
is seen on ``irq`` at the predicted cycle, and ``cg_limit`` once the peak
outstanding count of a run is found equal to the limit. ``cg_burst`` and ``cg_response``
are sampled on every address and response handshake of ``m_axi_*``, which
the memory model checks as it takes them. The errors run does not sample
``cg_ring``, because it compares only the counters of ring 1 after each
error. The overload run drops records only at the staging, because its ring of
4,096 records never fills, so DROP_FULL is hit by the full_commit run alone.
The 11 DMA bins other than ``cg_limit`` are hit by the eight top_dma runs
ahead of ``burst_limit``, which hits ``cg_limit``.

The moderation model counts the records of each OKAY response, taken from
the ``awlen`` of the oldest burst of that ID, and places an event at the
response that brings the count to IRQ_COUNT, or IRQ_TIMEOUT cycles after
the response that took the count from zero. The specification gives no
delay from that event to ``irq``, so the testbench accepts a rise from 1 to
12 core cycles after it (4 cycles were seen in both phases).

Port unit benches
=================

The port tests ``port_rx``, ``port_reset``, ``port_commit``, ``port_overrun``
and ``port_tx`` share one build (``port_env``) of a single ``gsb_port`` with a
byte-level receive model, and ``port_sys`` runs two ports with the time base
and the port replicas. In every run of both benches the window and verdict
lanes of each port end at the classifier model ``port_cls_model``, which
follows the classifier's rules for one port (Classifier registers,
Verdicts and Commit barrier). The model does not hold windows for a commit
barrier, so the runs that need one stop the window lane themselves.

The rules and checks of the model are listed below.

==========================  ==================================================
Rule or check               Behaviour
==========================  ==================================================
ready pattern               ``win_ready`` and ``vrd_ready`` are drawn every
                            core cycle from an item randomized with the run's
                            percentages (100 unless the run sets them, and
                            always 100 in ``port_sys``)
first offer                 a window or marker is taken at the earliest in the
                            cycle after the one in which it is first offered
reset hold                  no window is taken while ``port_in_reset`` is
                            high, nor from its rise until the flush token has
                            been accepted and a further 0 to 40 core cycles
                            have passed. The lag stands for the second
                            consumer and is drawn once per token. A core reset
                            ends the hold, because no flush token follows it.
``a_offer_held``            a refused window is offered unchanged in the next
                            cycle, unless a port or core reset has begun
``a_verdict_after_window``  a frame verdict is accepted only while some window
                            taken since the last flush token still lacks its
                            verdict
==========================  ==================================================

Every run of ``port_env`` also accounts for each frame against the port
counters. A frame that the receive model starts must either be delivered,
with its window and then its verdict, or be dropped whole as an ingress
overrun. The account is kept over intervals that begin and end where no frame
is in flight, and the checks made at the end of each interval are listed
below.

==========================  ==================================================
Counter                     Must have moved by
==========================  ==================================================
FRAMES                      the frame verdicts delivered, each of which
                            follows a delivered window
INGRESS_OVERRUNS            the frames started by the model less the windows
                            delivered
INGRESS_TRUNCATED           the delivered verdicts with the truncated flag
==========================  ==================================================

A port or core reset drops frames without a sign on the lanes (a window held
at the reset is dropped with its verdict while its frame stays counted), so
an interval that contains a reset is not checked. The ``port_reset`` runs
restart the account after each flush token or core reset and check the
traffic between resets. A CLEAR in ``port_rx/regs`` restarts it too. A run
fails unless it checks at least one interval with frames. In the runs that
force losses, ``port_rx/marker_probe_cut`` ends with 34 overruns and no cut,
``port_rx/long_stall`` with 9 overruns, ``port_overrun/marker_stall``
with 3 overruns and 1 cut, and ``port_overrun/cut_refusal`` with 63 overruns
and 8 cuts (``make test``). In every run, a START that the record FIFO refuses
with 22 or more free entries fails the run unless a frame has been cut and
its bad verdict has not yet been delivered.

The runs ``port_rx/marker`` and ``port_rx/marker_probe`` time every
generation marker from the first port cycle whose replica time is at or past
its T_c to the core cycle in which the marker is first offered on the window
lane, where it leaves the port. No delay may exceed the shortest delay of the
run, that of a marker from an idle port, by more than 25 core cycles
(52.1 ns). The specification lets a marker leave one header window
(23 core cycles) and the take cycle of that window later than from an idle
port, and one cycle is added because
the record crossing rounds each delay up to a core clock edge. The delay is
not timed at the take, because the take also contains the classifier's own
wait. The same runs check that every window and marker is taken 1 to 8 core
cycles after its first offer, the classifier's wait with no barrier pending.
Both runs print the range of each figure, and a marker that misses the limit
is reported with the wait of the offer taken ahead of it.

The run ``port_reset/reset_ready_window`` also checks that the windows held
when the reset begins are dropped, with their verdicts, and that the flush
token arrives within 2,000 core cycles. The run ``port_reset/reset_flush_hold``
stops the verdict lane across six port resets, so that the frames after each
SYNC are received while the flush token waits. Every window of those frames
must be delivered after the token with its verdict, and the run fails unless
the hold refused an offered window at least once. Each run prints the number
of reset holds and of cycles in which a hold refused an offered window.

The run ``port_reset/reset_counters`` reads every counter of the port before
and after three port resets (one that cuts a frame whose window went out, one
of an idle port, and one held for 300 port cycles with frames on the wire).
The counters must be unchanged, each reset must be followed by exactly one
flush token, no token may be offered while ``rst_port_n`` is low, and the
token must be offered within 5 core clock edges of the release. The run
``port_rx/rx_enable_traffic`` clears ``RX_ENABLE`` inside a 1518-byte frame,
which must be received and counted with a good verdict, then sends frames
that must be refused without a window, a count or a gap error.

The run ``port_rx/settings_in_frame`` follows the host procedure for a
setting (``RX_ENABLE`` clear, write, ``RX_ENABLE`` set) inside a frame. It
lowers MAX_LENGTH from 9216 to 1518 about 150 ns into a good 3,356-byte
frame, and changes PROBE_ETHERTYPE from 0x88B5 to 0x1234 inside a 1,500-byte
probe frame. Both frames must end good with the values they started with (no
OVERSIZE count, 188 probe words), and the frames after them, in every start
lane and back to back, must be judged with the new values. The run
``port_rx/probe_type_edge`` issues the same writes 0 to 6 port cycles after
the start word of a 200-byte probe frame, 28 times, so that the new
EtherType can reach the port before the frame's second word. An accepted
frame must give a good verdict and its 25 probe words, and a refused one
nothing. The run fails unless both cases occur and at least one accepted
frame saw the change within four port cycles of its start.

The run ``port_overrun/marker_refused_start`` holds the window lane while
minimum frames arrive back to back, so the record FIFO refuses their STARTs
for room, and places a T_c inside the stream (two T_c 2 ns apart in the later
rounds). Every marker brought by a refused START must reach the window lane
in order and ahead of each window of its generation, and the run fails unless
one refused START brought two markers. The run ``port_reset/reset_status``
reads STATUS at the first core edge after ``rst_port_n`` rises, where
IN_RESET must be set and SYNCED and LOCKED clear, and again once the FIFOs
accept. The run ``port_rx/window_edge`` sends every length from 119 to 137
bytes in every start lane.

The run ``port_rx/preamble_cut_b2b`` sends, for each start lane from 0 to 6,
a start character, 0 to 6 preamble bytes and a terminate in one word, and a
whole frame in the next word, a probe frame in every second round. For each
pair FRAMES, GOOD_FRAMES and GAP_ERRORS must move by exactly one and
PREAMBLE_ERRORS and RUNTS not at all, one window and one verdict must be
delivered, and a probe frame must report one gap error in its end fields.

The run ``port_sys/release_commit`` issues a commit in the first core cycle
after ``port_in_reset`` of port 0 falls, before the port has its SYNC, and
requires the commit barrier and the SYNC to complete within 4,000 core
cycles. Its barrier model counts a port in reset or not yet synchronized as
arrived, as the classifier does.

Unit runs for specification figures
===================================

Most unit tests are described in their own testbenches. The unit runs below
check figures and rules of the interface specification that no top-level
run measures.

========================  ==========================================================
Test or run               Purpose
========================  ==========================================================
cls_verdict/held_flush    a flush token of port 2 is still held at the classifier
                          when a second reset of the port begins, and the verdict
                          consumers stall after the reset. No window of the port
                          may be taken until the last token that the port sends
                          for the two resets has left both verdict outputs
corr_table/mark_taken     a later tick of port 0 takes the seven low tag bits of
                          a tick that waits in its ring, and an order of port 6
                          waits on the earlier tick. The order must hold its
                          ring until that tick retires, with WAITS and BANK_OPS
                          as in the model
corr_table/step_back      the replica of port 0 is set back by 2 us while an order
                          of port 0 holds its ring ahead of a PENDING tick, and
                          by 4 us after a tick has retired and its ring emptied.
                          An order of port 6 waits on the tick in both cases and
                          must be released when the tick retires, so WAITS,
                          each bank's BANK_OPS less its sweeps, the samples and
                          the unmatched and expired counts equal the model's
corr_table/slots_full     after the replica of port 1 is set back by 1.5 us, four
                          orders of port 0 take every retry slot waiting on ticks
                          of port 1 queued behind an order that waits on a tick of
                          port 0. The run checks that the slots are all taken,
                          that both rings drain within 1,000 core cycles once the
                          time passes the stale limit of the four ticks, and that
                          the samples and counters equal the model's, which
                          holds a ring head while its four slots are taken
corr_table/mark_ahead     an order of port 0 retires, the replica of port 0 is set
                          back by 1 us, and a tick of port 0 held in its ring
                          loses its mark to a later tick. An order of port 6
                          waits on it, and the rule by SOF ends the wait while
                          the tick is PENDING. WAITS must exceed the model's
                          count by at least one and by at most the core cycles
                          of that interval divided by P + 3, and the bank's
                          BANK_OPS less its sweeps by the same number
corr_table/mark_behind    an order of port 6 waits on a tick of port 0 (1 us age
                          limit) whose mark was taken, and reaches its ring head
                          after the tick retired and port 0, set back again,
                          took a long tick with an earlier SOF. The order must
                          count as unmatched and the tick as expired, with the
                          samples and counters of the model of the marks
corr_table/age_top        age limits of 32,767, 32,740 and 32,704 units, each with
                          a tick answered by three orders 1.0 to 1.6 us later
                          and an unmatched tick, and for 32,767 a tick sent to
                          the stash by eight others on its bucket pair. Every
                          order must give its sample, nothing may expire within
                          2 ms, and the unmatched ticks must count in EXPIRED
                          once their deadline plus the guard has passed
corr_table/one_key        a committed tick, then 2,000 back-to-back 64-byte orders
                          for its key on one port (one every 26.88 ns), and in
                          run ``one_key4`` 500 on each of four ports (0.62
                          operations per cycle on one bucket pair). Every order
                          must give its sample, the counters and each bank's
                          BANK_OPS less its sweeps must equal the model's, and no
                          descriptor or verdict may wait more than 20 core cycles
                          at the intake. ``corr_full`` has the same two runs
corr_table/one_tick       2,000 back-to-back 64-byte ticks of one key on one port,
                          and in run ``one_tick4`` 500 on each of four ports
                          with SOFs 3 ns apart (0.62 operations per cycle on
                          one bucket pair), then one order 1 us after the last
                          tick. Every tick after the first is a copy, so
                          DUPLICATES must equal the number of ticks less one,
                          with one sample and no table full or unmatched order.
                          The counters and each bank's BANK_OPS less its sweeps
                          must equal the model's, and no descriptor or verdict
                          may wait more than 20 core cycles at the intake. Run
                          ``one_tick_bad`` gives every seventh tick of
                          ``one_tick4`` a bad FCS, and RETRACTS must count
                          those ticks. ``corr_full`` has ``one_tick`` and
                          ``one_tick4``
corr_table/one_key_mixed  1,000 back-to-back ticks of one key on each of ports 0
                          and 1 and 1,000 orders of the key on each of ports 4
                          and 5, the orders from 200 ns after the first tick.
                          Every order must take its sample from the first tick
                          under all-match, with the counters, BANK_OPS and
                          intake waits checked as for ``one_tick``
corr_table/key_random1    constrained-random bursts of 24 to 120 frames, each on a
                          pool of one to three keys of one bank that share a
                          bucket, both buckets or only the bank. Ticks use up to
                          four of ports 0 to 3, and 30% of them have a feed
                          copy with the same SOF on another port. Orders use up
                          to four of ports 4 to 7, and one port for each key of
                          a first-match group. Frames are mostly 64 bytes, SOF
                          steps 0 to 10 ns, verdict delays up to 300 ns and up
                          to 35% of ticks bad. Samples, counters and each
                          bank's BANK_OPS less its sweeps must equal the
                          model's, no descriptor or verdict may wait more than
                          20 core cycles at the intake, and the run fails
                          unless it reaches every corner case listed below.
                          Run ``key_random2`` has another seed, and
                          ``corr_full/key_random`` the full size
corr_table/bad_ticks_a    1,000 back-to-back 64-byte ticks of one key with a bad FCS
                          on each of ports 0 and 1, 13.44 ns apart, and 1,000 orders
                          of the key on port 4 from 4 ns after the first tick. Run
                          ``bad_ticks_b`` has 2,000 bad ticks on port 0 and 2,000
                          orders on each of ports 4 and 5, and ``bad_ticks8`` eight
                          rounds of 250 frames a port on two feed and two order
                          ports, each on a new key with its order offset stepped
                          across the tick period. Run ``bad_ticks1`` repeats
                          ``bad_ticks8`` with one feed and one order port. Every
                          tick must count in RETRACTS and every order as unmatched,
                          with no sample and no descriptor or verdict waiting more
                          than 20 core cycles at the intake. WAITS is checked as
                          described below. ``corr_full`` has ``bad_ticks_a`` and
                          ``bad_ticks_b``
corr_table/full_pair      the bucket pair of a key and the stash of its bank are
                          filled with ticks of the key, one per 64 ns under an age
                          limit of 0, so that none is a copy of another and none is
                          a candidate a unit later. Ticks of the key then follow at
                          line rate on ports 0 and 1 with orders on port 4 (ports 4
                          and 5 in ``full_pair2``), ending three units before the
                          first filler can be reclaimed. Every insert of the burst
                          fails, so TABLE_FULL must count every burst tick and every
                          order must be unmatched. Four rounds step the order
                          offset, and samples, counters, BANK_OPS and intake waits
                          are checked as for ``one_key``. ``corr_full`` has
                          ``full_pair``
corr_table/late_copy      a 1,005-byte tick of port 0 and five 64-byte copies of
                          port 1 that commit before it, under an age limit of 3
                          units. Orders of port 4 at line rate wait for the long
                          tick and take its sample, two orders of port 6 take theirs
                          from the first short copy while the long tick is past its
                          deadline, and a 1,024-byte order of port 5 is looked up
                          around the long tick's commit, which frees that copy, and
                          counts as unmatched. Every order verdict lies at least 32
                          core cycles from the long tick's. Sixteen rounds step the
                          lookup of port 5 across 64 ns. DUPLICATES must count five
                          a round, some lookup of port 5 must fall within 8 core
                          cycles of the long tick's verdict, and samples, counters,
                          BANK_OPS and intake waits are checked as for ``one_key``.
                          ``corr_full`` has ``late_copy``
corr_table/line_random1   constrained-random rounds on three keys of one bucket
                          pair, drawn with ``randomize()`` on the items
                          ``line_round_item`` and ``line_frame_item``. A round is
                          one of the patterns of ``bad_ticks``, ``full_pair`` or
                          ``late_copy``, or a mixed round of 8 to 31 frames a port
                          with 10% to 60% of the ticks bad, on one or two feed ports
                          and one or two order ports at line rate. In a quarter of
                          the rounds each order follows a tick of a feed port by
                          less than 1 ns, and a quarter of the late-copy rounds have
                          a bad long tick, whose retract releases the orders that
                          wait for it. Samples, counters and BANK_OPS are checked as
                          for ``bad_ticks_a``, intake waits as for ``one_key``, and
                          the run fails unless it reaches every corner case listed
                          below. ``corr_full/line_random`` has 24 rounds
ctrl_commit               threshold and quantile fraction writes leave MAP_DIRTY
                          clear and their commit is accepted within 64 cycles
                          while the scanner is busy, a write of its own value to
                          router MAP 0, 4 and 31 and to histogram MAP_CONFIG and
                          MAP_OFFSET 0 and 31 sets MAP_DIRTY and gives a map-swap
                          commit, and a map write that times out sets nothing
corr_table/tag_restart    a tick of port 5 takes the tag of a tick cut by a port
                          reset and an order of port 6 waits on it. The order must
                          hold its ring until the tick's verdict, 950 ns after the
                          cut tick retires, so WAITS and each bank's BANK_OPS less
                          its sweeps equal the model's counts
corr_table/failed_insert  the bucket pair and the stash of one bank are filled,
                          and in each of eight rounds a tick, an order, a tick
                          and an order of a new key on that pair arrive 2 to 4 ns
                          apart, so each lookup is issued while the failed insert
                          ahead of it is in the pipeline. The ticks must count as
                          table full and the orders as unmatched with no wait,
                          and each bank's BANK_OPS less its sweeps must equal the
                          model's count of one per operation
corr_table/alias          a tick is sent to the right half by a filler in its
                          left bucket, and an order follows it within 1 to 4 ns
                          with a key that differs from the tick's only in
                          key[11:10], which the left half does not compare at
                          the reduced size. In each of eight rounds the order
                          must count as unmatched with no wait, with BANK_OPS
                          checked as for ``failed_insert``
corr_table/refill         a committed tick of a 1 us group is kept until its
                          deadline plus the guard have passed. Samples of another
                          key held at the output then stop its bank while the
                          insert and commit of a new tick of the same key and the
                          lookup of an order for it are queued, so the three
                          issue back to back. In each of four rounds the order
                          must sample the new tick, and EXPIRED must count only
                          the old one
corr_table/stash_commit   the ``directed_d`` case of a tick that goes to the
                          stash with its commit right behind its insert, under a
                          watchdog of 500,000 core cycles (about 40 s of CPU
                          time), so that an operation repeated without end fails
                          within the CPU-time limit of the test runner
dma/channel_hold          traffic on every ring through 2,000 cycles of awready
                          low and then 2,000 of wready low, with every record
                          written in order or dropped for staging, and none
                          dropped for a full ring
dma/clear_edge            CONTROL.CLEAR taken from two edges before to two edges
                          after the edge at which a drop, an OKAY response, a
                          SLVERR response or a stray response is counted, with
                          DROP_STOPPED, WRITTEN, ERRORS and STRAY_RESPONSES
                          checked against the write timing of the DMA registers
dma/data_first_burst      traffic on every ring with ``awready`` held low until
                          the memory has taken every beat of the next burst.
                          Every burst must be addressed after its data, with
                          data of at most eight bursts ahead and every record
                          written. A master that waits for ``awready`` before
                          ``wvalid`` stops here, which a watchdog of 2,000
                          cycles without a handshake reports
dma/data_first_valid      the same with ``awready`` held low only until
                          ``wvalid`` of the next burst is seen
dma/enable_edge           one record whose ring check falls from one edge before
                          to three edges after a write that sets ENABLE, and the
                          same around a write that clears it, with RECORD_NUMBER
                          and DROP_STOPPED checked against the write timing
dma/exokay                every burst of ring 0 answered EXOKAY, which must count
                          as OKAY in WRITTEN and the write index, with no error
                          count, stop or interrupt
dma/late_okay             OKAY responses after ENABLE is cleared and after an error
                          stop, none counted in WRITTEN, the write index or the
                          moderation count
dma/moderation_disable    a ring disabled with three records counted raises its
                          timer event while disabled and none when ENABLE is set
                          again, and a count of eight left by a disable is
                          cleared by ENABLE
dma/moderation_meet       IRQ_COUNT reached by a second response 198 to 202
                          cycles after the first, with IRQ_TIMEOUT 200. Up to
                          200 cycles apart one event is expected, and beyond it
                          two, the second IRQ_TIMEOUT after the second response
dma/peak_ring512          one ring of 512 records, the smallest that the
                          specification gives for the peak rate at 1 us memory
                          latency, takes 20,000 records at one record every two
                          cycles with no drop
dma/read_index_high       the host writes each read index with random bits
                          above 2S - 1 in rings of 128 and 256 records, which
                          must be ignored by the ring check, so no record is
                          dropped
dma/saturation            DROP_FULL, DROP_STAGING, DROP_STOPPED, ERRORS and
                          STRAY_RESPONSES preloaded to 0xFFFFFFFE stay at
                          0xFFFFFFFF after three more events, and CLEAR takes
                          them to zero
hist_engine               every scan timed from ``hist_swap`` to ``quantile_ready``
                          against CFG.num_hists x (CFG.num_bins + 19) cycles plus
                          one cycle per overlapping bin read, with one scan that has
                          no bin read held to the bound exactly
port_overrun/cut_refusal  eight rounds in which minimum frames reach the record
                          FIFO with 22 or more free entries while the START of
                          a cut frame is still in it. Each must be dropped as an
                          ingress overrun, with exactly one cut per round and
                          the frame accounting of every round (32 such drops
                          in ``make test``)
port_reset/reset_carry    a port reset while the assembler carries the gap
                          errors of a frame it dropped, a frame waits in the
                          record FIFO and gap errors wait in the port domain.
                          Every counter must then move by the model's counts of
                          the frames after the reset alone, so GAP_ERRORS moves
                          by the two gap error words sent after the SYNC
probe_chk/lock_run_write  40 frames, each starting a new error-free PRBS31 chain,
                          with LOCK_RUN lowered from 24 to 4 one cycle later in
                          each frame. No bit error may be counted, and each
                          chain must lock once and lose lock only at the next
                          chain (also in ``probe_chk_full``)
probe_chk/partial_tail    one bit error in the last bit of the last full payload
                          word of a locked lane, followed by a partial word of
                          1 to 3 bytes (PRBS31), 1 to 2 (PRBS23) or 1 (PRBS15),
                          with a PRBS7 and a full-word case beside them, under
                          LOCK_RUN 1 and 0. Each must move ERROR_BITS by exactly
                          1 and lose no lock (also in ``probe_chk_full``)
probe_chk/restart_edge    a CONTROL.RESTART write at 18 cycle offsets across 12
                          good verdicts of one stream, taken one per cycle, each
                          frame two numbers ahead of the last. Every counter,
                          EXPECTED, STARTED and sample must match the model,
                          which restarts the stream at the first frame whose
                          verdict is taken at most three cycles before the
                          write (also in ``probe_chk_full``)
probe_chk/restart_clear   the ``restart_edge`` writes with CLEAR set as well, so
                          the stream counters must hold the counts of the
                          restarted frames alone (also in ``probe_chk_full``)
probe_gen/clear_edge      a CONTROL.CLEAR write at 24 cycle offsets to the frame
                          ends of a lane sending back-to-back 64-byte probes.
                          FRAMES must count only the frames whose last word is
                          written from the second cycle after the write is taken
router_merge              at the reduced size (4 probe streams, 8 probe lanes) MAP
                          of source 20, the first past 16 + streams, answers
                          SLVERR, and so do MAP_ACTIVE of source 20 in every slot
router_hist/past_count    router MAP of source 0 with a HIST value past the reduced
                          build's four histograms in every settings slot, slot 0
                          included, under traffic and timer swaps. Every swap must
                          complete with the engine's assertions on, and the counts
                          of the last interval must equal the model's
router_swap/reset         a router reset during a map split under traffic, with a
                          STATUS read in the first cycle after the release. No
                          sample may be taken until the scanner first reads idle,
                          every register reads its reset value, a SWAP written
                          meanwhile gives one swap of bank 0, interval 0, and
                          STATUS then reads bank 1, interval 1
router_swap/same_cycle    the interval timer fires in the cycle of a SWAP write
                          while the scanner is busy. Exactly one swap must follow
                          the scan, and the next timer swap must come exactly one
                          period after it
time_base/cap_clear       CTRL.CLEAR written at sixteen cycle offsets around the
                          capture of a ``pps_in`` edge, with CAP_COUNT 0 for a
                          capture before the write's cycle and 1 for one in it
                          or after it, and PPS_CAPTURED set every time
time_base/cap_exact       24 ``pps_in`` edges at varied cycle phases, before and
                          after a rate change and a step below zero, with
                          CAP_U, CAP_W and CAP_EPOCH equal to the model U of
                          the core edge before the input edge (40 fraction bits
                          truncated to 16), its epoch and that U plus the
                          offset, and CAP_COUNT 24
time_base/pps_negative    with the second shortened to 20,000 ns, steps that take
                          W to 8,000 ns before -20,000 ns and, past that second,
                          to -6,000 ns. ``pps_out`` must rise 5 cycles after W
                          reaches -20,000 ns, zero and 20,000 ns, and at no
                          other time
time_base/reset_count     U advancing by the increment in each of the first twelve
                          cycles after a core reset
time_base/short_reset     a core reset that spans two clock edges, the shortest
                          that the reset synchronizer releases, after W has
                          passed a whole second, with a U_NS_LO read in the first
                          cycle after it and no PPS pulse or event for 3,000
                          cycles
time_base/snapshot_cycle  U_NS_LO reads accepted 0 to 5 cycles after six core
                          resets and twelve more at random cycles, with U, W and
                          SNAP_EPOCH against U of the third cycle before each
                          read, counted from the reset with the reset
                          increment, the rest of each snapshot read up to 300
                          cycles later
time_base/time_base       whole seconds with PPS_OUT_EN clear, rate changes
                          armed at ten cycle offsets around the apply cycle of a
                          3,000 ns step, and steps and rate changes re-armed at
                          cycle offsets around the re-arm guard before and after
                          the apply, with the SLVERR boundary checked to the cycle
time_replica              steps and rate changes re-armed just outside the re-arm
                          guard, just inside it and in their apply cycles, and
                          steps re-armed after their apply with port 0 held about
                          180 ns behind the core, with no replica applying a
                          change that the core replaced or missing one it applied
========================  ==========================================================

The runs ``key_random1``, ``key_random2`` and
``corr_full/key_random`` drive both correlator lanes at once from a
schedule drawn with ``randomize()`` on the items ``stress_burst_item`` and
``stress_frame_item``. The model applies a descriptor when the intake takes
it and a verdict when the verdict lane takes it. The specification fixes
neither how soon the core issues the table operation of either, nor which of
a descriptor and a verdict, or of the verdicts of two ports, reaches a bank
first. The driver therefore holds a descriptor or verdict wherever the
outcome, WAITS or BANK_OPS would depend on that order, and every remaining
disagreement with the model is a fault. The holds are listed below, and each
run prints how many frames each of them held.

============================================  ==============================
Held item                                     Until
============================================  ==============================
lookup whose earliest candidate a tick        32 core cycles after that
commit or retract of its key has changed      operation
lookup or tick verdict offered while the      the other one is taken
other kind is offered for the same key
tick verdict whose tick a lookup or order     32 cycles after that lookup or
commit waits on                               order commit
tick verdict with the key and SOF of          32 cycles after that verdict
another tick verdict
verdict of a key after an order commit of     32 cycles, plus 8 for each
the key issued again                          order of the key issued again
                                              together
order verdict                                 32 cycles after the insert of
                                              every tick of its key with a
                                              SOF not after its own, and
                                              after any tick commit or
                                              retract that changed its
                                              earliest candidate
insert                                        fewer than 8 entries, counting
                                              those freed in the last 32
                                              cycles, belong to keys that
                                              share either of its buckets
any verdict                                   16 cycles after its descriptor
                                              and 4 after the previous
                                              verdict of its port
============================================  ==============================

The last hold is needed because the table operations of verdicts of one port
taken on consecutive cycles fall behind, so the verdict of another port taken
just after them can reach the table first. Orders released together by one
tick reach the table one after another, up to about 45 core cycles after the
verdict that released them. A first-match key takes its orders on one port,
because two orders that compete for one first-match tick may take the sample
in either order. The table never fills in these runs, so placement in the
stash is not exercised.

Each run counts the corner cases below as the model meets them, and it fails
unless every one occurs.

=============================  =================================================
Corner case                    Event
=============================  =================================================
order behind a retract         an order commit issued again by the retract of
                               the tick it waited for
order behind a duplicate       an order commit within 8 cycles of a tick commit
                               freed as the duplicate of a VALID copy of the same
                               SOF on a higher port
late copy                      a tick commit that frees the VALID copy of a
                               later SOF
lookup behind its insert       a lookup that waits on a tick inserted at most
                               four descriptors before it
port tie                       an earliest candidate chosen by port between two
                               entries of the same tick time and state
=============================  =================================================

The line-rate runs ``bad_ticks_a`` to ``line_random1`` send every
descriptor and verdict at its time, with no hold, and the model applies each
when the intake takes it. Their patterns keep every outcome independent of
how soon the core applies either lane. A mixed round lasts less than the age
limit of its group, so every tick of a key in it is a copy of the first, and
every tick is 64 bytes long, so each tick commit meets its copies in SOF
order. Only the full-pair rounds fill the table.

In ``bad_ticks_a`` to ``bad_ticks1`` and ``line_random1`` a lookup can be
taken within a few core cycles of the verdict of a tick of its key, so the
stimulus does not fix whether the lookup, or the order commit after it,
finds that tick PENDING. WAITS is then checked by its parts. The bank's
BANK_OPS less its sweeps and less the model's table operations gives the
order commits that the core issued beyond the model's. Added to the model's
order commits that waited, they give the order commits that found a PENDING
candidate, which must not be negative, and the rest of WAITS must lie
between zero and the number of lookups into the bank. The other banks'
BANK_OPS and every other counter and sample must equal the model's.

Each line-rate run also fails unless its rounds reach what they are built
for: a lookup within 8 core cycles after a bad verdict of its key
(``bad_ticks``), a failed insert for every good burst tick in the model
(``full_pair``) and one late copy a round (``late_copy``). Run
``line_random1`` counts the corner cases below as the model meets them, and
it fails unless every one occurs.

==============================  =================================================
Corner case                     Event
==============================  =================================================
lookup behind a bad verdict     a lookup taken within 8 core cycles after the
                                verdict of a bad tick of its key with a SOF not
                                after its own
order behind a retract          an order commit issued again by the retract of
                                the tick it waited for
lookup behind a failed insert   a lookup at most four descriptors behind an
                                insert of its key that found no room
table full                      a tick commit whose insert found no room
late copy                       a tick commit that frees the VALID copy of a
                                later SOF
lookup beside a late copy       a 1,024-byte order looked up within 8 core
                                cycles of the verdict of the long tick that
                                frees its candidate
duplicate in SOF order          a tick commit freed as a copy of an earlier
                                VALID tick
==============================  =================================================

Layout configuration
====================

The layout configuration (``GSB_CFG_LAYOUT``) is not one of the two sizes of
the interface specification, but a build of it must also be free of hangs
and of lost or duplicated samples. Its correlator has 2 ports, 2 stash
entries per bank, a 4-entry bank queue and a 4-entry sample FIFO. The
correlator unit testbench of ``dv/unit/corr_table`` is built at that
configuration as ``dv/layout/corr_layout``, and each of its runs checks every
sample and counter against the table model. The build takes about 170 s of
CPU and the three runs about 35 s, so the test runs outside CI as
``make layout_test``. The runs are listed below.

=============  =============================================================
Run            Purpose
=============  =============================================================
burst          256 lookups into bank 0 at one per core cycle, no intake
               stall allowed
burst_matched  the same lookups, each on a committed tick of its own, so
               that 256 order commits give 256 samples through the 4-entry
               sample FIFO, at most one intake stall cycle per sweep of the
               burst
held           48 all-match orders of one tick behind a sample output held
               for 3,000 cycles, so the result credits of the bank run out
=============  =============================================================

A 4-entry bank queue does not absorb the sweeps of a long burst. Each sweep
of bank 0 during the burst holds the intake for one cycle (4 stall cycles in
260 cycles), and the intake then takes one descriptor per cycle again. The
specification lets the correlator hold descriptors behind a full bank queue,
so ``burst_matched`` allows one stall cycle per sweep, one sweep per 64 core
cycles. ``burst`` keeps the zero-stall rule that the full and reduced sizes
meet and is listed as a known failure, although its counters match the
model.

The other runs of the correlator testbench drive tick ports 0 to 3 and order
ports 4 to 7, which a two-port build does not have, so they are not run at
this size. The system testbench is not run at this size either, because
several of its runs (``port_reset``, ``flush``, ``sweep_hold``,
``table_full``, ``ingress_jumbo`` and the random runs) address ports 2 to 7
or expect the 4 stash entries of the reduced size.

Traceability
============

Each functional requirement of the Grassbird-XLM requirements statement is
listed below with the top-level runs that check it at the ports of
``gsb_top`` (``xgmii_*``, ``s_axil_*``, ``m_axi_*``, ``irq``, ``pps_*``)
against the reference model or the programmed settings. Register read-back
counts as a port check. A comparison made only on the internal channels of
``top_sys`` (descriptors, verdicts, samples, histogram requests), in a unit
testbench or by a cover point does not appear in the table. Runs are named
by testbench and run, and ``top_sys`` is left out of the names.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Requirement
     - Checked at the ports
     - Runs
   * - Requirements 1, XGMII ports and 320 ps byte-lane timestamps
     - probe latency of every probe within 1 ns, record latency and wall
       time of every correlator record within 1 ns, histogram bins of the
       latencies
     - top_probe/latency, top_dma/basic, top_dma/peak, basic, random_a to c
   * - Requirements 1, classification from the first 128 bytes, FCS verdict
       commits or retracts
     - classifier counters, correlator RETRACTS, SAMPLES and UNMATCHED,
       histogram read-back, no record for a bad frame
     - port_counters, basic, shapes, ip_options, random_a to c, top_dma/basic
   * - Requirements 2, sizes at the worst case
     - TABLE_FULL and INGRESS_OVERRUNS zero, histogram counts of every
       sample, at the reduced and the full size
     - worst, ingress_64, top_full/worst_short (``make full_long`` outside CI)
   * - Requirements 3, shadow registers, one commit, 8-bit generation
     - GENERATION, COMMIT_COUNT, COMMIT_LATENCY within 64 core cycles, the
       generation and tick generation of every record, the settings of each
       generation in the histograms and rings
     - commit, commit_b2b, commit_busy, map_commit, top_dma/threshold,
       top_dma/full_commit, top_probe/commit_lane
   * - Requirements 3, bank swap on the interval timer or on command, no
       sample counted twice or lost
     - frozen interval numbers and spacing, SWAPS, counts over all
       intervals, frozen bins and statistics of each swap
     - interval_swap, swap, map_commit, no_map_swap, map_commit_queued,
       map_commit_interval, random_a to c, top_dma/basic
   * - Requirements 4, ingress never stalls, histograms never drop, the DMA
       counts its drops
     - port counters with no overrun or cut, histogram counts, DROP_FULL and
       DROP_STAGING against the records offered
     - ingress_64, ingress_jumbo, worst, one_key_rate, one_key_ports,
       one_key_four, one_tick_rate, one_tick_four, bad_ticks_a, bad_ticks_b,
       bad_ticks_offsets, full_pair_ticks, top_dma/overload,
       top_dma/burst_limit, top_dma/full_commit
   * - Units, port front end
     - FRAMES, GOOD_FRAMES, BYTES and every error counter, MAX_LENGTH, gap
       errors
     - port_counters, ingress_64, ingress_jumbo, max_length_in_frame
   * - Units, time base
     - captures against the programmed rate, step offsets, CAP_U, CAP_W and
       CAP_EPOCH, ``pps_out`` timing and width, record wall time across a
       step, wall time below zero
     - rate, step, pps, pps_epoch, wall_negative, top_dma/step
   * - Units, port time replica
     - probe latency at +100 and -100 ppm, LOCKED in every port's STATUS,
       timestamps after a rate change, LOCK_CHANGE
     - top_probe/latency, rate, irq_sources, backstep
   * - Units, classifier
     - histogram read-back of frames on every header shape, classifier
       counters
     - shapes, ip_options, random_a to c, port_counters
   * - Units, correlator
     - UNMATCHED, EXPIRED, TABLE_FULL, STASH_PEAK, DUPLICATES, REPEATS,
       RETRACTS and SAMPLES, histogram read-back
     - basic, expiry, age_max, review, flush, table_full, sweep_race,
       sweep_wide, sweep_hold, backstep, one_tick_rate, one_tick_four
   * - Units, probe generator
     - every transmitted probe frame on ``xgmii_txd`` (length, EtherType,
       sequence, timestamp, PRBS, FCS), generator counters
     - top_probe/latency, top_probe/first_word, top_probe/commit_lane
   * - Units, probe checker
     - stream and lane counters, lock and relock, exact bit-error counts,
       LOCKED and PROBE_EVENT at each lock change
     - top_probe/bit_errors, top_probe/lock_random, top_probe/lock_commit,
       top_probe/lock_window, top_probe/seq_faults, top_probe/stray
   * - Units, sample router
     - source and generation of every record, threshold filter, router
       counters
     - top_dma/basic, top_dma/threshold, top_probe/mixed
   * - Units, histogram engine
     - bins, underflow and overflow, statistics and quantiles of frozen banks
       recomputed with NumPy
     - basic, swap, map_commit, random_a to c, top_dma/basic
   * - Units, record DMA
     - AXI4 bursts, ring contents, drop counters, outstanding limit, error
       stops, interrupt moderation on ``irq``
     - every top_dma run
   * - Units, control
     - access rules, register map, commit registers, interrupt sources on
       ``irq``
     - unaligned, regmap, regmap_a to l, commit_busy, irq_sources,
       top_dma/moderation, top_probe/bit_errors
   * - Acceptance 2, one sample per committed pair with the model latency,
       bins equal the count, nothing from a bad FCS
     - records matched to their tick and order, correlator counters,
       frozen bins against the count
     - top_dma/basic, basic, random_a to c
   * - Acceptance 3, targets
     - probe latency error, no count lost at line rate, COMMIT_LATENCY,
       generation of every record
     - top_probe/latency, worst, top_full/worst_short, one_key_rate,
       commit_busy, top_dma/basic
   * - Acceptance 4, corner cases
     - EXPIRED, UNMATCHED and SAMPLES of the sweep trials, frozen bins
       around a same-bin burst, step flag and epoch of records across a
       step, relock counters, DROP_FULL with a commit
     - sweep_race, sweep_wide, sweep_hold, swap, top_dma/step,
       top_probe/bit_errors, top_dma/full_commit
   * - Resets of one domain alone
     - register access in the first cycle after a reset, counters and
       settings at their reset values, no frame accepted before SYNC
     - port_reset, core_reset, flush, commit_reset, release_commit,
       top_probe/port_reset, top_dma/core_reset

One requirement has only a partial check at the ports. The generation
boundary of each frame (Requirements 3, one instant) is measured on the
descriptor channel, and at the ports only through the generations carried in
records. The SymbiYosys properties of Acceptance 5 are run by ``make formal``
and are not top-level runs.
