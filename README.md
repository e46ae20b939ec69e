# Grassbird-XLM

Grassbird-XLM is an eight-port 25GBASE-R latency monitor for an ASAP7
measurement ASIC. It timestamps every received frame at its start of frame
with 320 ps byte-lane resolution, classifies it from its first 128 bytes,
correlates market-data ticks with the client orders that answer them in a
32K-entry table, sends and checks PRBS loopback probes, counts one latency
sample per core cycle into 32 double-buffered histograms, and writes 32-byte
records into four host rings. The core runs at 480 MHz and each port at
390.625 MHz.

```
 XGMII rx/tx x8                                       AXI4-Lite
      |  ^                                                |
 +----v--+-----------+   time/control   +-----------------v------+
 | port front end x8 |<-----------------| time base     control  |
 | + time replica    |<--+              | (U, steps)    (commit) |
 +----+--------------+   | probe words  +------------------------+
      | frame records    |
 +----v--------------+   +-----------------+
 | frame assembler x8|   | probe generator |
 +----+---------+----+   +-----------------+
      | windows | probe words
 +----v------+  |  +-----------------+
 | classifier|--+->|  probe checker  |----------------+
 +----+------+     +-----------------+                | probe samples
      | descriptors, verdicts                         |
 +----v------+  samples  +--------------+   +---------v--------+
 | correlator|---------->| sample router|-->| histogram engine |
 +-----------+           +------+-------+   | 32 x 512 x 2     |
                                |           +------------------+
                         +------v-------+
                         |  record DMA  |--> AXI4 master, 4 rings
                         +--------------+
```

## 1. Features

- Eight XGMII receive ports (64 data and 8 control bits at 390.625 MHz) with
  start in any byte lane, preamble and SFD check, 64-bit parallel FCS check,
  error flags and per-port counters in the core domain.
- Frame records cross to the core through a shallow clock-crossing FIFO and a
  128-entry RAM FIFO per port, with every assembler wait bounded and any loss
  counted.
- SOF timestamps from a servo-locked time replica in each port clock, with
  320 ps byte-lane resolution, lock flag and step epoch.
- Time base with unstepped time for every internal comparison, wall time for
  the host, rate and step changes at a programmed time, PPS in and out.
- Classifier for Ethernet with two VLAN tags, IPv4 with options, IPv6, UDP and
  TCP, 256 ternary rules in flops, 16 key profiles hashed to a 64-bit key.
- Correlator with 32K entries in four banks of two-choice four-way buckets on
  single-port RAM macros, a 16-entry stash per bank, speculative insert
  confirmed by the FCS, first-match and all-match groups, duplicate-tick
  handling, expiry in every write-back and a sweeper, per-port in-order rings.
- Probe generator with eight lanes: rate, length 64 to 9,216 bytes, PRBS7, 15,
  23 or 31 payload, sequence number, and a transmit timestamp and FCS
  inserted by the port.
- Probe checker with per-stream loss, duplicate, reorder and late counts, one
  one-way latency sample per good probe, and one PRBS lane per receive port
  with lock, relock and an exact bit-error count.
- Configuration changes in operation through shadow registers and one commit,
  with an 8-bit generation carried by every frame, tick, sample and record,
  four settings slots, up to four pending commit times per port and a
  classifier barrier that queues up to three pending commits.
- Sample router with per-generation maps and thresholds, and bank swaps by
  timer, command or map-changing commit.
- 32 double-buffered histograms of 512 bins with 48-bit counts, log-linear or
  linear maps, same-bin forwarding, statistics and a quantile scanner.
- Record DMA with four host rings, 256-byte bursts on a 128-bit AXI4 master,
  up to 32 bursts outstanding, flush timer, drop counters and interrupt
  moderation.
- AXI4-Lite slave with an interrupt, and a C register header in `sw/`.

The behaviour at the ports and registers is given in the Interface
Specification (`doc/interface.rst`). The Design Review (`doc/design_review.rst`)
lists the review findings with the tests that cover them, and the Top-Level
Test Plan (`doc/verification.rst`) describes the top-level testbench, its runs
and its cover points.

## 2. Layout

The repository holds the folders below.

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, `.f` file lists |
| `dv/` | unit and top-level testbenches, tests at the layout configuration in `dv/layout/`, test inputs in `dv/tests/`, mutant table in `dv/mutants/` |
| `doc/` | specification, review table and test plan |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the correlator protocol |
| `syn/` | elaboration, synthesis and timing scripts, SDC, lint waivers |
| `sw/` | C register header, checked against the register tables and the testbench register package by the unit test `reg_names`, and against the register map of the design by the `top_sys` run `regmap` |

## 3. Running

The test command is `make test`. CI runs `.ci/run`, which installs what it
needs and runs `make lint`, `make elab`, `make formal` and `make test` side by
side, then `make coverage` and `make mutants`. Every build, run, proof and
lint or elaboration step takes its job slots from one pool with one slot per
core (`nproc`, or `JOBS`), and a build holds one slot per compile job. At the
end `.ci/run` prints the wall-clock and CPU seconds of each phase and of the
whole run.

The system, probe and DMA testbenches share one build of the reduced design
(`top_small`), which holds one `gsb_top` beside the three harnesses.
`+bench=<test>` enables one harness, a multiplexer in `tb_top_small` takes
the clocks, resets and inputs of the design from that harness, and the design
outputs go to all three. The idle harnesses keep their clocks stopped and
start no test. The six classifier tests at the reduced size (`cls_barrier`,
`cls_barrier_queue`, `cls_profile`, `cls_random`, `cls_rate` and
`cls_verdict`) share one build (`cls_model`) with one classifier and one
environment in the same way, and the five port tests share one build
(`port_env`). A test whose `files.f` is the single line `-f <dir>/files.f`
runs on the build of `<dir>`, and a test given as `<test>/<run>` runs that
run alone.
A run that uses 300 s of CPU time (`TEST_TIMEOUT`), or four times that in
wall-clock time, is stopped and fails. The CPU-time limit does not depend on
the load of the machine, and the cycle watchdog of each testbench stays the
limit its tests are written against. Every test is built with line and cover-point
coverage of `rtl/` (testbench lines are left out), and `make coverage`
reports the last `make test` per unit against the 90% target. It fails when
the whole suite misses that target or when a counted cover bin is not hit,
unless the bin is listed in `dv/known_failures.txt` as `cover/<bin name>`
with a reason. `make mutants` first runs each mutant against the run named
for it in `dv/mutants/first_runs.txt`, and runs the whole test unless that
run kills the mutant.
These targets run outside CI:

