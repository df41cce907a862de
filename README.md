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
  advertisement on entry to U0, PENDING_HP_TIMER and CREDIT_HP_TIMER, escalation to Recovery. LRTY follows at
  most the packet in progress, because headers taken for sending but not begun are withdrawn and resent with DL.
- A new packet is held while the link's receiver checks a header (at most 48 cycles), so that the LGOOD_n or LBAD
  of a header arriving between packets goes first. A LUP or LDN that falls due while a stall holds another word
  is dropped, because that word restarts the idle interval.
- Fixed receive buffers per port and credit class, backed by a pool of 32-byte lines with (72,64) SECDED, and a
  bank arbiter whose wait is bounded and proved.
- Routing by Route String and Hub Depth, hub address match, deferral with DF and Hub Depth, cut-through DPP
  forwarding in which the egress reader takes the DPP from its writer's open line and falls back to the pool for
  any line it could not take.
- Per-egress scheduling with Type 1 ahead of Type 2 and a bounded wait, round robin among sources. A cut-through
  DPH is picked only once its DPP has begun.
- ITP multicast to every downstream port in U0 with configuration complete, with Correction increased by the
  residence time in a configured unit and kept on resends.
- Port Capability, Port Configuration and Port Configuration Response on every link, traffic gated until
  configuration completes, raw LMP capture and transmit for the controller.
- LGO_U1, LGO_U2, LGO_U3, LAU, LXU and LPMA on every link in both directions, PM_LC_TIMER and PM_ENTRY_TIMER, U1
  and U2 timeouts, the hub's own U1 and U2 enables on the upstream port, Force_LinkPM_Accept, the entry gate,
  crossing requests, and the return of headers queued for a port that reaches U3.
- PENDING_HP_TIMER, PM_LC_TIMER and PM_ENTRY_TIMER start when the header or command leaves on `tx_sym_o`, also
  behind a DP already leaving.
- APB4 registers, per-port error and power counters, interrupts and a controller mailbox. The C register header
  is `sw/include/lnh_regs.h`.

The specification is `doc/interface.rst`. `doc/architecture.rst` describes the design, `doc/verification.rst`
the tests, `doc/protocol_model.rst` the Rumur models, `doc/formal.rst` the proofs, `doc/implementation.rst`
synthesis and layout, and `doc/design_review.rst` the review findings.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, and GNU make and gcc. The testbench builds use ccache
when it is installed. Rumur (Debian package `rumur`) is needed for `make model`, SymbiYosys for `make formal`, and
the OpenROAD flow with the ASAP7 platform in `$FLOW_HOME` for `make synth` and `make pnr`.

