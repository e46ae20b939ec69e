.. ============================================================================
.. classifier.rst : classifier registers
.. ============================================================================

Classifier registers
--------------------

The classifier takes one header window per core cycle from the ports, parses it,
builds a 160-bit rule key and matches it against the ternary rules. The first
matching rule (lowest index) gives the frame a role, a correlation group and a
key profile. The profile selects up to four fields of the L4 payload, which are
hashed to the 64-bit correlation key. Rules and profiles are held twice, as an
active set used for classification and as a shadow set written by software. The
shadow set is copied to the active set in one cycle when the commit barrier
completes.

The classifier owns block ``BLK_CLASSIFY`` (byte base 0x30000). Rule registers
are write-only. Counters are 32 bits, saturate at 0xFFFFFFFF and are cleared
together by ``CLEAR``. A count at the edge at which CLEAR takes effect is
lost.

Register map
~~~~~~~~~~~~

The registers are listed below. In offsets, r is the rule (0 to NUM_RULES - 1),
w the word, p the profile (0 to NUM_PROFILES - 1) and f the field (0 to 3).

.. list-table::
   :header-rows: 1
   :widths: 22 18 8 10 42

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - CONTROL
     - WO
     - 0
     - [0] CLEAR, a write of 1 clears every counter of this block
   * - 0x0004
     - STATUS
     - RO
     - 0
     - [0] BARRIER_PENDING, at least one commit barrier has started and not
       completed. [6:4] BARRIERS, number of pending barriers (0 to 3).
       [15:8] ARRIVED, one bit per port that has arrived at the oldest
       pending barrier. [23:16] BARRIER_GEN, generation of the oldest pending
       barrier, or of the last completed one when none is pending.
       [31:24] ACTIVE_GEN, generation of the active rule set.
   * - 0x0008
     - SIZES
     - RO
     - see text
     - [15:0] NUM_RULES. [23:16] NUM_PROFILES. [27:24] NUM_PORTS.
       The reset value gives the sizes of the build (0x08100100 at full size).
   * - 0x0010
     - TICK_COUNT
     - RO
     - 0
     - [31:0] frames classified as tick
   * - 0x0014
     - ORDER_COUNT
     - RO
     - 0
     - [31:0] frames classified as order
   * - 0x0018
     - PROBE_COUNT
     - RO
     - 0
     - [31:0] frames classified as probe
   * - 0x001C
     - IGNORE_COUNT
     - RO
     - 0
     - [31:0] frames classified as ignore, misses and demoted frames included
   * - 0x0020
     - MISS_COUNT
     - RO
     - 0
     - [31:0] frames that matched no rule
   * - 0x0024
     - DEMOTE_COUNT
     - RO
     - 0
     - [31:0] tick and order frames demoted to ignore by a profile field
   * - 0x0028
     - STALE_MARKER_COUNT
     - RO
     - 0
     - [31:0] generation markers dropped because their generation was not
       newer than the active set
   * - 0x002C
     - BARRIER_COUNT
     - RO
     - 0
     - [31:0] completed barriers
   * - 0x8000 + r * 0x40 + w * 4, w = 0 to 4
     - RULE_VALUE
     - WO
     - none
     - [31:0] rule key value bits [32w + 31 : 32w]
   * - 0x8014 + r * 0x40 + w * 4, w = 0 to 4
     - RULE_MASK
     - WO
     - none
     - [31:0] rule key mask bits [32w + 31 : 32w]. A mask bit of 1 compares
       the key bit, 0 ignores it.
   * - 0x8028 + r * 0x40
     - RULE_RESULT
     - WO
     - 0
     - [1:0] ROLE, 0 ignore, 1 tick, 2 order, 3 probe. [7:4] GROUP.
       [11:8] PROFILE. [31] VALID, the rule takes part in matching.
   * - 0xC000 + p * 0x40 + f * 0x10
     - PROFILE_FIELD
     - RW
     - 0
     - [6:0] OFFSET, bytes from the start of the L4 payload. [11:8] SIZE,
       bytes, 0 leaves the field unused and 9 to 15 act as 8.
   * - 0xC004 + p * 0x40 + f * 0x10
     - PROFILE_MASK_LO
     - RW
     - 0
     - [31:0] field mask bits [31:0]
   * - 0xC008 + p * 0x40 + f * 0x10
     - PROFILE_MASK_HI
     - RW
     - 0
     - [31:0] field mask bits [63:32]

