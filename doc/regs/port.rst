.. ============================================================================
.. port.rst : port registers
.. ============================================================================

Port registers
--------------

Register map
~~~~~~~~~~~~

Each port front end owns 1 KiB of block ``BLK_PORT`` (byte base 0x20000).
Port p starts at 0x20000 + p x 0x400, and the offsets below are relative to
that start. The block has no shadow registers, because the port settings are
static. The maximum length and the probe EtherType may only be changed while
``RX_ENABLE`` is clear. A frame is judged to its end with the MAX_LENGTH and
PROBE_ETHERTYPE in force at its accepted start character, so a frame still
arriving when they are changed keeps the values it started with.

The registers of one port are listed in the following table.

====== ================== ====== ========== ===============================================
Offset Name               Access Reset      Fields
====== ================== ====== ========== ===============================================
0x000  CONTROL            RW     0x00000003 [0] RX_ENABLE: accept start of frame.
                                            [1] TX_ENABLE: start probe frames from the
                                            transmit FIFO. Changed only while probe
                                            generator lane p is disabled and its BUSY
                                            bit is clear.
                                            [8] CLEAR: write 1 to clear every counter of
                                            the port, reads 0.
0x004  STATUS             RO     0x00000002 [0] LOCKED: the time replica is locked.
                                            [1] IN_RESET: the port is in reset or its
                                            FIFOs do not yet accept transfers.
                                            [2] SYNCED: the port has received a TC_SYNC
                                            since its last reset.
0x008  MAX_LENGTH         RW     0x000005EE [13:0] largest good frame in bytes, destination
                                            MAC to FCS. A write whose 32-bit value is
                                            above 9216 stores 9216.
0x00C  PROBE_ETHERTYPE    RW     0x000088B5 [15:0] EtherType (bytes 12 and 13) that marks
                                            a probe frame.
0x040  FRAMES_LO          RO     0          [31:0] frames received, low word. A read
                                            latches FRAMES_HI.
0x044  FRAMES_HI          RO     0          [31:0] high word latched by FRAMES_LO.
0x048  GOOD_FRAMES_LO     RO     0          [31:0] frames with a good verdict, low word.
                                            A read latches GOOD_FRAMES_HI.
0x04C  GOOD_FRAMES_HI     RO     0          [31:0] high word latched by GOOD_FRAMES_LO.
0x050  BYTES_LO           RO     0          [31:0] sum of the lengths of every frame,
                                            low word. A read latches BYTES_HI.
0x054  BYTES_HI           RO     0          [31:0] high word latched by BYTES_LO.
0x058  FCS_ERRORS         RO     0          [31:0] frames with a bad FCS.
0x05C  RUNTS              RO     0          [31:0] frames ended by a terminate under 64
                                            bytes.
0x060  OVERSIZE           RO     0          [31:0] frames longer than MAX_LENGTH.
0x064  CODE_ERRORS        RO     0          [31:0] frames ended by an error or control
                                            character, or by a start inside the frame.
0x068  PREAMBLE_ERRORS    RO     0          [31:0] frames with a bad preamble or SFD.
0x06C  GAP_ERRORS         RO     0          [31:0] words with an error between frames.
0x070  INGRESS_OVERRUNS   RO     0          [31:0] frames dropped whole at start of frame
                                            for lack of room in the frame-record FIFOs
                                            (section 3.3).
0x074  INGRESS_TRUNCATED  RO     0          [31:0] frames cut because the record FIFO
                                            was full. Each also counts in FRAMES.
0x078  RECORD_PEAK        RO     0          [8:0] highest number of entries held in
                                            the record FIFO since reset or CLEAR.
====== ================== ====== ========== ===============================================

The 64-bit counters wrap. The 32-bit counters saturate at 0xFFFFFFFF. A count
that reaches the counters at the edge at which CLEAR takes effect is cleared
with it. A frame is counted in FRAMES, BYTES and each error counter whose flag
it carries, so one frame can move several error counters. Frames dropped by an
ingress overrun are counted only in INGRESS_OVERRUNS. Every increment of
INGRESS_OVERRUNS or INGRESS_TRUNCATED raises the ``error`` interrupt source.

A frame is counted when its end fields reach the core-side assembler. A port
reset leaves every counter and RECORD_PEAK unchanged, because they are
cleared only by a core reset or CLEAR. It discards the counts not yet added
(section 2.4), so a frame cut by the reset, or whose end fields are still in
the record FIFOs when the reset is seen in the core domain, is counted in
none of them (FRAMES, GOOD_FRAMES and BYTES included).

Frame rules
~~~~~~~~~~~

A frame starts at a start character (0xFB) in any byte lane while the port is
between frames, ``RX_ENABLE`` is set and the replica holds the core time. The
replica holds it from the 21st port cycle after the one in which the port
takes a TC_SYNC message from its time/control FIFO, so a start character on
``xgmii_rxd`` in that cycle or in one of the 20 after it is refused. The seven bytes after the start character must be six 0x55 bytes and
the SFD 0xD5, otherwise the frame is flagged as a preamble error and is still
received. A terminate in the start word itself leaves no frame (section 3.2).
The frame length counts the bytes from the destination MAC up to and including
the FCS.