The test command is `make ci`, which runs `lint`, `test`, `elab` and `mutants`. `.ci/run` installs the host
packages and runs it with one job per core. A clean-clone run of `.ci/run` restricted to two cores of an
eight-core machine (`taskset -c 0,1`, empty HOME, so `make -j2 ci`) took 34 minutes 46 seconds of wall time and
69 CPU minutes (65.8 user, 3.2 system), and passed with 84 tests passing, the two listed failures and every mutant
row as in the table. The other six cores ran layout and synthesis jobs at the time. The same run with all eight
cores (`make -j8 ci`, the layout job paused, one gate-level link and two short simulations beside it) took 10
minutes 6 seconds and 74 CPU minutes, with the same results.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `lint/verilator.vlt`, each with its reason. |
| `make test` | Every unit and top-level test, ending with a `N passed, M failed` line. Tests listed in `dv/known_failing.txt` are reported as KNOWN-FAIL and do not fail the run. |
| `make elab` | Yosys reads each build and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make model` | The Rumur models of the link protocol, of the replay pipeline and of the power management handshake (not in CI, see below). |
| `make formal` | The SymbiYosys proofs of `lnh_rx_ack`, `lnh_tx_replay` and the pool's bank arbiter, failing on any undecided or timed-out proof (not in CI, see below). |
| `make coverage` | Line, branch and functional coverage of `rtl/` from every unit and top-level test, with Verilator's coverage. It fails below 98 % of lines or 95 % of branch arms, or with a covergroup bin or cover statement neither hit nor excluded (not in CI). Last run passed: 98.9 % of lines, 99.3 % of branch arms, 410 of 410 bins (see known issues). |
| `make test-long` | The goodput test at its full count of 20,000 transactions, the timer test with CREDIT_HP_TIMER at `US_CYCLES` 450, `top_pm_timers` at `US_CYCLES` 450 without its PM_LC_TIMER cases, and the cut-through stress test with ten times its DPs on both builds (not in CI). |
| `make test-top_perf_small`, `make test-top_perf_large` | The latency and throughput test on one build (`make test-top_perf` runs both). |
| `make synth` | Synthesis and timing of one build (`BUILD=small` or `large`) at both corners (not in CI). |
| `make synth-unit UNIT=name` | Synthesis and timing of one unit (not in CI). |
| `make pnr`, `make pnr-unit UNIT=name` | The OpenROAD flow to a routed design. The hubs are past 40,000 cells, so layout is run unit by unit (not in CI). |
| `make gls` | Synthesis of `lnh_hub_small`, a check of the flip-flop models used by Verilator against the platform's, then the netlist from X in Icarus against the RTL, and top_smoke and top_errors on the netlist in Verilator (not in CI). |
| `make mutants` | The mutant table in `dv/mutants/mutants.tsv`, each deliberate fault run against its test. The rows of a test share one schemata build of a generated copy of `rtl/` and are chosen by a plusarg, and a row that does not fit the schemata runs on a copy of its own. Of its 125 rows 107 are killed, 10 are proved equivalent, 2 are waived and 6 are open known issues (`doc/verification.rst`, Mutants). |
| `make mutants-copies` | Every row of the mutant table on a copy of its own, the reference for `make mutants` (not in CI, because it takes about 85 CPU minutes). |
| `make test-NAME` | One test. |

`make formal` and `make model` stay out of `make ci` because on two cores they take longer than the five minutes
that CI can spare. On the present RTL, each run alone with `make -j2` on six cores of an eight-core machine at a
load average near 7, `make formal` passed in 371 s with every job proved unbounded and `make model` passed in
250 s, each model within its limit of 300 s of wall time. The Gen 2 message model carries two headers per
direction, because with three it did not finish within that limit on a loaded machine (`doc/protocol_model.rst`,
Limits). The limit is wall time, so a loaded machine can fail it.

## Measured results

Latency and throughput figures are from `make test-top_perf` and `make test-top_ack_latency` at 450 MHz (cycles of
`clk_i`), with the partner and PCS models of `dv/top`, and are the same on both builds unless two figures are
given (small, large). Forwarding latency is measured from the last symbol of a header in to the first symbol of
its start set out, with the hub idle and both links in U0.

| Figure | Measured | Target |
|---|---|---|
| TP forwarding latency, every speed pair | 23 to 26 cycles | 40 cycles |
| DPH forwarding latency, Gen 2 to Gen 2 | 31 to 32, 30 to 31 cycles | 40 cycles |
| DPH forwarding latency, Gen 2 to Gen 1 | 31 to 33, 31 cycles | 40 cycles |
| DPH forwarding latency, Gen 1 to Gen 1 | 39 cycles | 40 cycles |
| DPH forwarding latency, Gen 1 to Gen 2 | 962 to 965, 962 to 967 cycles | 40 cycles (missed) |
| LGOOD_n latency, every port loaded (`make test-top_ack_latency`) | 351, 390 cycles | 120 cycles (missed) |
| LGOOD_n latency, no packet in progress on the link (`make test-top_ack_latency`) | 13, 14 cycles | 120 cycles |
| LBAD latency, every port loaded (`make test-top_ack_latency`) | 60, 100 cycles | 120 cycles |
| LGOOD_n latency, link between packets at the header's last symbol, every port loaded (`make test-top_ack_idle`) | 14 cycles | 120 cycles |
| LBAD latency, link between packets at the header's last symbol, every port loaded (`make test-top_ack_idle`) | 11 cycles | 120 cycles |
| LBAD latency, idle links | 11 cycles | 120 cycles |
| Bulk IN, 1,024-byte DPs, one Gen 2 port to the upstream port | 1.109 GB/s | 1.10 GB/s |
| Goodput at one corrupted symbol in 10^4 on every link, relative to the clean run, reduced count (`make test-top_goodput`, small build) | 0.854 (600 transfers) | 0.80 |
| The same with power transitions on every link (`make test-top_goodput_lpm`, small build) | 0.435 (150 transfers) | none, 0.80 applies to links held in U0 |

The runs of `make test-long` give a goodput ratio of 0.802 over 20,000 transfers (1.580 GB/s on clean links,
1.268 GB/s at one corrupted symbol in 10^4, 0.810 on the design before the writer's window), with no header lost,
duplicated or reordered and every corrupted DPP caught by CRC-32 or DPPABORT. Its CREDIT_HP_TIMER run at
`US_CYCLES` 450, `top_pm_timers` at `US_CYCLES` 450 and the longer cut-through stress on both builds pass. Each
run was started by hand with the arguments of `make test-long`. The timer runs and the large build's
cut-through stress ran on the binary before the last fix of the pool writer, the small build's stress on both.

Synthesis and timing before placement (`make synth`, ASAP7, 2.22 ns clock, ideal clocks and reset, no wire
parasitics) were run on the present RTL of both builds (`make synth BUILD=small`, `make synth BUILD=large`). Each
hub keeps its units as modules, and `make synth` writes the cells and registers of every unit instance to
`lnh_units_synth.txt` in its reports folder. The per-unit tables in `doc/implementation.rst` (Results) are from an
earlier run of both builds, before the withdrawal of held headers on LBAD, the start hold for acknowledgments and
the pick of a cut-through DPH after its first beat. Registers include the RAM macros.

| Build | Cells | Registers | RAM macros | WC setup slack | BC setup slack |
|---|---|---|---|---|---|
| `lnh_hub_small` | 349,251 | 55,376 | 18 | 673.8 ps | 1,164.9 ps |
| `lnh_hub_large` | 605,790 | 90,879 | 36 | 484.7 ps | 1,156.9 ps |

Each build is past 40,000 cells, so layout runs unit by unit (`make pnr-unit UNIT=name`). `lnh_rx_deframer`,
`lnh_rx_ack`, `lnh_itp`, `lnh_tx_itp_patch`, `lnh_lmp`, `lnh_hubctl_lmp`, `lnh_router`, `lnh_buf_bank`,
`lnh_buf_writer` and `lnh_buf_reader` are routed with no DRC violation and positive setup and hold slack at both corners. `lnh_rx_deframer` and `lnh_rx_ack`
were routed before the start hold added a busy output to each, `lnh_buf_slots` and `lnh_sched` before the pick of
a cut-through DPH waited for the slot's `begun`, and `lnh_tx_replay` and `lnh_lpm` before their timers were moved
to the wire. Their figures, and the runs that stopped, are listed in `doc/implementation.rst`.

## Known issues

Targets that are missed:

- DPH forwarding latency from Gen 1 to Gen 2 misses 40 cycles (962 to 967), because the egress
  would drain the DPP faster than it arrives and the DPH waits for its whole DPP. Every other pair cuts through
  from the writer's window (`doc/architecture.rst`, Cut-through forwarding).
- The acknowledgment latency with every port loaded misses 120 cycles (351 cycles small, 390 large), because link
  commands cannot interrupt a DP that is already leaving on the same link (review case R9). `top_ack_latency`
  measures it and is listed in `dv/known_failing.txt`. With no packet in progress at the header's last symbol the
  worst LGOOD_n takes 13 and 14 cycles, because the framer starts no new packet while its receiver checks a
  header (review case A1, 399 cycles on the large build before). The specification leaves out two cases in which
  a packet can still go first: one the framer took before the header's first start symbol that waits behind a
  link command held by `tx_ready_i`, and one that goes once the hold of 48 cycles is used up. No test provokes
  either on purpose.

Faults and gaps:

- An early LDN, 4 cycles after the previous symbol from the hub, was seen once in a run of `top_cut_stress` at
  `IDLE_US` 10 and not again in 12 seeds on each build. Its mechanism, an expiry held across a word that
  `tx_ready_i` holds, shows at `IDLE_US` 1, whose interval the 600-cycle stalls outlast, and is fixed (review
  case A2). Whether the one run at `IDLE_US` 10 had the same cause was not confirmed, because its binary is gone.
  `top_cut_stress` and `top_cut_replay` run at the reset value of `IDLE_US` (10), `top_cut_idle` runs the stress
  at `IDLE_US` 1, and every top-level test checks both ends of the idle interval.
- The Gen 1 to Gen 1 figure of 39 cycles (35 to 39 over seeds 2 to 9) holds for the PCS pattern of `dv/top`
  (single SKP symbols). A DPH is picked only once its DPP's first beat is in, so every SKP symbol between the
  DPH's last symbol and data byte 11 delays its start set, and a word of SKP there would give about 43 cycles.
  The 16-symbol SKP margin of the Rates section, spent between the threshold byte and data byte 11, would make
  the start set leave about 42 cycles after the threshold byte, past the 40 cycles of the Forwarding section of
  `doc/interface.rst`. Both figures are estimates from the budget (`doc/architecture.rst`, Latency with the hub
  idle), and no test provokes either.
- A PCS outside the rate rules of `doc/interface.rst` (Rates), with more than the 16-symbol SKP margin inside a
  DPP or a `tx_ready_i` above the link rate, can make a cut-through DPP end with DPPABORT. `top_stream` ran with
  21 SKP symbols in a DPP before its PCS models were held to the margin, and 1 of 48 (small) and 8 of 84
  (large) Gen 1 to Gen 1 DPPs then ended with DPPABORT.
- In the full-buffer fallback of the cut-through reader a pool line arrives 3 cycles before the Gen 2 egress
  needs it in the small build (`doc/architecture.rst`, Fallback to the pool). That the fallback cases are covered
  rests on that budget, not on a proof.
- `top_u3_stranded` holds at most three headers for a port at U3 entry, one in each receive buffer of the
  upstream port (a TP and two DPHs). `top_u3_picked` provokes a header that is ready but not yet sent at U3 entry
  only behind a full replay window (seven unacknowledged ITP copies at Gen 1). Behind a DP that is still leaving,
  and with `tx_ready_i` held low, the hub takes the header for sending before the entry gate rises, so those
  rounds end with the header at the device, as the specification allows. Whether the scheduler had picked the
  returned header or only queued it cannot be seen at the ports.
- In `top_random_lpm` and `top_goodput_lpm` the partners refuse LGO_U1 and LGO_U2 while one of their transfers
  waits for a reply. Partners that accept whenever their link is idle, with U1_TIMEOUT at 1 to 3 µs, made the
  traffic drain too slowly for the test. A reply deferred to a device in U1 was sent again after the device's
  ERDY and found the link in U1 again, and every deferred header holds the upstream port's single Type 1 buffer
  until its copy has left after the wake. The hub follows the specification in this, but devices that accept U1
  this readily can get very little throughput through it. With that partner rule `top_random_lpm` defers no
  host reply on the small build at its registered seed (seeds 2 to 4 deferred one to four), so that path is
  exercised mainly by `top_goodput_lpm` and the large build.
- The upstream port's own LGO_U2 is shown only in a quiet window of `top_random_lpm` at `US_CYCLES` 45 with the
  ITP stream held, because an ITP every 2,250 cycles restarts its inactivity count. Each power test runs on one
  seed per build.
- The Correction of an ITP copy is right only while its residence stays below 2^24 time units (37 ms at the reset
  value of `ITP_UNIT`), because the time counter wraps.
- Review case T6 with U2_TIMEOUT (`top_lost_advertisement_u2`) is tested with the device's LGO_U2 only. The
  hub's own LGO_U2 cannot fall due with the advertisement missing, because the shortest U2 timeout (256 µs)
  is longer than PENDING_HP_TIMER.
- In `top_goodput` each ITP lengthens the loaded measurement window by about 90 to 100 cycles, far more than its
  time on the wire. The likely cause, not yet measured, is that the scheduler takes a local header only with
  nothing outstanding at its egress, so every ITP copy first drains the egress prefetch on each downstream port.
- A slow egress can hold both Type 2 buffers of the upstream port and so slow OUT traffic to the other ports to
  its own drain rate.
- The pool writer's line queue (four lines, five in the large build) is sized from the bank wait bound, which
  `make formal` proves, by an argument in `doc/units/buf.rst` that is not itself proved. The assertion
  `a_line_queue_room` checks it in every simulation.
- A pool read of a line that the writer stored just before the reader asked for it waits for a bank grant of its
  own. That the cut-through fallback covers these reads rests on the budget in `doc/architecture.rst` and an
  argument in `doc/units/buf.rst` (Reader and writer timing) that are not proved. The assertions
  `a_ahead_unwritten` and `a_read_written` check the request rule it relies on in every simulation.
- `lnh_rx_ack` gates `ack_valid_o` and `crd_valid_o` with `u0_entry_i` instead of driving them straight from
  registers. The entry to U0 is known only in its own cycle, so a registered valid would offer a command left from
  before the entry in that cycle, and the unit has no input that shows the link leaving U0.
- The formal jobs run at PORT 1 with the harnesses of `formal/`, and what they leave out is listed in
  `doc/formal.rst` (Not proved). The strengthening invariants of the `lnh_tx_replay` proof read the unit's
  internal signals, so a change to its state or pointers needs them revised.
- The Rumur model of the power management handshake (`make model-lnh_lpm`) checks "at most one of two crossing
  requests succeeds" always, but "exactly one" only without traffic or a lost command during the crossing, because
  the rules refuse both when a header arrives meanwhile.
- Only some units have been laid out (`make pnr-unit`), see `doc/implementation.rst`. `lnh_hubctl` and
  `lnh_buf_hstore` were still being laid out when these figures were
  recorded, and `lnh_tx_framer` and `lnh_port` have no layout. A unit run now
  times the minimum delay of its inputs from a register clock of the unit, because inside the hub they are launched
  by registers on the same clock tree. With every input timed from the clock port, `lnh_router`, `lnh_itp` and
  `lnh_lmp` stopped in clock tree synthesis, since hold repair of the flops fed straight from the inputs needed
  more buffers than the flow allows. `lnh_itp`, `lnh_lmp` and `lnh_router` then passed with the new rule. The
  inputs that come straight from a hub port are checked against the port's delay only in a hub run, which has not
  been made.
- The timing of `make synth` treats the synchronized reset of a hub as ideal. Because each unit is a module of
  its own, the reset leaves the synchronizer on one unbuffered net (8,409 loads in the small hub), which would
  otherwise give -44,970.6 ps of setup slack. Its buffer tree and the paths from it are timed only in a hub
  layout, which has not been made.
- The pool reader takes the error flags of a DPP from all four codewords of its last line, so a double error in
  the pool bytes past the end of a DPP marks a good DPP bad (`doc/verification.rst`, Gate-level simulation). In
  four-state simulation this made `make gls-xcheck` fail while the writer left those bytes X. The writer now
  starts every line from zeros, and `make gls-xcheck` passes on the netlist of the RTL before the withdrawal and the
  start hold.
- `make gls` ran on the netlist of `make synth BUILD=small` of the RTL before the withdrawal of held headers, the
  start hold and the pick after the first beat: `gls-cells`, `gls-xcheck` (from X in Icarus, every control output
  known after reset and matching the RTL), `gls-top_smoke` and `gls-top_errors` (the netlist under the top-level
  testbench in Verilator, from random initial values) pass. The Verilator build of the netlist took more than an
  hour on a loaded machine, most of it compiling C++ in a single job, and its link was repeated by hand after a
  second compile in the same folder had left the object archive incomplete, so the two tests were run from
  that binary by hand with the targets' arguments. It has not been run on the present RTL.
- `make coverage` passes with 98.9 % of lines and 99.3 % of branch arms of `rtl/` and all 410 functional bins
  that are not excluded hit, on the RTL before the withdrawal and the start hold (`doc/verification.rst`, Coverage). It has not been run on
  the present RTL. A run from nothing takes about two
  hours on six loaded cores, mostly in the two top-level builds, each of which compiles its C++ in one job. It is
  not in `make ci`.
- ECC errors are injected at the top level (`top_ecc`) only into the pool banks and the header store, and the
  double-bit cases only with the hub otherwise idle.
- The Tx header buffer of `lnh_tx_replay` (eight words of 148 bits per port) is built from flops and has no
  check bits, like the rest of the header path (`doc/interface.rst`, Errors). `make test-tx_replay_ecc` flips bits
  in it through the RAM model and applies the pool's rule, so it fails: a single flipped bit leaves in the header
  under a good CRC-16, and a flipped sequence number makes the partner refuse the header on every resend until the
  link goes down. The test is listed in `dv/known_failing.txt`.
- `make ci` is above its half-hour aim on two cores: 34 minutes 46 seconds (`.ci/run`, see Building and
  testing), within the hour that CI allows, and 10 minutes 6 seconds at eight jobs. Before the mutant schemata, a clean-clone `make ci` at eight jobs took
  29 minutes and 214 CPU minutes, of which the 113 mutant rows of the time took about 85 because each built its
  own testbench. `make mutants` now builds one schemata per test group (`doc/verification.rst`, Mutants), and
  `make mutants-copies` keeps the old way outside CI. `make coverage` is not part of `make ci`, because it builds
  its own instrumented testbenches and took about two hours on six loaded cores.
- Six mutant rows survive their tests and are listed with their reasons in `dv/mutants/open.txt` (M039, M059,
  M061, M079, M084 and M109). Three change a reset value that no port shows while it is valid, M039 moves the CRC-16
  update of a patched ITP into a cycle of slack, and M059 reads a lane that does not exist. M109, which no
  longer restarts the LUP and LDN interval when the framer takes an item, was killed by `link_loopback` until a
  due LUP or LDN was dropped on every word taken, which covers the same case. None of them is proved
  equivalent. Rows M107 and M108 (the entry gate and
  the configuration gating in `lnh_port`) are killed only by top-level tests, so they share a top-level testbench
  of their own, built from the schemata at `-O0`.
