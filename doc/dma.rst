.. ============================================================================
.. dma.rst : record DMA
.. ============================================================================

Record DMA
==========

The record DMA writes one 32-byte record for every sample that the router
sends to a ring, into four rings in host memory, through a 128-bit AXI4
master. The router has already applied the ring's latency threshold of the
sample's generation, so every request that reaches the DMA is a record to
write. The DMA holds no generation settings, and a commit never waits for it,
even while a ring is full. The DMA has no ready signal and never stalls the
router. It is in the core clock domain.

Records
-------

Each record is four little-endian 64-bit words, laid out below. Word 0 is at
the lowest address, and beat 0 of a record carries words 0 and 1 (word 0 in
``wdata[63:0]``).

======  =======  ===========================================================
Word    Bits     Field
======  =======  ===========================================================
0       31:0     latency, signed, 1/16 ns
0       36:32    source
0       47:40    gen
0       55:48    start_gen
0       56       step
0       57       start_locked
0       58       end_locked
0       59       probe sample (source 16 or above)
1       63:0     order or receive SOF in wall time, ns[47:0] then
                 fraction[15:0]
2       7:0      start_tag
2       15:8     end_tag
2       18:16    start_port
2       21:19    end_port
2       23:22    end epoch
2       39:24    histogram interval number
3       31:0     probe sequence number
3       63:32    record number in the ring
======  =======  ===========================================================

Unlisted bits are zero. The wall time is bits [63:0] of the sample's end
timestamp U plus the time base offset of that timestamp's epoch, taken when
the record enters the DMA. The sequence number is copied from the sample for
every source. The record number counts the records accepted into the ring,
from 0 at the ring's enable, so a dropped record takes no number. The record
number modulo twice the ring size is therefore the record's ring index.

Rings
-----

Each ring has a base address (64 bits, 256-byte aligned), a size S in records
(a power of two from 8 to 2^20), a write index kept by the DMA and a read
index written by the host. Both indexes count records modulo 2S, and the
record with index i is placed at base + 32 (i mod S). The ring holds
unread records from the read index up to the write index, so it is empty
when the two are equal and holds S records when they differ by S.

The DMA also keeps an accept index, the index that the next record will take.
A record is accepted when (accept index - read index) mod 2S is below S, so
every record staged, in flight or written but unread counts against the read
index. The write index advances over a burst's records when that burst's
OKAY write response arrives. Bursts of one ring are issued in address order
and the responses of one AXI ID return in order, so the write index passes
every record exactly once and in order.

The host consumes records up to the write index and then writes the read
index. The read index must lie from (accept index - S) to the write index,
modulo 2S. A record that reaches the ring check within 8 core cycles after a
READ_INDEX write may see either the old or the new value.

Ring base and size are static. They can be written only while the ring is
disabled and has no burst outstanding. Setting ENABLE sets the accept, write
and read indexes and the record number to zero, empties the staging and
clears the moderation state and the stopped state. Clearing ENABLE drops
later records (counted as stopped), discards staged records that no burst
has taken, and lets bursts already chosen complete. Their responses are
consumed without moving the write index, and their records are not counted
in WRITTEN or in the moderation count. The ring shows BUSY until every
such burst has its response, and ENABLE cannot be set again until then.

Staging and bursts
------------------

Accepted records are staged per ring in a RAM of 64 records per ring. A
record leaves the staging when its data is read out for the write channel,
which reads at most four beats (two records) ahead of their ``wvalid`` and
``wready`` handshake. A burst of a ring starts at its next unissued record
and ends at the next 256-byte boundary of the ring, so it holds at most eight
records (16 beats) and never crosses a 256-byte or 4 KB boundary. Because the
base is 256-byte aligned and S is at least 8, a burst never wraps the ring. A
ring requests a burst when every record up to that boundary is staged. Each
ring also has a flush timer, which counts core cycles while the ring holds an
unissued record and restarts at each burst of the ring. When it reaches
FLUSH_TIMEOUT the ring requests a burst of the staged records up to the
boundary.

The address and data signals of a burst are listed below.

==============  ===========================================================
Signal          Value
==============  ===========================================================
awid            ring number
awaddr          base + 32 x (first record index mod S)
awlen           2 x records - 1 (1 to 15)
awsize          4 (16 bytes)
awburst         INCR
wstrb           all ones
==============  ===========================================================

