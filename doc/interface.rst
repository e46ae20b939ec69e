.. ============================================================================
.. interface.rst : Grassbird-XLM interface specification
.. ============================================================================

#######################################
Grassbird-XLM Interface Specification
#######################################

.. sectnum::

Design
======

Grassbird-XLM monitors eight 25GBASE-R ports on optical taps and measures the
latency between market-data ticks and the client orders that answer them.
Every received frame is timestamped at its start of frame (SOF) with byte-lane
resolution, classified from its first 128 bytes while it is still arriving,
and committed or retracted by its FCS verdict. Committed tick frames enter a
32K-entry correlation table, and every committed order frame that matches a
tick produces one latency sample. Probe frames carry a transmit timestamp and
a PRBS payload and produce one-way latency samples and bit-error counts.
Samples are counted into 32 double-buffered histograms and written as 32-byte
records into four host rings.

The block has one core clock domain and one domain per port. Only three kinds
of traffic cross between a port and the core, each through its own
asynchronous FIFO: frame records (port to core), probe transmit words (core to
port) and time and control messages (core to port).

The block contains the port front ends, the time base and port replicas,
the classifier, the correlator, the probe generator and probe checker, the
sample router, the histogram engine, the record DMA and the control unit.

Clocks, ports and resets
========================

Clocks
------

The clocks are listed below. Each port clock may be up to 100 ppm off nominal,
independently of the others and of the core clock.

============  ===========  =========  =========================================
Clock         Frequency    Period     Domain contents
============  ===========  =========  =========================================
clk_core      480 MHz      2.083 ns   control, time base, classifier,
                                      correlator, router, histograms, DMA
clk_port[i]   390.625 MHz  2.560 ns   XGMII receive and transmit of port i,
                                      its time replica
============  ===========  =========  =========================================

Clock-domain crossings
----------------------

Besides the three asynchronous FIFOs of each port, only single status bits
(replica lock, SYNC seen) and the port's static settings cross between
domains, each bit through a synchronizer of two flops. The settings bits are
not sampled together and can resolve one port cycle apart. Static settings
are changed only while their function is disabled (see Configuration, commit
and generations). The receiver takes MAX_LENGTH and PROBE_ETHERTYPE from the
synchronizers at an accepted start character and holds them to the frame end.
Every bit has settled by then, because these two settings and ``RX_ENABLE``
change at least three core cycles apart, which is more than one port period
plus the 2.083 ns allowed between bits. The AXI4-Lite slave issues one access
at a time, so its writes reach a port at least four core cycles apart. A FIFO
passes its gray-coded pointers through synchronizers and is read by the other
domain directly from its storage.

The crossings are timed against the constraints below. A crossing that
misses them is corrected in the RTL.

==============================  ==============================================
Path                            Constraint
==============================  ==============================================
any path from one clock domain  data path at most one period of the faster
to another                      clock (2.083 ns between the core and a
                                port), with no credit for clock latency or
                                skew
same paths, hold                not checked
synchronizer input              driven by a flop of the launching domain
                                through buffers and inverters only
other crossing                  starts at the storage of an asynchronous
                                FIFO
==============================  ==============================================

Top-level ports
---------------

The top level (``gsb_top``) has the ports below. Widths are in bits. XGMII
lane k is ``xgmii_*d[i][8k+7:8k]`` with control bit ``xgmii_*c[i][k]``, and
lane 0 is first on the wire.

=====================  =====  ======  =====================================
Port                   Width  Dir     Description
=====================  =====  ======  =====================================
clk_core               1      in      core clock
rst_core_n             1      in      core reset, active low, asynchronous
clk_port               8      in      port clocks
rst_port_n             8      in      port resets, active low, asynchronous
xgmii_rxd / xgmii_rxc  8x64   in      receive data and control per port
                       8x8
xgmii_txd / xgmii_txc  8x64   out     transmit data and control per port
                       8x8
s_axil_*               \-     in/out  AXI4-Lite slave, 20-bit address,
                                      32-bit data, core clock
m_axi_*                \-     in/out  AXI4 master, write channels only,
                                      64-bit address, 128-bit data, 2-bit ID
irq                    1      out     level interrupt, core clock
pps_in                 1      in      PPS input, asynchronous
pps_out                1      out     PPS output, core clock
=====================  =====  ======  =====================================

The AXI4-Lite slave has the five channels with their handshakes and
``awaddr``, ``wdata``, ``wstrb``, ``bresp``, ``araddr``, ``rdata`` and
``rresp``. It has no ``*prot`` signals and ignores ``wstrb``, so every access
is a full 32-bit word. One read and one write can be outstanding at a time.
While a response waits for ``bready`` or ``rready``, the slave accepts the
next address of that kind and issues it after the response is taken.

An access with address bit 0 or 1 set is unaligned. The slave takes its
address, and for a write its data, with the normal handshakes and answers it
with SLVERR. It is decoded in the slave alone and never reaches a block, so
the rule is the same at every address, in the mapped and the unmapped blocks
alike. An unaligned access changes no register, counter or status bit
(ERROR_STATUS and MAP_DIRTY included), starts no commit, and has no read side
effect such as a clear-on-read or a FIFO pop. An unaligned read returns zero
in ``rdata``. An unaligned write with address bit 15 set is held while shadow
writes are held (section 5), as every write to a shadow address is, and is
then answered with SLVERR.

The AXI4 master has the write address, write data and write response channels
only, with ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``wdata``, ``wstrb``, ``wlast``, ``bid`` and ``bresp`` and their handshakes.
It has no read channels and no ``awlock``, ``awcache``, ``awprot`` or
``awqos`` signals, so the interconnect must tie them off.

Resets
------

Each domain has its own active-low asynchronous reset, released
synchronously inside the block. No interface accepts a transfer while the
logic behind it is in reset.

Every asynchronous FIFO is reset as a whole when either of its domains is
reset. The reset is synchronized into both sides, and neither side accepts a
transfer until both sides have left reset. Entries written before a reset of
either side are never delivered after it.

A port reset alone has the following effects.

* The port's frame-record, time/control and probe transmit FIFOs are emptied.
* A frame in progress ends. If its header window was already delivered, the
  frame is retracted by the flush token below. Otherwise it is dropped
  without a record.
* A header window that is complete but not yet taken by the classifier when
  the reset begins is dropped, with the verdict of its frame.
