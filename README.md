# Lanin-HUB

Lanin-HUB is the SuperSpeed routing core of a USB 3.2 Gen 2x1 hub, written in SystemVerilog. It has one upstream
port and four (`lnh_hub_small`) or seven (`lnh_hub_large`) downstream ports, each running Gen 1x1 or Gen 2x1. The
core terminates the link layer of every port, with its own header replay and credit flow control, stores packets
in one SECDED-protected pool and forwards them. It runs link management and power management on every link and
multicasts ITPs with residence-time Correction. It ends at a symbol-kind interface to each port's PCS and LTSSM
and has an APB4 register block for the hub's embedded controller.

```
            upstream port 0                          downstream ports 1..N
   PCS  <->  +-----------------------+               +-----------------------+  <->  PCS
             | rx_deframer  rx_ack   |--+         +--| rx_ack  rx_deframer   |
             | tx_framer  tx_replay  |  |         |  | tx_replay  tx_framer  |
             | itp_patch  lmp  lpm   |  |         |  | lpm  lmp  itp_patch   |
             |           sched       |  v         v  |       sched           |
             +-----------^-----------+ +-----------+ +-----------^-----------+
                         |             |  router   |--> lnh_itp -+
                         |             +-----+-----+             |
                         |                   v                   |
                         +--------------> lnh_buf <--------------+
                                  pool, header store, readers
                                             ^
                                  APB --> lnh_hubctl (registers, mailbox, LMP queues, counters, irq)
```

## Features

- Four symbols per cycle per port at 450 MHz, SKP removal at any lane, framing recognized with three of four
  symbols.
- Header CRC-16 and CRC-5, DPP CRC-32, Gen 2 Length replica, link command copies with single-copy recovery.
- Per-link LGOOD_n, LBAD, LRTY replay, sequence numbers modulo 8 or 16, remote credits A to D per class, the
  advertisement on entry to U0, PENDING_HP_TIMER and CREDIT_HP_TIMER, escalation to Recovery.
- Fixed receive buffers per port and credit class, backed by a pool of 32-byte lines with (72,64) SECDED, and a
  bank arbiter whose wait is bounded and proved.
- Routing by Route String and Hub Depth, hub address match, deferral with DF and Hub Depth, cut-through DPP
  forwarding from a byte threshold per speed pair.
- Per-egress scheduling with Type 1 ahead of Type 2 and a bounded wait, round robin among sources.
- ITP multicast to every downstream port in U0 with configuration complete, with Correction increased by the
  residence time in a configured unit and kept on resends.
- Port Capability, Port Configuration and Port Configuration Response on every link, traffic gated until
  configuration completes, raw LMP capture and transmit for the controller.
- LGO_U1, LGO_U2, LGO_U3, LAU, LXU and LPMA on every link in both directions, PM_LC_TIMER and PM_ENTRY_TIMER, U1
  and U2 timeouts, Force_LinkPM_Accept, the entry gate, crossing requests, and the return of headers queued for a
  port that reaches U3.
- APB4 registers, per-port error and power counters, interrupts and a controller mailbox. The C register header
  is `sw/include/lnh_regs.h`.

The specification is `doc/interface.rst`. `doc/architecture.rst` describes the design, `doc/verification.rst`
the tests, `doc/protocol_model.rst` the Rumur models, `doc/formal.rst` the proofs, `doc/implementation.rst`
synthesis and layout, and `doc/design_review.rst` the review findings.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, and GNU make and gcc. Rumur (Debian package
`rumur`) is needed for `make model`, SymbiYosys for `make formal`, and the OpenROAD flow with the ASAP7 platform
in `$FLOW_HOME` for `make synth` and `make pnr`.

