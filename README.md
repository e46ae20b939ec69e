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

## Known issues