* A count that has not been added to the port's counters when the reset is
  seen in the core domain is discarded. This applies to a frame whose end
  fields are still in the record FIFOs, to gap errors and ingress overruns
  that wait in the port domain or in the FIFOs to be reported with a later
  frame, and to the gap errors that the assembler carries from a frame it
  has dropped. The first frame after the reset therefore reports only the
  gap errors found after the reset ends. The counters keep their values.
* A flush token is placed on the verdict lane behind the port's last
  delivered verdict. It retracts, in order, every frame of the port whose
  window was delivered and whose verdict was not, so no table or ring entry
  is left waiting for a verdict. The token is sent for every port reset
  that begins after the port has left reset once since the last core reset,
  also when no frame is left to retract. A second reset that reaches the
  core domain before the token of the first has been taken shares that
  token, because the classifier takes no flush token from a port while the
  port is in reset.
* The token is first offered only while the port is up in the core domain,
  which ends at the second rising edge of ``clk_core`` after ``rst_port_n``
  falls and begins again at the fourth rising edge after it rises (two edges
  of reset synchronizer and two of the port-up synchronizer, and one more
  when the release comes too close to an edge to be taken by it). Its delay
  from the start of the reset therefore has no bound. It is first offered as
  soon as the port is up and the verdicts of delivered windows queued ahead
  of it (at most four) have been taken. Once offered, it stays offered until
  it is taken, also across a new port reset.
* The port's replica becomes unlocked, and the port counts as arrived for any
  pending classifier barrier and for the barrier of every commit accepted
  before its SYNC (section 5).
* After the reset ends, the port accepts no SOF until the core has sent it a
  SYNC message (current generation, step epoch and time), no barrier is
  pending, and the replica holds the core's time (port registers, frame
  rules). Frames that start before then are ignored and not counted.
* The port leaves a reset between frames, so the words of a frame cut by the
  reset that arrive once the port domain has left reset count as gap errors.

A core reset alone returns all core state, settings and counters to their
reset values. It also resets every port domain, including the replica, the
frame tag and the generation and step state, so every port again waits for a
SYNC message before it accepts a SOF. No flush token follows a core reset. A
port reset does not change any core setting.

The first access after a reset ends is answered normally. An AXI4-Lite access
in the first core cycle after ``rst_core_n`` rises is accepted once the slave
leaves reset, and a SOF in the first port cycle after ``rst_port_n`` rises is
ignored as above.

An AXI4-Lite access whose address was accepted before a core reset, and that
has not been answered, is abandoned without a response, because the slave
keeps no state through the reset. The host must reset its AXI4-Lite master
with the core, or have no access outstanding when the core reset is
asserted.

Receive path
============

Start of frame and timestamps
-----------------------------

A frame starts with the XGMII start character (0xFB with its control bit
set) in any of the eight lanes, followed by six preamble bytes (0x55) and the
SFD (0xD5). The first byte after the SFD (the first byte of the destination
MAC address) is byte 0 of the frame. The frame length L counts the bytes
from byte 0 to the last FCS byte. It ends at the terminate character (0xFD).

The SOF timestamp is the port replica's unstepped time U (section 4) in the
port cycle that carries the start character, plus 320 ps for each lane before
the start lane. The lane offsets, in 1/65536 ns, are 0, 20972, 41943, 62915,
83886, 104858, 125829 and 146801. Each timestamp carries the step epoch in
force and the replica's lock flag.

Frame errors
------------

A frame ends with a bad verdict and the error flags below. More than one
flag can be set. Errors between frames are counted as gap errors, one for each
port cycle whose word holds any (port registers, frame rules), and carried,
saturating at 255, in the next frame's end fields.

================  ==========================================================
Flag              Condition
================  ==========================================================
bad_fcs           the CRC-32 of bytes 0 to L-1 does not leave the residue
runt              L < 64
oversize          L > the port's programmed maximum length. The frame is
                  ended at the end of the XGMII word in which it passed
                  that length (port registers, frame rules).
code_error        an error character (0xFE) or another control character
                  inside the frame
start_in_frame    a start character before the terminate. It begins no
                  frame, and the bytes up to the terminate are discarded.
bad_preamble      a preamble byte is not 0x55 or the SFD is not 0xD5
truncated         the frame was ended by a port reset, or cut because the
                  record FIFO was full
================  ==========================================================

A frame is good when no flag is set.

A start character whose terminate falls in the same XGMII word, before the
SFD, begins no frame. The word counts as one gap error, also while a start
would be refused (``RX_ENABLE`` clear or no SYNC yet). A preamble that runs
into the next word and is ended there by a terminate before the SFD still
makes a frame, with the bad_preamble and runt flags.

Frame records
-------------

The port pushes frame records into its frame-record FIFO, one entry at most
per port cycle. A frame of L bytes takes at most max(ceil(L/8), 1) + 1
entries: a START entry in the SOF cycle, the data words of the header window
(the first 128 bytes or the whole frame if shorter), every further data word
of a frame whose EtherType is the probe EtherType, and the end fields carried
on the frame's last pushed data word, or in an END entry of their own when
the last data word was not pushed. A generation MARKER entry is pushed after the
port's last frame of an older generation (section 5). A marker that falls due
while a probe frame pushes its words past the header window is carried on the
DATA entry of that cycle instead, so the probe words keep their one entry per
port cycle and the marker does not wait for the frame end.

The entry fields are given below.

==========  ======  ========================================================
Field       Width   Meaning
==========  ======  ========================================================
kind        2       START, DATA, END or MARKER
data        64      data word, byte 0 in bits 7:0 (DATA)
bytes       4       valid bytes in data, 1 to 8 (DATA)
end_valid   1       end fields valid (last DATA entry or END)
marker      1       the entry also carries a marker (DATA or END)
tag         8       frame tag, counting per port from 0 (START)
ts          83      SOF time U (80), epoch (2), locked (1) (START)
gen         8       generation of the frame (START) or the one that starts
                    (MARKER, or DATA and END with the marker flag)
good        1       verdict (end fields)
length      14      L in bytes (end fields)
errors      8       error flags (end fields)
gap_errors  8       gap errors before this frame, saturating (end fields)
==========  ======  ========================================================

