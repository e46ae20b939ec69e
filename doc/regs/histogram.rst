.. ============================================================================
.. histogram.rst : histogram engine registers
.. ============================================================================

Histogram engine registers
--------------------------

The histogram engine answers in two address ranges. Control, status, statistics
and quantile results sit in block ``BLK_HIST`` (byte base 0x60000). The bin counts
of the frozen bank are read through ``BLK_HIST_BINS`` (byte base 0x80000, running
on into ``BLK_HIST_BIN2``). Offsets below are relative to these bases.

Map settings and quantile fractions are shadow registers (offset 0x8000 and
above). A write changes only the shadow copy, and a commit copies every shadow
map into the settings slot of the new generation. A sample is binned with the
map of the slot given by bits [1:0] of its generation. The quantile fractions are
copied to the active set on every commit, and a scan uses the active set in force
when it starts.

A latency v (signed, 1/16 ns) is binned as follows. With x = v - OFFSET as a
signed 33-bit value, x < 0 goes to bin 0 (underflow). Otherwise y = x >> SHIFT.
The linear map uses r = y. The log-linear map uses r = y for y < 16, and
otherwise r = (e - 3) * 16 + ((y >> (e - 4)) & 15) with e = floor(log2 y). A
value with r >= 510 goes to bin 511 (overflow), and every other value to bin
r + 1. Quantile k of a histogram with count n > 0 is the smallest bin b whose
cumulative count from bin 0 reaches max(1, ceil(n * Q / 65536)).

Statistics, quantile results and bin counts always describe the frozen bank, that
is the bank named by ``FROZEN_BANK`` while ``FROZEN_VALID`` is set. They do not
change until the next bank freezes, so the LO and HI halves of a wide value can
be read in either order. A bin whose stored interval is not the frozen interval
reads as zero, whether or not the scanner has rewritten it yet. A histogram that
received no sample in the interval reads zero in every statistic. While
``FROZEN_VALID`` is clear every statistic, result and bin reads as zero.

The table lists the registers. In offsets, h is the histogram (0 to 31), k the
quantile (0 to 3) and b the bin (0 to 511).

.. list-table::
   :header-rows: 1
   :widths: 22 20 8 12 38

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - STATUS
     - RO
     - 0x18
     - [0] ACTIVE_BANK, bank of the last open. [1] FROZEN_VALID. [2] FROZEN_BANK.
       [3] SCAN_BUSY, from the freeze request until the scan has finished, and
       during the clear after reset. [4] INIT_BUSY, both banks being cleared
       after reset. [5] RESULT_VALID, the scan of the frozen bank has finished.
   * - 0x0004
     - BANK0_INTERVAL
     - RO
     - 0
     - [15:0] interval number of the last open of bank 0
   * - 0x0008
     - BANK1_INTERVAL
     - RO
     - 0
     - [15:0] interval number of the last open of bank 1
   * - 0x000C
     - FROZEN_INTERVAL
     - RO
     - 0
     - [15:0] interval number of the frozen bank. Reads 0 while FROZEN_VALID
       is clear.
   * - 0x0400 + (4h + k) * 4
     - QUANTILE_RESULT
     - RO
     - 0
     - [8:0] BIN, smallest bin whose cumulative count reaches the target.
       [31] VALID, clear when the histogram count is zero or the scan has not
       reached the histogram.
   * - 0x1000 + h * 0x40
     - STAT_COUNT_LO
     - RO
     - 0
     - [31:0] sample count bits [31:0]
   * - 0x1004 + h * 0x40
     - STAT_COUNT_HI
     - RO
     - 0
     - [15:0] sample count bits [47:32]
   * - 0x1008 + h * 0x40
     - STAT_MIN
     - RO
     - 0
     - [31:0] smallest latency, signed, 1/16 ns
   * - 0x100C + h * 0x40
     - STAT_MAX
     - RO
     - 0
     - [31:0] largest latency, signed, 1/16 ns
   * - 0x1010 + h * 0x40
     - STAT_SUM_LO
     - RO
     - 0
     - [31:0] sum of latencies bits [31:0], modulo 2^64
   * - 0x1014 + h * 0x40
     - STAT_SUM_HI
     - RO
     - 0
     - [31:0] sum of latencies bits [63:32]
   * - 0x1018 + h * 0x40
     - STAT_SUMSQ_0
     - RO
     - 0
     - [31:0] sum of squared latencies bits [31:0], modulo 2^96
   * - 0x101C + h * 0x40
     - STAT_SUMSQ_1
     - RO
     - 0
     - [31:0] sum of squared latencies bits [63:32]
   * - 0x1020 + h * 0x40
     - STAT_SUMSQ_2
     - RO
     - 0
     - [31:0] sum of squared latencies bits [95:64]
   * - 0x8000 + h * 8
     - MAP_CONFIG
     - RW
     - 0
     - [0] LINEAR, 0 log-linear map, 1 linear map. [12:8] SHIFT, right
       shift applied after the offset.
   * - 0x8004 + h * 8
     - MAP_OFFSET
     - RW
     - 0
     - [31:0] OFFSET, signed, 1/16 ns, subtracted from the latency
   * - 0x8400 + k * 4
     - QUANTILE_FRACTION
     - RW
     - see text
     - [15:0] Q, quantile k is Q/65536. Reset values are 32768, 58982, 64881
       and 65470 (50, 90, 99 and 99.9 percent).
   * - BINS + (512h + b) * 8
     - BIN_LO
     - RO
     - 0
     - [31:0] count of bin b bits [31:0] in the frozen bank
   * - BINS + (512h + b) * 8 + 4
     - BIN_HI
     - RO
     - 0
     - [15:0] count of bin b bits [47:32] in the frozen bank

Bin 0 is the underflow bin and bin 511 the overflow bin. A bank becomes the
frozen bank when its freeze request has passed the update pipeline, which is when
``hist_swap`` is raised and the scan starts. ``quantile_ready`` is raised when the
scan ends. An open of the frozen bank clears ``FROZEN_VALID``, so software reads a
frozen bank between ``hist_swap`` and the next swap. A read that meets that open
returns either the frozen value or zero.

The engine relies on the request stream for the following rules, and asserts
them in simulation. A bank is opened before it receives samples. No sample for a
bank follows its freeze until the bank is opened again. No freeze arrives while
``SCAN_BUSY`` is set. No open of the bank being scanned arrives while the
scanner is busy with it, which is from the cycle ``hist_swap`` is raised up to
and including the cycle ``quantile_ready`` is raised. Two successive opens of
one bank carry different interval numbers.

An open of the previously frozen bank is allowed while the new freeze is still
pending, even though ``SCAN_BUSY`` is already set then. A timer or command swap
sends the freeze of the active bank and, one cycle later, the open of the
other bank, so at every such swap the open arrives in this window. It ends the
readout of the previously frozen bank before the new one freezes.

After reset the engine clears both banks and both statistics memories, which
takes one cycle per bin word (16,384 cycles at full size). ``INIT_BUSY`` is set
meanwhile, and the engine reports every settings slot busy, so no commit is
accepted before the clear ends.
