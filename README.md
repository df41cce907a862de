# Lanin-HUB

Lanin-HUB is the SuperSpeed routing core of a USB 3.2 hub, written in SystemVerilog. It has one upstream port,
which runs Gen 1x1, Gen 2x1 or Gen 2x2, and four (`lnh_hub_small`) or seven (`lnh_hub_large`) downstream ports,
each running Gen 1x1 or Gen 2x1. The core terminates the link layer of every port, with its own header replay and
credit flow control, stores packets in one SECDED-protected pool and forwards them. It runs link management and
power management on every link and multicasts ITPs with residence-time Correction. It ends at a symbol-kind
interface to each port's PCS and LTSSM, eight symbols a word on the upstream port and four on the others, and has
an APB4 register block for the hub's embedded controller.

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

This is release 1.0 of the block with Gen 2x2 on the upstream port added. Gen 2x2 is built, wired into both hubs
and tested at the top level. Both hubs are synthesized on the present RTL, `lnh_port` is laid out on it in both
configurations of both builds, and both hubs are placed whole, as Sign-off status states row by row. The
conditions the block does not yet meet are listed in Known issues. The
specification is `doc/interface.rst`.

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, link layer, power and link management, routing, ITP, errors, resets and registers |
| `doc/architecture.rst` | Units, buffers and credits, cut-through forwarding and its latency budget |
| `doc/units/*.rst` | One page per unit, with its unit tests |
| `doc/verification.rst` | Testbench, reference model, test plan, measured figures, coverage and mutants |
| `doc/formal.rst`, `doc/protocol_model.rst` | SymbiYosys proofs and Rumur models |
| `doc/implementation.rst` | Synthesis, constraints, layout and gate-level simulation |
| `doc/design_review.rst` | Review findings with their fixes and covering tests |

## Release 1.0 with Gen 2x2 on port 0

### Builds

| Top | File list | Downstream ports | Buffers | Pool |
|---|---|---|---|---|
| `lnh_hub_small` | `rtl/lnh_small.f` | 4 | 16 | 16 KiB in 2 banks, all used |
| `lnh_hub_large` | `rtl/lnh_large.f` | 7 | 27 | 32 KiB in 4 banks, 27 KiB used |

Each downstream port has one Type 1 and two Type 2 receive buffers. Port 0 has one Type 1 and two Type 2 buffers
in the small build and one Type 1 and four Type 2 buffers in the large build. The controller has one buffer for
the packets it sends (`doc/architecture.rst`, Buffers and credits). Both tops fix the configuration struct of
`lnh_hub`, and nothing else differs between them. The C register header is `sw/include/lnh_regs.h`.

### Features

- Eight symbols per cycle on port 0 and four on the downstream ports at 450 MHz, SKP removal at any lane,
  framing recognized with three of four symbols. Port 0 runs Gen 1x1, Gen 2x1 and Gen 2x2, takes its mode at each
  entry to U0, and is held down while its LTSSM reports the unsupported Gen 1x2.
- Header CRC-16 and CRC-5, DPP CRC-32, Gen 2 Length replica, link command copies with single-copy recovery.
- Per-link LGOOD_n, LBAD, LRTY replay, sequence numbers modulo 8 or 16, remote credits A to D per class, and A to
  G with seven per class on port 0 at Gen 2x2, with a Tx header buffer of sixteen entries there. No new header
  starts while the unacknowledged count equals the sequence window (15 at Gen 2, 7 at Gen 1). The
  advertisement on entry to U0, PENDING_HP_TIMER and CREDIT_HP_TIMER, escalation to Recovery. LRTY follows at
  most the packet in progress, because headers taken for sending but not begun are withdrawn and resent with DL.
- A new packet is held while the link's receiver checks a header (at most 48 cycles), so that the LGOOD_n or LBAD
  of a header arriving between packets goes first. A LUP or LDN that falls due while a stall holds another word
  is dropped, because that word restarts the idle interval.
- Fixed receive buffers per port and credit class, backed by a pool of 32-byte lines with (72,64) SECDED, and a
  bank schedule that gives port 0's writer and reader a line every four cycles (eight bytes a cycle) and the other
  requesters a line within seven cycles, with wait bounds proved. Only the codewords that hold bytes of a DPP are
  checked.
- SECDED on the Tx header buffer of every link and on the stored ITP Correction. A single-bit error is corrected,
  and an uncorrectable word stops the link's headers and takes the link down with RETRAIN, so that no changed
  header leaves.
- Routing by Route String and Hub Depth, hub address match, deferral with DF and Hub Depth, and cut-through DPP
  forwarding in which the egress reader takes the DPP from its writer's open line and falls back to the pool for
  any line it could not take. A cut-through DPH is picked only once its DPP has begun.
- Per-egress scheduling with Type 1 ahead of Type 2 and a bounded wait, round robin among sources.
- ITP multicast to every downstream port in U0 with configuration complete, with Correction increased by the
  residence time in a configured unit and kept on resends.
- Port Capability, Port Configuration and Port Configuration Response on every link, traffic gated until
  configuration completes, raw LMP capture and transmit for the controller.
- LGO_U1, LGO_U2, LGO_U3, LAU, LXU and LPMA on every link in both directions, PM_LC_TIMER and PM_ENTRY_TIMER
  (8 and 16 µs on port 0 at Gen 2x2, 4 and 8 µs otherwise), U1 and U2 timeouts, the hub's own U1 and U2 enables on
  the upstream port, Force_LinkPM_Accept, the entry gate, crossing requests, and the return of headers queued for
  a port that reaches U3. PENDING_HP_TIMER, PM_LC_TIMER and PM_ENTRY_TIMER start when the header or command leaves
  on `tx_sym_o`.
- APB4 registers, per-port error and power counters, interrupts and a controller mailbox.

### Not in this release

- Parts of the requirements left to a later release: the port LTSSM and PCS behind PIPE, hardware link-delay measurement through PTM, and per-port bit-error-rate estimation that retunes
  links during operation. The PCS and LTSSM exist only as testbench models in `dv/top`.
- Decoding of LMP payloads and of the hub's own endpoint-0 traffic. Both reach the controller as raw
  doublewords, because the reference digest does not lay their fields out.
- Check bits on the Rx header buffers, the pipeline registers and the control state (pointers, descriptors,
  classes and flags), so an upset there is not detected. SECDED covers the pool, the header store and the Tx
  header buffers (`doc/interface.rst`, Errors).
- U1_MIN_RESIDENCY_TIMER, which is left to the LTSSM (review case V8).
- Firmware for the embedded controller.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with read_slang, Icarus Verilog 13, GNU make, gcc and python3. The
testbench builds use ccache when it is installed. Rumur (Debian package `rumur`) is needed for `make model`,
SymbiYosys with yosys-abc, yosys-smtbmc, yices and bitwuzla for `make formal` and `make ci`, SymbiYosys and eqy for
the mutant proofs of `dv/mutants/equivalent.txt`, and the OpenROAD flow with the ASAP7 platform in `$FLOW_HOME` for
`make synth`, `make pnr` and `make gls`.

