.. ============================================================================
.. probes.rst : probe generator and probe checker
.. ============================================================================

Probes
======

Probe frames
------------

A probe frame carries the probe EtherType (0x88B5 after reset, programmable)
directly after the source MAC address, with no VLAN tag. Its header is listed
below. Multi-byte fields are big-endian.

==========  =======  =======================================================
Bytes       Field    Meaning
==========  =======  =======================================================
0 to 11     MACs     destination and source
12 to 13    type     probe EtherType
14          stream   bits 2:0 stream number, 7:3 zero
15          flags    bit 0 transmit replica locked, bits 2:1 transmit epoch,
                     written by the transmitting port
16 to 19    seq      sequence number, counting per stream
20 to 27    tx_time  transmit SOF U, ns[47:0] then fraction[15:0], written
                     by the transmitting port
28 to 31    \-       zero
32 to L-5   payload  PRBS words, 64 bits per 8 bytes
L-4 to L-1  FCS      appended by the transmitting port
==========  =======  =======================================================

The PRBS (PRBS7, 15, 23 or 31 of ITU-T O.150, not inverted, first bit on the
wire is bit 0 of the word) runs on across the frames of a stream, 64 bits per
payload word. The unused bits of a partial last word are discarded, so the
next frame starts with the sequence after the whole word.

Sequence tracking and latency
-----------------------------

For every good probe frame the checker compares the sequence number with the
stream's expected one and a 64-frame window bitmap. A number equal to the
expected one advances it. A larger one counts the skipped numbers as lost. A
smaller one inside the window is a reorder (and recovers one loss), or a
duplicate when its bit is already set. A smaller one outside the window is
counted as late. Each good probe frame emits a sample with latency equal to
the receive t16 minus the transmit t16, flagged when the epochs differ.

PRBS lock and relock
--------------------

One checker lane per receive port checks every payload word of probe frames
of streams bound to that port, whatever their FCS. Frames of a stream seen on
another port are counted as misrouted. An unlocked lane seeds its sequence
from a received word and declares lock after the programmed run of
error-free words (8 after reset). While locked, each word's bit errors are
the popcount of the received bits XOR the expected bits, counted exactly, and
its valid bits are counted as checked bits. When the errors within a window
of 64 words exceed the threshold (8 after reset), the lane drops lock and
reseeds. A sequence gap also forces a reseed. Bits received while unlocked
are counted separately.

