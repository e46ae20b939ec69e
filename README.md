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

- Eight XGMII receive and transmit ports (64 data and 8 control bits at
  390.625 MHz), start in any byte lane, preamble, SFD and 64-bit parallel FCS
  checks, error flags and per-port counters.
- Frame records cross to the core through a clock-crossing FIFO and a
  128-entry RAM FIFO per port. Every wait of the frame assembler is bounded,
  and any loss is counted.
- SOF timestamps from a servo-locked time replica in each port clock, with
  320 ps resolution, lock flag and step epoch.
- Time base with unstepped time for every internal comparison, wall time for
  the host, rate and step changes at a programmed time, PPS in and out.
- Classifier for Ethernet with two VLAN tags, IPv4 with options, IPv6, UDP and
  TCP, 256 ternary rules and 16 key profiles hashed to a 64-bit key.
- Correlator with 32K entries in four banks of two-choice four-way buckets, a
  16-entry stash per bank, speculative insert confirmed by the FCS,
  first-match and all-match groups, duplicate-tick handling, expiry in every
  write-back and a sweeper.
- Probe generator with eight lanes, lengths of 64 to 9,216 bytes and a PRBS7,
  15, 23 or 31 payload. The port inserts the transmit timestamp and the FCS.
- Probe checker with per-stream loss, duplicate, reorder and late counts, one
  latency sample per good probe, and one PRBS lane per receive port with
  lock, relock and an exact bit-error count.
- Configuration changes in operation through shadow registers and one commit,
  with an 8-bit generation carried by every frame, tick, sample and record.
- Sample router with per-generation maps and thresholds, and bank swaps by
  timer, command or map-changing commit.
- 32 double-buffered histograms of 512 bins with 48-bit counts, log-linear or
  linear maps, same-bin forwarding, statistics and a quantile scanner.
- Record DMA with four host rings, 256-byte bursts on a 128-bit AXI4 master,
  up to 32 bursts outstanding, drop counters and interrupt moderation.
- AXI4-Lite slave with one interrupt, and a C register header in `sw/`.

The documents are the Grassbird-XLM Interface Specification (everything seen
at the ports and registers), the Top-Level Test Plan, the Design Review and
the Implementation Results, all in `doc/`.

## 2. Repository

The repository holds the folders below.

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, with `.f` file lists |
| `dv/` | unit and top-level testbenches, test inputs, mutant table, gate-level shells |
| `doc/` | specification, test plan, review table and implementation results |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models of the correlator protocol and bank pipeline |
| `syn/` | elaboration, synthesis, timing and layout scripts, SDC, lint waivers |
| `sw/` | C register header, checked against the register tables and the testbench register package by the unit test `reg_names` and against the design by the `top_sys` runs `regmap` and `regmap_a` to `regmap_l` |

## 3. Building and testing

