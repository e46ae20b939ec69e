.. ============================================================================
.. probe_chk.rst : probe checker registers
.. ============================================================================

Probe checker registers
-----------------------

The probe checker owns block ``BLK_PROBE_CHK`` (byte base 0xA0000).

Each stream has one shadow settings register (offset 0x8000 and above) with
its enable, its bound receive port and its PRBS order. A commit copies every
stream's settings into the settings slot of the new generation. The sequence
part takes the slot of the descriptor's generation, and a PRBS lane takes the
slot of the frame's generation, read once per frame at its header. The active
slots can be read back at 0x1000 and above. The lock run, window and
threshold are live registers shared by the eight lanes, and a write applies
from the next payload word.

The checker reports a settings slot busy to the commit logic while it holds a
frame of that slot's generation. A probe frame holds the slot from the cycle
after its descriptor is accepted until at least its verdict is taken, and a
good frame of a tracked stream holds it until its sample has been taken from
``psmp``. A PRBS lane holds the slot of a frame's generation while the first
word of that frame is at its input or in its input register. Every slot
reads idle once no frame awaits its verdict, no sample waits at ``psmp``, and
no descriptor, verdict or word has been offered for 32 cycles.

Frame counters are 48 bits and bit counters 64 bits. Each is read as a LO word
(bits 31:0) and a HI word (bits 63:32). A read of any LO word latches the
upper half of the same counter, and a read of any HI word returns the value
latched by the most recent LO read in the block. LO must therefore be read
first, and no other LO read may come between the two. Counters wrap and are
cleared by a write of 1 to ``CONTROL.CLEAR``. None of them wraps within a day
at line rate on every port. Every count is either cleared or counted after the
clear. A frame whose verdict is taken in the cycle in which the checker takes
the write, in one of the three cycles before it or later is counted in the
stream counters after the clear, so a clear divides the frames of a stream at
the same point as a restart in the same write. The frames that one flush
token retracts are counted as if their verdicts were taken one per cycle,
oldest first, starting in the cycle in which the token is taken.

The registers are listed in the table below. In offsets, s is the stream (0 to
N - 1, with N the configured stream count), p the receive port (0 to 7), n
the settings slot (0 to 3) and k the counter index given in the two tables
that follow. An access to the STREAM, STREAM_ACTIVE, counter or EXPECTED
offset of a stream number N or more is answered with SLVERR. RESTART and
STARTED bits of such streams are ignored on write and read as 0.

.. list-table::
   :header-rows: 1
   :widths: 24 18 8 8 42

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - CONTROL
     - WO
     - 0
     - [0] CLEAR, write 1 to clear every counter. [15:8] RESTART, write 1 to
       restart sequence tracking of stream s (bit 8 + s).
   * - 0x0004
     - STATUS
     - RO
     - N x 0x10000
     - [7:0] LOCKED, lane p is locked (bit p). [15:8] STARTED, stream s has
       an expected sequence number (bit 8 + s). [23:16] STREAMS, the
       configured stream count N, a constant.
   * - 0x0008
     - LOCK_RUN
     - RW
     - 8
     - [7:0] matching payload words needed to lock. 0 acts as 1.
   * - 0x000C
     - LOCK_WINDOW
     - RW
     - 64
     - [15:0] locked payload words per error window. 0 acts as 1.
   * - 0x0010
     - LOCK_THRESHOLD
     - RW
     - 8
     - [15:0] a lane loses lock when the bit errors of one window exceed this
       value.
   * - 0x0100 + s * 0x40 + k * 8
     - stream counter k, LO
     - RO
     - 0
     - [31:0] bits 31:0 of the counter
   * - 0x0104 + s * 0x40 + k * 8
     - stream counter k, HI
     - RO
     - 0
     - [15:0] latched bits 47:32
   * - 0x0138 + s * 0x40
     - EXPECTED
     - RO
     - 0
     - [31:0] next expected sequence number of stream s, meaningful while
       its STARTED bit is set
   * - 0x0400 + p * 0x40 + k * 8
     - lane counter k, LO
     - RO
     - 0
     - [31:0] bits 31:0 of the counter
   * - 0x0404 + p * 0x40 + k * 8
     - lane counter k, HI
     - RO
     - 0
     - [31:0] latched bits 63:32 (bits 47:32 for frame counters)
   * - 0x1000 + n * 0x100 + s * 4
     - STREAM_ACTIVE
     - RO
     - 0
     - settings of stream s in slot n, fields as STREAM
   * - 0x8000 + s * 4
     - STREAM
     - RW
     - 0
     - [0] ENABLE. [6:4] PORT, the bound receive port. [9:8] ORDER, PRBS7
       (0), PRBS15 (1), PRBS23 (2) or PRBS31 (3).

The stream counters are listed below. They count frames of a stream that is
enabled and arrives on its bound port, in the descriptor's generation.

===  ==========  =====  ======================================================
k    Name        Width  Counts
===  ==========  =====  ======================================================
0    RECEIVED    48     frames with a good verdict
1    LOST        48     sequence numbers skipped by a frame ahead of the
                        expected one
2    DUPLICATE   48     good frames whose number is in the window and already
                        seen
3    REORDERED   48     good frames whose number is in the window and not yet
                        seen
4    LATE        48     good frames older than the window
5    BAD         48     frames with a bad verdict (bad FCS or another frame
                        error)
6    FLUSHED     48     frames retracted by a flush token
===  ==========  =====  ======================================================

The lane counters are listed below. Bit counters count payload bits only.

===  ==============  =====  ==================================================
k    Name            Width  Counts
===  ==============  =====  ==================================================
0    CHECKED_BITS    64     valid bits of payload words checked while locked
1    ERROR_BITS      64     bit errors in those words
2    UNLOCKED_BITS   64     valid bits of payload words received unlocked
3    LOCK_GAINS      48     lock gained
4    LOCK_LOSSES     48     lock lost, by the error window or by a new chain
5    FRAMES          48     frames checked (stream bound to this port)
6    MISROUTED       48     frames of a stream not enabled or bound to another
                            port
7    RESEEDS         48     checked frames that started a new chain
===  ==============  =====  ==================================================