The test command is `make ci`, which runs `lint`, `test`, `elab`, the jobs of `make formal` and `mutants` in one
job pool, then merges the coverage data of the test runs as `make coverage` does, and fails on any failure of
them. The testbenches of `make test` are built with coverage, so the coverage step reuses their runs. `.ci/run`
installs the host packages, checks that Verilator, verilator_coverage, slang, Yosys, Icarus, sby and the programs
of the engines named in `formal/*.sby` are on PATH, and runs `make -j"$(nproc)" ci`, one job per core.

A clean-clone run of `.ci/run` of release 1.0, restricted to cores 0 and 1 of an eight-core machine
(`taskset -c 0,1`, empty HOME, so `make -j2 ci`), took 4,595 s (76 minutes 35 seconds) of wall time and
143 CPU minutes (8,409 s user, 187 s system) while the other six cores ran layout, synthesis, gate-level and long
test jobs at a load average near 15, and passed with the results of Sign-off status. It was timed with GNU time
around the whole of `.ci/run`, `apt-get` included (`doc/verification.rst`, Run time of make ci). An earlier tree
with three fewer tests, two fewer formal jobs and the older build rule of the top-level testbench took 52 minutes
41 seconds and 105 CPU minutes in the same way, with less load on the other cores. How much of the difference
comes from the load was not measured. On the present RTL, with 197 tests, 28 formal jobs and 161 mutant rows, a
clean-clone `.ci/run` on all eight cores of an otherwise idle machine (`make -j8 ci`) took 21 minutes
10 seconds and 160 CPU minutes (9,211 s user, 364 s system) and passed. The same tree but for two testbench
changes took 39 minutes 25 seconds and 176 CPU minutes on five cores (`taskset -c 3-7`) beside the large hub's
placement and the gate-level build. The tree before it, with 194 tests and the
full-length runs of `top_recovery_edges`, took 52 minutes 6 seconds and 336 CPU minutes on all eight cores of an
otherwise idle machine (`make -j8 ci`). How much of the difference in CPU time comes from the shorter runs and
how much from eight jobs sharing the machine was not measured. Neither was timed on two cores.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `lint/verilator.vlt`, each with its reason. |
| `make elab` | Yosys reads each build and fails on any latch, combinational loop, undriven or multiply driven net. |
| `make test` | Every unit and top-level test, ending with a `N passed, M failed` line. Tests listed in `dv/known_failing.txt` are reported as KNOWN-FAIL and do not fail the run. |
| `make test-NAME` | One test. `make test-top_perf_small` and `make test-top_perf_large` run the latency and throughput test on one build. |
| `make test-long` | The goodput test at 20,000 transactions, the timer test with CREDIT_HP_TIMER at `US_CYCLES` 450, `top_pm_timers` at `US_CYCLES` 450 without its PM_LC_TIMER cases, the cut-through stress test with 100 DPs a stream and phase, at `IDLE_US` 1 with ten, `top_random` at 250 transfers a round and `top_recovery_edges`, `top_recovery_edges_1x1` and `top_recovery_edges_2x2` with all three cuts of every header kind, direction and offset (126 rounds a port, 42 in `make test`) on both builds, and with port 0 at Gen 2x2 the goodput test at 20,000 transactions, PM_LC_TIMER and PM_ENTRY_TIMER at full length and `top_x2_cut_stress` and `top_x2_cut_idle` at ten DPs a stream and phase (`test-long-x2-perf`, `test-long-x2`). |
| `make mutants` | Every row of `dv/mutants/mutants.tsv`, a table of deliberate one-line test faults, run against its test on one schemata build per test group (`doc/verification.rst`, Mutants). |
| `make mutants-copies` | Every row on a copy of `rtl/` of its own, the reference for `make mutants`. |
| `make mutant-proofs` | Every proof of `dv/mutants/equivalent.txt` again on a fresh copy of its row, with the neighbour jobs of M059 and M138, and the unit proof of the waived row M084, one PASS or FAIL line per row. An undecided or timed-out proof, a row without a proof file and a proof file without a row all fail it. It passed in 44 minutes at `-j2` on two shared cores on the table before rows M129 to M164 were drawn, and has not been run as a whole on the present table (`doc/verification.rst`, Survivors). |
| `make coverage` | `make test` and then the merge of line, branch and functional coverage of `rtl/` from its runs, the step that also ends `make ci`. It fails below 98 % of lines or 95 % of branch arms, or with a covergroup bin or cover statement neither hit nor excluded. |
| `make formal` | The SymbiYosys proofs of `lnh_rx_ack` and `lnh_tx_replay` (with x2 jobs at seven credits per class and the sequence window), the pool's bank arbiter, the pool's slot state (`lnh_buf_slots`) and the pool writer's line queue (`buf_writer_*`, bounded to depth 30), failing on any undecided or timed-out proof. Its jobs also run in `make ci`, except the two full proofs of `lnh_tx_replay` with the sixteen entries of port 0 (`tx_replay_x2_sixteen`, `tx_replay_switch_sixteen`), which also run alone with `make formal-tx_replay_sixteen`. `make formal-buf_slots_large` proves the slot state at the large build, `make formal-buf_writer` runs the line queue jobs alone, and `make formal-tx_replay_ecc_single` proves the single-error read job of `lnh_tx_replay`, which can take longer than a job of `make ci` may. |
| `make model` | The Rumur models of the link protocol (with the sequence window runs of Gen 1 and Gen 2x2), the replay pipeline and the power management handshake, seven runs, each limited to 300 s of wall time. |
| `make synth [BUILD=small\|large]`, `make synth-unit UNIT=name [BUILD=small\|large]` | Synthesis and timing of a hub or a unit at both corners. A unit is built in the configuration of `BUILD` (small by default, `doc/implementation.rst`, Unit configurations). `UNIT=lnh_port` takes `PORT_CONFIG=upstream` (the default) or `downstream`. |
| `make place [BUILD=small\|large]` | A hub through detailed placement, timed at both corners with wires estimated from the placement and an ideal clock, with the worst paths between units listed (`doc/implementation.rst`, Hub placement). |
| `make pnr [BUILD=small\|large]`, `make pnr-unit UNIT=name [BUILD=small\|large]` | The OpenROAD flow to a routed design, for a hub or a unit, with `BUILD` and `PORT_CONFIG` as for `synth-unit`. |
| `make unit-paths [BUILD=small\|large]` | The outputs of every unit kept as a module in a hub that depend on an input of the unit in the same cycle, found in the RTL by Yosys. |
| `make gls` | Synthesis of `lnh_hub_small`, a check of Verilator's flip-flop models against the platform's, the netlist from X in Icarus against the RTL, and top_smoke and top_errors on the netlist in Verilator. |

Only `make ci` and its parts run in CI. Every other target in the table runs by hand.

## Results

Latencies are in cycles of `clk_i` at 450 MHz, measured with the partner and PCS models of `dv/top`. Two figures
are for the small and the large build, and one figure holds for both. Forwarding latency runs from the
last symbol of a header in to the first symbol of its start set out, with the hub idle and both links in U0.
Acknowledgment latency is counted to the cycle in which the partner model holds the whole LGOOD_n or LBAD, which
is later than the first symbol on `tx_sym_o` that the specification counts, so those figures are upper bounds.
A bound is derived from the mechanism in `doc/architecture.rst` (Latency with the hub idle, Acknowledgment
latency) under the conditions named there, and is given as the specification counts. The measured figures beside
it are samples.
Each target is the requirements' figure. The RTL column names the RTL a figure was measured on, 1.0 for release
1.0 before Gen 2x2 was added (see Sign-off status), and the details are in `doc/verification.rst` (Metrics, Results).