Rule and profile registers are shadow registers. Reads of the profile
registers return the shadow copy. The shadow and active sets both reset to
every rule invalid and every profile field unused, so every frame is ignored
until the first commit.

Parser
~~~~~~

The parser reads the window bytes b[0] to b[127], where b[0] is the first byte
of the destination MAC address. A byte at or after the window's valid byte
count reads as zero. Multi-byte fields are big-endian. The steps are:

1. T0 = b[12..13]. If T0 is 0x8100 or 0x88A8, an outer tag is present with
   VLAN ID b[14..15] bits [11:0], and T1 = b[16..17]. If T1 is also 0x8100 or
   0x88A8, an inner tag is present with VLAN ID b[18..19] bits [11:0], the
   EtherType is b[20..21] and the L3 offset is 22. With one tag the EtherType
   is T1 and the L3 offset is 18. Without a tag the EtherType is T0 and the L3
   offset is 14. A third tag is not parsed and is taken as the EtherType.
2. IPv4 is recognized when the EtherType is 0x0800, b[L3] bits [7:4] are 4
   and the header length IHL (b[L3] bits [3:0]) is at least 5. The protocol
   is b[L3+9], the source address b[L3+12..15], the destination address
   b[L3+16..19] and the L4 offset L3 + 4 x IHL. The L4 header is present
   when the fragment offset (b[L3+6..7] bits [12:0]) is zero.
3. IPv6 is recognized when the EtherType is 0x86DD and b[L3] bits [7:4] are
   6. The protocol is the next header b[L3+6], extension headers are not
   followed, the L4 offset is L3 + 40 and the L4 header is present. The
   source address is the XOR of the four 32-bit words b[L3+8..11],
   b[L3+12..15], b[L3+16..19] and b[L3+20..23], the destination address the
   XOR of b[L3+24..27], b[L3+28..31], b[L3+32..35] and b[L3+36..39].
4. With an L4 header present and protocol 17 (UDP), the source port is
   b[L4..L4+1], the destination port b[L4+2..L4+3] and the payload offset
   L4 + 8. With protocol 6 (TCP) the ports are the same and the payload
   offset is L4 + 4 x max(DO, 5), where DO is b[L4+12] bits [7:4].
5. An IP frame with another protocol, or without an L4 header, has ports 0
   and payload offset L4. A frame that is neither IPv4 nor IPv6 has L3 type
   0, protocol, addresses and ports 0, and payload offset L3.

Rule key
~~~~~~~~

The rule key has 160 bits, laid out as the rule value and mask words. Bits not
listed are zero in the key.

==========  ===================================================================
Bits        Field
==========  ===================================================================
[31:0]      source address (IPv4, or IPv6 folded)
[63:32]     destination address (IPv4, or IPv6 folded)
[79:64]     L4 source port
[95:80]     L4 destination port
[111:96]    EtherType after the tags
[119:112]   IP protocol
[121:120]   L3 type, 0 none, 1 IPv4, 2 IPv6
[122]       L4 ports present (UDP or TCP with an L4 header)
[130:128]   receive port
[143:132]   outer VLAN ID
[144]       outer tag present
[156:145]   inner VLAN ID
[157]       inner tag present
==========  ===================================================================

Rule r matches when VALID is set and (key XOR value) AND mask is zero. The
matching rule with the lowest index gives the result. When no rule matches the
frame is ignored and MISS_COUNT increments.

Key profiles
~~~~~~~~~~~~

A profile has four fields. Field f with SIZE s (1 to 8 after the limit) starts
at byte P + OFFSET, where P is the payload offset from the parser. Its value
v_f is the s bytes from there read big-endian into the low bits of a 64-bit
word, ANDed with the field mask. An unused field (SIZE 0) has v_f = 0.

For a tick or an order frame, a used field is in range when P + OFFSET + s is
at most 128 and, if the frame ended inside the window with length L (FCS
included), P + OFFSET + s is at most L - 4. A field out of range demotes the
frame to ignore and increments DEMOTE_COUNT. Probe frames carry the key but
are never demoted, and an out-of-range field of a probe frame has v_f = 0.