| Target | What it does |
|---|---|
| `make seeds N=<count>` | further seeds of the top-level random run, pass or fail per seed |
| `make full_long` | full-size worst case over more than one 100 us age limit, four distinct tick feeds |
| `make layout_test` | correlator unit test at the layout configuration (`dv/layout/corr_layout`), one-bank bursts through the four-entry bank queue |
| `make model` | Murphi models of the correlator protocol and bank pipeline (needs the `rumur` package) |
| `make synth UNIT=<module>` | Yosys and OpenSTA timing of one unit on the ASAP7 slow corner, or of `gsb_top` assembled from the unit netlists (needs the OpenROAD flow platform files) |
| `make netlist_test` | ASAP7 netlists synthesized one unit at a time, reset release from X in Icarus on the whole `GSB_CFG_GATE` netlist and on the units that drive the control outputs, then each unit netlist in turn inside the RTL top level in Verilator, with the `basic` run of the testbench that exercises it (needs the OpenROAD flow platform files; `NETLIST_STEPS` selects steps, `NETLIST_MEM_GB` caps each unit build and run, 16 GB unless given) |
| `make pnr UNIT=<module>` | layout of one unit or sub-module on the OpenROAD flow scripts (`FLOW_HOME`), then its row of the layout table. For `gsb_classifier` and `gsb_port`, the layouts of their sub-modules one after another |
| `make pnr` | layout of every unit and sub-module of the release set one after another, then the layout table |
| `make pnr_synth UNIT=<module>` | the flow's synthesis step alone, then the cells of every module it keeps |

The gate-level configuration (`GSB_CFG_GATE`) has two ports, two stash entries
per bank, shallower bank, sample, time and probe queues, and the table, rule
and histogram sizes of the reduced configuration, all at the field widths of
the full design. The system testbench's `basic` run follows the configured
port count. A frame meant for an absent port p is sent on port p modulo the
port count, the port register loops cover the present ports only, and the
XGMII lanes of absent ports stay idle and are checked for idle on transmit.
Several other runs of that testbench address registers of ports 2 to 7, or
expect four stash entries, so they run only at the reduced and full sizes
(at the layout configuration, `port_reset`, `random_a`, `ingress_jumbo`,
`sweep_hold`, `flush` and `table_full` fail for that reason).

The whole `GSB_CFG_GATE` netlist (653,908 cells) does not fit a Verilator
build in the machine's memory, so `make netlist_test` runs one unit netlist at
a time inside the RTL design. Each build takes the synthesized unit behind a shell in `dv/gate/shell` that
carries the unit's RTL ports and parameters, leaves that unit's RTL file out,
and keeps every other unit in RTL with its assertions on. The port build
replaces port 0 only, and the other ports run the port RTL. The system
testbench runs `basic` at `GSB_CFG_GATE` for the control, time base, port,
classifier, correlator, sample router and histogram netlists. The probe and
DMA testbenches are written for the reduced configuration with eight ports,
so the probe generator, probe checker and DMA are synthesized at
`GSB_CFG_SMALL` and run the probe run `latency` (the probe testbench has no
`basic`) and the DMA run `basic`. A unit passes only if its run passes and
prints the same checked totals as the same run on RTL. A build defines
`GSB_NETLIST_<UNIT>` for its unit, and the system testbench drops the
sweep-position probes inside the correlator only in the correlator build,
because they read correlator internals. They only place frames and sample
cover points.

Verilator takes the platform's combinational cell models and the project's
own models of the two flops that synthesis uses (`dv/gate/asap7_flops.sv`).
The platform models build each flop from a UDP table, and Verilator updated
such a flop before the RTL flops on the same clock edge had sampled it. With
them the control netlist answered an AXI4-Lite read one cycle early as seen by
the RTL top level, and assertion `a_lite_read_answered` stopped the run. The
reset check from X in Icarus keeps all five platform model files.

## 4. Measured results

Each figure below names the test (run by `make test`) or target that
measured it. Top-level runs use the reduced configuration (`GSB_CFG_SMALL`:
256 buckets per half, 4 stash entries per bank, 16 rules, 4 histograms,
4 probe streams, an 8-sample probe checker buffer) unless they are in
`top_full`.

