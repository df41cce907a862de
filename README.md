# Lanin-HUB

Lanin-HUB is the SuperSpeed routing core of a USB 3.2 Gen 2x1 hub, written in SystemVerilog. It has one upstream
port and four (`lnh_hub_small`) or seven (`lnh_hub_large`) downstream ports, each running Gen 1x1 or Gen 2x1. The
core terminates the link layer of every port, with its own header replay and credit flow control, stores packets
in one SECDED-protected pool and forwards them. It ends at a symbol-kind interface to each port's PCS and LTSSM
and has an APB4 register block for the hub's embedded controller.

```
            upstream port 0                          downstream ports 1..N
   PCS  <->  +-----------------------+               +-----------------------+  <->  PCS
             | rx_deframer  rx_ack   |--+         +--| rx_ack  rx_deframer   |
             | tx_framer  tx_replay  |  |         |  | tx_replay  tx_framer  |
             |           sched       |  v         v  |       sched           |
             +-----------^-----------+ +-----------+ +-----------^-----------+
                         |             |  router   |             |
                         |             +-----+-----+             |
                         |                   v                   |
                         +--------------> lnh_buf <--------------+
                                  pool, header store, readers
                                             ^
                                  APB --> lnh_hubctl (registers, mailbox, counters, irq)
```

## Features

- Four symbols per cycle per port at 450 MHz, SKP removal at any lane, framing recognized with three of four
  symbols.
- Header CRC-16 and CRC-5, DPP CRC-32, Gen 2 Length replica, link command copies with single-copy recovery.
- Per-link LGOOD_n, LBAD, LRTY replay, sequence numbers modulo 8 or 16, remote credits A to D per class, the
  advertisement on entry to U0, PENDING_HP_TIMER and CREDIT_HP_TIMER, escalation to Recovery.
- Fixed receive buffers per port and credit class, backed by a pool of 32-byte lines with (72,64) SECDED.
- Routing by Route String and Hub Depth, hub address match, deferral with DF and Hub Depth, cut-through DPP
  forwarding.
- Per-egress scheduling with Type 1 ahead of Type 2 and a bounded wait, round robin among sources.
- APB4 registers, per-port error counters, interrupts and a controller mailbox. The C register header is
  `sw/include/lnh_regs.h`.

The specification is `doc/interface.rst`. `doc/architecture.rst` describes the design, `doc/verification.rst`
the tests, `doc/protocol_model.rst` the Rumur models, `doc/implementation.rst` synthesis and layout, and
`doc/design_review.rst` the review findings.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, and GNU make and gcc. Rumur (Debian package
`rumur`) is needed for `make model`, and the OpenROAD flow with the ASAP7 platform in `$FLOW_HOME` for
`make synth` and `make pnr`.

