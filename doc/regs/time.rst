.. ============================================================================
.. time.rst : time base registers
.. ============================================================================

Time base registers
-------------------

The time base owns block ``BLK_TIME`` (byte base 0x10000). The block has no
shadow registers, because time settings do not follow generations, and an
access with address bit 15 set returns SLVERR.

Time format
~~~~~~~~~~~

U and W are 80-bit values: a 64-bit count of nanoseconds and 16 fraction bits.
The time base adds the increment to U once per core cycle with 40 fraction
bits and drops the lowest 24 of them when it presents U. The increment is a
2.40 fixed-point number of nanoseconds per core cycle. Its reset value
0x215_5555_5555 is the nearest such number to 1/480 MHz. The value ``now.u``
of a core cycle is the time of the clock edge that starts that cycle, and a
TC_SAMPLE message carries exactly the ``now.u`` of the cycle in which it is
written into the port FIFO.

Wall time W is U plus ``OFFSET[e]`` of the current epoch e. At reset U, every
offset and the epoch are zero. A step writes ``OFFSET[e+1] = OFFSET[e] +
STEP_DELTA`` when it is armed and moves the epoch to e + 1 when it is applied,
so the four offsets read the values used for the last four epochs.

W and the offsets are two's complement values, so a backward step can take W
below zero. W then reads as a negative value in the snapshot and in CAP_W,
and counts up through zero without any other effect. STEP_TIME and RATE_TIME
take a wall time below zero in the same form. The whole seconds of
``pps_out`` are the multiples of 10^9 ns of the signed W, so zero and the
negative multiples are whole seconds as well.

Rate changes and steps
~~~~~~~~~~~~~~~~~~~~~~

A write of 1 to ``RATE_ARM.ARM`` or ``STEP_ARM.ARM`` converts the programmed
wall time (whole nanoseconds, fraction zero) to U_apply = TIME - OFFSET[e],
and announces the change to every port (TC_RATE with the new increment,
TC_STEP with the new epoch, both with U_apply). The epoch e is ``now.epoch``
of the cycle after the one in which the ARM write is accepted. A step that
applies in that cycle or earlier is therefore taken into account, and a step
that applies while a rate change is being armed is not. Arming while a change
of the same kind is armed replaces it, unless that change is inside the
re-arm guard described below. An accepted write is answered once U_apply is
known, within 8 cycles.

The core applies a step in the first cycle whose ``now.u`` is at or after
U_apply, and from that cycle ``now.epoch`` is e + 1. It applies a rate change in
the same way. If cycle k is the first with ``now.u`` at or after U_apply,
``now.u`` of cycles k + 1 to k + 7 still advances by the old increment, and
every later cycle advances by the new one. An armed time in the past applies
at once.

An ARM write is refused with SLVERR, and changes nothing, in either of two
cases, judged on ``now.u`` of the cycle in which it is accepted and with
G = 1,024 ns (``ARM_GUARD_NS``):

* A change of the same kind is armed, and its U_apply is at most G ahead of
  ``now.u`` or already reached. The armed change then applies as announced,
  in the core and in every port.
* The last change of the same kind has applied in the core, and ``now.u`` is
  less than G after ``now.u`` of the cycle in which it applied (the cycle in
  which STEP_APPLIED or RATE_APPLIED is set).

A refused write is answered in the cycle after it is accepted, like other
register accesses, and sets ``UNIT_ERROR`` in the control unit's
ERROR_STATUS as every unit error does. The guard takes 5 cycles to cover a
newly announced U_apply, so an ARM write of the same kind that arrives sooner
after the announcing cycle is held for up to 3 cycles before it is accepted.
Software that arms a change of a kind after the previous one has applied
must therefore wait G from STEP_APPLIED or RATE_APPLIED.