The test command is `make test`. CI runs `.ci/run`, which installs what it
needs and runs `make lint`, `make elab`, `make formal` and `make test` side by
side, then `make coverage` and `make mutants`, and prints the wall-clock and
CPU seconds of each phase. Its steps take their job slots from one pool of
one slot per core. Run by hand, `make test` takes `JOBS` slots, one per core
unless given. The tests need Verilator and Python 3 with NumPy, and scapy is
needed only to regenerate the frame templates of `dv/tests/cases`. The
targets are listed below.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build, with the waivers of `syn/` |
| `make elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test, or those named in `TESTS` |
| `make coverage` | line, branch and cover-point coverage of the last `make test` against the 90% target |
| `make formal` | SymbiYosys proofs of `formal/` |
| `make mutants` | the one-line RTL faults of `dv/mutants/`, each against the test named for it |
| `make model` | Murphi models of the correlator (needs the `rumur` package), outside CI |
| `make seeds N=<count>` | further seeds of the top-level random run, outside CI |
| `make full_long` | full-size worst case over more than one 100 us age limit, outside CI |
| `make layout_test` | correlator unit test at the layout configuration, outside CI |
| `make synth UNIT=<module>` | Yosys and OpenSTA timing of one unit, or of the assembled `gsb_top` (needs `FLOW_HOME`) |
| `make netlist_test` | reset from X of the gate-level netlist in Icarus, and each unit netlist in the RTL top level (needs `FLOW_HOME`) |
| `make pnr UNIT=<module>` | layout of one unit, or of every unit and sub-module without `UNIT`, on the OpenROAD flow scripts (`FLOW_HOME`) |
| `make pnr_synth UNIT=<module>` | the flow's synthesis step alone, with the cells of every module |
| `make clean` | removes `build/` |

A test given as `<test>/<run>` runs that run alone, and a run that uses 300 s
of CPU time (`TEST_TIMEOUT`) fails. The whole design is past what the
OpenROAD flow handles on one machine, so `make pnr` lays it out unit by unit
from one flow configuration and SDC. Units past about 40,000 cells are laid
out at `GSB_CFG_LAYOUT`, and the port, correlator and classifier as their
sub-modules. The Implementation Results give the configurations and every
measured figure in full.

## 4. Measured results

The main results are listed below against the targets of the requirements.
Top-level runs use the reduced configuration unless they are in `top_full`.

| Quantity | Target | Measured | Make target |
|---|---|---|---|
| One-way probe latency through a fixed delay, ports at +100 and -100 ppm | within 1 ns after lock | 0.438 ns worst | `make test` (`top_probe`) |
| PRBS bit errors in locked words | exact | exact on every lane, relock after bursts | `make test` (`top_probe`, `probe_chk`) |
| Commit write to generation boundary under full load, no map change | 64 core cycles | 35 cycles (register), 36 with a DMA ring full | `make test` (`top_sys`, `top_dma`) |
| Map commit while the histogram scanner reads the frozen bank | 64 core cycles | missed: 1,620 cycles behind a waiting command swap and 1,891 under a half-scan interval timer, within the specification's bound of one scan plus 64 cycles of wait and 35 of commit (2,223 at the reduced size) | `make test` (`top_sys` runs `map_commit_queued`, `map_commit_interval`) |
| Eight ports of 64-byte frames at line rate, reduced size | nothing lost | 0 table full, 0 ingress overruns, bank use 0.31 to 0.33 | `make test` (`top_sys` run `worst`) |
| Full-size table at full rate, 100 us age limit | about 30% load, nothing lost | 0.28 to 0.30 operations per cycle per bank, 0 table full | `make test` (`corr_full` run `stream`) |
| Orders for one key at line rate, 64-byte frames on one, two and four ports | nothing lost | 2,000, 128 and 256 samples, 0 ingress overruns | `make test` (`top_sys` runs `one_key_rate`, `one_key_ports`, `one_key_four`) |
| Full-size table, orders for one key at line rate on four ports | nothing lost, intake waits within 20 cycles | 2,000 samples of 2,000 orders, longest intake wait 0 cycles | `make test` (`corr_full` run `one_key4`) |
| Ticks for one key at line rate, 64-byte frames on one port and then two, and on four ports | nothing lost | 2,128 and 2,000 ticks received, DUPLICATES 2,127 and 1,999, record FIFO peak 3 of 128, 0 ingress overruns, also at full size | `make test` (`top_sys` runs `one_tick_rate`, `one_tick_four`, `top_full` run `one_tick_rate`) |
| Bad ticks of one key at line rate beside orders of that key, 64-byte frames (two tick ports and one order port, one tick port and two order ports, one of each at eight offsets) | nothing lost | 0 ingress overruns, every tick retracted and every order unmatched, record FIFO peak 3 of 128, also at full size | `make test` (`top_sys` and `top_full` runs `bad_ticks_a`, `bad_ticks_b`, `bad_ticks_offsets`) |
| Ticks of one key at line rate into a full bucket pair and stash, with orders of that key | nothing lost | TABLE_FULL 160, DUPLICATES 11, 0 ingress overruns | `make test` (`top_sys` run `full_pair_ticks`) |
| Correlator alone, bad ticks, full bucket pairs and constrained-random rounds of one key at line rate with orders of that key | nothing lost, intake waits within 20 cycles | longest intake wait 0 cycles, every counter and sample as the model gives, also at full size | `make test` (`corr_table` runs `bad_ticks_a`, `bad_ticks_b`, `bad_ticks8`, `full_pair`, `full_pair2`, `line_random1`, `corr_full` runs `bad_ticks_a`, `bad_ticks_b`, `full_pair`, `line_random`) |
| Full-size table, ticks for one key at line rate on four ports | nothing lost, intake waits within 20 cycles | DUPLICATES 1,999 of 2,000 ticks, longest intake wait 0 cycles | `make test` (`corr_full` run `one_tick4`) |
| Full-size top level, eight ports at line rate, 100 us age limit | nothing lost | 35,712 frames, 0 table full, 0 ingress overruns (earlier RTL) | `make full_long` |
| DMA at one record every two cycles, 1 us memory latency | no drop | 0 dropped, 31 bursts outstanding at peak | `make test` (`dma`, `top_dma`) |
| Histograms recomputed from the DMA records with NumPy | exact | 0 differences | `make test` (`top_dma` run `basic`) |
| RTL lines and branches | 90% | 99.3% and 98.4% | `make coverage` |
| Test-plan cover points | every bin | 141 of 141, 2 late-sweep bins excluded | `make coverage` |
| One-line RTL faults | every one killed or waived | 65 of 65 killed in the last whole run, on the earlier bank; on the present bank the 13 rows of its new and rewritten logic run so far (M066, M069, M071 to M081) are killed by `corr_table` runs | `make mutants` |
| Commit atomicity, no lost increment, no duplicate entry | proved | 5 proofs pass, 2 of them bounded | `make formal` |
| Further seeds of the random run | every seed passes | 20 of 20 on an earlier RTL | `make seeds N=20` |
| Setup slack at 480 MHz and 390.625 MHz, slow corner, whole design | not negative | core +534 ps, ports +1,240 ps, crossings +1,003 ps (estimate, earlier RTL) | `make synth UNIT=gsb_top` |
| Layouts routed with 0 DRC and no negative slack | every unit | 18 pass on the present RTL (15 of them with the present SDC) and 1 on an earlier RTL, `gsb_dma` and `gsb_hist` miss hold, the correlator bank failed in detailed routing for memory (best figure +190.6 ps setup and +14.9 ps hold after global routing, with no overflow), the classifier rule registers not run | `make pnr` |
| Unit netlists in the RTL top level, reset from X | pass, control outputs known | 10 of 10 pass on an earlier RTL, all known | `make netlist_test` |

## 5. Known issues

The known issues are listed below, each with its reason.

| Item | Reason |
|---|---|
| DMA layout misses hold by 2.2 ps | It ran on an earlier write channel with the earlier SDC, whose hold repair had no margin, and no second attempt has been run. |
| Histogram engine layout misses hold at its RAMs | After global routing the clock leaf nets to the 84 RAM clock pins carry up to 405 ps of wire delay, probably because legalization moved the clock buffers off the macros. |
| Correlator bank layout fails | The bank (82,753 cells at the layout configuration, 16 RAM tiles) has not been laid out. On 64-word tiles in two columns facing its logic, global routing ends with no overflow at +190.6 ps of setup (WC) and +14.9 ps of hold (BC), but detailed routing outgrows the machine's 24 GB in its first pass, with two threads as with six. The tiles packed by the macro placer, and the earlier 256-word tiles, failed the same way or in global routing. A layout in parts has not been tried. |
| Classifier rule registers not laid out | `gsb_cls_regs` (48,818 cells, 6,623 pins) has not been laid out, for lack of machine time and memory. |
| Logic between sub-modules not laid out | The own logic of the port, correlator and classifier between their sub-modules (4.6%, 5.3% and 3.7% of their cells) is timed only by `make synth`. |
| Layout of an earlier RTL | The passing layout of `gsb_cls_exit` predates a small logic fix in the classifier (design review C40), which has not been laid out. |
| Map commits wait for the histogram scanner | A commit that changes a router or histogram map swaps banks, and is held while the quantile scanner reads the previous frozen bank, for up to one scan plus 64 core cycles (2,188 at the reduced size, 17,056 at full size), and, when it follows another map commit closely, also while the older generations of that swap drain. This misses the 64-cycle commit target of the requirements. Meeting it needs a bank that is always free for a map commit (a third bank of every histogram), which has not been built. |
| CI past the half-hour aim | On eight cores the `.ci/run` of the commit before the correlator unit builds moved to -O0 took 2,535 s in its test phase and 839 s in formal, and its mutant phase was stopped, because every correlator mutant rebuilt `corr_table` in about 30 min at -O1. At -O0 that build takes about two minutes and its runs up to 176 s of CPU. A whole `.ci/run` of the present commit has not been timed, and it takes longer on fewer cores. |
| Ingress sizing not stressed | The longest legal waits fill the record FIFO to 29 of 128 entries, so the runs do not show that the sizing is needed. |
| Correlator no-duplicate proof is bounded | `corr_no_duplicate` checks 21 cycles with one way a half, 22 with two ways and 16 with a two-entry queue. These hold a failed check and its first replayed issue but not the write-back of a replayed operation, nor with one way a masked pending slot. It assumes that generations follow SOF order, as they do unless a replica is set back. Sweeps are checked only in simulation. |
| Router commit proof is bounded | `commit_router` checks 16 cycles of a reduced router, and longer sequences are checked only in simulation. |
| Intake stalls at the layout configuration | The four-entry bank queue of `GSB_CFG_LAYOUT` stalls the correlator intake one cycle per sweep in a one-bank burst (`corr_layout` run `burst`, a listed known failure). |
| Frames in the first 54 ns after a SYNC are refused | The port refuses start characters in the port cycle in which it takes its SYNC and in the 20 after it, while the replica loads the core time. |
| PRBS lane follows one stream per port | Two streams bound to one receive port make the lane reseed at every change of stream. |
| Samples of one port leave out of SOF order | An order set aside in a retry slot gives its sample after later orders of its port, as the specification allows. |
| DMA responses across a core reset | A write response from before a core reset that arrives after the host has re-enabled its ring is taken as a new burst's response, so the interconnect must be reset with the core. |
| Port-domain overruns at a port reset not exercised | A port reset discards every count not yet added to the port's counters, which `port_reset` run `reset_carry` checks for gap errors, but a waiting ingress overrun needs a clock-crossing FIFO short of room, which only a fault causes. |
| Late apply in the replicas of a change armed close to its time | A change armed with its time past or too close applies in each replica only when its announcement arrives, and samples across the two epochs get the step flag. |
| Frame generation boundary checked inside the block | The generation boundary of each frame is checked on the descriptor channel, and at the ports only through the generations of the records. |
| Rings wait on each other after a backward coarse set | After a coarse set moves a port's times back, two correlator rings can wait on each other until the waited-for ticks go stale (about 8.2 us). The orders involved count as unmatched and their ticks as stale and table full (`corr_table` run `slots_full`). At the ports, `top_sys` run `backstep` checks ring waits across a backward set of every replica (core clock held 1.25 us), but cannot place the cycle, because a port takes only one frame while the core clock is held. |
| Correlator unit watchdog longer than the run limit | The cycle watchdog of `corr_table` and `corr_full` fires after 20,000,000 cycles, which those builds reach only after the 300 s CPU limit, so a hung run ends as a time-out. Only run `stash_commit` sets a shorter watchdog. |
| Failed bank check after a freed later copy | The bank's decision check fails only when a tick commit frees its later copy (a copy with a later SOF that committed first) while the tick it keeps is no candidate of a lookup, order commit or tick commit of the key issued within P - 2 cycles after it, or, at the reduced size, when the two ticks are stored under keys that alias in one half only. The operation and those behind it are then replayed, and a replayed operation waits behind each replayed tick commit on its buckets, so one failure can stop the bank for up to P + 1 + (P - 1)^2 cycles (44 at full size). `corr_table` runs `replay_deadline`, `replay_window`, `replay_pair` and `replay_alias` and `corr_full` run `replay_deadline` reach it 3 to 5 times each, `replay_pair` with a tick commit among the replayed operations, and every result is the serial one. |
| Retirement by SOF time after a taken mark | A waited-for tick whose mark a later tick of its port has taken (after a port reset, or 128 frames later while it still waits) is retired by SOF time instead of by its ring sequence number, so a coarse set of its replica that moves time back can reissue an order early, or release it late and lose its sample if the tick is reclaimed first. `corr_table` run `mark_taken` covers this with rising times, and runs `mark_ahead` and `mark_behind` with a backward set. In `mark_ahead` the order commit finds its tick PENDING 87 times in about 2.4 us, one bank cycle each, and in `mark_behind` the order counts as unmatched and its sample is lost. |
| DMA register edge rules bracketed at the ports | A register write lands at an unspecified edge of its AXI4-Lite span, so `top_dma` runs `clear_edge` and `enable_edge` bracket the CLEAR and ENABLE rules, and only the `dma` unit runs check the same-edge outcomes exactly. |
| Lock change bound set by verification | The Interface Specification (Probes) bounds a lock change at 64 core cycles after the deciding word on `xgmii_rxd`, plus an assembler wait, a figure set by verification. `top_probe` measured 22 to 53 cycles before the runs `lock_in_frame` and `lock_barriers` were added, and checks the bound inside commit barriers (`lock_commit`) and with three barriers pending (`lock_barriers`). |
| LOCK_RUN not written inside a frame at the ports | `top_probe` runs `lock_window` and `lock_in_frame` write LOCK_WINDOW and LOCK_THRESHOLD between frames and inside frames, but no top-level run writes LOCK_RUN while a frame arrives. |
| DMA data ahead of its address reaches three bursts | The write channel lets data lead its address by up to eight bursts, and the `dma` runs reach three. No run writes IRQ_COUNT below the present count or meets a moderation event with a write of 1 to its IRQ_STATUS bit. |
| Probe checker edge rules checked at the unit only | No top-level run places a LOCK_RUN, RESTART or CLEAR write at a chosen cycle against the verdicts, and the clear timing is given exactly for the stream counters only. |
