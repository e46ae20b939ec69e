.. ============================================================================
.. probe_gen.rst : probe generator registers
.. ============================================================================

Probe generator registers
-------------------------

Operation
~~~~~~~~~

The probe generator owns block ``BLK_PROBE_GEN`` (byte base 0x70000).

The generator has one lane per port, and lane i writes the words of its probe
frames into the probe transmit FIFO of port i. Each lane sends one stream.
Its settings (enable, interval, length, PRBS order, stream number and the two
MAC addresses) are shadow registers at offset 0x8000 and above. A commit
copies them into the settings slot of the new generation, and the active
slots can be read back at 0x1000 and above.

A lane starts a frame in a core cycle in which all of the following hold.

* The lane is enabled in the settings of the generation that was current in
  the previous core cycle.
* Every word of its previous frame has been written into the transmit FIFO.
* At least ``INTERVAL`` core cycles have passed since the start of its
  previous frame.
* The port is not in reset.

At the start the lane latches every setting of that generation and uses them
for the whole frame, so a commit takes effect at the next frame start. A lane
that is disabled while it writes a frame finishes the frame. An ``INTERVAL``
of 0 or 1 starts each frame as soon as the previous one is written, and the
port then paces the lane at line rate. A start delayed by backpressure is not
made up later. A lane that is disabled in the current generation forgets its
interval, so its first frame after it is enabled again starts at once. Once a
frame has started, the lane offers one word in every core cycle until the
last word has been written, which is faster than the port drains them, so
the port never runs out of words inside a frame.

The settings slot latched by a frame is reported busy to the commit logic
from the frame start until its last word has been written.

The sequence number of a lane counts the frames it starts. The lane restarts
its stream, with sequence number 0 and the PRBS seed given in the probe frame
section, at its first frame after a core reset, after a generation in which
the lane was disabled, and whenever ``STREAM`` or ``PRBS`` differs from that
of its previous frame. Two enabled lanes must not use the same stream number,
because the checker would see their frames as one stream.

``ETHERTYPE`` is a static register common to all lanes. It must equal the
EtherType of the classifier's probe rules and the ``PROBE_ETHERTYPE`` of every
port, which selects the frames that reach the probe checker's lanes. It may be
changed only while every lane is disabled and no frame is being written.

Counters and resets
~~~~~~~~~~~~~~~~~~~

``FRAMES`` counts the frames of a lane whose last word was written into the
transmit FIFO. It is 64 bits wide and wraps. A read of ``FRAMES_LO`` captures
bits 63:32 of the same count, and a later read of ``FRAMES_HI`` returns the
captured value. ``ABANDONED`` is 32 bits wide and saturates. ``CONTROL.CLEAR``
sets every counter of every lane to zero. A frame whose last word is written
in the cycle after the generator takes the CLEAR write, or earlier, is
cleared, and a later frame is counted from zero. A frame abandoned in or
before that cycle is cleared from ``ABANDONED`` in the same way.

While port i is in reset (its ``STATUS.IN_RESET`` bit is set), lane i offers
no word and starts no frame. A frame that the lane was writing when the port
entered reset is abandoned. Its remaining words are never written,
``ABANDONED`` counts it, and its sequence number is not used again. The next
frame of the lane starts with its first word once the port has left reset. A
core reset returns every register, slot, sequence number and counter to its
reset value.

Register map
~~~~~~~~~~~~

The global registers and the per-lane counters are listed in the table
below. In offsets, i is the lane (0 to 7).

.. list-table::
   :header-rows: 1
   :widths: 20 16 8 12 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - CONTROL
     - WO
     - 0
     - [0] CLEAR, write 1 to clear every counter.
   * - 0x0004
     - STATUS
     - RO
     - 0
     - [7:0] BUSY, bit i set while lane i has a frame started and not yet
       written completely.
   * - 0x0008
     - ETHERTYPE
     - RW
     - 0x000088B5
     - [15:0] probe EtherType written into bytes 12 and 13.
   * - 0x0100 + i * 0x10
     - FRAMES_LO
     - RO
     - 0
     - [31:0] frames written, bits 31:0. A read captures bits 63:32.
   * - 0x0104 + i * 0x10
     - FRAMES_HI
     - RO
     - 0
     - [31:0] bits 63:32 captured by the last read of FRAMES_LO.
   * - 0x0108 + i * 0x10
     - ABANDONED
     - RO
     - 0
     - [31:0] frames cut by a port reset, saturating.
   * - 0x010C + i * 0x10
     - SEQUENCE
     - RO
     - 0
     - [31:0] sequence number that the next frame start will use when it
       does not restart the stream.

The lane settings are listed in the next table. LANE is the shadow copy of a
lane at 0x8000 + i * 0x20, and the active copy of lane i in settings slot n
(0 to 3) is read at 0x1000 + n * 0x100 + i * 0x20 with the same field
offsets. Active copies are read-only.

.. list-table::
   :header-rows: 1
   :widths: 20 16 8 12 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x8000 + i * 0x20
     - LANE_CONTROL
     - RW
     - 0
     - [0] ENABLE. [5:4] PRBS, order of the payload sequence (0 PRBS7,
       1 PRBS15, 2 PRBS23, 3 PRBS31). [10:8] STREAM, stream number written
       into byte 14.
   * - 0x8004 + i * 0x20
     - INTERVAL
     - RW
     - 0
     - [31:0] smallest number of core cycles between two frame starts.
   * - 0x8008 + i * 0x20
     - LENGTH
     - RW
     - 0x00000040
     - [13:0] frame length L in bytes, destination MAC to FCS. A write whose
       32-bit value is below 64 stores 64, and one above 9216 stores 9216.
   * - 0x800C + i * 0x20
     - DST_MAC_LO
     - RW
     - 0
     - [31:0] destination MAC bits 31:0 (bytes 2 to 5 of the frame).
   * - 0x8010 + i * 0x20
     - DST_MAC_HI
     - RW
     - 0
     - [15:0] destination MAC bits 47:32 (bytes 0 and 1).
   * - 0x8014 + i * 0x20
     - SRC_MAC_LO
     - RW
     - 0
     - [31:0] source MAC bits 31:0 (bytes 8 to 11).
   * - 0x8018 + i * 0x20
     - SRC_MAC_HI
     - RW
     - 0
     - [15:0] source MAC bits 47:32 (bytes 6 and 7).