| Target | Measured | Make target | RTL | Result |
|---|---|---|---|---|
| Forwarding latency at most 40 cycles, TP, every speed pair | 23 to 25 | `make test-top_perf` | present | met |
| The same, DPH between port 0 at Gen 2x1 and a Gen 2 port | bound 34 both ways, samples 33 from port 0 and 31 to it | `make test-top_perf` | present | met |
| The same, DPH from port 0 at Gen 2x1 to a Gen 1 port | bound 36, samples 34, 35 | `make test-top_perf` | present | met |
| The same, DPH from a Gen 2 port to port 0 at Gen 1x1 | bound 39, samples 31 | `make test-top_perf` | present | met |
| The same, DPH from port 0 at Gen 1x1 to a Gen 1 port | bound 42, and 49 for a header that ends in lanes 4 to 7 of port 0's word, samples 39 | `make test-top_perf` | present | **missed** by the bound, not shown by a test |
| The same, DPH from a Gen 1 port to port 0 at Gen 1x1, `tx_ready_i` at the Gen 1x1 word rate, no SKP | bound 46, samples 38 to 43 over 300 DPHs | `make test-top_forward_gen1`, `make test-long` | present | **missed** |
| The same, DPH from Gen 1 to Gen 2 | 962 to 965, 962 | `make test-top_perf` | present | **missed** |
| LGOOD_n or LBAD within 120 cycles of the header's last symbol, every link loaded with 1,024-byte DPs, worst LGOOD_n on Gen 2 links | bound 408 on port 0 at Gen 2x1 and 404 on a Gen 2 port, samples 395, 390 | `make test-long` (`top_ack_loaded`, `top_ack_loaded_gen1`) | present | **missed** |
| The same, worst LGOOD_n on Gen 1 links | bound 971 on port 0 at Gen 1x1 and 964 on a Gen 1 port, samples 957, 956 | `make test-long` | present | **missed** |
| The same, worst LBAD on Gen 2 links | bound as for LGOOD_n, samples 392, 391 | `make test-long` | present | **missed** |
| The same, worst LBAD on Gen 1 links | bound as for LGOOD_n, samples 950, 936 | `make test-top_ack_loaded_gen1` (small), `make test-long` (large) | present | **missed** |
| The same, worst LGOOD_n with no packet in progress on that link | 13, 14 | `make test-top_ack_latency` | present | met |
| The same, worst LGOOD_n and LBAD for a header that arrives while its link is between packets | 14 (LGOOD_n), 11 (LBAD) | `make test-top_ack_idle` | present | met |
| LGOOD_n or LBAD within 120 cycles, LBAD on idle links | 11 | `make test-top_perf` | present | met |
| LGOOD_n and LBAD within 1.5 µs at Gen 2 (675 cycles), every link loaded | bound 408, samples 395, 390 (LGOOD_n), 392, 391 (LBAD) | `make test-long` | present | met |
| LGOOD_n and LBAD within 3.0 µs at Gen 1 (1,350 cycles), every link loaded | bound 971, samples 957, 956 (LGOOD_n), 950, 936 (LBAD) | `make test-top_ack_loaded_gen1`, `make test-long` | present | met |
| Bulk IN of 1,024-byte DPs from one Gen 2 port to the upstream port, at least 1.10 GB/s | 1.132 GB/s | `make test-top_perf` | present | met |
| Goodput at one corrupted symbol in 10^4 on every link, at least 0.80 of the clean run, 20,000 transactions | 0.818 (1.578 GB/s clean, 1.291 GB/s with errors, 3,676 DPPs caught) | `make test-long` | 1.0 | met; on the present RTL the run was stopped before its end |
| The same at the reduced count of `make test`, small build | 0.873 over 600 transfers | `make test-top_goodput` | present | met |
| No header lost, duplicated or reordered, and every corrupted DPP caught by CRC-32 or DPPABORT, in the same runs | none lost, duplicated or reordered, every corrupted DPP caught | `make test-long`, `make test-top_goodput` | as above | met |
| PENDING_HP_TIMER of 10 µs, 0 to +50 % | 4,803 cycles at `US_CYCLES` 450 (4,500 to 4,970 allowed) | `make test-long` | present | met |
| CREDIT_HP_TIMER of 5,000 µs at full length, 0 to +50 % | 2,250,290 cycles at `US_CYCLES` 450 (2,250,000 to 2,250,490 allowed) | `make test-long` | present | met |
| PM_ENTRY_TIMER at full length, 0 to +50 % | 3,745 (Gen 1) and 3,832 (Gen 2) cycles from the wire at `US_CYCLES` 450 (3,601 to 5,400 allowed) | `make test-long` | present | met |
| PM_LC_TIMER at full length, 0 to +50 % | inside its window, no figure recorded | `make test-top_lpm` | 1.0 | met |
| `make ci` within half an hour on two cores | 76 minutes 35 seconds, 143 CPU minutes, with the other six cores loaded | `.ci/run` (`taskset -c 0,1`) | 1.0 | **missed** |
| The same on the present RTL | not run on two cores; 52 minutes 6 seconds and 336 CPU minutes on eight cores | `.ci/run` (all eight cores) | present | **missed** (336 CPU minutes exceed an hour on two cores) |

The figures of the table above marked 1.0 were measured on the RTL of release 1.0, before Gen 2x2 was added.
Their tests run again in `make test` on the present RTL and check the same targets. The figures below are with
port 0 at Gen 2x2, on the present RTL, from the tests named, on both builds unless one figure is given for each.

