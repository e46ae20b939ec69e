.. ============================================================================
.. correlator.rst : correlator registers
.. ============================================================================

Correlator registers
--------------------

The correlator owns block ``BLK_CORR`` (byte base 0x40000).

Each correlation group has one shadow settings register (offset 0x8000 and
above) with its match policy, its age limit and a RESTART bit. A commit copies
every group's policy and age limit into the settings slot of the new
generation, and an item is handled with the slot given by bits [1:0] of its
generation. A commit also sets the first-valid generation of every group whose
RESTART bit is set to the new generation, stores it in the new slot and clears
the RESTART bit in the shadow. A group without a restart keeps its first-valid
generation, but never more than 127 generations behind the new one, so that
the serial comparison of generations stays valid. The active slots can be read
back at 0x1000 and above.

Counters are 32 bits and saturate, except those split into LO and HI words,
which are 64 bits and wrap. A read of a LO word latches the matching HI word,
so LO must be read first. A write of 1 to ``CONTROL.CLEAR`` clears every
counter and restarts every stash peak. Bank utilization is ``BANK_OPS`` of a bank
divided by ``CYCLES``, both read after the same clear.

The registers are listed in the table below. In offsets, b is the bank (0 to
3), g the group (0 to 15) and n the settings slot (0 to 3).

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
     - [0] CLEAR, write 1 to clear every counter and stash peak
   * - 0x0004
     - STATUS
     - RO
     - 0
     - [0] IDLE, no ring entry, retry, table operation or sample is held.
       [1] READY, table clear after reset has finished.
   * - 0x0010
     - UNMATCHED
     - RO
     - 0
     - [31:0] order commits that found no candidate
   * - 0x0014
     - EXPIRED
     - RO
     - 0
     - [31:0] VALID ticks freed by reclaim with the matched flag clear
   * - 0x0018
     - TABLE_FULL
     - RO
     - 0
     - [31:0] good tick verdicts whose insert found no free way and no free
       stash entry
   * - 0x001C
     - DUPLICATES
     - RO
     - 0
     - [31:0] tick copies freed as duplicates at a tick commit
   * - 0x0020
     - REPEATS
     - RO
     - 0
     - [31:0] first-match order commits whose earliest candidate was already
       matched
   * - 0x0024
     - RETRACTS
     - RO
     - 0
     - [31:0] retract operations (bad tick verdicts and flushed ticks)
   * - 0x0028
     - STALE_PENDING
     - RO
     - 0
     - [31:0] PENDING entries freed because their verdict never came
   * - 0x002C
     - WAITS
     - RO
     - 0
     - [31:0] lookups and order commits whose earliest candidate was PENDING
   * - 0x0030
     - SAMPLES_LO
     - RO
     - 0
     - [31:0] samples sent, low word
   * - 0x0034
     - SAMPLES_HI
     - RO
     - 0
     - [31:0] samples sent, high word
   * - 0x0038
     - CYCLES_LO
     - RO
     - 0
     - [31:0] core cycles since the last clear, low word
   * - 0x003C
     - CYCLES_HI
     - RO
     - 0
     - [31:0] core cycles since the last clear, high word
   * - 0x0040 + b * 4
     - STASH_PEAK
     - RO
     - 0
     - [4:0] highest number of occupied stash entries in bank b.
       ``CONTROL.CLEAR`` sets it to the present occupancy.
   * - 0x0060 + b * 8
     - BANK_OPS_LO
     - RO
     - 0
     - [31:0] operations issued into the pipeline of bank b (insert, lookup,
       commits, retract, sweep), low word
   * - 0x0064 + b * 8
     - BANK_OPS_HI
     - RO
     - 0
     - [31:0] same, high word
   * - 0x1000 + n * 0x40 + g * 4
     - GROUP_ACTIVE
     - RO
     - 0
     - Settings of group g in slot n. AGE_LIMIT and ALL_MATCH as in GROUP,
       RESTART reads 0, and [31:24] FVG, the first-valid generation of the
       group in that slot.
   * - 0x8000 + g * 4
     - GROUP
     - RW
     - 0
     - [14:0] AGE_LIMIT, in 64 ns units. [16] ALL_MATCH, 0 first-match, 1
       all-match. [17] RESTART, the next commit sets the group's first-valid
       generation to the new generation. RESTART clears at that commit.