Rings with a burst request are served round robin, one burst per cycle at
most. A burst is chosen only while fewer than 32 bursts are outstanding,
counted from the choice to the write response. Write data follows the order
of the addresses. The data beats of a chosen burst are offered without
waiting for its address handshake, so a data beat may lead its burst's
address, as AXI4 allows. At most eight bursts have data beats ahead of their
address handshake. The interconnect may hold ``awready`` low until it sees
``wvalid``, and may take every beat of a burst before its address. The memory
must return a burst's write response only after it has taken both the address
and the last data beat of the burst, as AXI4 requires, and the DMA counts
each response against the oldest outstanding burst of its ID. ``bready`` is
held high outside reset. Responses of different IDs may return in any order.

At the peak rate of one record every two core cycles the write channel is
full, with no spare beat.

A record counts against its ring from its acceptance until the host writes a
read index past it, so a ring that is to lose no record must hold every record
accepted over that time. The ring size must therefore cover the records
accepted at the peak rate over the memory round trip (from acceptance to the
write response), plus the 64 records of staging, plus the records accepted
while the host is late in returning the read index. With ``wready`` and
``awready`` high and every write response 480 core cycles (1 us) after its
last data beat, 32 bursts (256 records) are outstanding at the peak, so a
single ring that the host keeps read needs at least 512 records. A ring of
512 records takes 20,000 records at the peak rate with no drop (``make
test``, unit test ``dma`` run ``peak_ring512``).

Drops
-----

A record is dropped, and counted in its ring, for exactly one of the reasons
below, checked in this order.

==============  ===========================================================
Counter         Record dropped because
==============  ===========================================================
DROP_STOPPED    the ring is disabled or stopped after an error response
DROP_FULL       the ring is full, (accept index - read index) mod 2S >= S
DROP_STAGING    the ring's staging already holds 64 records
==============  ===========================================================

No other record is dropped. A record to an enabled ring is dropped only
while the host falls behind or the memory holds back the bursts.

Error responses
---------------

A write response of SLVERR or DECERR counts in the ring's ERRORS counter. If
the ring was enabled and not stopped, the ring stops. The write index stays at
the first record of the failed burst, STATUS.STOPPED and the ring's
IRQ_STATUS.ERROR bit are set, and the ``dma_ring`` interrupt source is raised.
A stopped ring accepts no record and chooses no further burst. Bursts already
chosen are still written, and their responses are consumed without moving the
write index or counting in WRITTEN and the moderation count, even when they
are OKAY. The host reads the records below the write index, then clears
ENABLE, waits for BUSY to clear, and sets ENABLE again. Other response codes
count as OKAY.

Interrupt moderation
--------------------

Each ring counts the records written since its last moderation event. A
record is written when the OKAY response of its burst arrives while the ring
is enabled and not stopped, and these are also the records counted in
WRITTEN. An event occurs when that count reaches IRQ_COUNT (if IRQ_COUNT is
not zero), or when IRQ_TIMEOUT core cycles have passed since the count left
zero (if IRQ_TIMEOUT is not zero). The event clears the count, sets the
ring's IRQ_STATUS.MODERATION bit and raises the ``dma_ring`` interrupt
source. The DMA raises no other interrupt source.

Clearing ENABLE keeps the ring's moderation count and timer, so a ring
disabled with records counted still raises its timer event. An IRQ_COUNT
written at or below the present count raises the event at once, and a count
event and a timer event due in the same cycle make a single event. An event
at the edge that takes a write of 1 to its IRQ_STATUS bit leaves the bit set.

Reset
-----

A core reset returns every ring to disabled with its registers at reset
values, and empties the staging and the burst tracking. ``awvalid`` and
``wvalid`` are low while the core is in reset, and ``bready`` is low during
reset and goes high in the first cycle after. A burst may be cut by the reset
with its address or some of its data accepted, so the AXI interconnect and
memory must be reset with the core. A write response that arrives while its
ring has no burst outstanding is ignored and counted in STRAY_RESPONSES.
Because a response is matched to the oldest outstanding burst of its ID, a
response from before the reset must not arrive after the host has enabled
that ring again. The host re-programs every ring after a core reset.