The records cross into the core domain through a clock-crossing FIFO of
``CFG.rec_cdc_depth`` entries (16). The core side takes an entry from it in
every core cycle whatever its own state, 1.23 times the fastest push rate, so
the port finds at most eight entries queued. A frame whose start finds fewer
than four free entries is dropped whole and counted as an ingress overrun,
which only a fault can cause.

In the core domain the records enter the record FIFO, a 1R1W RAM of
``CFG.rec_fifo_depth`` entries (128), from which the frame assembler pops.
START fields and end fields share the columns of the data word, so a RAM
entry is 111 bits wide. Five entries are kept back for end fields and
markers, one for the end of a cut frame and one marker for each settings
slot. The admission rules are given in the following table, where DATA
means a data entry without end fields. A marker carried on a DATA or END
entry is never lost with the word, and the markers due ahead of a frame
refused for room are still admitted, as one MARKER entry.

=======================  ==================================================
Entry and free entries   Action
=======================  ==================================================
MARKER, any              admitted
end fields, any          admitted
START, 22 or more        admitted with its frame while no START of a cut
                         frame is in the FIFO, otherwise dropped as below
START, fewer than 22     frame dropped whole, counted as an ingress overrun
DATA, more than 5        admitted
DATA, 5 or fewer         frame cut. An END entry with the truncated flag and
                         the length so far takes its place, and the rest of
                         the frame is discarded. The END entry keeps a
                         marker carried on the DATA entry.
DATA or END outside an   discarded. A carried marker is admitted as a MARKER
admitted frame           entry in its place.
=======================  ==================================================

The assembler also drops a frame whole, as an ingress overrun, when its START
entry is at the head, after the markers due ahead of it, while both window
buffers wait for the classifier and 8 or fewer entries were free in the
previous core cycle, unless the frame has been cut. A START can therefore be
dropped with 9 free entries, or wait with 8. The START of a cut frame waits at
the head for a free window buffer instead. A START is admitted only with room
for its whole window, so a cut frame always has its window delivered and then
a bad verdict, which retracts it everywhere. A cut is counted in
INGRESS_TRUNCATED. A frame whose START the assembler has already dropped can
still meet the cut rule at admission. Its END entry is then written to close
it, and the frame counts only as the overrun. Every count of INGRESS_OVERRUNS
or INGRESS_TRUNCATED raises the error interrupt. No entry is lost without a
count.

The assembler waits only for a free window buffer (START and MARKER entries,
and entries that carry a marker) and for room in its four-entry verdict queue
(entries with end fields). An entry that carries a marker places the marker in
a window buffer in the same core cycle as it passes its word on, also when
the assembler has dropped the frame. The window of that frame is always queued
ahead of the marker, because the port carries markers only past the window.
The record FIFO covers a wait of 151 core cycles from empty at the fastest
push rate (123 entries at one entry per port cycle, 0.814 per core cycle), and
176 core cycles for minimum frames. The longest waits in correct operation are
given in the following table. A longer wait is a fault and costs counted
overruns or cuts.

==========================  ============================================  ======
Wait                        Composition                                   Cycles
==========================  ============================================  ======
one classifier barrier      marker skew between ports, one window         55
                            (18 port cycles, 23 core cycles), two older
                            windows of the last port at one grant in 8
                            cycles (16), pipeline drain and copy (16)
four barriers in a row      the first as above, and for each later one    130
                            the frames between two T_c plus drain and
                            copy (25)
verdict lane                correlator intake waiting on a bank queue     28
                            (20), flush walk of one port reset (8)
==========================  ============================================  ======

Header windows and verdicts
---------------------------

The core side of each port (the frame assembler) builds header windows in
two buffers and offers each complete window to the classifier. A window
holds min(L, 128) bytes and, when the frame ended inside it, the frame length.
Each window carries the port, tag, SOF timestamp and generation.

The verdict (good flag, length and error flags) of every frame whose window
was delivered is sent on the verdict lane after the window. A frame whose
window was not delivered (dropped by a reset) has no verdict. The per-port
counters (frames, good frames, bytes, FCS errors, runts, oversize frames,
code errors, gap errors, ingress overruns and cut frames) are kept in the core
domain.

Time
====

Unstepped time and wall time
----------------------------

The time base keeps the unstepped time U, a 64-bit count of nanoseconds with
16 fraction bits that increases by the programmed increment every core cycle
and is never stepped. Rate adjustments change the increment. The nominal
increment is 1/480 MHz, held with 40 fraction bits (the nearest value is
used). Wall time W is U plus the offset of the current step epoch. Each step
adds its amount to the offset and increments the 2-bit epoch. The time base
keeps the offset of each of the four epochs.

Every internal time is U: SOF and transmit timestamps, stored tick times,
deadlines, the commit time T_c and the apply times of steps and rate changes.
Wall time is formed only where the host sees time (registers and DMA
records), as U plus the offset of the timestamp's epoch. Latencies are
therefore differences of U and need no step correction. A sample whose two
timestamps carry different epochs has its step flag set.

Rate changes and steps
----------------------

A rate change and a step are each programmed in wall time and armed by a
register write. At arming the time base converts the programmed wall time to
U and announces the change to every port. The core applies it when its U
reaches that value, and each replica applies it when its own U reaches it,
so the change lands at the same instant everywhere within the replica error.
One rate change and one step can be armed at a time. Arming while one is
armed replaces it.

PPS
---

``pps_out`` is a pulse at every whole second of W. A rising edge on
``pps_in`` captures W and U of the edge, corrected for the fixed
synchronizer delay. W is taken in the step epoch in force at the captured U.

Port replicas and lock
----------------------

Each port keeps a replica of U in its own clock. The core sends a time
sample to every port every 64 core cycles. The replica compares its own U at
the sample's arrival with the sample plus the nominal crossing delay and
steers its increment with a proportional-integral loop. The crossing delay is
the same for every port, so it cancels in port-to-port latency. Lock is
declared after a run of samples within the lock threshold and lost when an
error exceeds the unlock threshold. Every timestamp records whether its
replica was locked. The thresholds and the crossing delay are given in the
time register section.

Configuration, commit and generations
=====================================

Every run-time setting has a shadow copy written by software: rules and key
profiles, group policies and age limits, router maps and thresholds,
histogram maps and quantile fractions. Shadow registers are the offsets 0x8000
to 0xFFFF of each register block. Static settings (the port ``TX_ENABLE``
bits, maximum lengths, the probe EtherType, ring base addresses and sizes) are
changed only while their function is disabled.

