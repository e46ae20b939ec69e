.. ============================================================================
.. probes.rst : probe generator and probe checker
.. ============================================================================

Probes
======

The probe generator has eight lanes, and lane i writes the probe frames of one
stream into the probe transmit FIFO of port i. The port stamps each frame with
its transmit SOF time and appends the FCS. After the cross-connect, the
classifier sends the descriptor and verdict of every received probe frame to
the sequence part of the probe checker, which counts loss, duplicates and
reordering per stream and emits one one-way latency sample for every good
frame of a tracked stream. One PRBS lane per receive port checks the payload
words and counts bit errors.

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

The generator writes the first L-4 bytes of the frame in 8-byte words (byte 0
in bits 7:0 of the first word), and the port appends the FCS. MAC addresses
are sent most significant byte first, so bits 47:40 of the destination MAC
are byte 0. The generator leaves bytes 15 and 20 to 27 at zero, and the port
fills them in at its transmit SOF as the port register section describes
(Timestamps). The sequence number is 0 in the first frame after a stream
restart and increases by one with every frame started. The probe generator
register section says when a stream restarts.

The payload is the PRBS of order N of ITU-T O.150, not inverted, with the
polynomial x^N + x^T + 1 given in the table below.

=========  ==  ==
Sequence   N   T
=========  ==  ==
PRBS7      7   6
PRBS15     15  14
PRBS23     23  18
PRBS31     31  28
=========  ==  ==

Bit n of the sequence is b(n) = b(n-N) XOR b(n-T), and a stream restart sets
the N bits before b(0) to one. Payload word m of a stream, counted across its
frames from the restart, carries b(64m) to b(64m+63), with b(64m+j) in bit j
of the word (bit j mod 8 of its byte j/8), so bit 0 of the word is the first
on the wire. A frame of L bytes has ceil((L-36)/8) payload words. Only the
bytes of its last word up to byte L-5 are sent, and the remaining bits of
that word are discarded, so the next frame of the stream starts with the
following word.

A probe frame cut off by a reset never leaves a port with a good FCS. A reset
of a port domain, or of the core (which resets every port domain too), makes
the transmit side send idles from that cycle on. The frame then has neither
FCS nor terminate character, and the receiving PCS sees an error block. When
port i enters reset, lane i of the generator abandons the rest of its frame,
and the next frame, which starts cleanly after the reset, carries the next
sequence number. Its payload does not continue the words written before the
cut, and the checker reseeds on the sequence gap. A transmit FIFO that runs
empty inside a frame while the port domain stays out of reset ends the frame
with an error character and a terminate instead of the FCS.

Sequence tracking and latency
-----------------------------

The sequence part takes probe descriptors from the classifier and holds them
per receive port until their verdicts arrive. A stream is tracked when, in
the descriptor's generation, it is enabled and its bound port is the receive
port. Frames of other streams are ignored here and counted by the PRBS lane.
The checker has settings and counters for streams 0 to N - 1 only, where N is
the configured stream count, so a frame whose stream number is N or more is
never tracked here and is counted as MISROUTED by its PRBS lane.

For every good frame of a tracked stream, the sequence number q is compared
with the stream's expected number E (modulo 2^32) and a 64-frame window
bitmap, in which bit i records whether number E - 1 - i was seen. The
outcomes are listed below, with d = q - E and k = E - q, both modulo 2^32.

===================  ==========================  ============================
Case                 Outcome                     Update
===================  ==========================  ============================
stream not started   received                    E = q + 1, only bit 0 set
d = 0                received                    E = q + 1, bitmap shifted
                                                 by 1, bit 0 set
0 < d < 2^31         received, d lost            E = q + 1, bitmap shifted
                                                 by d + 1, bit 0 set
1 <= k <= 64,        received, duplicate         none
bit k - 1 set
1 <= k <= 64,        received, reordered         bit k - 1 set
bit k - 1 clear
64 < k <= 2^31       received, late              none
===================  ==========================  ============================

LOST counts skipped numbers and is never decremented. A reordered frame
fills one of them, so the frames of a stream that never arrived are LOST
minus REORDERED. A stream starts at reset, and again after a write of 1 to
its ``CONTROL.RESTART`` bit. The restart applies to every frame whose verdict
is taken in the cycle in which the checker takes the write or in one of the
three cycles before it, and to every later frame. A frame whose verdict was
taken earlier is tracked as before the restart.