The test command is `make ci`, which runs `lint`, `test`, `elab` and `mutants`. `.ci/run` installs the host packages and runs it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `lint/verilator.vlt`, each with its reason. |
| `make test` | Every unit and top-level test, ending with a `N passed, M failed` line. Tests listed in `dv/known_failing.txt` are reported as KNOWN-FAIL and do not fail the run. |
| `make elab` | Yosys reads each build and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make model` | The Rumur models of the link protocol and of the replay pipeline (not in CI). |
| `make formal` | The SymbiYosys proofs of `lnh_rx_ack` and `lnh_tx_replay` (not in CI). |
| `make coverage` | Line and branch coverage of `rtl/` from the unit and top-level tests, with Verilator's coverage (not in CI). |
| `make test-long` | The goodput test at its full count of 20,000 transactions (not in CI). |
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
| DPH forwarding latency, Gen 2 to Gen 2 | 51 to 52 cycles | 40 cycles |
| DPH forwarding latency, Gen 2 to Gen 1 | 53 cycles | 40 cycles |
| DPH forwarding latency, Gen 1 to Gen 1 | 75 cycles | 40 cycles |
| DPH forwarding latency, Gen 1 to Gen 2 | 969 to 977 cycles | 40 cycles |
| LGOOD_n latency, every port loaded | 310 cycles | 120 cycles |
| LGOOD_n latency, no packet in progress on the link | 18 cycles | 120 cycles |
| LBAD latency, every port loaded | 404 cycles | 120 cycles |
| LBAD latency, idle links | 11 cycles | 120 cycles |
| Bulk IN, 1,024-byte DPs, one Gen 2 port to the upstream port | 1.132 GB/s | 1.10 GB/s |
| Goodput at one corrupted symbol in 10^4 on every link, relative to the clean run, 20,000 transactions (`make test-long`) | 0.822 | 0.80 |

The 20,000-transaction run of `make test-long` lost, duplicated or reordered no header and caught every
corrupted DPP by CRC-32 or DPPABORT. `make test` runs the same test with a reduced count (`top_goodput`).

Synthesis and timing before placement (`make synth`, ASAP7, WC corner, 2.22 ns clock, ideal clocks, no wire
parasitics):

| Build | Cells | Registers | RAM macros | WC setup slack |
|---|---|---|---|---|
| `lnh_hub_small` | 240,835 | 40,650 | 18 | 942.6 ps |
| `lnh_hub_large` | 393,599 | 63,897 | 36 | 837.9 ps |

Each build is past 40,000 cells, so layout runs unit by unit (`make pnr-unit UNIT=name`). The units laid out so
far and their figures are listed in `doc/implementation.rst`.

## Known issues

Targets that are missed:

- DPH forwarding latency exceeds 40 cycles for every speed pair. A cut-through DPH waits for `CUT_LINES` lines of
  its DPP and for the pool reader's first beat, so that its DPP can follow without a pause. Gen 1 to Gen 2 must
  wait for the whole DPP, which no design that keeps DPH and DPP contiguous can avoid.
- The acknowledgment latency with every port loaded is 310 cycles for LGOOD_n and 404 for LBAD against 120,
  because link commands cannot interrupt a DP that is already leaving on the same link.

Faults and gaps:

- LMP exchange, power management (LGO_Ux, LAU, LXU, LPMA and the timers) and ITP multicast with Correction are
  not built. A port counts as configured from its entry to U0, every LGO_Ux is answered with LXU, and received
  LMPs and ITPs are acknowledged and dropped. The required corner case of a downstream port entering U2 while a
  header is forwarded to it therefore has no test.
- A slow egress can hold both Type 2 buffers of the upstream port and so slow OUT traffic to the other ports to
  its own drain rate.
- The line queue of each pool writer has no backpressure toward its ingress, and its depth of three lines rests
  on the bank load. A Gen 2 ingress fills a line in about 12 cycles, while in the large build a line that waits the
  full bank-arbitration bound is served after 18. Every requester asks for about one line in 12 cycles at most,
  which limits how often the full wait can repeat, but no proof or test shows that the queue never overflows.
  The FIFO assertion stops a simulation in which it does.
- `lnh_rx_ack` gates `ack_valid_o` and `crd_valid_o` with `u0_entry_i` instead of driving them straight from
  registers.
- `lnh_tx_replay` is proved only to a bounded depth (20 cycles, 16 for the speed-change job), see `doc/formal.rst`.
- Only some units have been laid out (`make pnr-unit`), see `doc/implementation.rst`. The synthesized netlist has
  not been simulated.
- `make coverage` measures 98.4 % of lines and 99.1 % of branch arms, but the test plan defines no cover points
  yet, and the tests of the common blocks and the two SVA testbenches are not run under coverage.
- 25 of the 30 mutant rows are drawn. The other five belong to the units that are not built yet.
- No top-level test injects an ECC error. The unit test `buf_directed` covers ECC in the pool and the header store.
- `make ci` takes 30 to 40 minutes on two cores against an aim of ten minutes, most of it compiling the
  top-level testbench and the mutant copies.