A commit is requested by writing 1 to the COMMIT register. The generation G is
an 8-bit count, 0 after reset. Every unit except the classifier keeps its
settings in four slots indexed by the generation's two low bits. A commit to
generation G+1 is accepted when its slot is free, which means that generation
G-3 has drained. Generation G has drained when the classifier barrier of
generation G+1 has completed and no frame, descriptor, ring entry or sample of
G is in flight.
Table entries and DMA staging hold no settings and never delay a drain. While
the slot is not free the commit is held and a status bit shows it.

On acceptance, in one core cycle, every unit copies its shadow settings into
slot (G+1)[1:0], the generation becomes G+1, and the commit time T_c is set to
U plus 32 core cycles. T_c and the new generation are announced to every
port. A frame whose SOF U is at or after T_c carries generation G+1, and an
earlier one carries G. After its last frame of generation G, each port pushes
a generation marker.

Each port holds up to four announced commits, one for each settings slot, in
generation order. A frame carries the newest generation whose T_c is at or
before its SOF U, so with commits a few cycles apart one frame can pass
several generations. The port then pushes a marker for every generation it
passes, in order, ahead of the frame. Otherwise a marker is pushed as soon as
the replica U reaches its T_c, no header window is being pushed and no START
is in the receive pipeline. Inside a probe frame past its window the marker
rides on that cycle's data entry (section 3.3). A marker therefore leaves at
most one header window later than it would from an idle port, plus the cycle
in which the classifier takes that window (a window is taken at the earliest
in the cycle after its first offer, and the marker is offered only after it),
whatever the lengths and EtherTypes of the frames. A fifth announcement waits
in the time/control FIFO until the oldest pending T_c has been reached.

The classifier classifies windows of older generations with its active rule
set until every port's marker has arrived, then copies its shadow rules and
profiles to the active set in one cycle. A port in reset or not yet
synchronized counts as arrived. A port is not yet synchronized from its reset
until the core has sent it a SYNC. The core does not announce a commit to such
a port, so the port sends no marker for it. The SYNC is sent only in a cycle
with no barrier pending, so it carries the generation of the last commit, and
every commit accepted after it is announced to the port and waits for its
marker. At most three barriers are pending at a time, because a commit to G+1
is accepted only after the barrier of G-2 has completed, and they complete in
generation order. AXI4-Lite writes to any shadow register are held, without a
response, from the COMMIT write until the classifier has copied its rule set
for every accepted commit, so every unit takes exactly the settings that were
committed.

Every frame, descriptor, table entry, sample and record carries the
generation of the frame it came from. Every unit selects the settings of an
item by the item's generation. The time from the commit write to T_c is at
most 64 core cycles whenever the slot is free. It is measured by the COMMIT
latency registers.

A commit also swaps histogram banks (section 9.2) when a map register has been
written since the previous commit. The map registers are the router's MAP and
the histogram engine's MAP_CONFIG and MAP_OFFSET, and a write to one of them
that is answered OKAY counts even when it leaves the value unchanged
(``MAP_DIRTY``, section 12.1). Router thresholds and quantile fractions are
not map registers, so a commit of those alone keeps the current interval and
is never held by the scanner. A map commit is held while the scanner is still
reading the previous frozen bank. Without host reads of the frozen bins, a
scan takes exactly CFG.num_hists x (CFG.num_bins + 19) core cycles from
``hist_swap`` to ``quantile_ready``, and the commit waits at most that time
plus 64 core cycles (about 17,000 cycles at full size). A map commit that
follows an earlier map swap before the older generations of that swap have
drained (section 9.2) waits for the drain as well. A queued map commit
takes the first cycle in which the scanner is free ahead of a waiting timer or
command swap, and its map swap also serves that swap, so the bound holds for
every INTERVAL_PERIOD. The host takes the bin
read port ahead of the scanner, so every BIN_LO or BIN_HI read that reaches
the port while the scanner walks the bins adds one cycle to the scan and to
the wait. Statistics reads do not delay the scan, because the scanner reads
statistics first. A bin read holds the histogram register port for six core
cycles, so host reads take at most one cycle in six of a scan and lengthen it
by at most a fifth. This is the one case where a commit with a free slot can
wait longer than 64 core cycles.

Classification
==============

A round-robin arbiter takes at most one window per core cycle from the eight
ports. The parser recognizes Ethernet with up to two VLAN tags (0x8100 or
0x88A8, in either order), IPv4 with options, IPv6 (fixed header, next header
taken as the L4 protocol), UDP and TCP (data offset), and finds the L4
payload offset. The rule key, the ternary rules (lowest index wins, a miss
gives the role ignore), the key profiles and the exact 64-bit key hash are
given in the classifier register section. A profile field that reaches past
the window or past byte L-5 of a frame that ended inside the window demotes
the frame to ignore, and the demotion is counted.

Each classified frame gives a descriptor: port, tag, role, group, rule index,
key, SOF timestamp and generation, and for probe frames the stream, sequence
number and transmit timestamp from the probe header. Descriptors of tick and
order frames go to the correlator, descriptors of probe frames to the probe
checker, and ignored frames produce none. Verdicts travel on a separate lane,
one per core cycle, and for each port a frame's verdict never reaches a unit
before its descriptor. Verdicts of ignored frames are dropped. Flush tokens
go to both the correlator and the probe checker.

The arbiter works on registered requests, so a window is taken at the
earliest in the cycle after the one in which it is first offered. The
pipeline is 12 stages deep and never stalls, and a descriptor is offered
13 core cycles after its window was taken. The waits inside the classifier
are given below. They hold while both consumers accept every descriptor and
verdict when it is offered, and a port sizes its buffering from them.

==============================================================  ===========
Wait                                                            Core cycles
==============================================================  ===========
window, from first offer to taken, no barrier pending           at most 8
``barrier_done`` after the last arrival                         at most 16
window of the new generation after the last arrival             at most 24
verdict, after it is free to leave                              at most 10
==============================================================  ===========

A verdict is free to leave at the latest of its arrival, the acceptance of
its frame's descriptor and the departure of the previous verdict of its port.
While a barrier is pending, a port that has arrived offers its next window
and waits for every other port's marker, so its wait is the spread of the
marker arrivals plus the 24 cycles above. A window is also held while a
descriptor queue lacks room for every window in the pipeline, which happens
only when a consumer stalls.

