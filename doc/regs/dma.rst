.. ============================================================================
.. dma.rst : record DMA registers
.. ============================================================================

Record DMA registers
--------------------

The record DMA owns block ``BLK_DMA`` (byte base 0xB0000). The DMA has no
shadow registers, because the ring thresholds are router settings, and an
access with address bit 15 set returns SLVERR. A write that the table marks as
refused in some state returns SLVERR and changes nothing.

Counters are 32 bits and saturate, except WRITTEN, which is 64 bits and
wraps. A read of WRITTEN_LO captures bits [63:32] of the same count, and a
later read of WRITTEN_HI returns the captured value. CONTROL.CLEAR sets every
counter to zero. Setting ENABLE does not clear counters.

The global registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - CONTROL
     - WO
     - 0
     - [0] CLEAR, write 1 to clear every counter
   * - 0x004
     - STATUS
     - RO
     - 0
     - [3:0] ENABLED, one bit per ring. [7:4] STOPPED, ring stopped by an
       error response. [11:8] BUSY, ring has bursts outstanding.
       [21:16] OUTSTANDING, bursts outstanding in all (0 to 32).
   * - 0x008
     - IRQ_STATUS
     - W1C
     - 0
     - [3:0] MODERATION, a moderation event of ring r. [7:4] ERROR, ring r
       stopped by an error response. Write 1 to clear.
   * - 0x00C
     - STRAY_RESPONSES
     - RO
     - 0
     - [31:0] write responses that arrived while their ring had no burst
       outstanding

Each ring r has the registers below at 0x100 + r x 0x100.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - RING_CONTROL
     - RW
     - 0
     - [0] ENABLE. Setting it while BUSY is refused. See the ring protocol
       for the effect of setting and clearing it.
   * - 0x04
     - RING_SIZE
     - RW
     - 3
     - [4:0] LOG2_SIZE, ring size S = 2^LOG2_SIZE records, 3 to 20. A value
       outside that range, or a write while ENABLE or BUSY, is refused.
   * - 0x08
     - BASE_LO
     - RW
     - 0
     - [31:8] base address bits [31:8], bits [7:0] read as zero. A write
       while ENABLE or BUSY is refused.
   * - 0x0C
     - BASE_HI
     - RW
     - 0
     - [31:0] base address bits [63:32]. A write while ENABLE or BUSY is
       refused.
   * - 0x10
     - WRITE_INDEX
     - RO
     - 0
     - [20:0] write index, modulo 2S
   * - 0x14
     - READ_INDEX
     - RW
     - 0
     - [20:0] read index. Bits above 2S - 1 are ignored by the ring check.
   * - 0x18
     - FLUSH_TIMEOUT
     - RW
     - 0
     - [23:0] core cycles an unissued record may wait before a short burst,
       0 turns the flush timer off
   * - 0x1C
     - IRQ_COUNT
     - RW
     - 0
     - [15:0] records written per moderation event, 0 turns the count off
   * - 0x20
     - IRQ_TIMEOUT
     - RW
     - 0
     - [23:0] core cycles from the first record written after an event to
       the next event, 0 turns the timer off
   * - 0x24
     - RECORD_NUMBER
     - RO
     - 0
     - [31:0] record number of the next accepted record
   * - 0x30
     - WRITTEN_LO
     - RO
     - 0
     - [31:0] records written bits [31:0], counted by OKAY responses that
       arrive while the ring is enabled and not stopped
   * - 0x34
     - WRITTEN_HI
     - RO
     - 0
     - [31:0] records written bits [63:32], captured by the last WRITTEN_LO
       read
   * - 0x38
     - DROP_FULL
     - RO
     - 0
     - [31:0] records dropped because the ring was full
   * - 0x3C
     - DROP_STAGING
     - RO
     - 0
     - [31:0] records dropped because the ring's staging was full
   * - 0x40
     - DROP_STOPPED
     - RO
     - 0
     - [31:0] records dropped because the ring was disabled or stopped
   * - 0x44
     - ERRORS
     - RO
     - 0
     - [31:0] SLVERR and DECERR write responses of the ring

Write timing
~~~~~~~~~~~~

A register write takes effect at the core clock edge at which the block takes
it, and a read taken at the next edge returns the new value. A request from
the router reaches its ring's check (acceptance or one of the drop reasons of
the record DMA chapter) at the fourth edge after the edge that takes it.

CONTROL.CLEAR sets every counter to zero at the edge that takes the write. An
event due to be counted at that same edge is cleared with the counts before
it, and an event counted at any later edge counts from zero, so every event
is either cleared or counted. The edges at which events are counted are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Event
     - Counters
     - Counted at
   * - Record dropped
     - DROP_FULL, DROP_STAGING, DROP_STOPPED
     - the edge after its ring check
   * - Write response
     - WRITTEN, ERRORS, STRAY_RESPONSES
     - the edge after its ``bvalid`` and ``bready`` handshake

A write that sets ENABLE resets the ring's indexes and state at the edge after
it, and the ring takes records from the second edge after the write. A record
whose ring check falls at the write edge or the edge after it is dropped and
counted in DROP_STOPPED, although STATUS.ENABLED already reads 1 at the
second of those edges. A write that clears ENABLE lets a record checked at the
write edge be accepted, and drops every record checked at a later edge.