The guard exists because a port replica applies the change it holds when its
own U reaches that U_apply, and learns of a replacement only when the new
TC_STEP or TC_RATE takes effect there. A replica that applied the old change
would run in a state that the core never enters. G exceeds the longest time
from the accept cycle of an ARM write to the moment the new announcement
takes effect in a replica, counted in U, which is made up of the terms below.

* 5 core cycles until the message is loaded into the channel (10 ns).
* At most 17 messages ahead of it, the output register and a full
  time/control FIFO of 16 entries, read at one per port cycle (44 ns).
* COMMIT messages among them, held at the FIFO head until an earlier commit
  has been retired. Every T_c ahead is at most 35 core cycles after the
  accept cycle (73 ns), and a commit is retired at most one header window
  (16 port cycles, 41 ns) after the replica reaches its T_c.
* The crossing, the replica intake and the replica's five-cycle rate
  feed-forward pipeline (8 port cycles, 20 ns).
* The lead of a replica over the core, up to 256 ns before a sample sets its
  time, and its drift over this interval at the largest loop correction
  (under 10 ns).

Taken together as if all could occur at once, the terms come to less than
460 ns, under half of G. A port in reset holds no change, and after its
TC_SYNC it is sent only the change armed at that time, so a port reset adds
no term.

The second case covers a replica that runs behind the core, by up to 256 ns
of U while it is not locked. Such a replica has not yet applied a change
that the core has, and a new TC_STEP or TC_RATE that reached it then would
overwrite the one it holds, so that it would skip an epoch or an increment.
An accepted ARM write follows the core's apply cycle by at least G, and the
earlier announcement has by then taken effect in every replica, because it
was written before that apply and takes effect within 460 ns of its own ARM
write. A replica at most 266 ns behind (lag plus drift) has then passed the
earlier U_apply by more than 750 ns when the new announcement arrives, so it
has applied the earlier change. The same bound holds when the earlier
change was armed in the past and applied at once.

A commit pulse sets the commit time T_c = ``now.u`` + (INCR >> 19), the
``now.u`` of the commit cycle plus 32 core cycles of the current increment
truncated to 16 fraction bits.

PPS
~~~

``pps_out`` rises 5 core cycles after the first cycle whose W (``now.u`` plus
the offset of ``now.epoch``) is at or past a whole second, a multiple of 10^9
ns, and stays high for ``PPS_WIDTH`` core cycles. ``EVENT.PPS_OUT`` is set and
the ``time_event`` source pulses one cycle before that rise, at every whole
second, whether or not ``CTRL.PPS_OUT_EN`` is set. PPS_OUT_EN gates only the
pin, so software can take the second from the event with the output off.

After a step is applied the next whole second is found again from a snapshot
of W taken 9 cycles later, with a serial divide of 64 cycles. No pulse is
issued during the search. A second crossed before the snapshot is skipped, and
one crossed after it is issued when the search ends.

A rising edge on ``pps_in`` passes a two-stage synchronizer and an edge
detector. The captured U is exactly the ``now.u`` of the cycle two before the
detecting cycle, which is the time of the last core clock edge before the
input edge, so the true edge lies within one core cycle after the captured U.
The captured W is that U plus the offset of the epoch in force at that U, and
CAP_EPOCH is that epoch. An edge just before a step's apply time is therefore
captured in the old epoch even when it is detected after the step has
applied. The capture registers hold their values until the next edge.

``CAP_COUNT`` counts captured edges and saturates at its maximum. An edge is
counted, and ``EVENT.PPS_CAPTURED`` is set, in the cycle in which the
``time_event`` source pulses for it. A write of 1 to ``CTRL.CLEAR`` that is
accepted in that same cycle clears the count first, and the edge is then
counted, so CAP_COUNT reads 1 and agrees with the capture registers and the
event.