Every good frame of a tracked stream emits one latency sample, whatever its
sequence outcome. A frame with a bad verdict emits no sample, leaves E and the
bitmap unchanged and is counted as BAD. A flush token of a port retracts, in
order, every frame of that port whose descriptor arrived before the token and
whose verdict has not, and each is counted as FLUSHED. A descriptor that
arrives in the same cycle as the flush token is kept. The sample fields are
given below.

============  ===================================================
Field         Value
============  ===================================================
source        16 + stream
latency       receive t16 minus transmit t16, modulo 2^32, signed
gen           generation of the descriptor
start_gen     generation of the descriptor
step          receive and transmit epochs differ
start_locked  transmit lock flag from the probe header
end_locked    receive lock flag
start_port    0
end_port      receive port
start_tag     0
end_tag       frame tag
seq           sequence number
end_ts        receive SOF timestamp
============  ===================================================

Each port can hold D probe frames between descriptor and verdict, and the
checker buffers B samples. Both depths and N are set by the configuration
and listed with the sizes of each build under Numbers for verification. A
descriptor of a port that already holds D frames waits with ``pdesc_ready``
low, and every later descriptor waits behind it. The source must therefore
deliver the verdicts of the frames that the checker holds without waiting
for a later descriptor to be taken, or neither input moves again.
``pvrd_ready`` is low while the buffered samples plus the verdicts in the
checker's pipeline (at most 5) reach B, so a stalled sample output never
loses a sample. After a flush token is taken, ``pvrd_ready`` is low for two
cycles and for one more cycle for each retracted frame after the first. Both
ready signals are low during a core reset and in the first cycle after it,
and high otherwise.

Open frames of one port
~~~~~~~~~~~~~~~~~~~~~~~

The classifier can have up to nine probe frames of one port between
descriptor and verdict, which is more than D. A frame's descriptor leaves
the pipeline only after its window was taken, and its verdict can then wait
only in the places given in the following table.

===============================================  ======
Place of the verdict                             Frames
===============================================  ======
not yet given, frame in progress at the port     1
verdict queue of the port's assembler            4
port queue of the classifier's verdict lane      2
probe output queue of the verdict lane           2
total                                            9
===============================================  ======

More than D frames can be open when the verdicts of the port wait, for
example behind a tick or order verdict of the same port that waits for the
correlator, or while ``pvrd_ready`` is low because the sample output is
stalled. The checker then refuses the next descriptor of that port until one
of those verdicts arrives.

Such a refusal never hangs the checker. The verdict lane sends each verdict
only after its own descriptor has been taken and after every earlier verdict
of its port (Classifier registers, Verdicts). The frames that the checker
holds are the oldest open probe frames of their port, because both
descriptor queues are filled in pipeline order. Every verdict ahead of
theirs is therefore of a probe frame already taken, of an ignored frame,
which is free once it leaves the pipeline, or of a tick or order frame. The
correlator takes its descriptors in pipeline order, and each of its own
waits is on a frame that left the pipeline earlier, so a chain of waits
always moves to earlier frames and ends. A flush token waits for every
descriptor of its port. After a port reset only the port's last frame can
lack a verdict, so the verdicts of its other frames lie ahead of the token
and make room for the last descriptor. A verdict waits behind a descriptor
of another port only while its own descriptor is queued behind that one, and
the checker then holds no newer frame of its port.

The port's assembler asserts that at most five of its frames have a window
taken and no verdict sent. The classifier asserts that every probe verdict
reaches the checker after the frame's descriptor, and that a flush token
finds every probe descriptor of its port taken. The runs ``open_frames`` and
``open_frames_stall`` of the probe checker unit test (``make test``) offer
more open frames of one port than the classifier can, with verdicts in the
classifier's order and held back for up to 80 cycles, and check every
sample and counter.

PRBS lock and relock
--------------------

One checker lane per receive port takes every word of each probe-EtherType
frame of its port, parses the stream and sequence number from the header, and
checks the payload whatever the verdict. A frame is checked when its stream,
in the frame's generation, is enabled and bound to the lane's port. Any other
frame is counted as MISROUTED and does not change the lane. A frame that
ends before byte 20 is ignored.

Payload words
~~~~~~~~~~~~~

Payload word j of a frame holds bytes 32 + 8j to 39 + 8j. Its valid bytes
are those before the FCS, so every word is full except a partial last word
when L - 36 is not a multiple of 8. Only the valid bytes 0 to v - 1 of a
partial word (bits 8v - 1 to 0, the first on the wire) are checked and
counted. The reference still advances by 64 bits over a partial word, as the
generator does, and the next frame continues after the whole word.

Chains and matches
~~~~~~~~~~~~~~~~~~