| Target at Gen 2x2 on port 0 | Measured | Make target | Result |
|---|---|---|---|
| Forwarding latency at most 40 cycles, TP from port 0 and to port 0 | 23 both ways (Gen 2x1), 25 and 24 (Gen 1x1) | `make test-top_x2_perf_forward` | met |
| The same, DPH from port 0 to a Gen 2x1 and a Gen 1x1 port | bound 30 and 32, samples 29, 32 | `make test-top_x2_perf_forward` | met |
| The same, DPH from a Gen 2x1 and a Gen 1x1 port into port 0 | 414, 962 | `make test-top_x2_perf_forward` | **missed**, the DPH waits for its DPP (as review case R11) |
| LGOOD_n or LBAD within 120 cycles with no packet in progress on the reverse link | 10 | `make test-top_x2_targets` | met |
| The same, every port loaded (review case R9) | bound 207 on port 0 and 404 on a Gen 2x1 port, samples 197, 195 | `make test-top_x2_targets` | reported, the listed miss of R9 |
| Bulk IN of 1,024-byte DPs from two Gen 2x1 ports at once, at least 2.20 GB/s | 2.259 GB/s | `make test-top_x2_perf_bulk_in2` | met |
| The same from one Gen 2x1 port, at least 1.10 GB/s | 1.123 GB/s | `make test-top_x2_perf_bulk_in1` | met |
| OUT from port 0 to two Gen 2x1 ports at once, limited by port 0's Type 2 buffers (2 small, 4 large) | 2.167, 2.250 GB/s | `make test-top_x2_perf_out2` | reported |
| At most two idle cycles between DPs at port 0's egress (review case G4), next DP whole at least 20 cycles before the previous DPP ends | samples only, no bound derived, at most 1 on each build (1 and 2 of 199 gaps with one idle cycle), and at most 1 on the small build with `+seed=1` to `+seed=6` | `make test-top_x2_perf_dp_gap` | met in these runs |
| Bulk IN in the same run, no SKP, host buffers freed at once, at least 2.20 GB/s | 2.289, 2.276 GB/s | `make test-top_x2_perf_dp_gap` | met |
| Goodput at one corrupted symbol in 10^4 on every link, at least 0.80 of the clean run | 0.862, 0.845 over 600 transfers; 0.828 over 20,000 on the small build (2.347 GB/s clean, 1.944 GB/s with errors, 3,700 DPPs caught) | `make test-top_x2_perf_goodput`, `make test-long` | met; the 20,000-transfer run on the large build was stopped before its end |
| PM_LC_TIMER of 8 µs and PM_ENTRY_TIMER of 16 µs at full length, 0 to +50 % | 4,041 cycles (3,601 to 4,054 allowed) and 7,425 cycles (7,201 to 10,800 allowed) at `US_CYCLES` 450 | `make test-long` (`test-long-x2`) | met |

With power transitions on every link (`make test-top_goodput_lpm`, 150 transfers) the goodput ratio is 0.413 on
the small build and 0.410 on the large build. The requirements set no target for it, because the
0.80 applies to links held in U0.

## Sign-off status

The RTL column names the RTL of each run: 1.0 for release 1.0 before Gen 2x2 was added, present for the RTL of
this tree. The models read no RTL.