Time and control messages
~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has its own time/control channel. The messages are listed below.
Control messages are never dropped. They wait in the time base until the
port FIFO accepts them, and are discarded only while the port is in reset.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Contents and when sent
   * - TC_SAMPLE
     - ``u`` = ``now.u``, ``epoch``, ``gen``, ``incr`` of the cycle it enters
       the FIFO. Every 64 core cycles, skipped when the FIFO is full, before
       the port has been sent its TC_SYNC, when a control message is waiting,
       or when a control message was written in the previous 16 cycles (48
       cycles after a TC_COMMIT, which a port may hold at the FIFO head until
       the previous T_c), so the FIFO is empty when a sample enters. A sample
       is presented only in a cycle in which the FIFO accepts it.
   * - TC_SYNC
     - ``gen`` = generation, ``epoch``, ``u``, ``incr`` of the current time and
       ``barrier_pending`` = 0. Sent to every port at core reset release, and
       to a port after its ``port_in_reset`` falls, once no barrier is
       pending. An armed rate change and step are sent again after it, and
       commits queued before it are dropped, since SYNC carries the current
       generation.
   * - TC_COMMIT
     - ``gen`` = new generation, ``u`` = T_c. Sent to every port for every
       commit pulse.
   * - TC_STEP
     - ``epoch`` = the new epoch, ``u`` = U_apply. Sent at arming.
   * - TC_RATE
     - ``incr`` = the new core increment, ``u`` = U_apply. Sent at arming.

Resets
~~~~~~

A core reset returns U, the offsets, the epoch, the increment and every
register to their reset values, and drops any armed change and waiting
message. This holds for a reset of any length, down to one that spans two
clock edges, and no value from before the reset is seen afterwards at
``now``, ``pps_out``, the events or a register read. When the reset ends,
TC_SYNC is sent to every port. ``now.u`` stays zero until the first clock edge
after the reset ends, and advances by the increment at that edge and at every
later one, so a TC_SYNC carries the core's U of the cycle in which it is
loaded. While a port is in reset (``port_in_reset`` high) its waiting
messages are discarded, and TC_SYNC follows once ``port_in_reset`` is low and
no barrier is pending, then any armed rate change and step. A replica is
reset with its port domain, which a core reset also resets, and takes its
time, epoch and increment from the TC_SYNC that follows.

Port replica
~~~~~~~~~~~~

Each port replica counts U in its own clock with a 2.40 increment. The
nominal port increment is 0x28F_5C28_F5C3 (2.56 ns). A rate change is fed
forward at the replica's own U_apply as port increment = 0x28F_5C28_F5C3 +
(core increment - 0x215_5555_5555) x 1.2288, the ratio of the two nominal
clocks. A step changes the replica epoch in the first port cycle whose U is at
or after U_apply.

The replica takes the arrival of a TC_SAMPLE as the core time of the sample
plus the nominal crossing delay D = 5.9233 ns (388,192 in units of 2^-16 ns).
D is one core cycle (the FIFO write), half a port cycle (the mean wait for the
first synchronizer edge) and one port cycle (the second synchronizer stage),
with the replica taking the FIFO read side as it is, without a register in
between. The actual delay varies by up to one port cycle from sample to sample
with the clock phase. D is the same for every port, so it cancels in
port-to-port latency. Samples are sent at a fixed interval, so when a port
clock is in an exact ratio to the core clock the arrival phase repeats every
12 samples, and the replica keeps a constant bias of at most 1/24 of a port
cycle (107 ps). Between clocks that drift the bias averages out.

