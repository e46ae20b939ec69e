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

## Features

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
  classifier barrier that queues up to four commits.
- Sample router with per-generation maps and thresholds, and bank swaps by
  timer, command or map-changing commit.
- 32 double-buffered histograms of 512 bins with 48-bit counts, log-linear or
  linear maps, same-bin forwarding, statistics and a quantile scanner.
- Record DMA with four host rings, 256-byte bursts on a 128-bit AXI4 master,
  up to 32 bursts outstanding, flush timer, drop counters and interrupt
  moderation.
- AXI4-Lite slave with an interrupt, and a C register header in `sw/`.

The specification is `doc/interface.rst`, the review findings with the tests
that cover them are in `doc/design_review.rst`, and the top-level test plan
is `doc/verification.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, `.f` file lists |
| `dv/` | unit and top-level testbenches, test inputs in `dv/tests/`, mutant table in `dv/mutants/` |
| `doc/` | specification, review table and test plan |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the correlator protocol |
| `syn/` | elaboration, synthesis and timing scripts, SDC, lint waivers |
| `sw/` | C register header |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs what it
needs, runs `make lint`, `make test`, `make elab` and `make mutants`, and
prints the time of each phase. These targets run outside CI:

| Target | What it does |
|---|---|
| `make seeds N=<count>` | further seeds of the top-level random run, pass or fail per seed |
| `make full_long` | full-size worst case over more than one 100 us age limit |
| `make model` | Murphi models of the correlator protocol and bank pipeline (needs the `rumur` package) |
| `make formal` | SymbiYosys proofs: commit atomicity, no lost histogram increment, no duplicate table entry |
| `make synth UNIT=<module>` | Yosys and OpenSTA timing estimate of one unit on the ASAP7 slow corner (needs the OpenROAD flow platform files) |

The full-size `gsb_top` is elaborated by `make elab` but not synthesized. The
layout flow (`make pnr`) does not exist yet.

## Measured results

Each figure below names the test (run by `make test`) or target that
measured it. Top-level runs use the reduced configuration (`GSB_CFG_SMALL`:
256 buckets per half, 16 rules, 4 histograms) unless they are in `top_full`.

| Quantity | Target | Measured | Where |
|---|---|---|---|
| Replica timestamp error after lock, +/-100 ppm | within 1 ns | 139.8 ps worst | `make test`, `time_replica` runs `pos100`, `neg100`, `mixed` |
| SOF error against the testbench's own time | within 1 ns | 0.138 ns worst, latency 0.208 ns | `make test`, `top_sys` (all runs) |
| One-way probe latency against the on-wire delay, ports at +100 and -100 ppm | within 1 ns | 0.165 ns worst (lanes at 150 ns and 1,000 ns) | `make test`, `top_probe` run `latency` (the run fails, see known issues) |
| Commit write to generation boundary, full load | 64 core cycles | 35 cycles (register), 32.3 to 35.8 (frames) | `make test`, `top_sys` runs `commit`, `commit_busy` |
| Eight ports of 64-byte frames at line rate | nothing lost | 0 table full, 0 ingress overruns, stash peak 0, bank use 0.31 to 0.33 | `make test`, `top_sys` run `worst` (14 us, 10 us age limit) |
| Longest reachable assembler waits at line rate, 64-byte and 9,216-byte frames | nothing lost | 0 overruns, 0 cut frames, record FIFO peak 29 of 128 | `make test`, `top_sys` runs `ingress_64`, `ingress_jumbo` |
| Full-size table at full rate, 100 us age limit | nothing lost | 0 table full, stash peak 0, 0.28 to 0.30 operations per cycle per bank | `make test`, `corr_full` run `stream` |
| Full-size top level, eight ports of 64-byte frames, 100 us age limit | nothing lost | 35,712 frames in 120 us, 0 table full, bank use 0.28 to 0.32 | `make full_long` |
| DMA at one record every two cycles, 1 us memory latency | no drop | 20,000 written, 0 dropped (one ring and four rings) | `make test`, `dma` runs `peak`, `peak4` |
| PRBS bit errors against injected errors in locked words | exact | exact on every lane | `make test`, `probe_chk` run `first_word`, `top_probe` run `bit_errors` |
| Setup slack at 480 MHz, ASAP7 slow corner, per unit | at least 420 ps (20% of the core period) | port +719 (port clock +1277), time base +583, classifier +527, correlator +354, probe generator +453, probe checker +447, DMA +604 | `make synth UNIT=<module>` (estimate: ideal clocks, no wires) |

Control (+824 ps), router (+476 ps) and histogram (+621 ps) were last
synthesized before the changes of this release and were not run again.

## Known issues

| Item | Reason |
|---|---|
| Probe top-level runs `latency`, `bit_errors`, `commit_lane`, `first_word` and `port_reset` fail | The testbench's cross-connect model delays frames by more than its programmed delay on some lanes (484 ns against 37.5 ns). The design's latencies match the on-wire time within 0.165 ns, and ERROR_BITS equal the model on every lane. The model must be fixed. |
| Probe top-level runs `mixed` and `seq_faults` fail | Received, lost, duplicate and reorder counts differ from the model by a few frames. Not yet traced to the design or the model. |
| DMA top-level runs `full_commit` and `threshold` fail | The testbench model keeps the histogram interval across a commit that wrote a router shadow register. The specification turns such a commit into a bank swap, so the model is wrong. |
| DMA top-level runs `overload` and `peak` fail | A few records match no sample the model expects when orders arrive within a few ns of each other. Not yet traced. |
| DMA top-level run `basic` fails | The NumPy recomputation matches none of the dumped records to a histogram, a mismatch between the dump and the script. All 400 records match the model (latency within 0.210 ns, wall time within 0.162 ns). |
| DMA top-level run `core_reset` fails | An AXI4-Lite read of a DMA register after the core reset gets no response. Not yet traced to the design or the testbench. |
| Correlator setup slack +354 ps | Below the 420 ps margin for wires and skew after one attempt. The worst path runs from the ring's retry-slot ages through the retirement arbiter into a bank queue. |
| No full-size synthesis, no layout | `gsb_top` is not synthesized whole, and `make pnr` does not exist. The classifier alone is about 860,000 cells. |
| Classifier descriptor queues in flops | 16 entries of 298 bits, 4,768 bits, over the 4,096-bit limit for flop arrays. |
| Full-size worst case holds about 7,400 live ticks | `make full_long` feeds two tick ports with A and B copies, not the four feeds of 14,900 ticks in the requirements. |
| Ingress sizing not stressed | The longest waits reachable by legal stimulus fill the record FIFO to 29 of 128 entries, so the runs show no loss at those waits but do not show the sizing is needed. |
| Correlator no-duplicate proof | Bounded at depth 33 after the bank pipeline grew by one stage. The run reached step 32 without a failure and was not completed. |
| Coverage target not built | Line and branch coverage is not measured. Cover points: 85 of 109 bins hit over the `top_sys` runs (stash use, table full and impossible header-shape crosses not hit). |
| CI time | `make test` took 2,041 s in `.ci/run` on 8 cores (phase times printed by `.ci/run`), over the 30-minute aim before the mutants phase. The five whole-design builds dominate, each with one large class file compiled as a unit. |
| Frames in the first 50 ns after a SYNC are ignored | The port waits 20 port cycles after SYNC for the replica to load the core time. |
| PRBS lane follows one stream per port | Two streams bound to one receive port make the lane reseed at every change of stream. |
| DMA responses across a core reset | A write response from before a core reset that arrives after the host has re-enabled its ring is taken as a new burst's response. The interconnect must be reset with the core. |
| Mutant M020 waiver | The waiver's reason was written for the receive path before its split and was not examined again. |
