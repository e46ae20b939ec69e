.. ============================================================================
.. router.rst : sample router registers
.. ============================================================================

Sample router registers
-----------------------

The sample router owns block ``BLK_ROUTER`` (byte base 0x50000).

Each source has a map that sends its samples to at most one histogram and at
most one DMA ring. Sources 0 to 15 are the correlation groups and sources 16 to
15 + N the probe streams, where N is the build's probe stream count (STREAMS in
the probe checker STATUS), so a probe sample of stream i has source 16 + i.
Samples of a source without a map entry (16 + N to 31) are counted as
unmapped, and its MAP and MAP_ACTIVE offsets answer SLVERR. The maps and the
ring thresholds are shadow registers
(offset 0x8000 and above). A commit copies them into the settings slot of the
new generation, and a sample is routed with the slot given by bits [1:0] of its
generation. The active slots can be read back at 0x1000 and above.

A sample is sent to its ring only when its latency is not below the ring's
threshold (signed compare, 1/16 ns).

Counters are 32 bits, saturate at 0xFFFFFFFF and are cleared by
``CONTROL.CLEAR``. An event counted at the edge that takes the clear is
cleared with it.

After reset the router takes no sample until the histogram engine first
reports its scanner idle, because the engine clears both banks after reset
and accepts no request meanwhile.

Histogram bank swaps are issued by the interval timer, by a write of 1 to
``CONTROL.SWAP`` and by a commit with the map-swap flag. A timer or command swap
sends a freeze of the active bank and then an open of the other bank with the
next interval number, and every later sample goes to the new bank. It waits
while the histogram scanner is busy, while a map commit is queued, while a map
swap is splitting the banks, and for 8 cycles after any freeze, to let the
scanner report busy. Several requests while one waits give one swap. A
map-swap commit with generation S opens the other bank at once with the next
interval number. Samples of generation S and newer go to the new bank, and
older samples to the old bank, until ``LIVE_FLOOR`` is not older than S. The
old bank is then frozen. A map swap also serves a waiting timer or command
swap. Every swap restarts the interval timer. A new INTERVAL_PERIOD applies to
the running interval, so the timer requests a swap once the cycles since the
last swap reach it, at once if they already have.

From the cycle a timer or command swap is issued until 8 cycles after its
freeze has left, the router reports the settings slot of generation G + 1 as
busy. No commit is accepted meanwhile, so a map swap never meets a bank that
is being frozen. A map-swap commit that still arrives in that time, or during
a split, or while the scanner is busy, is counted in SWAP_CONFLICTS and leaves
the banks unchanged.

The registers are listed in the table below. In offsets, s is the source
(0 to 15 + N), r the ring (0 to 3) and n the settings slot (0 to 3).

.. list-table::
   :header-rows: 1
   :widths: 22 20 8 10 40

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - CONTROL
     - WO
     - 0
     - [0] CLEAR, write 1 to clear every counter. [1] SWAP, write 1 to request
       a bank swap. A queued map commit goes first and serves the request.
   * - 0x0004
     - STATUS
     - RO
     - 0
     - [0] ACTIVE_BANK, bank that takes new samples. [1] SWAP_PENDING, a timer
       or command swap waits. [2] SPLIT_ACTIVE, a map swap sends older
       generations to the old bank. [15:8] SPLIT_GEN, generation S of the last
       map swap. [31:16] INTERVAL, interval number of the active bank.
   * - 0x0008
     - INTERVAL_PERIOD
     - RW
     - 0
     - [31:0] core cycles between timer swaps, 0 turns the timer off. Any
       period is allowed, because a timer swap never goes ahead of a queued
       map commit.
   * - 0x0010
     - SAMPLES
     - RO
     - 0
     - [31:0] samples taken from both inputs
   * - 0x0014
     - HIST_SAMPLES
     - RO
     - 0
     - [31:0] samples sent to a histogram
   * - 0x0018
     - DMA_SAMPLES
     - RO
     - 0
     - [31:0] samples sent to a ring
   * - 0x001C
     - BELOW_THRESHOLD
     - RO
     - 0
     - [31:0] samples with a ring enabled that were below its threshold
   * - 0x0020
     - UNMAPPED
     - RO
     - 0
     - [31:0] samples sent to no histogram and with no ring enabled. A
       sample whose HIST value is not below NUM_HISTS is counted here when
       RING_ENABLE is clear, even with HIST_ENABLE set.
   * - 0x0024
     - SWAPS
     - RO
     - 0
     - [31:0] bank swaps issued (timer, command and map)
   * - 0x0028
     - SWAP_CONFLICTS
     - RO
     - 0
     - [31:0] map-swap commits that arrived while a split or a freeze was
       still settling. Such a commit does not change banks.
   * - 0x1000 + n * 0x100 + s * 4
     - MAP_ACTIVE
     - RO
     - 0
     - Map of source s in slot n, fields as MAP
   * - 0x1080 + n * 0x100 + r * 4
     - THRESHOLD_ACTIVE
     - RO
     - 0
     - Threshold of ring r in slot n
   * - 0x8000 + s * 4
     - MAP
     - RW
     - 0
     - [4:0] HIST, histogram index. [8] HIST_ENABLE. [17:16] RING.
       [24] RING_ENABLE. A HIST value not below the number of histograms
       (CONFIG0.NUM_HISTS) sends no histogram request.
   * - 0x8080 + r * 4
     - THRESHOLD
     - RW
     - 0
     - [31:0] signed latency threshold in 1/16 ns