The error of a sample is the replica U in the arrival cycle minus (sample U +
D). The first sample after reset or after a TC_SYNC, and any sample whose error
lies outside the range from -256 ns up to but not including +256 ns, sets the
replica time by subtracting the error (coarse set). The error is held as a
25-bit two's-complement count of 2^-16 ns, so an error of exactly -256 ns is
taken by the loop like any other sample past the unlock threshold, while an
error of +256 ns sets the time. A TC_SYNC also sets the time this way from its
own U, and sets the epoch and the feed-forward increment from its fields.
Other samples drive a proportional-integral loop that steers the increment
with shift-only gains.
The loop starts in gear 0 after a coarse set and moves to the next gear after
a run of samples within the lock threshold. Each gear halves the
proportional gain and quarters the integral gain, which keeps the damping
near 0.64. The gears are listed below, with the gains given as the change of
the port increment (ns per port cycle) per nanosecond of error.

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 40

   * - Gear
     - Proportional gain
     - Integral gain
     - Left after
   * - 0
     - 2^-9
     - 2^-13
     - 32 samples in a row within the lock threshold
   * - 1
     - 2^-10
     - 2^-15
     - 64 samples in a row within the lock threshold
   * - 2
     - 2^-11
     - 2^-17
     - not left while locked

Lock is declared after 64 samples in a row within the lock threshold of
1.5 ns in gear 2, so it follows at least 160 samples (21 us) after a coarse
set. It is lost, and the loop returns to gear 0, when one sample is past the
unlock threshold of 8 ns. A TC_SYNC clears lock at once. The sample error
includes up to one port cycle of crossing jitter, which is why the
thresholds are wider than the timestamp error after lock. A sample that
arrives while the previous one is still being evaluated, or within 10 port
cycles after a coarse set, is ignored.

The replica output ``lock_error`` holds the magnitude of the last sample
error (replica U less the sample time and crossing delay) in units of
1/16 ns, rounded down, for an error from -256 ns to below +256 ns (0 to
0x1000). Any other error reads 0xFFFF.

Register map
~~~~~~~~~~~~