Correlation
===========

Table organization
------------------

The table holds up to 32K entries in four banks selected by key bits [1:0].
Each bank has a left half and a right half of 1,024 four-way buckets. A key's
left bucket is key[11:2] and its right bucket key[21:12]. An insert goes to
the emptier of the two buckets, ties to the left. When both are full it goes
to the bank's 16-entry stash. When the stash is full too, the insert fails
and the table-full counter counts it at the tick's commit.

An entry holds the fields below (128 bits).

==========  =====  =========================================================
Field       Width  Meaning
==========  =====  =========================================================
state       2      FREE, PENDING (inserted, verdict not yet seen), VALID
matched     1      an order commit has produced a sample from this tick
key_hi      42     key[63:22]
key_alt     10     the other half's bucket index (key[21:12] in the left
                   half, key[11:2] in the right half). The stash keeps
                   key[63:2].
group       4      correlation group
gen         8      generation of the tick
tick_time   31     SOF U of the tick in 1/16 ns, modulo 2^31
epoch       2      step epoch of the tick
locked      1      the tick's timestamp was taken while its replica was
                   locked
port        3      port of the tick
tag         8      frame tag of the tick
deadline    16     expiry time in 64 ns units, modulo 2^16
==========  =====  =========================================================

Times, deadlines and guard
--------------------------

Let t16(X) be a SOF time U in 1/16 ns modulo 2^32, and d64(X) = t16(X) >> 10
modulo 2^16 (64 ns units). Stored tick times keep t16 modulo 2^31, and a
latency is the difference of the two times modulo 2^31, taken as a signed
number. All time comparisons below are serial-number comparisons on these
widths, so A is not after B when (B - A) modulo 2^n is below 2^(n-1).

* The deadline of a tick is d64(tick) + A + 1 modulo 2^16, where A is the age
  limit of the tick's group in its generation, in 64 ns units (15 bits, up to
  2.09 ms). The deadline is fixed at insert.
* The deadline has passed at time X when d64(X) is not before the deadline.
* A way is reclaimable when its deadline and its deadline plus the guard
  (64 units, 4.1 us, more than a 9,216-byte frame plus pipeline delay) have
  both passed at the core's current U. The first test is needed because the
  deadline plus the guard of an age limit above 32,703 units lies more than
  half the serial range after the tick. Every operation frees reclaimable
  ways of the buckets it touches in its own write-back, and an insert treats
  them as empty. A sweeper visits one bucket pair per bank every 64 core
  cycles and frees what other operations left. The stash frees its own
  reclaimable and stale entries, judged at the time of P core cycles
  earlier (section "Bank pipeline and result queue"), so that it never frees
  a tick that an operation in the pipeline has judged present.
* A freed VALID entry whose matched flag is clear is counted as an expired
  tick. A PENDING entry whose tick time is more than twice the guard (128
  units, 8.2 us) in the past is freed and counted as a stale PENDING error.
  This happens only when a verdict is lost or after a coarse set of a replica
  has broken a cycle of waits (section "Rings, waiting and flush tokens").

Candidates, duplicates and generations
--------------------------------------

Each group has a first-valid generation FVG, set to the new generation by a
commit whose shadow group settings have the RESTART bit set. A stored tick is
eligible for an item of generation g when the tick's generation is not older
than the FVG of its group in generation g (serial comparison modulo 256,
older meaning (FVG - gen) modulo 256 is between 1 and 127). Fewer than 128
commits may occur within one age limit.

* A candidate for an order with SOF time T is an eligible PENDING or VALID
  entry with the order's key and group whose tick time is not after T and
  whose deadline has not passed at T. The earliest candidate is the one of
  earliest tick time, and on equal tick times a VALID one before a PENDING
  one, then the one of the lower port.
* Two ticks with the same key and group are copies when the earlier one is
  eligible under the later one's generation and its deadline has not passed
  at the later one's SOF. The test is made this way round whichever of the
  two commits first.
* A tick commit compares the new tick only with the VALID copy of earliest
  SOF. The copy with the earlier SOF survives (on equal times the entry that
  was already VALID), keeps its own deadline and takes the OR of both matched
  flags. The other is freed and counted as a duplicate, so a commit writes at
  most two ways. A copy never extends the life of a tick, and an expired entry
  is never a copy and stays until it is reclaimed.
* In a chain of three copies where the first and the third are not copies of
  each other, the outcome for an order is free. It may give a sample or count
  unmatched.
* A tick of a newer generation has an SOF earlier than a tick of an older
  generation only after a coarse set has moved a replica back. When two
  such ticks are VALID and are not copies of each other, a tick with an
  earlier SOF than both is compared with the earlier of the two only, so
  two VALID copies of it can remain, and orders take the earliest.

When a tick commits after a later copy, the later copy's first-valid
generation is read from the settings slot of its generation. The committing
tick is still in flight, so its generation has not drained and no commit can
have reused that slot (section 5).

Operations
----------

Operations on one key always go to one bank and are applied in classifier
order through that bank's queue. The result of every operation equals serial
execution in issue order. The operations are listed below.

=============  ===========================  ===================================
Operation      Issued when                  Effect
=============  ===========================  ===================================
insert         tick descriptor arrives      Allocates a PENDING entry, or
                                            notes for the commit that the
                                            table was full.
lookup         order descriptor arrives     Finds the earliest candidate. If
                                            it is PENDING, that tick (port,
                                            tag and tick time) is recorded
                                            for the order to wait for.
                                            Nothing is written.
tick commit    good tick verdict            Marks the entry VALID and resolves
                                            a duplicate partner. Counts table
                                            full if the insert failed.
retract        bad tick verdict or flush    Frees the entry.
order commit   good order verdict, after    Finds the earliest candidate. A
               any tick it waits for has    PENDING candidate makes the order
               retired                      wait for that tick to retire and
                                            issue again. A VALID candidate
                                            emits a sample and sets matched,
                                            except under first-match when
                                            matched is already set (counted as
                                            a repeat). Without a candidate
                                            the order counts as unmatched.
sweep          every 64 core cycles per     Frees reclaimable ways and counts
               bank                         expired ticks.
=============  ===========================  ===================================