The key is computed on 64-bit words, with rotl(x, n) a left rotation by n
bits, and x << n and x >> n logical shifts that drop the bits shifted out:

.. code-block:: text

   k = v0 ^ rotl(v1, 16) ^ rotl(v2, 32) ^ rotl(v3, 48)

   round A:  x = x ^ rotl(x, 45) ^ rotl(x, 24)
             x = x ^ (x >> 22)
             x = x ^ (x << 19)

   round B:  x = x ^ rotl(x, 29) ^ rotl(x, 37)
             x = x ^ (x >> 12)
             x = x ^ (x << 10)

   key = B(A(k))

Each line uses the value of x from the line before. Both rounds are
invertible, so two different k never give the same key. For example, v0 = 1
with the other fields 0 gives the key 0xECC9B65CF5DAEB5D, and v0 =
0x0123456789ABCDEF, v1 = 0xFEDCBA9876543210, v2 = 0xDEADBEEF, v3 = 0x55AA give
0x0EFD078700E73049. Key bits [1:0] select the correlator bank, and bits [11:2]
and [21:12] its two candidate buckets.

Descriptors
~~~~~~~~~~~

Tick and order frames give a descriptor to the correlator and probe frames to
the probe checker. The pipeline takes one window per core cycle and never
stalls. Windows are taken only while both descriptor queues have room for every
window in the pipeline. Each queue holds 16 descriptors, counted from the
push until the consumer accepts the descriptor. The entries are kept in a 1R1W
RAM behind a three-entry output stage. A descriptor pushed while no older
descriptor is in the RAM or being read from it, and while the output stage has
room, goes straight to the output stage and is offered in the next cycle, so
the RAM adds no latency while the consumer keeps up. A queue that has backed up
into the RAM offers one descriptor per core cycle until it is empty. The
descriptor carries port, tag, role, group, rule index, key, SOF timestamp and
the window's generation. A probe
descriptor also carries the probe header at fixed bytes of the window: the
stream is b[14] bits [2:0], the sequence number b[16..19], the transmit time
b[20..27] as nanoseconds [47:0] followed by 16 fraction bits, the epoch b[15]
bits [2:1] and the lock flag b[15] bit [0]. Transmit time bits [79:64] are
zero, and the probe checker extends them from the receive time.

Verdicts
~~~~~~~~

Verdicts of all ports are merged, one per core cycle, and sent to the
correlator (tick and order) or the probe checker (probe). Verdicts of ignored
frames are dropped. For each port a verdict is sent only after its frame's
descriptor has been accepted by its consumer. A flush token of a port is sent
to both consumers after every descriptor of that port has been accepted and
after every earlier verdict of the port. From the rise of a port's
``port_in_reset`` until its flush token has been accepted by both consumers,
the classifier takes no window from that port, so no frame of the port after
the reset can be retracted by the token.

Commit barrier
~~~~~~~~~~~~~~

A commit starts the barrier for its generation G. Windows of older generations
are still classified with the active set. A port has arrived when its
generation marker for G has been taken, or when its ``port_in_reset`` has been
high at any time since the commit (the arrival is latched). No window is taken
from a port that has arrived. When every port has arrived and the pipeline
holds no older window, the shadow rules and profiles are copied to the active
set in one cycle, ACTIVE_GEN becomes G, ``barrier_done`` pulses and the
commit-done interrupt source is raised.

The control unit accepts a commit to G + 1 while the barriers of G - 1 and G
still wait, so up to three barriers can be pending, in generation order. The
barrier queue has four entries, and the fourth is spare. Only the oldest
pending barrier takes markers. It completes as above, with one
``barrier_done`` pulse, and the next barrier starts in the following cycle with
only the ports that were in reset while it was pending counted as arrived. A
port that has arrived at the oldest barrier keeps its next entry, which may be
its marker for the next barrier, until that barrier becomes the oldest. The
control unit holds shadow writes until every pending barrier has completed,
so all of them copy the same shadow set.

A marker, like every window, is taken at the earliest in the cycle after the
one in which it is first offered. A marker whose generation is newer than the
active set and that arrives with no barrier
pending, or for a barrier behind the oldest, waits at its port until its
barrier is the oldest. A marker whose generation is not newer than the active
set is dropped and counted in STALE_MARKER_COUNT, which also raises the error
interrupt source.