The registers are listed in the table below. Values wider than 32 bits are
split into words. A read of ``U_NS_LO`` takes a snapshot of ``now.u``, W and
``now.epoch`` of the third cycle before the one in which the read is accepted
at the time base's register port, which for a read is the first cycle of its
request. The three cycles are those of the time base's own output pipeline.
``U_NS_HI``, ``U_FRAC``, ``W_NS_LO``, ``W_NS_HI``, ``W_FRAC`` and
``SNAP_EPOCH`` return that snapshot until the next read of ``U_NS_LO``. U is
zero in the cycle in which the time base leaves a core reset and advances by
the increment at every later clock edge. A read accepted in that cycle or in
one of the three after it therefore returns zero, and one accepted n cycles
later (n at least 3) returns n - 3 times the reset value of INCR, cut to 16
fraction bits.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 14 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - CTRL
     - RW
     - 0x3
     - [0] PPS_OUT_EN, pulses are driven on ``pps_out``. [1] PPS_IN_EN,
       edges on ``pps_in`` are captured. [8] CLEAR (write only, reads 0),
       write 1 to clear CAP_COUNT.
   * - 0x004
     - STATUS
     - RO
     - 0
     - [0] RATE_ARMED. [1] STEP_ARMED. [3:2] EPOCH, current step epoch.
       [4] PPS_SEARCH, the next whole second is being found after a step.
   * - 0x008
     - EVENT
     - W1C
     - 0
     - [0] PPS_CAPTURED. [1] RATE_APPLIED. [2] STEP_APPLIED. [3] PPS_OUT, a
       whole second was reached, also while PPS_OUT_EN is clear. Each event
       also pulses the TIME_EVENT interrupt source.
   * - 0x010
     - U_NS_LO
     - RO
     - 0
     - [31:0] U nanoseconds [31:0], takes the snapshot
   * - 0x014
     - U_NS_HI
     - RO
     - 0
     - [31:0] U nanoseconds [63:32] of the snapshot
   * - 0x018
     - U_FRAC
     - RO
     - 0
     - [15:0] U fraction of the snapshot
   * - 0x020
     - W_NS_LO
     - RO
     - 0
     - [31:0] W nanoseconds [31:0] of the snapshot
   * - 0x024
     - W_NS_HI
     - RO
     - 0
     - [31:0] W nanoseconds [63:32] of the snapshot
   * - 0x028
     - W_FRAC
     - RO
     - 0
     - [15:0] W fraction of the snapshot
   * - 0x02C
     - SNAP_EPOCH
     - RO
     - 0
     - [1:0] epoch of the snapshot
   * - 0x030
     - INCR_LO
     - RO
     - 0x55555555
     - [31:0] increment in use, bits [31:0]
   * - 0x034
     - INCR_HI
     - RO
     - 0x215
     - [9:0] increment in use, bits [41:32]
   * - 0x040
     - RATE_INCR_LO
     - RW
     - 0x55555555
     - [31:0] new increment, bits [31:0]
   * - 0x044
     - RATE_INCR_HI
     - RW
     - 0x215
     - [9:0] new increment, bits [41:32]
   * - 0x048
     - RATE_TIME_LO
     - RW
     - 0
     - [31:0] wall time of the rate change, nanoseconds [31:0]
   * - 0x04C
     - RATE_TIME_HI
     - RW
     - 0
     - [31:0] wall time of the rate change, nanoseconds [63:32]
   * - 0x050
     - RATE_ARM
     - WO
     - 0
     - [0] ARM, write 1 to arm the rate change. SLVERR within the re-arm
       guard G of an armed or applied rate change.
   * - 0x060
     - STEP_DELTA_FRAC
     - RW
     - 0
     - [15:0] step amount, fraction
   * - 0x064
     - STEP_DELTA_LO
     - RW
     - 0
     - [31:0] step amount, nanoseconds [31:0]
   * - 0x068
     - STEP_DELTA_HI
     - RW
     - 0
     - [31:0] step amount, nanoseconds [63:32] (two's complement, 80-bit
       with the fraction)
   * - 0x06C
     - STEP_TIME_LO
     - RW
     - 0
     - [31:0] wall time of the step, nanoseconds [31:0]
   * - 0x070
     - STEP_TIME_HI
     - RW
     - 0
     - [31:0] wall time of the step, nanoseconds [63:32]
   * - 0x074
     - STEP_ARM
     - WO
     - 0
     - [0] ARM, write 1 to arm the step. SLVERR within the re-arm guard G of
       an armed or applied step.
   * - 0x080 + 0x10 e
     - OFFSET_FRAC[e]
     - RO
     - 0
     - [15:0] fraction of the offset of epoch e (e = 0 to 3)
   * - 0x084 + 0x10 e
     - OFFSET_LO[e]
     - RO
     - 0
     - [31:0] offset of epoch e, nanoseconds [31:0]
   * - 0x088 + 0x10 e
     - OFFSET_HI[e]
     - RO
     - 0
     - [31:0] offset of epoch e, nanoseconds [63:32]
   * - 0x0C0
     - PPS_WIDTH
     - RW
     - 0x02DC6C00
     - [31:0] pulse width in core cycles (reset 100 ms), 0 acts as 1
   * - 0x0D0
     - CAP_U_NS_LO
     - RO
     - 0
     - [31:0] captured U, nanoseconds [31:0]
   * - 0x0D4
     - CAP_U_NS_HI
     - RO
     - 0
     - [31:0] captured U, nanoseconds [63:32]
   * - 0x0D8
     - CAP_U_FRAC
     - RO
     - 0
     - [15:0] captured U, fraction
   * - 0x0DC
     - CAP_EPOCH
     - RO
     - 0
     - [1:0] epoch in force at the capture
   * - 0x0E0
     - CAP_W_NS_LO
     - RO
     - 0
     - [31:0] captured W, nanoseconds [31:0]
   * - 0x0E4
     - CAP_W_NS_HI
     - RO
     - 0
     - [31:0] captured W, nanoseconds [63:32]
   * - 0x0E8
     - CAP_W_FRAC
     - RO
     - 0
     - [15:0] captured W, fraction
   * - 0x0EC
     - CAP_COUNT
     - RO
     - 0
     - [31:0] captured ``pps_in`` edges, saturating