| Quantity | Target | Measured | Where |
|---|---|---|---|
| Replica timestamp error after lock, +/-100 ppm | within 1 ns | 139.8 ps worst | `make test`, `time_replica` runs `pos100`, `neg100`, `mixed` |
| SOF error against the testbench's own time | within 1 ns | 0.138 ns worst, latency 0.208 ns | `make test`, `top_sys` (all runs) |
| One-way probe latency through a fixed delay, ports at +100 and -100 ppm | within 1 ns | 0.438 ns worst against the programmed delay (receive start quantized to a 320 ps lane), 0.391 ns against the time on the wire | `make test`, `top_probe` (all runs) |
| PRBS bit errors against injected errors in locked words | exact | exact on every lane, lock lost and regained after bursts | `make test`, `probe_chk` run `first_word`, `top_probe` runs `bit_errors`, `first_word` |
| Probe loss, duplicate and reorder | as the cross-connect model injects | exact on every stream | `make test`, `top_probe` run `seq_faults` |
| Commit write to generation boundary, full load | 64 core cycles | 35 cycles (register), 32.3 to 35.8 (frames); 36 with a DMA ring full | `make test`, `top_sys` runs `commit`, `commit_busy`, `top_dma` run `full_commit` |
| Eight ports of 64-byte frames at line rate | nothing lost | 0 table full, 0 ingress overruns, stash peak 0, bank use 0.31 to 0.33 | `make test`, `top_sys` run `worst` (14 us, 10 us age limit) |
| Longest reachable assembler waits at line rate, 64-byte and 9,216-byte frames | nothing lost | 0 overruns, 0 cut frames, record FIFO peak 29 of 128 | `make test`, `top_sys` runs `ingress_64`, `ingress_jumbo` |
| Full-size table at full rate, 100 us age limit | nothing lost | 0 table full, stash peak 0, 0.28 to 0.30 operations per cycle per bank | `make test`, `corr_full` run `stream` |
| Lookups into one bank at one per core cycle, results taken as they arrive | one operation per cycle per bank, no intake stall | 256 lookups in 256 cycles, 0 stall cycles, at full and reduced size | `make test`, `corr_table` and `corr_full` run `burst` |
| Full-size top level, eight ports of 64-byte frames, four distinct tick feeds, 100 us age limit | nothing lost | 35,712 frames in 120 us of traffic (58,124 core cycles, 229 us simulated), 14,884 distinct ticks within one age limit, 35,712 frames, descriptors and verdicts, 13,315 samples and histogram requests and 1,024 bins checked, 0 table full, 0 ingress overruns, stash peak 0, bank use 0.319 to 0.325, 0 commits past 64 cycles | `make full_long` |
| Further seeds of the top-level random run | every seed passes | 20 of 20 passed (seeds 1000 to 1019), 7,143 frames and 1,430 samples checked, after the scoreboard's first-match limit was made to follow the order's generation; before that fix seeds 1011, 1012 and 1016 failed on that check, with the design's samples as the specification gives them | `make seeds N=20` | pass, 20 of 20 seeds (rerun after the scoreboard fix in four streams at once, with `TEST_TIMEOUT=2400` because the machine was loaded; the first run of the default 600 s limit hit it in one seed) | 6,629 s for the first run: build 822 s, seeds 177 to 440 s each | 1,694 s for the first run: seeds 37 to 92 s each | 1.44 GB in the C++ compile, 0.03 GB in the simulator |
| Correlator protocol and bank pipeline models | no error, each verifier within 300 s | no error found, `corr_protocol` 445,505 states in 10 s, `corr_pipeline` 2,080,362 states in 22 s (rerun on a shared machine with one verifier thread per core) | `make model` |
| Lookups into one bank at one per core cycle while the merge serves each other bank once | no intake stall | 48 lookups in 48 cycles, 0 stall cycles, with a four-entry bank queue | `make test`, `corr_mut_merge_wait` run `merge_wait` |
| Lookups into one bank at one per core cycle at the layout configuration (four-entry bank queue, four-entry sample FIFO), each on a committed tick | no hang, every sample once, intake stalls that clear | 256 lookups in 260 cycles, 4 stall cycles (one per sweep), 256 of 256 samples, every counter as the model | `make layout_test`, `corr_layout` run `burst_matched` |
| Results of one bank held behind a stalled sample output | none lost | 48 of 48 samples after a 3,000-cycle hold, 48 order verdicts taken during the hold | `make test`, `corr_table` run `held` |
| DMA at one record every two cycles, 1 us memory latency | no drop | 20,000 written, 0 dropped (one ring and four rings); at the top level 2,856 of 2,856 written at 0.495 records per cycle, 31 bursts outstanding at peak (address and response handshakes of one edge counted together) | `make test`, `dma` runs `peak`, `peak4`, `top_dma` run `peak` |
| Smallest ring that the specification gives for the peak rate at 1 us memory latency, 512 records | no drop | 20,000 written, 0 dropped, 32 bursts outstanding at peak | `make test`, `dma` run `peak_ring512` |
| DMA at one record every two cycles, 2 us memory latency | at most 32 bursts outstanding, every drop counted | 32 bursts outstanding at the AXI4 ports for 4,400 cycles, never 33; 1,630 of 2,856 records written in ring order, 1,226 counted in DROP_STAGING | `make test`, `top_dma` run `burst_limit` |
| Histograms recomputed from the DMA records | exact | 0 differences in bins, count, minimum, maximum, sums and the four quantiles | `make test`, `top_dma` run `basic` |
| C header register addresses against the design, reduced size | every header address answers OKAY, every probed word around them the specified error | 5,606 addresses OKAY, the 1,510 outside the frozen bins read again with no change outside the bits that move alone, 2,058 probed words (2,046 SLVERR, 12 DECERR) answered as specified to a read and a write, in 58,228 core cycles and 48.7 s CPU | `make test`, `top_sys` run `regmap` |
| RTL line and branch coverage over `make test` | 90% | lines 99.1%, branches 98.3% (every unit at least 98.2% and 93.6%), 216 runs of the last `.ci/run`, with `port_reset` run `reset_counters` taken from its rerun after a testbench fix (see CI time below) | `make coverage` |
| Test-plan cover points over `make test` | every bin | 143 of 143 bins hit over the 216 runs of the last `.ci/run` (with `reset_counters` as above), none excluded beyond the six header shapes the parser cannot produce (`ignore_bins`); `late[1]` and `late[2]` of `cg_sweep` by `top_sys` run `sweep_hold` | `make coverage` |
| One-line RTL faults on the logic added in this release (M044 to M052 of `dv/mutants/mutants.tsv`) | every mutant killed | 9 of 9 killed, each run alone. M044, M045, M047, M049 and M052 were killed by their named tests. M046, M048, M050 and M051 survived theirs, and were killed by runs added for them (`probe_chk` run `alias`, `corr_mut_merge_wait`, `corr_table` run `held`). The whole table of 47 was then run by `make mutants` in the final `.ci/run`, 47 of 47 killed | `dv/mutants/run.sh <id>`, `make mutants` |
| System test `basic` on RTL at `GSB_CFG_GATE`, reference of the unit netlists | passes | passes, 471 frames, 443 descriptors, 443 verdicts, 120 samples, 120 histogram requests, 1,024 bins checked; build 456 s in 0.89 GB, run 20 s | `make netlist_test` |
| Each unit netlist inside the RTL top level | passes with the totals of the same run on RTL | see the gate-level table below | `make netlist_test` |
| Control outputs after reset release from X, whole `GSB_CFG_GATE` netlist, resets together and staggered | known from the first cycle after release, for at least 100 cycles | all known through 186 core and 151 to 152 port cycles (together) and through 297 core and 151 to 288 port cycles (staggered, each port counted from its own release); Icarus build 292 s in 7.31 GB, runs 349 s and 496 s in 2.78 GB, under the step's own limit (`NETLIST_RESET_MEM_GB`, 14 GB unless given) | `make netlist_test` (step `reset`) |
| Control outputs after reset release from X, control, DMA, time base and port 0 netlists of `GSB_CFG_GATE` with idle inputs | known from the first cycle after release, for at least 100 cycles | all known through 186 core and 152 port cycles (together) and 192 and 151 (staggered); build 35 s in 1.37 GB, runs 73 s and 58 s in 0.53 GB | `make netlist_test` (step `reset`) |
| Setup slack at 480 MHz, ASAP7 slow corner, per unit | at least 420 ps (20% of the core period), 512 ps in the port clock | see the table below | `make synth UNIT=<module>` (estimate: ideal clocks, no wires) |
| Clock-domain crossings of each port, ASAP7 slow corner | no negative slack, none flagged | +1,066 ps worst in port 0 and +1,103 to +1,147 ps in ports 1 to 7 (time/control FIFO storage to the port's generation register), 4,207 crossing endpoints per port, none flagged | `make synth UNIT=gsb_port` and `UNIT=gsb_port_1` to `gsb_port_7` (estimate: ideal clocks, no wires) |
| Setup slack at 480 MHz and 390.625 MHz, ASAP7 slow corner, whole design | no negative slack | core clock +523 ps (inside a unit), +710 ps between units, port clocks +1,250 ps, clock-domain crossings +1,066 ps with none flagged | `make synth UNIT=gsb_top` (estimate: ideal clocks, no wires) |

The release runs outside CI are listed below. Each ran under `nice -n 10
taskset -c 0-3` on four cores of the shared 8-core machine at a load average
of 16 to 21, so wall times are several times those of an idle machine. CPU
time is user and system time of the target and its children, and memory is
the peak of its largest process. The seeds build ran with two compile jobs.
The `make full_long` build ran with one (`JOBS=2`), after a first attempt
stopped three minutes in had left a few of its objects in the compiler cache.

| Target | Result | Wall | CPU | Peak memory |
|---|---|---|---|---|
| `make model` | pass | 80 s, with both C compiles | 70 s | 0.12 GB |
| `make seeds N=20` | fail, 17 of 20 seeds passed | 6,629 s: build 822 s, seeds 5,807 s, 177 to 440 s each | 1,694 s: seeds 1,078 s, 37 to 92 s each | 1.44 GB in the C++ compile, 0.03 GB in the simulator |
| `make full_long` | pass (`worst_short` and the long run) | 2,759 s: build 1,820 s, `worst_short` 122 s, long run 815 s | 773 s: build 485 s, `worst_short` 42 s, long run 246 s | 2.27 GB in the C++ compile, 0.13 GB in the simulator |

The gate-level runs of one invocation of `make netlist_test` are listed
below, smallest unit first. The invocation passed as a whole in 3 h 38 min
of wall time and 17,130 s of CPU, with 7.3 GB at most (the Icarus build of
the whole netlist). Each row is one Verilator build of the top-level
testbench with that unit's netlist and every other unit in RTL, and one run.
The invocation synthesized the unit netlists (1,475 s), ran the reset check
from X on the whole netlist and on the units, then the three RTL references
and the ten unit rows, one build at a time under the 16 GB cap, with four
compile jobs (`NETLIST_JOBS=4`) on the shared 8-core machine at a load
average of 15 to 20. The RTL references took 456 s to build and 20 s to run
(system `basic`), 244 s and 45 s (probe `latency`) and 672 s and 100 s (DMA
`basic`), each in at most 1.2 GB. Memory is the peak of the largest process.
The invocation ran on the RTL before the last fixes of this release: the time
base (arming guard, announcements in the SYNC cycle), the correlator (ring
retirement, own-entry match, counter latches), the port (cut-frame
accounting) and the classifier's commit barrier (a port without its SYNC)
changed after it, and those four netlists and the whole-netlist reset check
have not been run again. A pass means that the run printed TEST PASSED and
exactly the checked totals of the RTL run: the system scoreboard totals, the
per-stream, per-lane and per-histogram probe counters, or the per-ring DMA
counts with the NumPy recomputation of the histograms.

| Unit | Configuration | Run | Cells | Build | Run | Result |
|---|---|---|---|---|---|---|
| gsb_control | `GSB_CFG_GATE` | system `basic` | 2,850 | 469 s, 0.88 GB | 35 s, 0.03 GB | pass |
| gsb_sample_router | `GSB_CFG_GATE` | system `basic` | 18,572 | 202 s, 0.89 GB | 25 s, 0.03 GB | pass |
| gsb_time_base | `GSB_CFG_GATE` | system `basic` | 20,501 | 215 s, 0.92 GB | 25 s, 0.03 GB | pass |
| gsb_dma | `GSB_CFG_SMALL` | DMA `basic` | 25,064 | 839 s, 1.23 GB | 105 s, 0.03 GB | pass |
| gsb_hist | `GSB_CFG_GATE` | system `basic` | 29,735 | 239 s, 0.94 GB | 25 s, 0.03 GB | pass |
| gsb_probe_gen | `GSB_CFG_SMALL` | probe `latency` | 53,988 | 436 s, 1.31 GB | 84 s, 0.02 GB | pass |
| gsb_port (port 0) | `GSB_CFG_GATE` | system `basic` | 70,757 | 464 s, 1.52 GB | 31 s, 0.03 GB | pass |
| gsb_probe_chk | `GSB_CFG_SMALL` | probe `latency` | 104,564 | 943 s, 3.50 GB | 67 s, 0.02 GB | pass |
| gsb_classifier | `GSB_CFG_GATE` | system `basic` | 157,079 | 1,677 s, 3.07 GB | 55 s, 0.03 GB | pass |
| gsb_correlator | `GSB_CFG_GATE` | system `basic` | 210,532 | 2,761 s, 4.16 GB | 93 s, 0.03 GB | pass |

The synthesis figures of each unit at full size (`make synth UNIT=<unit>`)
are listed below. Area is
standard-cell area only, because the macro libraries carry none. The port
row is port 0. The other seven ports have their own netlists, because the
port index is folded into constants, and differ from it by less than 0.5% in
cells.

| Unit | Cells | Area (um2) | Flops | RAM macros | Worst setup slack (ps) |
|---|---|---|---|---|---|
| gsb_port (one of eight) | 84,974 | 13,069 | 17,875 | 2 fakeregfile_128x64 | core +735, port clock +1,282 |
| gsb_time_base | 37,946 | 5,876 | 8,389 | none | +583 |
| gsb_classifier | 832,049 | 130,250 | 200,646 | 10 fakeregfile_128x64 | +501 |
| gsb_correlator | 426,525 | 67,169 | 97,901 | 64 fakeram7_256x256, 40 fakeregfile_128x64 | +496 |
| gsb_control | 2,459 | 352 | 380 | none | +762 |
| gsb_sample_router | 42,000 | 6,440 | 9,067 | none | +476 |
| gsb_hist | 84,124 | 11,595 | 11,977 | 266 fakeregfile_128x64 | +654 |
| gsb_probe_gen | 53,300 | 7,790 | 8,913 | none | +453 |
| gsb_probe_chk | 121,704 | 17,885 | 22,598 | none | +514 |
| gsb_dma | 25,076 | 3,922 | 5,473 | 8 fakeregfile_128x64 | +604 |
| gsb_top, assembled | 2,300,088 | 355,539 | 508,364 | 64 fakeram7_256x256, 340 fakeregfile_128x64 | core +523, port clocks +1,250, crossings +1,066 |

The SDC times every path between two clock domains against a maximum delay
of one period of the faster clock, counted on the data path alone, and leaves
hold between domains unchecked. Every `make synth` run writes `crossings.txt`
beside its timing summary, with the crossing endpoints and worst slack of each
pair of clocks and the worst crossing path in full. A crossing is flagged when
it is not launched by a flop, when it reaches a synchronizer (`gsb_sync`)
through logic, or when it is neither a synchronizer input nor a read of
asynchronous FIFO storage. A flagged crossing, or a design with two clocks and
no timed crossing, fails the target, and for `gsb_top` the flagged crossings
are also listed in `boundary.txt`. Only the worst path to each endpoint is
classified, so a second path to an endpoint that already has a worse one is
not checked. Every crossing lies inside a port. In the assembled top the
worst crossing is +1,066 ps, from the time/control FIFO storage of port 0 to
its generation register, and no crossing is flagged.

`make synth UNIT=gsb_top` synthesizes each unit in its own Yosys run, keeps
its netlist, and reuses it while the unit's sources and the synthesis script
are unchanged. The top-level glue (core reset synchronizer, busy and
interrupt ORs) is synthesized with the units as black boxes, and one OpenSTA
run times the assembled hierarchical netlist with the project's SDC, so
every path between units is timed. The run also writes
`build/synth/gsb_top/boundary.txt`, which lists for each unit instance every
output bus driven by logic and every input bus that passes through logic
before its first flop, with the latest arrival, the latest accepted arrival
and the worst slack. The whole-design run measured the figures below on the
released RTL. The classifier, port and time base netlists of that run were
synthesized from sources that differ from the released ones only in values
of the layout configuration, which these full-size units do not read. The
correlator, control, router, histogram, probe generator, probe checker and
DMA netlists were synthesized again for it and have 425,168, 2,483, 41,253,
83,842, 53,425, 119,298 and 25,113 cells, within 3% of the unit rows above,
which come from each unit's own run before the register alignment and probe
checker status changes.

| Quantity | Measured |
|---|---|
| Worst setup slack inside a unit | +523 ps, in the correlator (bank stash write to the event counters) |
| Worst setup slack between units | +710 ps, at `ptx_ready` of port 0 |
| Worst crossing slack | +1,066 ps, 0 crossings flagged |
| Unit buses with logic at the boundary | 224 of 287 (ASAP7 flops have no enable pin, so an input that reaches a flop through its enable multiplexer counts as logic) |
| Peak memory | 9.0 GiB in the OpenSTA run, 3.0 GiB in the largest Yosys run (classifier) |
| Run time | OpenSTA 7 min 24 s. The Yosys runs took 63 min for the classifier, 30 min for the correlator, 3.6 min for a port and under 13 min for each other unit, on a shared machine |

Every array over 4,096 bits is in macros except the classifier's rule
tables and their shadow copies (163,840 flops), which the architecture
places in flops. The largest other flop arrays are the correlator's bank
queues (16 entries of 252 bits, 4,032 bits each), the port's record clock-crossing FIFO (3,200 bits)
and the result queue of each correlator bank (12 entries of 176 bits, 2,112
bits). The Interface Specification sizes that queue in its section on the
bank pipeline and result queue.

The proofs run by `make formal` are listed below. Times are wall clock on the
shared 8-core machine at a load average of 19 to 24, with CPU time in
parentheses, and each cover task reaches every cover point.

| Proof | Property | Engine | Size | Depth | Proof time | Cover time |
|---|---|---|---|---|---|---|
| `commit_ctrl` | a commit never takes a settings slot with items in flight, drain floor | smtbmc yices, k-induction | `gsb_commit` | unbounded | 2 s (1 s) | 1 s (1 s) |
| `control_commit` | one commit per COMMIT write answered OKAY, a second one while queued answered SLVERR and dropped, no shadow write on the register bus from the queueing of a commit to its barrier, map swap carried by the next commit, no unaligned request reaching a unit | smtbmc yices, k-induction | `gsb_control` with its AXI4-Lite slave, commit queue and interrupts | unbounded | 1 s (1 s) | 3 s (3 s) |
| `commit_router` | a sample is binned and filtered with the maps of its own generation | smtbmc bitwuzla | reduced router, 2-entry sample FIFO, one probe lane | 16 | 249 s (118 s) | 24 s (11 s) |
| `corr_no_duplicate` | no two VALID live entries of one key, group and generation after a write-back | abc bmc3 (cover by btormc) | one bank, 4 buckets a half, 1 or 2 ways, 1 stash entry, 1-entry queue, 3 ticks in flight over 4 keys | 29 (1 way), 33 (2 ways) | 71 s (50 s), 166 s (128 s) | 62 s (44 s), 134 s (149 s) |
| `hist_no_lost_increment` | no lost histogram increment through forwarding and a bank swap | abc pdr | 2 banks of 2 words, 2-bit counts | unbounded | 1,231 s (314 s) | 2 s (0 s) |

The correlator bounds cover the first duplicate resolution and the whole
pipeline. All keys of the harness share right bucket 0, so the interlock
issues one operation every six cycles with one way and every seven with two,
from cycle 3. A duplicate resolution needs two inserts and two tick commits of
one key. The check of the fourth operation is sampled at step 28 with one
way and step 32 with two (a check is sampled one cycle after it occurs), so
bounds of 29 and 33 steps include it, and the cover run reaches it at those
steps. The cover run also reaches an order matched to a committed tick
(steps 22 and 25). One way a half is the smallest
size at which two inserts of one key collide, and a third tick then goes to
the stash. Two ways add a second level to the selection tree and a choice of
free way. A one-entry queue does not slow the issue of the harness
operations, but an insert waits at most a few cycles in it. The harness keeps
only the low 7 bits of its time count, which cannot overflow within the
bounds (an assertion of the harness checks this), so the solver sees no
full-width time adders.

The properties of `corr_no_duplicate` and `control_commit` are also
concurrent assertions of their modules (`a_no_duplicate` of
`gsb_corr_dup_check`, and the commit bookkeeping assertions at the end of
`gsb_control`), so every simulation of those units checks them.

## 5. Place and route

The whole design (about 2.3 million cells) is past what the OpenROAD flow
handles on one machine, so `make pnr` lays it out unit by unit on the stock
OpenROAD flow scripts for ASAP7, from one flow configuration
(`syn/pnr/config.mk`) and the project SDC. A unit of up to about 40,000 cells
is laid out at its full configuration. A larger unit takes the layout
configuration (`GSB_CFG_LAYOUT`), which has fewer copies of what is
replicated: 2 ports and probe lanes, 2 probe streams, 16 rules, 4 key
profiles, 4 histograms, 256 buckets per half, 2 stash entries and a 4-entry
operation queue per bank, 4-entry router input FIFOs, 4 pending probe frames
per port, a 4-sample probe checker buffer, and port crossing FIFOs of 8
record, 4 time/control and 16 probe transmit entries. Every datapath, counter
and pipeline keeps its full width and every RAM macro its full size, so the
paths inside a lane, a histogram pipeline or a FIFO entry are those of the
full design. The select multiplexers in front of the replicated copies are
shallower than at full size (two 2:1 levels fewer for 8 lanes cut to 2, for 16
FIFO entries or key profiles cut to 4, and one fewer for 32 probe transmit
entries cut to 16), and a path through one of them is correspondingly shorter.

Each unit is timed at the slow corner (WC, 0.63 V, 100 C) and the fast corner
(BC, 0.77 V, 25 C) together, with parasitics extracted by OpenRCX. The ports
carry the SDC delays of 30% of the period (maximum) and 3% (minimum), so every
output must also hold for 3% of the period after the clock edge, which the
flow meets with hold buffers. The flow repairs hold after global routing,
against estimated parasitics, to a margin of 15 ps (`HOLD_SLACK_MARGIN`),
because the detailed route can take a few picoseconds back. The port delays count from the clock's
arrival at one of the unit's own flops of that clock (`-reference_pin`),
because the neighbouring blocks that launch and capture them sit on the same
balanced clock tree. Counted from the clock source instead, the unit's whole
clock insertion delay (306 to 423 ps at WC in `gsb_cls_key`) appears as hold
violation on every registered input, and the first layout of `gsb_cls_key`
stopped in clock-tree synthesis at the flow's limit of hold buffers. With
ideal clocks the two references are the same, so the figures of `make synth`
do not change (`gsb_control` gives the same slack with either). The layouts
of `gsb_control`, `gsb_probe_gen`, `gsb_sample_router`, `gsb_port_rx`,
`gsb_port_tx`, `gsb_time_replica` and the first of `gsb_dma` ran before both
changes, with no hold margin and with port delays counted from the clock
source, and those of `gsb_corr_regs` and the first of `gsb_cls_key` with the
margin but with port delays counted from the clock source. A unit passes when every net is routed, the
detailed router reports no DRC violation and no setup or hold slack is
negative at either corner. `syn/pnr/report.py` reads the flow's reports and
fails on a missing report or section, a line it cannot parse, or a violation.
The flow reports the worst slack over both corners, so the slack columns give
that worst figure and name the corner that sets it. `report.py` also prints
the worst crossing slack, taken from the path group of the crossing exception
(`path delay`) in the flow's final report, and prints none for a unit with one
clock. Only `gsb_port` and the layouts of its two crossing FIFOs have two clocks,
and none of them has been laid out, so no crossing slack after layout has
been measured.

### 5.1. Sub-module layouts

One layout fits the shared machine up to about 55,000 cells in the flow's
synthesis. The correlator (244,390 cells), the classifier (132,691 cells) and
the port (66,170 cells) are past that even at the layout configuration, so
each is laid out as its sub-modules. Every sub-module takes the unit's file
list, the layout configuration, the flow configuration and the SDC of the
units, with the same port budgets. A sub-module that the unit instantiates
several times with the same parameters is laid out once. `make pnr
UNIT=<unit>` runs the layouts of one unit one after another. The cells that no
sub-module layout covers are the unit's own logic between its sub-modules,
and they are timed only by `make synth`.

The sub-modules differ from the units in three ways:

- `gsb_cls_match` and the port's crossing FIFOs take their side and entry
  types as type parameters, which the flow's slang frontend cannot set. Each
  is laid out through a top in `syn/pnr/` that instantiates it with the type
  that its unit gives it. The frontend also ignores a top parameter that the
  module does not declare, so the cells of each sub-module alone were checked
  against its cells in the netlist of the whole unit (tables below).
- The receive and transmit paths and the time replica of the port run on the
  port clock but name their clock pin `clk`. The flow configuration sets
  `GSB_PORT_CLOCK` for them, and the SDC then creates the 2,560 ps port clock
  on that pin and times every pin against it. The crossing FIFOs carry both
  clocks, and `GSB_PORT_PINS` names the pins of their port side.
- A sub-module has far more pins per cell than a unit. Where the default
  utilization (45%) would leave too few pin slots on the die edge (about ten
  per micron), a lower one is set so that the pins take a little over half of
  them, which leaves the match stage at 2%.

The correlator sub-modules are listed below, with their cells in the netlist
of the whole correlator at the layout configuration
(`make pnr_synth UNIT=gsb_correlator`) and alone (`make pnr_synth UNIT=<top>`).
The four banks are copies of one module, and the two rings differ only in the
port index that each compares.

| Sub-module (instance) | Layout top | Cells in the unit | Share | Cells alone | Pins | Utilization |
|---|---|---|---|---|---|---|
| `gsb_corr_bank` (`g_bank[0..3].u_bank`, each with its pipeline, flags, selection tree, stash, operation and result queues and 8 RAM macros) | `gsb_corr_bank` | 199,522 (49,833 to 49,943 each) | 81.6% | 50,088 | 1,062 | 45% |
| `gsb_corr_regs` (`u_regs`) | `gsb_corr_regs` | 16,813 | 6.9% | 17,001 | 1,732 | 40% |
| `gsb_corr_ring` (`g_ring[0..1].u_ring`, with 2 macros each) | `gsb_corr_ring` (port 0) | 15,008 (7,519 and 7,489) | 6.1% | 7,460 | 889 | 45% |
| not covered: descriptor intake, retirement arbiter, result merge and generation tokens of `gsb_correlator` | none | 13,047 | 5.3% | | | |

The bank queue is cut to 4 entries and the stash to 2 because with 16 and 4
each bank is 69,911 to 70,308 cells (flow synthesis of the whole correlator,
325,987 cells), past the size of one layout.

The classifier sub-modules are listed below in the same way
(`make pnr_synth UNIT=gsb_classifier`).

| Sub-module (instance) | Layout top | Cells in the unit | Share | Cells alone | Pins | Utilization |
|---|---|---|---|---|---|---|
| `gsb_cls_parse` (`u_parse`) | `gsb_cls_parse` | 13,043 | 9.8% | 13,147 | 2,698 | 16% |
| `gsb_cls_match` (`u_match`) | `gsb_pnr_cls_match` | 17,104 | 12.9% | 17,104 | 8,013 | 2% |
| `gsb_cls_key` (`u_key`) | `gsb_cls_key` | 26,788 | 20.2% | 27,037 | 2,790 | 25% |
| `gsb_cls_regs` (`u_regs`) | `gsb_cls_regs` | 48,822 | 36.8% | 48,818 | 6,623 | 9% |
| `gsb_cls_exit` (`u_exit`, verdict lane and both descriptor queues with their 2 macros) | `gsb_cls_exit` | 22,085 | 16.6% | 22,585 | 1,087 | 45% |
| not covered: window arbiter, commit barrier and pipeline entry of `gsb_classifier` | none | 4,849 | 3.7% | | | |

The flow merges the own logic of `gsb_cls_exit` (about 500 cells) into the
classifier's top, so it is counted in the last row of the unit and in the
exit's layout alone. The key profiles are cut to 4 because each profile adds
about 2,750 cells of shadow and active registers to `gsb_cls_regs`, which is
81,837 cells at 16 profiles.

The port sub-modules are listed below in the same way
(`make pnr_synth UNIT=gsb_port`).

| Sub-module (instance) | Layout top | Clock | Cells in the unit | Share | Cells alone | Pins | Utilization |
|---|---|---|---|---|---|---|---|
| `gsb_port_rx` (`u_rx`, with realignment, generation marks and FCS check) | `gsb_port_rx` | port | 11,643 | 17.6% | 11,612 | 497 | 45% |
| `gsb_port_tx` (`u_tx`, with FCS insertion) | `gsb_port_tx` | port | 7,037 | 10.6% | 7,088 | 235 | 45% |
| `gsb_time_replica` (`u_replica`, with its time counter) | `gsb_time_replica` | port | 11,949 | 18.1% | 11,882 | 240 | 45% |
| `gsb_port_rx_admit` (`u_admit`, with its RAM FIFO and macro) | `gsb_port_rx_admit` | core | 2,933 | 4.4% | 2,980 | 430 | 45% |
| `gsb_port_asm` (`u_asm`) | `gsb_port_asm` | core | 11,148 | 16.8% | 10,260 | 1,638 | 35% |
| `gsb_port_regs` (`u_regs`) | `gsb_port_regs` | core | 3,372 | 5.1% | 3,277 | 177 | 45% |
| `gsb_async_fifo` (`u_rec_fifo`, 8 records) | `gsb_pnr_port_rec_fifo` | both | 8,599 | 13.0% | 8,553 | 416 | 45% |
| `gsb_async_fifo` (`u_ptx_fifo`, 16 probe words) | `gsb_pnr_port_ptx_fifo` | both | 6,470 | 9.8% | 6,420 | 153 | 45% |
| not covered: 4-entry time/control FIFO, reset and setting synchronizers, settle counter and lock status of `gsb_port` | none | both | 3,019 | 4.6% | | | |

The units laid out by `make pnr` are listed below. The control and probe
generator ran with four cores and the later layouts with six
(`PNR_CORES=6`), except the port sub-modules, which ran with four beside
another layout on the same six cores. Every run was on a machine shared with
other builds, and the run time is the sum of the flow steps. Cells are
placed standard cells without fill, and the area is that of the core.

| Unit | Configuration | Cells | Core area (um2) | Utilization | Worst setup slack (ps) | Setup TNS (ps) | Worst hold slack (ps) | Router DRC | Run time (min) | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| gsb_control | full | 4,796 | 1,398 | 36% | +700.3 (WC) | 0 | +11.7 (WC) | 0 | 55 | pass |
| gsb_probe_gen | layout (2 lanes) | 19,373 | 4,826 | 48% | +577.9 (WC) | 0 | +37.1 (BC) | 0 | 125 | pass |
| gsb_sample_router | layout (4 histograms, 2 probe lanes, 4-entry input FIFOs) | 29,912 | 6,974 | 53% | +300.9 (WC) | 0 | +22.0 (BC) | 0 | 147 | pass |
| gsb_port_rx | layout (port sub-module, port clock) | 14,709 | 4,043 | 51% | +475.4 (WC) | 0 | +20.0 (BC) | 0 | 47 | pass |
| gsb_port_tx | layout (port sub-module, port clock) | 8,617 | 2,399 | 49% | +669.0 (WC) | 0 | +24.2 (BC) | 0 | 45 | pass |
| gsb_time_replica | layout (port sub-module, port clock) | 15,083 | 4,600 | 50% | +1,087.6 (WC) | 0 | +16.7 (BC) | 0 | 59 | pass |
| gsb_dma | full | 40,047 | 14,133 | 51% | +144.4 (WC) | 0 | -2.2 (BC) | 0 | 225 | fail (hold) |
| gsb_cls_key | layout (classifier sub-module, 4 key profiles), first attempt | 27,630 (placed) | 14,788 | 25% | not reached | not reached | -199.4 (worst of both corners, in clock-tree synthesis after repair) | not reached | 36 | fail: stopped in clock-tree synthesis at the flow's limit of hold buffers (5,889 inserted), with port delays counted from the clock source |

The sample router reached 8.6 GB in detailed routing and took 2 h 29 min of
wall-clock time. An earlier run of it on the same configuration was stopped by
the out-of-memory killer of the shared machine in the first pass of the
detailed router. The layout is of the RTL before unaligned register
accesses moved to the AXI4-Lite slave, which changed one line of the router's
register decode (address bits 1:0 now take part in it), and has not been
repeated since.

The wall-clock time and peak memory of the port sub-module layouts are listed
below. The peak is the largest resident size of any flow step.

| Sub-module | Wall-clock time (min) | Peak memory (GB) | Largest step |
|---|---|---|---|
| gsb_port_rx | 50 | 5.3 | detailed routing |
| gsb_port_tx | 49 | 3.3 | detailed routing |
| gsb_time_replica | 63 | 4.8 | detailed routing |

The units below have not been laid out. Their cell counts are those of the
flow's own synthesis, which `make pnr_synth UNIT=<unit>` runs alone.

| Unit | Configuration | Cells | Reason |
|---|---|---|---|
| gsb_probe_chk | layout (2 lanes, 2 streams, 4 pending frames per port, 4 samples) | 34,836 (measured with 2 pending frames per port) | Not run for lack of machine time. The pending depth stays at 4. In a copy with the depth set to 2, six unit runs deadlock because their source offers the verdicts of all ports in one order, which the classifier never does (Probes, Open frames of one port), and the `open_frames` runs, whose source keeps the classifier's order, pass. The 30 counters at full width take 11,441 cells in the register block. |
| gsb_dma | full | 28,513 (flow synthesis) | Laid out once (layout table above, first attempt): every net routed with 0 DRC and setup met, but one hold path misses by 2.2 ps at BC after the flow's hold repair. It ran with four cores beside other layouts and builds, about 3 h 45 min of wall time, 11.8 GB at most in detailed routing. A second attempt has not been run. |
| gsb_time_base | full | 42,142 | Not run for lack of machine time. |
| gsb_hist | layout (4 histograms, 42 macros) | 36,287 | Not run for lack of machine time. |
| gsb_port | layout, as 8 sub-modules (above) | 66,170 | `gsb_port_rx`, `gsb_port_tx` and `gsb_time_replica` pass (above). The other five sub-modules have not been laid out, for lack of machine time. At full size the unit is 90,474 cells, 43,217 of them in its three clock-crossing FIFOs. |
| gsb_correlator | layout, as 3 sub-modules (above) | 244,390 | The layout of `gsb_corr_regs` had not finished when this release was closed (still in detailed routing after more than three hours on a loaded machine), and the bank and ring have not been laid out, for lack of machine time. The flow's synthesis passes, with 1,936 bits in each bank's result queue as the largest inferred memory. |
| gsb_classifier | layout, as 5 sub-modules (above) | 132,691 | The first layout of `gsb_cls_key` stopped in clock-tree synthesis with port delays counted from the clock source (layout table above). The layout of `gsb_cls_exit` with the present SDC had not finished when this release was closed, and the other three sub-modules have not been laid out, for lack of machine time. |

## 6. Known issues

The known issues of this release are listed below, each with its reason.

| Item | Reason |
|---|---|
| DMA layout misses hold | The first layout of `gsb_dma` (`make pnr UNIT=gsb_dma`) routes with 0 DRC and +144.4 ps setup at WC, but one hold path misses by 2.2 ps at BC after the flow's hold repair. A second attempt has not been run. |
| Units not laid out | `gsb_time_base`, `gsb_hist`, `gsb_probe_chk`, five of the eight sub-modules of `gsb_port`, and the sub-modules of `gsb_correlator` and `gsb_classifier` have no layout yet (see the place and route section for each reason). The first layout of `gsb_cls_key` stopped in clock-tree synthesis (layout table); the layouts of `gsb_corr_regs` and `gsb_cls_exit` were still running when this release was closed and are not counted as attempts. The own logic of those three units between their sub-modules (4.6%, 5.3% and 3.7% of their cells) gets no layout. |
| Ingress sizing not stressed | The longest waits reachable by legal stimulus fill the record FIFO to 29 of 128 entries (`make test`, `top_sys` runs `ingress_64` and `ingress_jumbo`), so the runs show no loss at those waits but do not show the sizing is needed. |
| Correlator no-duplicate proof is bounded | `corr_no_duplicate` (`make formal`) checks 29 cycles at one way a half and 33 at two, four operations on one bucket pair. An unbounded proof would need invariants that bound the age of every stored entry by the sweeper position, because deadlines compare modulo 2^16 units, and none has been written. The sweeper first issues in cycle 64, so sweeps are checked only in simulation (`corr_table`, `corr_full`). |
| Router commit proof is bounded | `commit_router` (`make formal`) checks 16 cycles of the reduced router with a 2-entry sample FIFO and one probe lane, which hold reset, a map write, two commits and one sample through the four-stage pipeline. Longer sequences of commits and samples are checked only in simulation (`router_commit`, `router_swap`, `top_sys` run `map_commit`). |
| CI time | The aims are CPU seconds of `.ci/run` at most three quarters of the figure before this release's build changes, and under 90 minutes on 2 cores. Before (the previous release), confined to two cores (`taskset -c 0,1`) of this 8-core machine while other jobs loaded the remaining six to a load average of 26 at the start, `.ci/run` passed in 3,140 s wall and 6,032 s CPU (lint 59 s, elab 173 s, formal 516 s, test 3,854 s with builds 2,270 s and runs 1,467 s, mutants 1,423 s CPU and 767 s wall). After, on the same two cores at a load average of 4 at the start: lint 45 s, elab 131 s, formal 190 s wall and 347 s CPU, test 1,764 s wall and 2,972 s CPU, coverage 3 s, 191 passed and 0 failed. Its mutant phase stopped on a full disk of the shared machine, and `make mutants` rerun alone in the same clone on the same two cores killed 38 of 38 in 1,393 s CPU, so the after figure is 4,892 s CPU, 81% of the before figure against the 75% aim. The two-core wall time is about 42 minutes (test phase 29 minutes, then mutants, which took 767 s wall on two cores before). Sharing one `gsb_top` in `top_small` and one build among six classifier tests saved about 900 s of build CPU, and starting each mutant with the run that kills it cut its run time but not its rebuild, which is most of the mutant cost. The previous release rerun on two other cores beside the after run, with its mutants rerun the same way, took 5,861 s CPU, so the after figure is 83% of that. On six cores (`taskset -c 2-7`) at a load average of 5 at the end, `.ci/run` on a clean clone passed in 1,472 s wall and 5,635 s CPU (test 3,550 s CPU, mutants 1,423 s CPU), 191 passed, 0 failed, 38 of 38 mutants killed. The final `.ci/run` of this release, on a clean clone with an empty HOME, on six cores (`taskset -c 0-5`) at a load average of 13 at the start (two layouts and further seeds ran beside it): lint 185 s wall, elab 571 s, formal 574 s wall and 1,133 s CPU, test 2,626 s wall and 7,812 s CPU (builds 4,829 s, runs 2,683 s), 200 passed and 0 failed, coverage 7 s, mutants 1,151 s wall and 4,509 s CPU with 47 of 47 killed, in all 3,787 s wall and 13,988 s CPU. It holds 9 tests more than the run above (new runs and one new unit build), so its CPU figure is not compared with the aim. The last `.ci/run` of this release, on a clean clone with an empty HOME, on six cores (`taskset -c 0-5`) beside a gate-level run, two layouts and up to eight other jobs (load average 12 to 15): lint 137 s wall, elab 420 s, formal 433 s wall and 973 s CPU, test 2,181 s wall and 8,331 s CPU (builds 5,015 s, runs 2,908 s), mutants 966 s wall and 3,484 s CPU with 47 of 47 killed, in all 3,153 s wall and 13,278 s CPU. Of its 216 runs 215 passed and `port_reset` run `reset_counters` failed, because the frame accounting check added to the port testbench found no checked interval in that new run, whose intervals all held a port reset, so the coverage phase also failed for its missing data. The testbench now checks the intervals between the resets of that run, all 22 runs of the port testbench pass with it, and `make coverage` over the 216 runs with that run's new data meets every target. The whole `.ci/run` has not been repeated after that fix. |
| Intake stalls at the layout configuration | The four-entry bank queue of `GSB_CFG_LAYOUT` does not absorb the sweeps of a burst into one bank, so the correlator intake stalls one cycle per sweep (`make layout_test`, run `burst`, listed in `dv/known_failures.txt`). Every counter matches the model, and the same burst with samples passes with one stall cycle allowed per sweep (run `burst_matched`). The full and reduced sizes have no stall. |
| Frames in the first 50 ns after a SYNC are ignored | The port waits 20 port cycles after SYNC for the replica to load the core time. |
| PRBS lane follows one stream per port | Two streams bound to one receive port make the lane reseed at every change of stream. |
| Samples of one port leave out of SOF order | An order set aside in a retry slot gives its sample after later orders of its port. The specification allows it, and the DMA testbench matches records within 2,000 ns of reordering. |
| DMA responses across a core reset | A write response from before a core reset that arrives after the host has re-enabled its ring is taken as a new burst's response. The interconnect must be reset with the core. |
| Gate-level runs not on the final RTL | `make netlist_test` ran in one invocation on the RTL before the last fixes of this release. It passed as a whole: synthesis, the reset check from X on the whole netlist and on the units, the three RTL references and all ten unit rows with the RTL totals. The time base, correlator, port and classifier changed after that invocation, so their netlists and the whole-netlist reset check have not been run on the final RTL. The probe generator, probe checker and DMA run at `GSB_CFG_SMALL`, because their testbenches are written for eight ports, and the probe testbench has no `basic` run, so its `latency` run stands in for it. |
| Refusal of a START behind a cut frame not exercised | The receive admission keeps the START of a cut frame from the assembler's drop and refuses any new START behind it until it has left the record FIFO. The first half is exercised by `port_overrun` run `marker_stall`; the refusal never fires in any run, so it is covered by the design argument only. |
| Port-domain counts at a port reset | Gap errors and overruns still waiting in the port domain when a port reset begins are lost, and a gap-error count that the assembler carries from a frame it dropped moves to the first frame after the reset. Neither is stated in the specification, and no run checks it. No sample or histogram count is affected. |
| Late apply in the replicas of a change armed close to its time | A step or rate change armed with its time already past, or closer than the delivery delay to the ports, applies at once in the core and in each replica only when its announcement arrives, as the specification allows. Timestamps of a port in between carry the epoch of the replica, and pairs across the two epochs get the step flag. |
| Reset storm draws are uniform | Verilator does not follow `dist` weights in `randomize()`, so the reset storm runs of `top_sys` pick reset anchors and durations uniformly and cycle through every kind, rather than with the intended weights. |
| Specification silent on four error cases | Whether an oversize frame whose terminate falls in the next word counts a gap error, the BYTES count of a frame with a code error, whether CAP_U is rounded before or after the two increments are taken off, and the wall time below zero. `top_sys` run `port_counters` expects no gap error and the bytes before the error character, and the design agrees in the seeds run. |
| Two requirements partly checked at the ports | The generation boundary of each frame is checked on the descriptor channel and at the ports only through the generations of the records, and the PROBE_EVENT interrupt source is not read by the probe testbench. |
| Early reissue after a tag restart | When a cut tick and a later tick of the same port share a tag after a port reset, the ring reads the later tick as retired once the cut one retires, so an order waiting on it issues its commit early and reissues from a retry slot until the tick's verdict. Found by reading, with no run. The sample is still correct, but the reissues take bank cycles and the wait counters can differ from a model that does not reissue. |