The payload words of consecutive checked frames form one chain. A checked
frame starts a new chain (counted in RESEEDS) when it is the lane's first
checked frame since reset or since a port reset, or when the previous checked
frame was of another stream or order, did not have sequence number q - 1, was
cut by a port reset, or ended with a frame error other than a bad FCS (code
error, runt, oversize, start in frame, bad preamble or truncated). Such a
frame may have lost payload words on the line, as a probe cut at the
transmitting port does. A frame that is not checked never ends a chain, even
when it was cut, although a port reset that cuts it still does.

The first payload word of a new chain is counted in UNLOCKED_BITS, also when
the lane was locked before it. A locked lane loses lock at that word, which
adds nothing to CHECKED_BITS or ERROR_BITS.

A word matches when its valid bits equal the PRBS continuation of the previous
word of the chain. After a full word the continuation is generated from its
last n received bits, where n is the PRBS order (7, 15, 23 or 31). After a
partial word it is the continuation of the word before, advanced by 64 bits.
The first word of a chain never matches, and neither does a word whose chain
so far holds only partial words. A partial word matches only when the word
before it in its chain matched as well. Its few valid bits can agree with a
continuation built on a word with a bit error, which must not reach the
reference.

A port reset ends the lane's frame in progress and the next checked frame
starts a new chain. The payload words of the cut frame that reached the lane
before the reset are checked, apart from the last one or two, which are
dropped with the rest of the frame. The bit counts of a cut frame are
therefore not exact, and lock is lost only at the next payload word.

Lock, errors and relock
~~~~~~~~~~~~~~~~~~~~~~~

An unlocked lane counts the valid bits of each payload word as
UNLOCKED_BITS. Its lock run counts consecutive matching words and returns to 0
on a word that does not match. When the lock run reaches LOCK_RUN, the lane
is locked from the next word.

A locked lane counts the valid bits of each word as CHECKED_BITS and adds the
popcount of the received bits XOR the reference bits, over the valid bits, to
ERROR_BITS. The locked words are grouped into windows of LOCK_WINDOW words
from the lock. When the errors within the current window exceed
LOCK_THRESHOLD, the lane is unlocked from the next word and its lock run
starts again from 0. Every lock gain and loss is counted and raises the
``probe_event`` interrupt source. The lane's LOCKED bit in the checker's
STATUS register and the PROBE_EVENT bit of IRQ_STATUS follow a gain or loss
within 12 core cycles of the word that decides it, without waiting for the
next word.

LOCK_WINDOW and LOCK_THRESHOLD are applied word by word, with the values in
force when the word is checked. A window ends after the locked word that
brings its word count to LOCK_WINDOW or more, and the lane is unlocked after
any locked word at which the errors of its window, that word included, exceed
LOCK_THRESHOLD. At the ports, a word is checked between the port clock edge
that samples its last valid byte and the end of its lock-change bound (below).
A write of LOCK_RUN, LOCK_WINDOW or LOCK_THRESHOLD therefore applies to every
word sampled after its response and to no word whose bound ends before its
handshakes. A write in the middle of a window therefore neither restarts
nor clears it. A LOCK_THRESHOLD lowered below the errors already in the
window unlocks the lane at its next locked word, even when that word has no
error. A LOCK_WINDOW lowered to the number of words already in the window or
fewer ends the window after the next locked word. A raised value lets the
current window run longer or hold more errors.

A commit does not act on the lanes directly. Lock state, lock run, window
and counters carry on across a generation change, and a new generation acts
on a lane only through the stream settings that its frames read. When a
stream is disabled for one generation, for example, its frames of that
generation count as MISROUTED, and its next checked frame starts a new
chain.

At the ports, a lock change is placed by its deciding word on
``xgmii_rxd``. LOCKED, PROBE_EVENT and ``irq`` (while PROBE_EVENT is enabled)
change no earlier than the port clock edge that samples the last valid byte
of that word, and at most 64 core cycles after that edge. The bound covers the
receive pipeline, the clock crossing and the record FIFO while the assembler
does not wait. A wait of the assembler (Frame records) delays the change by
its own length.

The reference of a word is the 64 bits that follow the reference of the
previous payload word. After any word that brings the match run to LOCK_RUN
or more, the reference is reloaded from that word's continuation. The match
run counts consecutive matching words like the lock run, but is not reset
when lock is lost. At a lock the reference is therefore the received
sequence, and while the received words stay error-free a reload does not
change it. Each payload word uses one value of LOCK_RUN for its match run
and its lock run, so a write of LOCK_RUN never locks the lane at a word that
did not reload the reference.