A tick commit and a retract act on the tick's own PENDING entry, found by
key, group, port, tag and stored tick time. The tag alone does not name it,
because tags restart at 0 after a port reset while a retract of a frame cut
by that reset can still wait behind an order at its ring head. A later tick
of the port with the same key and group can then be PENDING under the same
tag.

A bad order verdict touches nothing. Under all-match every order commit with a
VALID candidate emits a sample and sets matched. Under first-match only the
first order commit that finds the tick unmatched emits a sample, and "first"
means the first order commit to reach the table. An order commit takes the
policy of its group in the order's generation, not in the tick's, so after a
commit that makes a group all-match, an order of the new generation takes a
sample from a tick that an order of the old generation has already matched.

Bank pipeline and result queue
------------------------------

Each bank issues at most one operation per core cycle, taken from its replay
buffer, or once every 64 core cycles from the sweeper, or from its queue. An
operation is issued when no write-back holds the sub-array it reads and a
result credit is free. It then passes P = L + 4 stages up to its write-back,
where L is the number of levels of the four-input selection tree over the
2W + S slots of a bucket pair and the stash (W ways a half, S stash
entries). Lookups and order commits leave a result in the bank's result
queue. The merge takes one result per core cycle from the four banks in
round-robin order, and takes a result that carries a sample only while the
sample FIFO has room for it.

Operations on one bucket pair are issued one per core cycle, whatever their
kind. An operation reads its rows at issue. It takes a row written in its
issue cycle or in the following cycle with the read, and the stash as it
stands after the writes of the following cycle. The P - 2 operations ahead of
it write back after that point, and their effects reach it as follows.

* Every later write-back to a row that the operation read is forwarded to it
  as the whole row, so the operation decides and writes back on its rows as
  they stand, and it sees the stash as it stands at its decision. A way
  filled after the read holds a tick that the operation has not judged, which
  it neither frees nor treats as empty. A way freed after the read is empty.
* At its flag stage the operation takes each insert and tick commit ahead of
  it as a pending slot: the tick that the insert may add as PENDING, or that
  the tick commit may make VALID, judged from the fields that the operation
  ahead carries, and never reclaimable or stale. A pending slot is a
  candidate if its key compares equal in any place where it may be stored.
* Each retract and tick commit ahead has found its own PENDING entry at its
  own flag stage, and that entry is no longer PENDING when the operation
  decides. The operation therefore takes it as no candidate, in the slot
  where the operation ahead read it (a stash slot, or a way of a shared
  bucket), or as the pending slot of its insert when the insert is also
  ahead, or in the slot that its insert wrote before the read.
* The selection tree takes the slots as read. Each pending slot is compared
  with the inputs of the tree's last level. At the decision a pending slot
  counts only when its operation has written the tick in a place where the
  key compares equal. The earliest candidate is the earliest counted pending
  slot that precedes the tree's winner, else the tree's winner, and it takes
  the state and matched flag that it has at the decision.
* A tick commit or retract takes its own PENDING entry as read or, when its
  insert is among the operations ahead, from the slot that the insert wrote.
  It finds none when that insert failed.

The earliest candidate is then the one of serial execution. Every tick that
becomes a candidate after the read has a pending slot, which counts once the
tick is written. A retract or tick commit changes only its own entry, which
is masked, apart from a tick commit that frees its later copy, and its own
tick, then VALID, precedes that copy. Reclaims remove no candidate, because
an operation frees only what its own flags judged reclaimable and the stash
judges at a time P cycles earlier than any operation in the pipeline.

At the decision the operation still checks that its earliest candidate is
stored, with its port, tag and tick time, in the slot where it was read or
written, and that it is PENDING or VALID (VALID for a tick commit). The check
fails in two cases. In the first, a tick commit ahead has freed that candidate
as its later copy, and the tick it keeps is no candidate of the operation,
because the tick's deadline has passed at the operation's SOF or the tick is
not eligible under the operation's generation. This needs a lookup, order
commit or tick commit of the key issued within P - 2 cycles after the commit
of a tick whose later copy committed first, at the end of the earlier tick's
life or across a restart of its group. In the second, at the reduced size,
the freed later copy is stored under a key that aliases the committing
tick's key in one half only, and the kept tick is stored in the other half,
where it does not compare equal for the operation. The operation and every
operation issued after it are then dropped before their write-back and issued
again, in order, from a replay buffer of P entries, one cycle later. A
replayed operation waits while a tick commit on either of its buckets is in
the pipeline short of its write-back, so its check cannot fail. A failed
check costs the bank P + 1 issue cycles, and P - 1 more for each replayed
operation that waits behind a replayed tick commit on its buckets.
``BANK_OPS`` counts an operation once, at its first issue.

Every issued operation holds one credit of the result queue from its issue
until the merge takes its result, or until its write-back when it gives no
result. An operation is issued only while a credit is free, so the result
queue never overflows, whatever the merge does. A credit is held for P + 1
issue cycles when the merge takes the result as soon as it is queued, and
for one more cycle for every cycle the result waits at the head of the queue.
The depth D of the result queue is therefore P + 2 + (B - 1), where B is
the number of banks. With P + 2 entries a bank issues every cycle
while its results are taken at once. The B - 1 further entries cover the
longest wait of a result at the head while the merge serves the other banks,
one result each, so the bank keeps issuing through that wait. A result that
waits for room in the sample FIFO follows the back-pressure of the sample
router, which has no bound. The bank then stops issuing when its credits run
out, and its queue and the intake hold the operations behind it, as for a
full bank queue. A bank therefore issues one operation per core cycle while
its results are taken as they arrive, except in the cycles taken by sweeps.

The rule gives the sizes below.

==========================  ==============  ==============
Quantity                    Full size       Reduced size
==========================  ==============  ==============
ways a half W               4               4
stash entries S             16              4
selection tree levels L     3               2
pending slots P - 2         5               4
pipeline stages P           7               6
replay buffer entries P     7               6
result queue depth D        12              11
result entry width          176 bits        176 bits
result queue per bank       2,112 bits      1,936 bits
==========================  ==============  ==============

A result entry holds the operation kind, port, group, generation and tag,
the SOF timestamp, the ring index and retry slot, the wait and sample flags,
and the stored tick as the selection tree saw it. It does not carry the key,
the deadline or the group settings, which no consumer of a result reads. The
operation's t16 time is taken from the SOF timestamp, and a waited-for tick
is named by the port, tag and tick time of the stored tick, so neither is
carried twice.