The frame ends at the first control character after its preamble. A
terminate (0xFD) ends it normally. Any other control character ends it with
a code error, and a start character ends it with a start-in-frame error, and
in both cases the rest of the frame up to its terminate is discarded. A frame
also ends, with the oversize flag, at the end of the eight-byte word of the
frame (counted from the destination MAC) in which its length first exceeds
MAX_LENGTH, or earlier at a control character in that word, and the rest is
discarded. The runt check applies only to a frame ended by its terminate, and
the FCS check only to such a frame with at least one byte. A frame is good
when it carries no error flag.

A frame ended before its terminate has as its length the bytes from the
destination MAC up to the point where it ended. A frame ended by an error or
other control character at byte n (counted from 0 at the destination MAC)
therefore adds n to BYTES, and an oversize frame cut at the end of the word in
which it passed MAX_LENGTH adds the bytes up to the end of that word. The
discarded rest of such a frame, its terminate included, still belongs to the
frame and adds no gap error, even when the terminate falls in a later XGMII
word than the one in which the frame ended.

``RX_ENABLE`` is tested only at a start character. A frame in progress when
it is cleared is received to its end with its own verdict and is counted as
usual. A start character found while ``RX_ENABLE`` is clear, or before the
replica holds the core time, is refused. The frame is discarded up to its
terminate, has no record, and is counted in no counter. Neither its start
character nor its words count as gap errors. The setting reaches the port
domain through a synchronizer of two port flops, so a start character
within three port cycles of the write response can be judged by either
value.

Between frames, every port cycle whose word holds a data byte, an error
character, a terminate or a start character that is not accepted adds one to
the gap error count. Other control characters add none. A start character is
not accepted when its own terminate falls in its word before the SFD (section
3.2), or when it follows, in the same word, the terminate that ends a frame, a
refused frame or a start cut in its own word. The words of a frame whose start
is not accepted, up to its terminate, then count as gap error words. A start
character that follows a terminate found between frames is accepted. The count
saturates at 255 and is reported with the next frame, and a frame dropped by
an ingress overrun passes its count on to the frame after it unless a port
reset discards it first.

A frame is dropped whole as an ingress overrun in three cases. The receiver
drops it at its start character when the clock-crossing FIFO has fewer than
four free entries. The record FIFO drops it when its START entry arrives with
fewer than 22 free entries, or while the START of a cut frame is still in the
FIFO. The assembler drops it when its START entry reaches the head of the
record FIFO while both window buffers are still waiting for the classifier and
the FIFO is nearly full (section 3.3), unless the frame has been cut. A frame
is cut, and counted in INGRESS_TRUNCATED, only when the assembler waits at a
marker or on the verdict lane for longer than the record FIFO covers (section
3.3). None of these happens at line rate within the waits of the budget.

Timestamps
~~~~~~~~~~

The receive timestamp of a frame is the replica U of the port cycle in which
its start character is present on ``xgmii_rxd``, plus 320 ps for each byte
lane below the start character (``LANE_OFFSET``), with the replica epoch and
lock flag of that cycle.

The transmit timestamp of a probe frame is the replica U of the port cycle in
which its start character is driven on ``xgmii_txd``, with the epoch and lock
flag. It is formed seven port cycles earlier as replica U plus seven port
periods of 2.56 ns, so a replica running 100 ppm off nominal rate adds an
error below 2 ps. The port writes byte 15 (bit 0 lock flag, bits 2:1 epoch) and
bytes 20 to 27 (U bits 63:0 of the 80-bit value, nanoseconds [47:0] and the
16 fraction bits, most significant byte first) over the zeros left there by
the probe generator, then computes and appends the FCS. A probe frame always
starts in lane 0 and is followed by at least 12 bytes of gap, terminate
included. A probe frame is started only when at least eight of its words
are in the transmit FIFO, so probe frames must be at least 64 bytes long. If
the FIFO runs empty inside a frame, the frame is ended with an error
character and a terminate, and the rest of it is dropped.

Resets
~~~~~~

A port reset (``rst_port_n``) empties the three FIFOs of the port and drops
the frame in progress. A window that is complete but not yet taken by the
classifier when the reset begins is dropped with the verdict of its frame.
Queued verdicts of delivered windows are still sent, and then one
VERDICT_FLUSH token retracts every frame of the port whose window was
delivered without a verdict. A probe frame cut by the reset is closed on
the probe word lane by a word with ``eof`` set, no bytes and the
``truncated`` flag. After the reset the port accepts no start of frame until
it receives a TC_SYNC, which also sets its generation. A core reset also
resets the whole port domain, including the replica, the frame tag and the
generation state, and is not followed by a flush token. The port leaves a
reset between frames, so the words of a frame cut by the reset that arrive
once the port domain has left reset count as gap errors.