| Check | Make target | Result | Where it was run | RTL |
|---|---|---|---|---|
| Lint | `make lint` | pass, both builds | `.ci/run` on a clean clone on eight cores | present |
| Elaboration | `make elab` | pass, both builds | `.ci/run` on a clean clone on eight cores | present |
| Tests | `make test` | pass, 192 tests, and the 5 tests listed in `dv/known_failing.txt` reported as KNOWN-FAIL | `.ci/run` on a clean clone on eight cores | present |
| Long tests | `make test-long` | not finished as a whole. `make -j2 test-long` passed `test-long-x2` and the small build of `test-long-x2-perf` (0.828) and was stopped in its large build. Of the recipe's runs, made by hand from its binaries, top_timers_long, top_pm_timers_long and both top_cut_stress long runs pass, the four top_ack_loaded and top_ack_loaded_gen1 long runs and both top_forward_gen1 long runs fail as the listed misses of Known issues, and top_goodput_long was stopped before its end (`doc/verification.rst`, Results). The full-length runs of `top_recovery_edges`, `top_recovery_edges_1x1` and `top_recovery_edges_2x2`, added to the recipe since, passed by hand on both builds on the tree before the present changes to the deframer and the pool | `make -j2 test-long` and hand runs on a shared machine at a load average of 13 to 38 | present |
| Mutants | `make mutants` | pass, 161 rows: 139 killed, 21 proved equivalent, 1 waived | `.ci/run` on a clean clone on eight cores | present |
| Coverage | `make coverage`, the coverage step of `make ci` | pass, 99.1 % of lines, 99.2 % of branch arms, 471 of 471 bins and cover statements not excluded (the requirements ask for 90 % of lines and branches) | `.ci/run` on a clean clone on eight cores | present |
| Formal | `make formal`, its jobs in `make ci` | pass, 28 jobs: 21 proved unbounded, the six line queue jobs bounded to depth 30 and their cover job within depth 30 | `.ci/run` on a clean clone on eight cores | present |
| Models | `make model` | pass, 7 runs, 365 s in all, each within 300 s | `make model` on a shared machine at a load average of 12 to 16 | none (the models do not read the RTL) |
| Synthesis, small build | `make synth BUILD=small` | pass, 426,101 cells, 61,250 registers and 18 RAM macros, setup slack 312.2 ps (WC) and 1,163.3 ps (BC) | four cores of a shared machine, 18 minutes | present |
| Synthesis, large build | `make synth BUILD=large` | pass, 734,552 cells, 100,507 registers and 36 RAM macros, setup slack 312.9 ps (WC) and 1,145.3 ps (BC) | four cores of a shared machine, 32 minutes | present |
| Unit layout, small build | `make pnr-unit UNIT=name` | 17 units and `lnh_port` in both configurations routed with no DRC violation and positive setup and hold slack at both corners | shared machine, unit by unit | present for `lnh_port` in both configurations (with the eight-lane deframer and every link unit and the scheduler inside), `lnh_buf_reader`, `lnh_buf_writer`, `lnh_buf_bank`, `lnh_lpm` and `lnh_hubctl`, 1.0 for the separate runs of `lnh_tx_replay` and `lnh_tx_framer`, earlier RTL for the separate runs of `lnh_rx_deframer` (four lanes), `lnh_rx_ack` and `lnh_sched`, earlier RTL with the present sources for the rest (`doc/implementation.rst`, Layout) |
| Unit layout, large build | `make pnr-unit UNIT=name BUILD=large` | `lnh_itp`, `lnh_router`, `lnh_sched`, `lnh_rx_ack`, `lnh_buf_slots`, `lnh_buf_hstore`, `lnh_buf_writer`, `lnh_buf_reader`, `lnh_buf_bank`, `lnh_hubctl`, `lnh_hubctl_lmp` and `lnh_port` in both configurations routed with no DRC violation and positive setup and hold slack at both corners | shared machine, 10 to 144 minutes each | present, but earlier RTL for the separate runs of `lnh_sched` and `lnh_rx_ack`, which are laid out on the present RTL inside `lnh_port` |
| Hub placement, small build | `make place` | fail, setup slack -206.0 ps (WC, from the hub port `up_link_i` into port 0's framer), -204.4 ps between registers (the synchronized reset into a pool reader) and recovery -174.0 ps (WC, the reset net), setup 613.9 ps (BC), 452,771 cells (`doc/implementation.rst`, Hub placement) | shared machine, 63 minutes after synthesis | present |
| Hub placement, large build | `make place BUILD=large` | fail, setup slack -1,193.8 ps (WC, port 0's pool writer through a bank arbiter into port 0's reader), recovery 11.8 ps (WC), setup 536.3 ps (BC), 785,995 cells (`doc/implementation.rst`, Hub placement) | shared machine, 98 minutes after synthesis | present |
| Hub layout | `make pnr` | not run | | |
| Gate-level simulation | `make gls` | pass on the present netlist of the small build: `gls-cells`, `gls-xcheck` (from X in Icarus, every control output known after reset and equal to the RTL's), `gls-top_smoke`, `gls-top_errors` and `gls-top_x2_smoke` (`doc/implementation.rst`, Gate-level simulation) | `make gls` on a shared machine, about 80 minutes after synthesis, most of it Verilator's conversion of the netlist; the top-level tests ran after a parallel C++ build of the stopped run | present |

The runs are described in `doc/verification.rst` (Results, Gate-level simulation, Coverage, Mutants, Run time of
make ci), `doc/formal.rst` (Results), `doc/protocol_model.rst` (Results) and `doc/implementation.rst` (Results).
Synthesis timing is taken before placement with ideal clocks and reset and without wire parasitics, at the
2.22 ns clock (`doc/implementation.rst`, Exceptions). Registers include the RAM macros. The per-unit tables of
`doc/implementation.rst` (Results) are folded from the unit tables of these two runs by `syn/lnh_units_fold.py`.

The requirements allow a design past 40,000 cells to be laid out unit by unit. The units of the small build are
laid out that way, and twelve units in the configuration of the large build, `lnh_port` in both configurations.
`make pnr` of a whole hub has not been run for either build. `make place BUILD=small` placed the small hub whole
and timed the paths between units after placement, and it fails setup at WC by 206.0 ps, and `make place
BUILD=large` fails by 1,193.8 ps (see Known issues). After
synthesis the hubs have 426,101 (small) and 734,552 (large) cells. The largest block laid out here, the upstream
`lnh_port` of the large build, has 142,897 cells after layout (tap, filler and buffer cells included), took 87
minutes and needed up to 17.7 GB in detailed routing (`doc/implementation.rst`, Layout). A whole-hub run was
judged too long and too large in memory for this machine (8 cores, 23 GB) and was not tried, so how long it would
take is not known. The unit runs in the tables took 4 to 144 minutes each on a shared machine.

- Laid out on the present RTL in the small build: `lnh_port` as the upstream port (120,919 cells, its worst path
  inside the eight-lane deframer with 208.6 ps to spare at WC) and as a downstream port (93,011 cells, its worst
  path from `link_i` to `itp_ready_o` with 121.6 ps), which contain every link unit of a port and its scheduler,
  and `lnh_buf_reader`, `lnh_buf_writer`, `lnh_buf_bank`, `lnh_lpm` and `lnh_hubctl`.
- Laid out on the present RTL in the large build (`BUILD=large`): `lnh_port` in both configurations (142,897 and
  94,531 cells), `lnh_itp`, `lnh_router`, `lnh_buf_slots`, `lnh_buf_hstore`, `lnh_buf_reader` and
  `lnh_buf_writer` (both port 0's, the writer with its eight lines), `lnh_buf_bank`, `lnh_hubctl` and
  `lnh_hubctl_lmp`.
- Laid out in separate runs on earlier RTL, and on the present RTL only inside `lnh_port`: `lnh_tx_replay` and
  `lnh_tx_framer` (release 1.0) and `lnh_rx_deframer` (four lanes), `lnh_rx_ack` and `lnh_sched` in the small
  build, and `lnh_rx_ack` and `lnh_sched` in the large build.
- Laid out on earlier RTL whose sources and package fields have not changed since: `lnh_buf_slots`, `lnh_itp`,
  `lnh_tx_itp_patch`, `lnh_lmp`, `lnh_hubctl_lmp`, `lnh_router` and `lnh_buf_hstore` in the small build.
- Not laid out: the glue logic of each hub and the pool as one block. `make pnr-unit UNIT=lnh_buf` (small build)
  reached detailed routing after 2 hours 50 minutes beside other jobs, used 16 GB at a tenth of its
  first routing pass and was stopped there, because the machine ran out of memory. The small hub is placed whole
  by `make place` (see Known issues).

## Known issues

The block misses two targets of the requirements and the half hour of `make ci`, both hubs fail setup at WC
after placement, and `make pnr` is not passed, because no hub has been laid out whole, so this is
not a release. No fault of the RTL is shown by a listed test. Gen 2x2 on port 0 adds the items at the end of this
list.

- DPH forwarding latency from Gen 1 to Gen 2 misses 40 cycles, because the egress would drain the DPP faster
  than it arrives and the DPH waits for its whole DPP (review case R11). Every other pair cuts through from the
  writer's window (`doc/architecture.rst`, Cut-through forwarding).
- The acknowledgment latency with every port loaded misses 120 cycles, because link commands cannot interrupt a
  DP that is already leaving on the same link (review case R9). An LBAD waits for the packet in progress in the
  same way, so the loaded LBAD latency misses too. The bound, the time the longest DP on that link takes to
  leave when it starts as late as 6 cycles after the header's last symbol, plus the word that carries the
  command, is 404 cycles on a Gen 2 port and 964 on a Gen 1 port, and 408, 207 and 971 on port 0 at Gen 2x1,
  Gen 2x2 and Gen 1x1, for LGOOD_n and LBAD alike, with `tx_ready_i` and the partners at the link rate
  (`doc/architecture.rst`, Acknowledgment latency). It covers the two cases that the specification leaves out, a
  packet the framer took before the header's first start symbol that waits behind a link command held by
  `tx_ready_i`, and one that goes once the hold of 48 cycles is used up, which no test provokes on purpose. With
  every link carrying 1,024-byte DPs in both directions the samples stay below the bound (see Results). The LBAD
  samples are few (one header in 20 is bad), so they vary with the run: the small build's 950 on Gen 1 is from
  `make test-top_ack_loaded_gen1`, and its longer run in `make test-long` reached only 28. `top_ack_loaded` and
  `top_ack_loaded_gen1` measure it, with `top_ack_latency` as the earlier all-Gen 2 test, and all three are listed
  in `dv/known_failing.txt`. Their long runs in `make test-long` (`top_ack_loaded_long_small`,
  `top_ack_loaded_long_large`, `top_ack_loaded_gen1_long_small`, `top_ack_loaded_gen1_long_large`) fail on these
  figures. The deadlines of 1.5 µs at Gen 2 and 3.0 µs at Gen 1 are met by the bound. With no packet in progress
  at the header's last symbol the target is met in every sample (see Results), because the framer starts no new
  packet while its receiver checks the header (review case A1), and no bound is derived for that case.
- An early LDN, 4 cycles after the previous symbol from the hub, was seen once in a run of `top_cut_stress` at
  `IDLE_US` 10. It was not seen again in seeds 1 to 36, nor in seeds 37 to 59 on each build, in which every LUP
  and LDN was also timed when offered (1,850 timed, the closest 4,505 cycles after the word before it against
  4,501 allowed, `doc/verification.rst`, Results). Its mechanism, an expiry held across a word that `tx_ready_i`
  holds, shows at `IDLE_US` 1 and is fixed (review case A2), and 4 cycles is one take slot of the Gen 1 PCS
  model, as in A2. Whether that run had the same cause was not confirmed, because it could not be repeated. At
  `IDLE_US` 10 a word held across the expiry is rare (49 over the 46 runs of seeds 37 to 59), so the sweep is
  weak evidence that no other cause exists. `top_cut_stress`, `top_cut_replay` and `top_cut_idle` time every LUP
  and LDN when offered, and `top_idle_stall` holds `tx_ready_i` low across the end of the interval with nothing,
  a header, a link command or a DPP to send, on Gen 1 and Gen 2 links.
- DPH forwarding between port 0 at Gen 1x1 and a Gen 1 port misses 40 cycles by the budget of
  `doc/architecture.rst` (Latency with the hub idle), which holds with words at the link rate and no SKP. From a
  Gen 1 port the start set is offered within 39 cycles of the DPH's last symbol and taken within 46, because port
  0 takes an eight-symbol word at Gen 1x1 only every 7.2 cycles. `top_forward_gen1` measured 38 to 43 cycles over
  300 DPHs on each build, 128 of them over 40, so its long runs in `make test-long` (`top_forward_gen1_long_small`,
  `top_forward_gen1_long_large`) fail, and the test is listed in `dv/known_failing.txt`. From port 0 to a Gen 1
  port the start set is taken within 42 cycles, or 49 when the header ends in lanes 4 to 7 of port 0's word,
  because port 0's first beat waits for data byte 15. `make test-top_perf` measured 39 on both builds, with every
  header starting in lane 0, and no test shows that pair past 40. Every SKP symbol before the byte the first beat
  waits for adds about 0.9 cycles at Gen 1 and can cost a whole word of port 0 (7.2 cycles). The 16-symbol SKP
  margin of the Rates section, spent between the threshold byte and data byte 11, would make the start set leave
  about 42 cycles after the threshold byte, past the 40 cycles of the Forwarding section. These are estimates
  from the budget, and no test provokes them.
- A PCS outside the rate rules of `doc/interface.rst` (Rates), with more than the 16-symbol SKP margin inside a
  DPP or a `tx_ready_i` above the link rate, can make a cut-through DPP end with DPPABORT. `make test-top_stream`
  ended some Gen 1 to Gen 1 DPPs with DPPABORT on both builds while its PCS models put more SKP symbols into a
  DPP than the margin allows, before they were held to it.
- In the full-buffer fallback of the cut-through reader a pool line arrives 3 cycles before the Gen 2 egress
  needs it in the small build (`doc/architecture.rst`, Fallback to the pool). That the fallback is safe rests on
  that budget, not on a proof.
- A pool read of a line that the writer stored just before the reader asked for it waits for a bank grant of its
  own. That the fallback covers these reads rests on the budget and on an argument in `doc/units/buf.rst` (Reader
  and writer timing), neither proved. The assertions `a_ahead_unwritten` and `a_read_written` check the request
  rule in every simulation.
- At the top level, `top_ecc` and `top_ecc_load` inject ECC errors into the pool banks and the header store,
  `top_ecc` one packet at a time with the hub otherwise idle and `top_ecc_load` under traffic on every port.
  Under traffic nearly every error is read by the upstream egress. `top_ecc_tail` hits the codewords past the end
  of a DPP only with the hub otherwise idle. `top_txecc` flips the Tx header buffers of port 2 and the upstream
  port, on resends at Gen 2 and on first transmissions at Gen 2 and Gen 1. On a first transmission `ECC_CORR` is
  checked only as a range, because `doc/interface.rst` does not say how many headers a port reads ahead of the
  framer. `top_itpecc` flips the stored Correction of one ITP copy on port 2 (Gen 2), on its resend
  only, and never in the same read as an error in the header word. It also puts a double-bit error into every
  header store entry while an ITP's copies wait, and the copies must arrive unharmed, because an ITP has no
  header store entry (`doc/units/router_sched.rst`, Local headers), which `doc/interface.rst` does not state.
- The read-error proofs of `lnh_tx_replay` (`tx_replay_ecc_decode` and `tx_replay_ecc_double` in `make formal`,
  and `make formal-tx_replay_ecc_single`) inject at most two flipped bits per word and read, and take every word
  and Correction as stored to be a code word, so the storage of the check bits is checked only in simulation
  (`tx_replay_ecc_sva`, `make test-tx_replay_ecc`, `top_txecc`). The decoder proof of the 148-bit word is made in
  two parts and rests on the linearity of the syndrome, which is not proved. A word that an LBAD or the link
  leaving U0 discards in the cycle it is decoded still counts its event, and an uncorrectable one still stops the
  unit, a rule that the unit pages do not state.
- A slow egress can hold both Type 2 buffers of the upstream port and so slow OUT traffic to the other ports to
  its own drain rate (review case R4).
- In `top_goodput` each ITP lengthens the loaded measurement window far more than its time on the wire. The cause
  is not yet known. It is not a local header waiting for an empty prefetch at its egress, because that wait no
  longer exists and the ITP cost measured by `top_x2_perf_itp` did not change with it.
- The Correction of an ITP copy is right only while its residence stays below 2^24 time units (37 ms at the
  reset value of `ITP_UNIT`), because the time counter wraps.
- `lnh_rx_ack` gates `ack_valid_o` and `crd_valid_o` with `u0_entry_i` instead of driving them straight from
  registers. The entry to U0 is known only in its own cycle, so a registered valid would offer a command left from
  before the entry in that cycle, and the unit has no input that shows the link leaving U0.
- `top_u3_stranded` holds at most three headers for a port at U3 entry, one in each receive buffer of the
  upstream port (a TP and two DPHs). `top_u3_picked` reaches a header that is ready but not yet sent at U3 entry
  only behind a full replay window (seven unacknowledged ITP copies at Gen 1). Behind a DP that is still leaving,
  and with `tx_ready_i` held low, the hub takes the header for sending before the entry gate rises, so those
  rounds end with the header at the device, as the specification allows. Whether the scheduler had picked the
  returned header or only queued it cannot be seen at the ports.
- In `top_random_lpm` and `top_goodput_lpm` the partners refuse LGO_U1 and LGO_U2 while one of their transfers
  waits for a reply. Partners that accept whenever their link is idle, at a U1_TIMEOUT of 1 to 3 µs, drained the
  traffic too slowly for the test: a reply deferred to a device in U1 was sent again after its ERDY and found the
  link in U1 again, and every deferred header holds the upstream port's single Type 1 buffer until its copy has
  left after the wake. The hub follows the specification, but such devices can get very little throughput
  through it. With the refusal rule `top_random_lpm` defers no host reply on the small build at its registered
  seed, so that path is exercised mainly by `top_goodput_lpm` and the large
  build.
- The upstream port's own LGO_U2 is shown only in a quiet window of `top_random_lpm` at `US_CYCLES` 45 with the
  ITP stream held, because an ITP every 2,250 cycles restarts its inactivity count. Each power test runs on one
  seed per build.
- Review case T6 with U2_TIMEOUT (`top_lost_advertisement_u2`) is tested with the device's LGO_U2 only. The
  hub's own LGO_U2 cannot fall due with the advertisement missing, because the shortest U2 timeout (256 µs)
  is longer than PENDING_HP_TIMER.
- Mutant row M084, the reset value of a slot's length in `lnh_buf_slots`, survives its test and is waived in
  `dv/mutants/waived.txt`. The slot state shows that value only for a slot that has been neither bound nor closed
  since reset. Its unit proof passes, but that no reader asks for the status of such a slot holds only across the
  whole hub and is not proved. The 21 rows of `dv/mutants/equivalent.txt` are proved equivalent (`make
  mutant-proofs`), some of them only under a rule of a neighbouring unit that a second job proves (M059, M138),
  with an output compared only where the unit's page defines it (M001, M013, M061), or on the one unit that a
  fault reaches (M162), as `doc/verification.rst` (Mutants) states row by row. Rows
  M107 and M108 (the entry gate and the configuration gating in `lnh_port`) are killed only by top-level tests, so
  they share a top-level testbench of their own, built from the schemata at `-O1`. Row M128 is killed by an
  assertion of `lnh_tx_replay`, not by a check of its testbench.
- Set Link Function and U2 Inactivity Timeout reach the power unit only through the controller, which decodes the
  raw LMP and writes `LPM_CFG`, while the requirements have `lnh_lmp` pass them on. The reference digest gives no
  bit positions for their fields (review case K6).
- The formal jobs of the link units run at PORT 1 with the harnesses of `formal/`, and what they leave out is listed
  in `doc/formal.rst` (Not proved). The strengthening invariants of the `lnh_tx_replay` proof read the unit's
  internal signals, so a change to its state or pointers needs them revised.
- The Gen 2 message model carries two headers per direction, because with three it did not finish within the
  300 s limit on a loaded machine (`doc/protocol_model.rst`, Limits). The limit is wall time, so a loaded machine
  can fail `make model`.
- The Rumur model of the power management handshake (`make model-lnh_lpm`) checks that at most one of two
  crossing requests succeeds, but that exactly one does only without traffic or a lost command during the
  crossing, because the rules refuse both when a header arrives meanwhile.
- `make gls` simulates the netlist of the small build only.
- Further gaps of the tests are listed in `doc/verification.rst` (Not covered).
- The partner model bounds the credits it holds by the hub's buffers in every top-level test. The stronger bound on
  held credits plus headers sent on them and not yet acknowledged is only reported, because it fired in
  `top_cut_replay`, `top_ecc_load` and the loopback of the models. Whether the hub may send the LCRD_x of a
  freed buffer before the LGOOD_n of its header reaches the partner, or the bound's accounting is wrong, was not
  settled (`doc/verification.rst`, Test plan).
- `top_pm_replay` fails on the small build, and the large build was not run on the present tree. With `FORCE_PM_ACCEPT` set, the device sends LGO_U1 after the hub's LRTY
  during a replay of three DPs, and after the hub's LAU a DPH without DL reaches it while the link is still in U0.
  The partner model excuses only resends with DL after an LAU, but the entry gate rule of `doc/interface.rst`
  (Power management) lets every header that the link layer took before the gate leave, first sends included, so
  the check of the model is the likely fault. Which headers the hub had taken is not seen on the wire, so the
  check has not been rewritten, and the test is listed in `dv/known_failing.txt`.
- `make pnr` is not passed, because no layout of a whole hub has been made (see Sign-off status). The glue
  logic of each hub, the hub ports and the reset tree are timed only after placement, in the small hub.
- The small hub fails setup and recovery at WC after placement (`make place BUILD=small`, wires estimated from
  the placement, ideal clock), in both runs made. The present run fails setup by 206.0 ps on a path from the hub
  port `up_link_i` through the glue logic into port 0's `lnh_tx_framer` (30 cells, about 300 ps of it wire
  buffers that carry the link state across the die), by 204.4 ps between registers on the synchronized reset
  into a pool reader's `back_ptr_q`, and recovery by 174.0 ps on the reset net, which the flow buffers as a chain
  of 24 buffers. The run before the pool took its port down from a register failed by 235.2 ps on a path from
  `up_link_i` into the pool's slot state, with recovery met by 50.1 ps. The fixes want RTL changes that have not
  been made: the link state of each hub port registered once before it fans out, and a reset tree built by the
  flow or a local copy of the reset in each unit. BC has 613.9 ps to spare. The large hub, placed once
  (`make place BUILD=large`), fails setup at WC by 1,193.8 ps on the path from port 0's pool writer's line queue
  through its bank request, a bank arbiter and its grant into port 0's reader (`fill_q`, 52 cells), a path that
  `make synth BUILD=large` gives 312.9 ps before placement. It wants the bank request or the grant registered,
  which costs every bank access a cycle and has not been done. Its reset tree meets recovery with 11.8 ps.
  The unit layouts do not time these paths, because each assumes 444 ps outside every port, and
  `make unit-paths` lists the outputs of kept units that depend on an input of the same unit in the same cycle
  (`doc/implementation.rst`, Paths between units, Hub placement).
- A unit layout times the minimum delay of its inputs from a register clock of the unit, because inside the hub
  they are launched by registers on the same clock tree. With every input timed from the clock port,
  `lnh_router`, `lnh_itp` and `lnh_lmp` stopped in clock tree synthesis, since hold repair of the flops fed
  straight from the inputs needed more buffers than the flow allows, and they passed with the unit rule. The
  inputs that come straight from a hub port are checked against the port's delay only in a hub run, which has
  not been made.
- The timing of `make synth` treats the synchronized reset of a hub as ideal. Because each unit is a module of
  its own, the reset leaves the synchronizer on one unbuffered net (8,464 loads in the small hub), which gave
  -44,970.6 ps of setup slack on earlier RTL. The buffers that placement gives it fail recovery by 174.0 ps at WC
  in the present run of `make place BUILD=small`, with an ideal clock, and met it by 50.1 ps in the run before.
  The large hub's reset tree meets recovery with 11.8 ps after its one placement.
- `make ci` is above the requirements' half hour on two cores, at 76 minutes 35 seconds and 143 CPU minutes on
  two cores of a loaded machine for release 1.0, and at 160 CPU minutes on eight cores on the present RTL, which
  cannot fit an hour on two cores (see Building and testing). The top-level testbench builds, the top-level
  runs with coverage counters, the mutant groups and the formal jobs take most of it (`doc/verification.rst`, Run time of make ci). Before the mutant schemata, a clean-clone
  `make ci` at eight jobs took 29 minutes and 214 CPU minutes.
Gen 2x2 on port 0:

- A DPH from a downstream port into port 0 at Gen 2x2 waits for its whole DPP, as Gen 1 to Gen 2 does (review
  case R11), and misses the 40 cycles of forwarding: 414 cycles from a Gen 2x1 port and 962 from a Gen 1x1 port
  (`top_x2_perf_forward`).
- The depths of the pool writers' line queues (six lines at port 0 and five elsewhere, eight and six in the
  large build) rest on a link budget at each port's writer (`doc/units/buf.rst`, Bank arbitration). A DPP costs
  its bytes and 32 symbols of framing, the link carries a word a cycle, and the receive path may deliver a beat
  up to 2 cycles early. The assertion `a_link_budget` of `lnh_port` checks the budget in every
  simulation and held in `top_smoke`, `top_x2_smoke`, `top_cut_stress`, `top_cut_replay` and `top_cut_idle`,
  but that the receive path keeps it is not proved. The controller's writer and the beats of the
  pool testbench are not held to it.
- The pool writer's line queue jobs of `make formal` (`buf_writer_*`) are bounded to depth 30, and that this
  depth covers the worst case is not shown. At the budget a step past 30 takes minutes, so the depth is lower
  than the 40 of the earlier harness, whose fixed gap between DPPs the receive path does not keep. An `abc pdr`
  run on the port 0 task did not finish in about 15 minutes. The writers' own assertions
  (`a_line_queue_room`, `a_stage_no_overflow`) check the queue and the staging FIFO in every simulation. A beat
  pattern past the bound fills seven lines of port 0's writer in the large build and needs the eighth
  (`buf_line_queue_over`, `doc/formal.rst`, Pool writer line queue), so a longer pattern may need more lines.
- The full proofs of `lnh_tx_replay` with the sixteen entries of port 0 (`tx_replay_x2_sixteen`,
  `tx_replay_switch_sixteen`) cover Gen 1 and Gen 2x2. At Gen 2x1 the sixteen-entry buffer is proved only for the
  window, credit and letter bounds (`tx_replay_x2_window`), and its order and release rules are checked in
  simulation (`tx_replay_x2`, `tx_replay_x2_random`). Each of the two jobs took about 7.5 CPU minutes, so they run
  in `make formal` and not in `make ci`.
- The letter wrap from G to A of `lnh_rx_ack` is shown in simulation only, and the job `rx_ack_x2_seven` reaches
  seven credits of a class only with a configuration of seven Type 2 slots that no build has.
- The window runs of the Rumur link model (`lnh_link_x2_window`, `lnh_link_gen1_window`) are cut down to fit
  300 s: headers go one way, buffers are freed at once, at most two headers are on the link, and no link command
  copy is hit (`doc/protocol_model.rst`, Limits). The replay pipeline model still follows eight entries and four
  credits.
- The small build's twelve downstream buffers cannot hold the 15 unacknowledged headers of the Gen 2 window
  toward the host, because a buffer is freed only when its header is acknowledged there. The window itself is
  reached only on the large build (`top_window`, `top_x2_window`, `top_x2_window_g2`).
- Three TPs back to back from the host need three Type 1 credits, and port 0 advertises one, so `top_x2_tp_burst`
  sends a TP and two DPHs for the two-cycle case of review case G3. Its three TPs draw `NO_CREDIT` and Recovery,
  as the specification requires.
- The cut-through stress, slow-egress and pool ECC tests run with port 0 at Gen 2x2 on one seed each
  (`top_x2_cut_stress`, `top_x2_cut_replay`, `top_x2_cut_idle`, `top_x2_slow_egress`, `top_x2_ecc_load`,
  `top_x2_ecc_tail`, `top_x2_txecc`, `top_x2_itpecc`), and `top_x2_slow_egress` on the small build only.
  `top_txecc` flips all sixteen entries of port 0's Tx header buffer.
- An ITP copy lengthens a loaded OUT window by about 51 cycles on the small build and 40 on the large
  (`make test-top_x2_perf_itp`), against 5 cycles on the wire. A trace of port 1 on both builds puts the cost at
  the egress and not in the wait of the copy. Port 1 sends the 1,024-byte DPs in one of two patterns. In the
  first they start about 400 cycles apart and the next DPH leaves 7 to 9 cycles after the end of a DPP. In the
  second they start about 415 cycles apart, and the next DPH leaves 3 cycles after an LGOOD_n that goes to the
  device 16 cycles after the end of the DPP. That timing fits the receive hold of `lnh_tx_framer`
  (`doc/units/link_framing.rst`, Transmit framer), which keeps a DPH back while a header from the device is
  arriving, but the hold itself was not traced. The device answers each DP at the same distance from its end, so
  the second pattern keeps itself going until a DPH happens to start first. Every window begins in the second
  pattern, for 9 to 23 DPs in the runs without ITPs, which is why the two windows without ITPs differ by 218
  cycles on the large build. After a copy has left between two DPs, the egress stays in the second pattern for
  up to five DPs, about 15 cycles each. Copies stay in the hub for up to 635 cycles on the small build and 1,465
  on the large, about 1.6 and 3.7 DP times, which fits a copy that leaves behind the DPHs that `lnh_tx_replay`
  has already taken, as the ordering rules require. Neither `lnh_sched` nor `lnh_itp` was changed for this.
- A DPP whose SDPSTART arrives with no DPH owed is counted in `DPP_BAD` unless the receiver waits for LRTY. The
  deframer starts that wait itself for a header that fails CRC-16, CRC-5 or the K check, but learns of a sequence
  error or a Recovery request from `lnh_rx_ack` with the record's bind, three cycles after the record. A stray DPP
  dropped in those cycles after a header with a wrong sequence number is still counted. No test sends one there
  (`doc/units/link_framing.rst`, Records and streams).
- At eight lanes the deframer can report two bad DPP events in one cycle. The second pulse of `dpp_bad_o` follows
  a cycle later, up to three wait, and a run of two stray sets in every cycle loses pulses beyond that.
- In the small build a downstream reader that falls back to the pool with a full buffer gets its line with 1 cycle
  to spare at Gen 2 (3 in release 1.0), because the wait of the requesters other than port 0 grew to 13 cycles.
- `PORT_STATE` has no free bit in the large build, so port 0's lane count is in `UP_LINK`, which repeats port 0's
  state and speed.
- The mutant row M155 lets the pool write the unreset stream start registers of its writers into the slot bank
  table in the first cycle after reset. It is proved equivalent only under four assertions of `lnh_buf_reader`
  (`a_lines_in_stream`, `a_return_expected`, `a_window_grows`, `a_tail_known`), which every simulation checks and
  no proof covers for the inputs that `lnh_buf` gives the reader (`doc/verification.rst`, Survivors). M004 is
  proved equivalent by eqy but counted as killed by `make mutants`, because Verilator 5.052 writes an out-of-range
  bit select into bit 0, so `make mutant-proofs` fails on that row. M042 is killed the same way.
- A Type 2 DPH that arrives in an empty queue of the scheduler can be picked only a cycle later, when its slot
  status is registered. If the Type 1 count has reached `TYPE2_WAIT` in that cycle, one more Type 1 header can
  leave ahead of it. Counting it would put the slot status lookup on the pick path, so it is left as it is, and no
  test builds the case.
- `doc/interface.rst` gives both that a Type 2 header goes next after `TYPE2_WAIT` Type 1 headers and that an LMP
  goes ahead of every header not yet picked. The scheduler lets the LMP win, so with LMPs waiting a Type 2 header
  can wait for more than `TYPE2_WAIT` Type 1 headers.
- A U1, U2 or U3 request that a port has raised stays up when an LBAD arrives after it. The handover output of
  `lnh_tx_replay` that holds the request back is checked by its assertions in simulation only, and no formal job
  proves it.
- `TYPE2_WAIT` 4 is told apart from strict Type 1 priority only at the upstream egress with port 0 at Gen 2x2,
  because a Gen 2x1 link holds four credits of a class and port 0 holds at most one Type 1 header for a downstream
  port, so the tests cannot make five Type 1 headers ready against a Type 2 header elsewhere
  (`doc/verification.rst`, Arbitration check).
- A reading of the link layer RTL names four paths that no layout has timed in their widest form: the consume loop
  of the deframer at eight lanes (`lnh_rx_scan` into `lnh_rx_align`), the CRC-16 and CRC-5 of a header behind the
  byte select of `lnh_rx_deframer`, the read of the Tx header buffer through its SECDED decoder into the credit
  check of `lnh_tx_credit`, and `tx_ready_i`, which gates every register of the framer's output in the cycle it
  arrives. In `make synth BUILD=small` the worst path of the hub runs inside port 0's deframer (37 cells).
