.. ============================================================================
.. dma.rst : record DMA
.. ============================================================================

Record DMA
==========

Records
-------

Each sample sent to a ring becomes a 32-byte record of four little-endian
64-bit words, laid out below.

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
3       63:32    record number in the ring, from 0 after the ring is enabled
======  =======  ===========================================================

Unlisted bits are zero.

Ring protocol
-------------

Each of the four rings has a base address (256-byte aligned), a size in
records (a power of two from 8 to 2^20), a write index kept by the block and
a read index written by software, both counted in records modulo twice the
size. The ring is full when the write index is the read index plus the size.
Records are staged per ring and written in bursts of 16 beats of 128 bits
(eight records) that never cross a 256-byte boundary. A flush timer writes a
shorter burst of whole records. Up to 32 bursts are outstanding, with the
ring number as the AXI ID. The write index advances when a burst's write
response arrives. A record is dropped and counted when its ring or its
staging is full. The DMA never stalls the router.

Interrupt moderation
--------------------

Each ring raises its interrupt status when the records written since its last
interrupt reach the programmed count, or when the moderation timer expires
with at least one such record.

