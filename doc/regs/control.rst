.. ============================================================================
.. control.rst : control registers
.. ============================================================================

Control registers
-----------------

The control unit terminates the AXI4-Lite slave and owns block ``BLK_CONTROL``
(byte base 0x00000). The block has no shadow registers.

Accesses to other blocks are forwarded on the internal register bus. The
responses seen on AXI4-Lite are listed below, and the first row that applies
gives the response.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Response
   * - Address bit 0 or 1 set, in any block
     - SLVERR from the slave, and no ERROR_STATUS bit is set
   * - Block 0xC to 0xF
     - DECERR, and ``DECODE`` is set in ERROR_STATUS
   * - Block 0x2, port field (address bits [12:10]) not below the port count
     - DECERR, and ``DECODE`` is set in ERROR_STATUS
   * - Block 0x0 with address bit 15 set, at an offset not in the register
       table, or a write to a RO register
     - SLVERR from the control block, and no ERROR_STATUS bit is set
   * - Block 0x0, a write of 1 to COMMIT while a commit is queued
     - SLVERR, and ``COMMIT_OVERRUN`` is set in ERROR_STATUS
   * - The unit answers with its error flag
     - SLVERR, and ``UNIT_ERROR`` is set in ERROR_STATUS
   * - The unit does not answer within 256 core cycles (``REG_TIMEOUT``)
     - SLVERR, and ``TIMEOUT`` is set in ERROR_STATUS
   * - Otherwise
     - OKAY

One read and one write are in flight at a time. A write to a shadow register
(address bit 15 set, in any block) is held without a response from the cycle
a COMMIT write is queued until the classifier has copied its rule set for
every accepted commit. Reads continue meanwhile. Note that this starts at the
queueing of the commit, not its acceptance, so a shadow write issued after
the COMMIT write has been answered never enters that commit.

A forwarded write is taken by its unit, and takes effect, at a core clock edge
no earlier than the edge that completes both its handshakes and no later than
the edge of its response handshake. A forwarded read is taken by its unit at
an edge no earlier than its address handshake and no later than its response
handshake, and returns the state left by the edges before that one. The
delays within these spans are not specified.

A write of 1 to ``COMMIT.REQUEST`` queues one commit and is answered at once
with OKAY. A second COMMIT write while one is still queued returns SLVERR, sets
``COMMIT_OVERRUN`` and is dropped. A queued commit is accepted in the first cycle
in which every generation older than G - 2 has drained (``LIVE_FLOOR`` is not
older than G - 2, where G is the current generation) and no unit reports the
settings slot of generation G + 1 busy. A commit whose ``MAP_DIRTY`` flag is
set is further held while the histogram scanner is busy and while the previous
map swap is still waiting for its old generations to drain, and for 16 cycles
after that.
Acceptance sends a one-cycle commit pulse with generation G + 1 and the map-swap
flag, clears ``MAP_DIRTY`` and increments ``GENERATION``.

``MAP_DIRTY`` is set by a write answered OKAY to a map register, which is a
shadow register that decides the histogram or the bin of a sample. The
register is recognized by its address alone, so a write of the value it
already holds also sets ``MAP_DIRTY``. A write answered SLVERR (an index past
the build's count, or a unit that did not answer in time) sets nothing. The
shadow registers of the router and the histogram engine are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 14 22 12 32

   * - Register
     - Block
     - Offset
     - MAP_DIRTY
     - Effect on samples
   * - MAP
     - router
     - 0x8000 + s * 4
     - set
     - histogram and ring of source s
   * - THRESHOLD
     - router
     - 0x8080 + r * 4
     - unchanged
     - ring filter, no effect on histograms
   * - MAP_CONFIG
     - histogram
     - 0x8000 + h * 8
     - set
     - map type and shift of histogram h
   * - MAP_OFFSET
     - histogram
     - 0x8004 + h * 8
     - set
     - offset of histogram h
   * - QUANTILE_FRACTION
     - histogram
     - 0x8400 + k * 4
     - unchanged
     - read by the scanner only

A commit of thresholds and quantile fractions alone therefore keeps the
current histogram interval and is not held by the scanner.

The commit latency counts core cycles from the cycle in which the COMMIT write
completes both its address and data handshakes to the commit time T_c, which is
32 core cycles (``COMMIT_LEAD``) after acceptance. With a free slot and no
hold the latency is 35 cycles.

The registers are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x47534258
     - [31:0] block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - CONFIG0
     - RO
     - build
     - [7:0] NUM_PORTS. [15:8] NUM_GROUPS. [23:16] NUM_HISTS. [31:24] TABLE_BANKS.
   * - 0x00C
     - CONFIG1
     - RO
     - build
     - [15:0] NUM_RULES. [31:16] BUCKETS_PER_HALF.
   * - 0x010
     - COMMIT
     - WO
     - 0
     - [0] REQUEST, write 1 to queue a commit. A queued map commit is
       accepted ahead of a waiting router swap (section 5).
   * - 0x014
     - COMMIT_STATUS
     - RO
     - 0
     - [0] PENDING, a commit is queued. [1] HELD_SLOT, queued and the slot of
       G + 1 is not free. [2] HELD_SCAN, queued with MAP_DIRTY set and held by
       the scanner or a previous map swap. [3] BARRIER, a commit was
       accepted and the classifier has not yet copied its rule set.
       [4] MAP_DIRTY. [6:5] BARRIERS, number of accepted commits whose
       classifier copy is outstanding.
   * - 0x018
     - GENERATION
     - RO
     - 0
     - [7:0] CURRENT, current generation G. [15:8] LIVE_FLOOR, every older
       generation has drained.
   * - 0x01C
     - COMMIT_LATENCY
     - RO
     - 0
     - [15:0] latency of the last accepted commit in core cycles, saturating
   * - 0x020
     - COMMIT_LATENCY_MAX
     - RO
     - 0
     - [15:0] largest commit latency since reset or CLEAR
   * - 0x024
     - CONTROL
     - WO
     - 0
     - [0] CLEAR, write 1 to clear COMMIT_LATENCY_MAX and COMMIT_COUNT. A commit
       accepted at the edge at which CLEAR takes effect is counted after the
       clear in both.
   * - 0x028
     - COMMIT_COUNT
     - RO
     - 0
     - [31:0] commits accepted, saturating
   * - 0x02C
     - IRQ_STATUS
     - W1C
     - 0
     - [0] ERROR, a unit reported an error or an access set an ERROR_STATUS
       bit. An event at the edge that takes a write of 1 to its bit leaves
       the bit set.
       [1] TABLE_FULL. [2] TIME_EVENT. [3] LOCK_CHANGE. [4] QUANTILE_READY.
       [5] HIST_SWAP. [6] COMMIT_DONE, the classifier copied a committed rule
       set. [7] PROBE_EVENT, a PRBS checker lane gained or lost lock.
       [8] DMA_RING, a ring's moderation event or error stop.
   * - 0x030
     - IRQ_ENABLE
     - RW
     - 0
     - [8:0] one enable per IRQ_STATUS bit. ``irq`` is high while any enabled
       status bit is set.
   * - 0x034
     - ERROR_STATUS
     - W1C
     - 0
     - [0] DECODE, an access got DECERR. [1] UNIT_ERROR, a unit answered with
       its error flag. [2] TIMEOUT, a unit did not answer in time.
       [3] COMMIT_OVERRUN, a COMMIT write arrived while one was queued.
   * - 0x038
     - SCRATCH
     - RW
     - 0
     - [31:0] free for software