Rings, waiting and flush tokens
-------------------------------

Each port has an in-order ring of 128 entries holding its tick and order
frames from descriptor to retirement. Inserts and lookups are issued at
descriptor time and never wait for the ring. Retirement (tick commit, retract,
order commit) is in descriptor order per port. An order whose lookup recorded
a PENDING tick holds its ring until that tick's port has retired the tick. An
order whose order commit finds a PENDING earliest candidate is set aside in
one of four retry slots of its port, and later frames of the port go on
retiring. When the tick's port has retired the tick, the order commit is
issued again. When several retry slots of a port are ready, they are issued
again in the order in which they were taken, and ahead of the ring head. When
all four retry slots are taken, the ring waits. A flush token retracts the
port's frames that have a descriptor but no verdict, in order. An order of the
reset port that already has a good verdict and waits for a PENDING tick of
another port is not retracted and keeps waiting. An order of any port waiting
on a retracted tick then searches again.

While the ports' SOF times rise, the waits cannot form a cycle, because a
waited-for tick has a SOF not after the order's and each port retires in SOF
order. A coarse set that moves a replica back breaks that order, and two rings
can then each hold their head on a tick queued behind the other's head. For
example, four orders of port A take every retry slot, each waiting on a tick
that port B took after such a step with a SOF before the order's. A fifth
order then holds the ring of A, and the head of B is an order whose lookup
found a tick of A PENDING behind that fifth order. A wait therefore also ends
once the waited-for tick is stale (section "Times, deadlines and guard"), at
most 256 ns after its PENDING entry went stale, because the ring compares the
tick time in 256 ns units. The order commit issued then no longer finds the
tick, and a tick commit issued after that finds no entry and counts as table
full. Every wait thus ends, and the rings drain.

A result names a waited-for tick by its port, tag and stored tick time. The
tag alone does not name it, because a later tick of the port can take the same
tag after a port reset while the earlier one is still in the ring. Each ring
numbers the frames it takes with a 12-bit sequence number. For each value of
the seven low tag bits it keeps a mark that holds the tag, tick time and
sequence number of the last tick it took with those bits. The mark of a
waited-for tick is read when the result leaves the merge, and the waiting ring
takes the result two core cycles later. The tick has then retired as follows.

* When the mark holds the tick's tag and tick time, the tick has retired once
  its port's ring has retired the frame with its sequence number. Sequence
  numbers are compared serially, which is exact while fewer than 2,048 frames
  of the port have been taken since the tick (55 us at line rate, against the
  8.2 us after which a PENDING tick is stale).
* Otherwise a later tick of the port has taken the mark (after a port reset,
  or 128 frames of the port later while the tick is still in its ring), and
  the tick has retired when its port's ring is empty or its tick time is not
  after the ring's retired time. The retired time is the latest SOF the ring
  has retired since it last took a frame while empty, and a frame taken into
  an empty ring sets it to just before its own SOF.

The second rule is exact only while the port's SOF times rise. A coarse set of
a replica that moves its time back (time register section, port replica) makes
later frames of the port carry earlier SOF times. An order whose tick has lost
its mark can then be issued again while the tick is still in the ring, where
it finds the tick PENDING and waits again. It can also wait after the tick has
retired, until the tick's ring is next empty or its retired time reaches the
tick time, and it counts as unmatched if the tick is reclaimed first.

Verdicts and flush tokens are taken from the verdict lane into a queue of
eight per port and applied to the ring in order. A verdict waits there until
its frame's descriptor has reached the ring, and a flush token until the
descriptors of its port taken before it have. A waiting order, a full ring or
a full bank queue therefore never holds the verdict lane. At most three
verdicts of a port wait outside a flush, because at most three of its
descriptors lie between the intake and the ring. The queue can fill only when
eight frames of a port end during that port's flush walk, which retracts one
ring entry per core cycle. The correlator therefore holds the verdict lane
(``cvrd_ready`` low) for at most 129 core cycles after a port reset, and
never otherwise once the table clear after a core reset has finished.

Order-free intervals
--------------------

Outside the two intervals below every outcome is exact.

* A tick and an order whose SOF times are less than 256 ns apart may give a
  sample or an unmatched order, because the tick's insert can reach the table
  after the order's commit.
* Two orders competing for one first-match tick whose order commits reach the
  table within 256 ns of each other may give the sample to either.

In both cases every committed pair still gives at most one sample under
first-match, and exactly one under all-match outside the first interval.

Samples
-------

The samples of one port are not kept in SOF order. An order set aside in a
retry slot, or whose bank queue is longer, can give its sample after those
of later orders of the port. A correlator sample carries the fields below.

============  =====  =====================================================
Field         Width  Meaning
============  =====  =====================================================
source        5      group (0 to 15), or 16 + stream for probes
latency       32     order t16 minus tick t16, signed, 1/16 ns
gen           8      generation of the order
start_gen     8      generation of the tick
step          1      tick and order epochs differ
start_locked  1      tick timestamp was taken while its replica was locked
end_locked    1      same for the order
start_port    3      tick port
end_port      3      order port
start_tag     8      tick frame tag
end_tag       8      order frame tag
seq           32     probe sequence number, 0 for correlator samples
end_ts        83     order SOF timestamp (U, epoch, locked)
============  =====  =====================================================

Collisions on one way
---------------------