The test command is `make ci`, which runs `lint`, `test`, `elab` and `mutants`. `.ci/run` installs the host
packages and runs it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `lint/verilator.vlt`, each with its reason. |
| `make test` | Every unit and top-level test, ending with a `N passed, M failed` line. Tests listed in `dv/known_failing.txt` are reported as KNOWN-FAIL and do not fail the run. |
| `make elab` | Yosys reads each build and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make model` | The Rumur models of the link protocol, of the replay pipeline and of the power management handshake (not in CI). |
| `make formal` | The SymbiYosys proofs of `lnh_rx_ack`, `lnh_tx_replay` and the pool's bank arbiter (not in CI). |
| `make coverage` | Line and branch coverage of `rtl/` from the unit and top-level tests, with Verilator's coverage (not in CI). |
| `make test-long` | The goodput test at its full count of 20,000 transactions, and the timer test with CREDIT_HP_TIMER at `US_CYCLES` 450 (not in CI). |
| `make test-top_perf_large` | The latency and throughput test on the large build (not in CI). |
| `make synth` | Synthesis and timing of one build (`BUILD=small` or `large`) at both corners (not in CI). |
| `make synth-unit UNIT=name` | Synthesis and timing of one unit (not in CI). |
| `make pnr`, `make pnr-unit UNIT=name` | The OpenROAD flow to a routed design. The hubs are past 40,000 cells, so layout is run unit by unit (not in CI). |
| `make mutants` | The mutant table in `dv/mutants/mutants.tsv`, each deliberate fault applied to a copy of `rtl/` and run against its test. |
| `make test-NAME` | One test. |

## Measured results

Latency and throughput figures are from `make test-top_perf` on the small build at 450 MHz (cycles of `clk_i`),
with the partner and PCS models of `dv/top`. Forwarding latency is measured from the last symbol of a header in
to the first symbol of its start set out, with the hub idle and both links in U0.

| Figure | Measured | Target |
|---|---|---|
| TP forwarding latency, every speed pair | 23 to 24 cycles | 40 cycles |
| DPH forwarding latency, Gen 2 to Gen 2 | 48 to 50 cycles | 40 cycles |
| DPH forwarding latency, Gen 2 to Gen 1 | 41 to 42 cycles | 40 cycles |
| DPH forwarding latency, Gen 1 to Gen 1 | 75 cycles | 40 cycles |
| DPH forwarding latency, Gen 1 to Gen 2 | 962 to 965 cycles | 40 cycles |
| LGOOD_n latency, every port loaded | 345 cycles | 120 cycles |
| LGOOD_n latency, no packet in progress on the link | 17 cycles | 120 cycles |
| LBAD latency, every port loaded | 403 cycles | 120 cycles |
| LBAD latency, idle links | 11 cycles | 120 cycles |
| Bulk IN, 1,024-byte DPs, one Gen 2 port to the upstream port | 1.132 GB/s | 1.10 GB/s |
| Goodput at one corrupted symbol in 10^4 on every link, relative to the clean run, reduced count (`make test-top_goodput`) | 0.819 (600 transfers) | 0.80 |

`make test-long` (20,000 transactions) was last run on the design before ITP multicast, link management and
power management were added. It then gave a goodput ratio of 0.822, lost, duplicated or reordered no header and
caught every corrupted DPP by CRC-32 or DPPABORT. It has not been run on the current design.

Synthesis and timing before placement (`make synth`, ASAP7, WC corner, 2.22 ns clock, ideal clocks, no wire
parasitics), run on the design before ITP multicast, link management, power management and the new pool
arbiter were added, and not rerun since:

| Build | Cells | Registers | RAM macros | WC setup slack |
|---|---|---|---|---|
| `lnh_hub_small` | 240,835 | 40,650 | 18 | 942.6 ps |
| `lnh_hub_large` | 393,599 | 63,897 | 36 | 837.9 ps |

Each build is past 40,000 cells, so layout runs unit by unit (`make pnr-unit UNIT=name`). The units laid out so
far and their figures are listed in `doc/implementation.rst`.

## Known issues

Targets that are missed:

- DPH forwarding latency exceeds 40 cycles for every speed pair (small build). A cut-through DPH starts at a byte
  threshold per speed pair that covers a whole line, one bank wait at its bound and the SKP margin, so that no
  clean DPP underruns under any load (`doc/architecture.rst`, Cut-through forwarding). Two designs of the start
  were measured, and the figures above are the better one. The large build's latencies were not measured
  (`make test-top_perf_large`). Gen 1 to Gen 2 must wait for the whole DPP, which no design that keeps DPH and
  DPP contiguous can avoid.
- The acknowledgment latency with every port loaded misses 120 cycles, because link commands cannot interrupt a
  DP that is already leaving on the same link.

Faults and gaps:

- `top_u3_stranded` returns one queued header at U3 entry, because the upstream port's single Type 1 buffer lets
  only one of the held TPs wait in the hub. A return of several queued headers is covered by the scheduler's
  unit test (`sched_smoke`) only.
- `top_random_lpm` fails: the power mix reports that port 0 never left U0, and the run then ends at the cycle
  watchdog (small build, seed 7). Power transitions mixed with traffic and errors are therefore not shown to keep
  delivery exact, and `top_goodput` runs without power transitions.
- The Correction of an ITP copy is right only while its residence stays below 2^24 time units (37 ms at the reset
  value of `ITP_UNIT`), because the time counter wraps. Port 0 takes the stamp of a header three cycles before the
  deframer issues its record. `make test-itp_record_lag` checks that lag for random alignments, SKP patterns and
  gaps, but no assertion checks it inside the hub.
- Review cases T2 (a lost LGOOD_n for the upstream port's Port Configuration Response) and T6 (a lost
  advertisement with U1_TIMEOUT set) are covered by unit tests only, with no top-level case.
- A slow egress can hold both Type 2 buffers of the upstream port and so slow OUT traffic to the other ports to
  its own drain rate.
- The pool writer's line queue (four lines, five in the large build) is sized from the bank wait bound, which
  `make formal` proves, by an argument in `doc/units/buf.rst` that is not itself proved. The assertion
  `a_line_queue_room` checks it in every simulation.
- A reader's ahead request placed in the two cycles between the write of its line and the slot state showing it
  becomes a normal read with a bank wait of its own, which the cut-through start threshold does not cover.
- The cut-through start thresholds assume the PCS rate rules of `doc/interface.rst` (Rates). A PCS whose
  `tx_ready_i` runs above the link rate can make a cut-through DPP end with DPPABORT.
- `lnh_rx_ack` gates `ack_valid_o` and `crd_valid_o` with `u0_entry_i` instead of driving them straight from
  registers.
- `lnh_tx_replay` is proved only to a bounded depth (20 cycles, 16 for the speed-change job), and its local headers
  and Correction write-back are covered by simulation only, see `doc/formal.rst`.
- The Rumur model of the power management handshake (`make model-lnh_lpm`) checks "at most one of two crossing
  requests succeeds" always, but "exactly one" only without traffic or a lost command during the crossing, because
  the rules refuse both when a header arrives meanwhile.
- Only some units have been laid out (`make pnr-unit`), see `doc/implementation.rst`. The synthesized netlist has
  not been simulated, and the new units have not been synthesized.
- `make coverage` was last run before this release's units were added (98.4 % of lines and 99.1 % of branch
  arms then). The test plan defines no cover points yet, and the tests of the common blocks and the SVA
  testbenches are not run under coverage.
- Mutant M031 (`lnh_buf_slots`) survives its test and is listed in `dv/mutants/open.txt`: no test checks when
  the pool reader's early start begins.
- ECC errors are injected at the top level (`top_ecc`) only into the pool banks and the header store, and the
  double-bit cases only with the hub otherwise idle. The replay buffers of `lnh_tx_replay` get no injected error.
- `make ci` took 46 minutes in a clean-clone run of `.ci/run` (`make -j2` on an eight-core machine) against an aim
  of ten minutes. It was not timed on a two-core machine. Most of it is compiling the two top-level testbench
  binaries and the mutant copies, and `top_random_lpm`, which ends at its watchdog, adds several minutes.
