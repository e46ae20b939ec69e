# Grassbird-XLM

Grassbird-XLM is an eight-port 25GBASE-R latency monitor for an ASAP7
measurement ASIC. It timestamps every received frame at its start of frame
with 320 ps byte-lane resolution, classifies it from its first 128 bytes,
correlates market-data ticks with the client orders that answer them in a
32K-entry table, and counts one latency sample per core cycle into 32
double-buffered histograms. The core runs at 480 MHz and each port at
390.625 MHz.

```
 XGMII rx/tx x8                                  AXI4-Lite
      |                                              |
 +----v--------------+   time/control   +------------v-----------+
 | port front end x8 |<-----------------| time base     control  |
 | + time replica    |                  | (U, steps)    (commit) |
 +----+--------------+                  +------------------------+
      | frame records (async FIFO)
 +----v--------------+  windows   +------------+  descriptors  +------------+
 | frame assembler x8|----------->| classifier |-------------->| correlator |
 +-------------------+  verdicts  +------------+   verdicts    +-----+------+
                                                                     | samples
                         +------------------+    +-----------+       |
                         | histogram engine |<---|  sample   |<------+
                         | 32 x 512 x 2     |    |  router   |--> record DMA
                         +------------------+    +-----------+    (not present)
```

## Features

- Eight XGMII receive ports (64 data and 8 control bits at 390.625 MHz) with
  start in any byte lane, preamble and SFD check, 64-bit parallel FCS check,
  error flags and per-port counters in the core domain.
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
- Configuration changes in operation through shadow registers and one commit,
  with an 8-bit generation carried by every frame, tick and sample, four
  settings slots and a classifier barrier that queues up to four commits.
- Sample router with per-generation maps and thresholds, and bank swaps by
  timer, command or map-changing commit.
- 32 double-buffered histograms of 512 bins with 48-bit counts, log-linear or
  linear maps, same-bin forwarding, statistics and a quantile scanner.
- AXI4-Lite slave with an interrupt, and a C register header in `sw/`.

The specification is `doc/interface.rst`, and the review findings with the
tests that cover them are in `doc/design_review.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, `.f` file lists |
| `dv/` | unit and top-level testbenches, test inputs in `dv/tests/` |
| `doc/` | specification and review table |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the correlator protocol |
| `syn/` | elaboration script and lint waivers |
| `sw/` | C register header |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs what it
needs and runs `make lint`, `make test`, `make elab` and `make mutants`. These
targets run outside CI:

| Target | What it does |
|---|---|
| `make model` | Murphi models of the correlator protocol and bank pipeline (needs the `rumur` package) |
| `make formal` | SymbiYosys proofs: commit atomicity, no lost histogram increment, no duplicate table entry |
| `make synth UNIT=<module>` | Yosys and OpenSTA timing estimate of one unit on the ASAP7 slow corner (needs the OpenROAD flow platform files) |

The full-size `gsb_top` is elaborated by `make elab` but not synthesized. The
layout flow (`make pnr`) does not exist yet.

## Measured results

Each figure below names the test (run by `make test`) or target that
measured it. Top-level runs use the reduced configuration (`GSB_CFG_SMALL`:
256 buckets per half, 16 rules, 4 histograms) to fit the CI time.

| Quantity | Target | Measured | Where |
|---|---|---|---|
| Replica timestamp error after lock, +/-100 ppm | within 1 ns | 139.8 ps worst | `make test`, `time_replica` runs `pos100`, `neg100`, `mixed` |
| SOF error against the testbench's own time | within 1 ns | 0.164 ns worst, latency 0.221 ns | `make test`, `top_sys` (all runs) |
| Commit write to generation boundary, full load | 64 core cycles | 35 cycles (register), 34.0 to 36.5 (frames) | `make test`, `top_sys` run `commit` |
| Eight ports of 64-byte frames at line rate | nothing lost | 0 table full, 0 ingress overruns, stash peak 0, bank use 0.31 to 0.33 | `make test`, `top_sys` run `worst` (14 us, about 10 us age limit) |
| Full-size table at full rate, 100 us age limit | nothing lost | 0 table full, stash peak 0, 0.28 to 0.32 operations per cycle per bank | `make test`, `corr_full` run `stream` |
| Record FIFO at line rate, 65 to 123 bytes | 0 overruns | 0 | `make test`, `port_rx` run `push_rate_65_123` |
| Setup slack at 480 MHz, ASAP7 slow corner, per unit | at least 0 | port +738 ps, time base +598, classifier +32, correlator +51, control +824, router +476, histogram +621 | `make synth UNIT=<module>` (estimate: ideal clocks, no wires) |

The full-size `gsb_top` has not been synthesized, placed or routed.

## Known issues

| Item | Reason |
|---|---|
| Test `top_sys/commit_b2b` fails | Each port keeps one pending commit. Commits accepted a few cycles apart reach a port after their commit time, so frames are tagged one or two generations late, and samples carry the old generation. |
| Design assertions gated for ten cycles at the start of `top_sys` | Gray-pointer and reset-synchronizer assertions of the asynchronous FIFO fire at time 0 on random initial state (`+assert_from_zero` shows it). |
| Probe generator, probe checker and record DMA not built | The transmit ports send idles, probe frames give no samples, the AXI4 master stays idle, and their register blocks answer DECERR. Review finding 10 and 14 and the DMA-ring-full commit case are not covered. |
| Record FIFO in flops over 4,096 bits | Each port's 128 x 201-bit frame-record FIFO would be refused as a memory by the layout flow. |
| No layout (`make pnr`), no full-size synthesis | Only per-unit timing estimates exist. |
| Coverage target not built | Line and branch coverage is not measured. |
| Correlator first-valid generation per slot | A copy check uses the first-valid generation of the stored tick's slot, so four commits between two copies of one tick can use a newer value than the specification's. |
| Frames in the first 50 ns after a SYNC are ignored | The port waits 20 port cycles after SYNC for the replica to load the core time. |
| Port record FIFO waits not counted | The FIFO can still fill mid-frame when the assembler waits on a marker or on a stalled verdict lane for longer than the FIFO covers. |
| Correlator no-duplicate proof | Bounded, depth 29 on the earlier bank and depth 26 after the copy-rule change; the cover first reaches a resolved duplicate at step 27. |
| Mutants M029, M031 and M033 survive | Three correlator faults (a lookup result recorded for the wrong port, a wrong stash index on the second write-back, a missing latch of a counter high word) are not caught by any test yet. They are listed in `dv/mutants/known_survivors.txt` and reported by `make mutants` without failing it. |
| Top-level PPS | `pps_in` is tied low in the top-level testbench; PPS is tested only in `time_base`. |