An operation and a reclaim that meet on one way in one cycle are applied in
issue order. A reclaimed way cannot be a candidate for any order still in
flight, because the guard is longer than the delay from an order's SOF to its
last table operation. The exception follows a coarse set that moves a replica
back, after which an order can wait past the guard (section "Rings, waiting
and flush tokens") and count as unmatched when it reaches the table after its
tick is reclaimed. Two operations on one bucket never act on a stale view,
because write-backs and the ticks of the operations ahead reach the later
operations on the same rows as described in section "Bank pipeline and
result queue".

.. include:: probes.rst

Sample routing and histograms
=============================

Maps and thresholds
-------------------

The router merges correlator and probe samples, at most one per core cycle.
Each source (16 groups and one per probe stream of the build) has, per
generation, a map to at most one histogram and at most one DMA ring. A sample
is mapped with the settings of its own generation. A sample whose latency is
below its ring's threshold is not sent to the DMA.

Intervals and bank swaps
------------------------

Each histogram has two banks. One is active and counts samples, and the other
is frozen and can be read. A swap freezes the active bank and opens the other
with the next interval number. Swaps come from the interval timer, from the
SWAP command, or from a commit with ``MAP_DIRTY`` set, which is a commit after
a write answered OKAY to a router MAP or a histogram MAP_CONFIG or MAP_OFFSET
register (section 5). A timer or command swap is a token in the sample stream,
so every sample before it is counted in the old bank and every sample after it
in the new one. A timer or command swap is held while the scanner is still
busy with the previous frozen bank, and while a map commit is queued.

A map commit swaps at the generation boundary instead. Samples of the new and
later generations go to the new bank, samples of older generations to the old
bank until every older generation has drained, and only then is the old bank
frozen and scanned. A bank therefore never mixes two maps, and no sample is
counted twice or lost.

Bin maps
--------

The histogram value v is the sample latency (signed, 1/16 ns). Bin 0 is the
underflow bin, bin 511 the overflow bin and bins 1 to 510 the regular bins.
With the histogram's OFFSET (signed) and SHIFT (0 to 31) in the sample's
generation:

* x = v - OFFSET, computed exactly. If x < 0 the sample goes to bin 0.
* y = x >> SHIFT.
* Linear map: r = y.
* Log-linear map: r = y when y < 16. Otherwise, with e = floor(log2 y), which
  is at least 4, r = (e - 3) x 16 + ((y >> (e - 4)) AND 15).
* If r >= 510 the sample goes to bin 511, otherwise to bin r + 1.

Statistics
----------

Each histogram and bank keeps the count (48 bits), minimum and maximum
(signed 32 bits), sum (64 bits) and sum of squares (96 bits) of the latencies
counted into it. The sums wrap modulo their width. After a swap they describe
the frozen interval. The count and every bin count wrap modulo 2^48, so the
bins, including underflow and overflow, add up to the count modulo 2^48.

Quantiles
---------

Four quantile fractions Q0 to Q3 (16 bits, q = Q/65536) are programmed for all
histograms. After a bank freezes, the scanner walks it once and for each
histogram and quantile finds the smallest bin b whose cumulative count from
bin 0 is at least max(1, ceil(count x Q / 65536)). A histogram with a count
of 0 has no quantile, and its valid bits are clear.

.. include:: dma.rst

Interrupts
==========

The control unit collects the sources below into IRQ_STATUS. Each bit is set
by its event, cleared by writing 1, and drives ``irq`` when its IRQ_ENABLE bit
is set.

==============  ============================================================
Source          Event
==============  ============================================================
dma_ring        a ring's moderation event, or a ring stopped by an error
                response
probe_event     a PRBS checker lane gained or lost lock
commit_done     the classifier copied a committed rule set
hist_swap       a histogram bank froze
quantile_ready  the scan of a frozen bank finished
lock_change     a replica gained or lost lock
time_event      PPS captured, a step or rate change applied, or a PPS
                output pulse started
table_full      a tick commit counted TABLE_FULL (its insert found no way)
error           an error counter moved (stale PENDING, ingress overrun,
                ingress cut, stale marker), or an access set an
                ERROR_STATUS bit, also one already set
==============  ============================================================

Register map
============

Every register is 32 bits wide, and unused bits read as zero. Unaligned
accesses are answered as section 2.3 states. An aligned access to an unmapped
block returns DECERR. An access to an offset that the block's register table
does not list, or a write to a read-only register, returns SLVERR and changes
nothing. The addresses are the same in every build, and an index at or past
the build's count (a rule, histogram or probe stream that the build does not
have) is such an unlisted offset, so it returns SLVERR.
Every read answered with SLVERR or DECERR returns zero. A read of a
write-only register or field returns zero. The register offsets in the
following sections are relative to the base of their block, and the blocks are
listed below.

============  =====================  ======================================
Base          Block                  Contents
============  =====================  ======================================
0x00000       control                identification, commit, interrupts
0x10000       time base              time, rate, steps, PPS
0x20000       ports                  port p at 0x20000 + p x 0x400
0x30000       classifier             rules, profiles, counters
0x40000       correlator             group settings, counters
0x50000       sample router          maps, thresholds, swaps
0x60000       histogram engine       maps, quantiles, statistics
0x70000       probe generator        lanes, EtherType, counters
0x80000       histogram bins         frozen-bank bins, 0x80000 to 0x9FFFF
0xA0000       probe checker          streams, PRBS lanes, counters
0xB0000       record DMA             rings, bursts, counters
============  =====================  ======================================

.. include:: regs/control.rst
.. include:: regs/time.rst
.. include:: regs/port.rst
.. include:: regs/classifier.rst
.. include:: regs/correlator.rst
.. include:: regs/router.rst
.. include:: regs/histogram.rst
.. include:: regs/probe_gen.rst
.. include:: regs/probe_chk.rst
.. include:: regs/dma.rst

Numbers for verification
========================

The limits that tests check are gathered below.

===============================================  ==========================
Quantity                                         Value
===============================================  ==========================
byte-lane timestamp resolution                   320 ps
commit write to T_c, free slot                   at most 64 core cycles
T_c after acceptance                             32 core cycles
time sample period                               64 core cycles
guard before a way is reclaimed                  4,096 ns (64 units)
order-free interval                              256 ns
maximum age limit                                32,767 x 64 ns
ring entries per port                            128
histogram bins                                   512 (0 underflow,
                                                 511 overflow)
probe latency error after lock, +/-100 ppm       at most 1 ns
ingress overruns at line rate                    0
===============================================  ==========================

The block is built in two sizes, selected by the ``CFG`` parameter of
``gsb_top``. Every field width, register address and rule above is the same
in both. The reduced size keeps the full bank count and ways, so a key's
left bucket is the low bits of key[11:2] and its right bucket the low bits
of key[21:12] (key[9:2] and key[19:12] at 256 buckets per half).
The sizes of the two builds are listed below.

=================================  ==============  ==============
Quantity                           Full size       Reduced size
=================================  ==============  ==============
ternary rules                      256             16
buckets per half of a bank         1,024           256
stash entries per bank             16              4
histograms                         32              4
probe streams (N)                  8               4
pending probe frames per port (D)  4               4
probe checker sample buffer (B)    16              8
every other size                   as full         as full
=================================  ==============  ==============
