============
Verification
============

The top-level testbench places a model of the PCS, the LTSSM and the link partner behind every port of
``lnh_hub_small`` or ``lnh_hub_large``. A host model sits behind port 0 and a device model behind each
downstream port. Every model is written from ``doc/interface.rst`` alone, and expected results come from a
transaction-level reference model in C, called over DPI-C. The testbench is plain SystemVerilog (classes, queues
and tasks) and runs in Verilator with assertions on. Its sources are in ``dv/top`` and the reference model is in
``dv/top/model``.

Testbench
=========

Models
------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Model
     - Behaviour
   * - PCS
     - Carries symbols in both directions at the line rate of the port. A Gen 1 link moves a word in 500 of
       every 1,800 cycles (0.5 GB/s at 450 MHz) and a Gen 2 link in 1,210 of every 1,800 (1.21 GB/s). Toward the
       hub it fills idle lanes with SKP and inserts SKP at random lanes and positions, also inside packets. Toward
       the partner it paces ``tx_ready_i`` at the same rate and can drop a set share of the remaining slots as
       backpressure. In either direction it corrupts symbols at a set rate in parts per million. A corrupted data
       symbol has one bit flipped in three cases out of four and otherwise becomes a control symbol, and a
       corrupted control symbol changes kind. Corrupted symbols are counted.
   * - LTSSM
     - Trains from DOWN through POLLING (900 cycles) to U0, runs Recovery for 1,350 cycles (3 µs) and returns to
       U0, and answers every ``link_req_o`` value. U1, U2 and U3 are left through Recovery. ``RETRAIN`` takes the
       link to DOWN, where it stays while the request is held, and the link then trains again. A test can take a
       link down, keep it down, send it to U1, U2 or U3, or wake it.
   * - Link partner
     - Implements the link layer of the interface specification on its own side: framing with three of four
       symbols, CRC-16, CRC-5 and CRC-32, the Gen 2 Length replica, sequence numbers, LGOOD_n and LBAD in header
       order, ignore until LRTY, three failures to Recovery, replay with DL set, restart of a replay on a further
       LBAD, one LRTY for an LBAD with nothing outstanding, credits per class in letter order, and the
       advertisement on every entry to U0. The partner advertises four buffers per class and frees a buffer a set
       number of cycles after the header arrives. On request it drops a set number of its LGOOD_n, holds its
       LGOOD_n back until a test lets them go, withholds its LCRD_x, or tags one DPP byte so that the cycle it
       enters the hub is recorded.
   * - Host and devices
     - The host sends TPs and DPs to a device by Route String and Device Address and answers every DP from a
       device with an acknowledgment TP, or with a retry TP when its CRC-32 failed, it ended with DPPABORT or it
       was lost. Devices answer requests, acknowledge or retry DPs in the same way, and send their own DPs
       upstream. A deferred header that comes back to the host marks its transfer as deferred, and a device that
       receives a DF copy answers with an ERDY TP, after which the host sends the transfer again.
   * - APB driver and mailbox
     - Accesses registers from the register table and checks that every access outside reset completes in two
       cycles. A polling task drains ``MBX_RX`` into the scoreboard and a task sends controller packets through
       ``MBX_TX``.

Each header carries a unique identifier in DW2 (the origin in bits 31:28 and a serial number below it). The
testbench protocol uses DW1 bits 3:0 for its own message kind and bits 31:16 for a DPP length or for the serial
number that a reply refers to. The DPP bytes are a function of the identifier, so every receiver can check them.

Simplifications
---------------

The partner runs PENDING_HP_TIMER at 12 µs (within the +50 % tolerance of 10 µs) and requests Recovery on
expiry. It does not run CREDIT_HP_TIMER and sends no LUP, LDN or power management commands. It ignores the power
management commands it receives and checks every LUP and LDN (see Scoreboard checks). Polling and Recovery are
much shorter than on a real link, so that tests stay short.

Reference model
===============

``lnh_ref.c`` holds the CRC functions and the hub's routing and ordering rules. It checks its CRCs at start by
the residuals of the specification and by the CRC-32 of the usual nine-digit check string.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Use
   * - ``lnh_ref_config``, ``lnh_ref_port``
     - Hub Depth, DEPTH_VALID, HUB_ADDR and TT_PERIODIC, and the state and speed of each link. A port counts as
       configured from its entry to U0 until it goes down.
   * - ``lnh_ref_route``
     - Predicts forwarding to a port, delivery to the controller, a MISROUTE drop, deferral with or without a
       copy (and the DF and Hub Depth values), and the LMP and ITP drops.
   * - ``lnh_ref_class``
     - The credit class of a header.
   * - ``lnh_ref_expect``, ``lnh_ref_deliver``
     - Keep one queue per ingress, egress and class in arrival order. A delivery is accepted only at the head of
       its queue. A header that arrives twice, out of its queue order or where it was not expected is reported.
   * - ``lnh_ref_flush``, ``lnh_ref_forget``
     - Mark headers that the hub may discard (a link that goes down, a core reset) or that may never have been
       stored (unacknowledged when the ingress link went down).

Route predictions are taken when the partner first sends a header, so tests change link states only while the
affected ports carry no traffic, except where a test says so. A header that wakes a port from U1 or U2 changes the
state that the next header to that port meets, so top_defer sends one header to each sleeping port and waits for
its outcome before it sends the next.

Scoreboard checks
-----------------

* Every link delivers each header exactly once and in sequence order. The partner checks the sequence number
  of every header from the hub, and the scoreboard checks the identifier against the reference model.
* Headers from one ingress to one egress in one class leave in arrival order.
* DW0 and DW1 arrive unchanged, DF is set exactly on deferred headers, and a deferred header carries the hub's
  Hub Depth.
* A DPP with a good CRC-32 holds exactly the bytes sent. Others must end with a CRC-32 failure or DPPABORT.
* No word is taken from the hub while its port is outside U0, and the hub never sends SKP.
* The partner behind port 0 receives only LUP and a partner behind a downstream port only LDN, and never before
  ``IDLE_US`` ticks of ``US_CYCLES`` cycles (as last written) have passed since the previous symbol from the hub.
  The first LUP or LDN after an entry to U0 or after a write of either register is not timed.
* The hub never sends a new header to a partner without a free buffer in its class, so its remote credits stay
  within the advertisement.
* While ``rst_ni`` is low, ``tx_sym_o`` is not valid, ``link_req_o`` is ``RETRAIN``, and ``irq_o`` and
  ``pready`` are low (concurrent assertions).
* At the end of each phase every expected header has arrived.

Test plan
=========

Every test prints one line ``PASS name`` or ``FAIL name: reason``, stops at a cycle watchdog, runs on fixed seeds
and starts the design from random initial values (``--x-initial unique``). ``make test`` runs them through
``dv/top/rules.mk``. Finding numbers refer to the table in the design review document.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Stimulus and checks
     - Covers
   * - top_models_loopback
     - Host and device models back to back over two PCS models, no hub. Clean and corrupted traffic at Gen 2 and
       Gen 1, a lost header, an LBAD during a replay, a lost LGOOD at the wrap, a lost LRTY, commands with one bad
       copy and with copies that disagree, and a hit Length field.
     - The models themselves
   * - top_smoke
     - One TP and one DP from the host to port 1 and one DP back, small build.
     - Basic path
   * - top_routing
     - TPs and DPs of 0 to 1,024 bytes to every downstream port and back, with Gen 1 and Gen 2 mixed, at depth 0
       with a Gen 2 upstream link and at depth 2 with a Gen 1 upstream link. Headers to the controller by hub
       address and from it through ``MBX_TX``, headers with DEPTH_VALID at 0, and misrouted headers checked
       against ``MISROUTE``.
     - Routing, R1 (contiguous DPH and DPP across speeds)
   * - top_errors
     - Random corruption both ways, a lost TP followed by Type 2 DPs (``SEQ_ERR``), an LBAD during a replay (``REPLAY`` of 2 or
       more), a lost LGOOD at the 15 to 0 wrap in each direction, commands with one bad copy (no Recovery) and
       with copies that disagree (``LCMD_DROP``), a Gen 2 DPH with a hit Length field and an intact replica
       (one LBAD, one ``HDR_ERR``), and a lost LRTY.
     - Required corner cases 1 to 4, R7, R8, R12
   * - top_random
     - Random traffic on fixed seeds with random speeds, backpressure, SKP insertion and slow partner buffers,
       plus controller traffic, in both builds.
     - Ordering and credits under load
   * - top_reset
     - A link taken down in mid-traffic and two core resets in mid-traffic. Links retrain, traffic resumes, an
       access is held over reset, and an access starts in the first cycle after the reset ends.
     - R5 (in part), R6
   * - top_defer
     - Deferral to ports in U1 and U2 with copy and wake in two rounds, first a TP to the port in U1 and a DP to
       the port in U2 as the ports enter U0, then the reverse from idle links. Each round expects two deferred
       headers at the host, one copy at each device, one Recovery per wake, and ``RECOVERY`` and ``LCMD_DROP``
       at zero on both ports. Then ports in U3 and down without copy, a header to a port in Recovery (queued,
       not deferred), and a port entering U2 while a DP is on its way to it.
     - Deferral, R2, R3 (in part), required corner case 5
   * - top_perf
     - Prints forwarding latency for a TP and a DPH at each speed pair, acknowledgment latency with every port
       loaded (worst case, and worst case with no packet in progress on that link), LBAD latency on idle links
       (one header with a bad CRC-16 from each side of every downstream port) and with every port loaded (every
       other TP in each direction sent once with a bad CRC-16), and bulk IN throughput from one Gen 2 port with
       the upstream link trained first.
     - Targets, R9, R10, R11
   * - top_goodput
     - Bulk IN and OUT with 1,024-byte DPs on every port plus control TPs, first clean and then with one symbol
       in 10^4 corrupted on every link in both directions, on the same seed. Every transfer must complete and no
       header may be lost, duplicated or reordered.
     - Recovery under errors, R12
   * - top_goodput_long
     - The same with 20,000 transfers, run by ``make test-long`` outside ``make test``.
     - Recovery under errors at full count
   * - top_slow_egress
     - The host sends bulk OUT with 1,024-byte DPs alternately to a Gen 1 port (port 1) and a Gen 2 port (port 2),
       while port 2 sends bulk IN to the host, 60 transfers in each stream, every link in U0, small build. Every
       DP must arrive whole with a good CRC-32 and without a retry, every transfer must complete, no header may
       be lost, duplicated or reordered, and ``HDR_ERR``, ``NO_CREDIT`` and ``RECOVERY`` must stay at zero. The
       three throughputs are printed without a target.
     - R4
   * - top_timers
     - The partner of port 2 holds back the LGOOD_n of one TP at ``US_CYCLES`` 450, and the hub must request
       Recovery within the PENDING_HP_TIMER window. Then, at ``US_CYCLES`` 45, the partner of port 1 withholds
       its LCRD_x, four TPs use up the hub's Type 1 credits and a fifth waits, and the hub must request Recovery
       within the CREDIT_HP_TIMER window. Every TP before and after each Recovery arrives exactly once and in
       order, and ``RECOVERY`` reads 1 on the two ports and 0 on the others.
     - PENDING_HP_TIMER, CREDIT_HP_TIMER
   * - top_idle
     - Idle links at ``IDLE_US`` 3 and 20 with ``US_CYCLES`` 450, and 20 with ``US_CYCLES`` 45, ports at Gen 1 and
       Gen 2. Over eight intervals every port must receive at least seven LUP (port 0) or LDN (ports 1 to 4), each
       within the idle window. Traffic follows with the partners checking every LUP and LDN.
     - ``IDLE_US``, LUP, LDN
   * - top_irq
     - ``IRQ_ENABLE`` at reset, clear of ``IRQ_STATUS``, a Recovery request while masked (``irq_o`` must stay low
       and the status must read ``RECOVERY``), a write of zero, enable, mask by another bit, enable and clear, a
       Recovery request while enabled, and a TP to the controller with ``MBX_RX`` enabled, cleared after the
       mailbox has released it. Recovery is caused by a held-back LGOOD_n. ``irq_o`` is sampled two cycles after
       each write.
     - ``IRQ_STATUS``, ``IRQ_ENABLE``, ``irq_o``
   * - top_egress_down
     - The link of port 1 (Gen 1) and then of port 2 (Gen 2) is taken down for 500 cycles once 256 bytes of a
       1,024-byte DPP from the host have reached it, while the host and ports 3 and 4 exchange DPs and TPs. Exactly
       that DPP must be cut off, the host's transfer completes after the device's retry, no other header is lost,
       duplicated or reordered, and on idle links every partner holds the hub's full advertisement (one Type 1 and
       two Type 2 credits at Gen 2, three at Gen 1). Then eight 1,024-byte DPs in each direction on every
       downstream port must pass whole, without a retry, and the credit check is repeated.
     - R5
   * - top_type2_wait
     - Large build. The host holds back its LGOOD_n while ports 1 to 5 send two Type 2 DPs each, so that the hub's
       window toward the host stays full. Ports 1 to 4 then send one TP each and ports 6 and 7 one DP each, and the
       LGOOD_n are let go. The classes that reach the host must follow the arbitration rule for ``TYPE2_WAIT`` 1, 2,
       3 and 4 (see Arbitration check).
     - ``TYPE2_WAIT``
   * - top_cut_lines
     - A 1,024-byte DP from the host to port 1 and from port 2 to the host, Gen 2 throughout, at ``CUT_LINES`` 1, 3,
       7 and 2, and a 100-byte DP at 7. The DPH must leave after the cycle in which the last byte of line
       ``CUT_LINES`` (or the last CRC-32 byte of a shorter DPP) is on ``rx_sym_i``, and at most 40 cycles later.
     - ``CUT_LINES``

Metrics
-------

``top_perf`` and ``top_goodput`` print each figure as ``METRIC name value unit target`` and fail when a target is
missed. ``top_slow_egress`` prints its throughputs in the same format with the target given as ``-``, because the
specification sets none for them, and only its ordering and data checks decide the result. Latency is counted in
cycles from the cycle the last header symbol is presented on ``rx_sym_i``. The forwarding latency ends at the
cycle the first symbol of the header is taken at the egress, and the acknowledgment latency at the cycle the
partner holds the complete LGOOD_n or LBAD. The DPH is measured with a 1,024-byte DP and ``CUT_LINES`` at 1, so
that a same-speed DPH may start after 32 bytes. Throughput and goodput count the data bytes of DPPs that arrive with a
good CRC-32, at 450 MHz.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Make target
   * - forwarding latency, TP and DPH, each speed pair
     - 40 cycles
     - ``make test-top_perf``
   * - acknowledgment latency, every port loaded
     - 120 cycles
     - ``make test-top_perf``
   * - LBAD latency, idle links and every port loaded
     - 120 cycles
     - ``make test-top_perf``
   * - bulk IN throughput, small build
     - 1.10 GB/s
     - ``make test-top_perf``
   * - goodput at one symbol in 10^4 against the clean figure
     - 80 %
     - ``make test-top_goodput`` (600 transfers), ``make test-long`` (20,000)

Timer and register checks
-------------------------

A timer of T µs expires on the T+1-th tick after it starts, so with a tick of U cycles the expiry falls between
T × U and (T+1) × U cycles after the start. The start is not visible at the ports, and each check widens the
window by the cycles between a visible event and the start.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Check
     - Measured from, to
     - Window in cycles
   * - PENDING_HP_TIMER
     - first symbol of the header taken at the egress, to the cycle the LTSSM model sees ``RECOVERY`` requested
     - 10 × U to 11 × U + 20, the 20 cycles covering the time the header takes to leave
   * - CREDIT_HP_TIMER
     - last symbol of the header at the ingress, to the Recovery request on the egress
     - 5,000 × U to 5,001 × U + 40, the 40 cycles being the forwarding target for the routing of the header
   * - idle interval
     - previous symbol taken from the hub, to the first symbol of LUP or LDN
     - ``IDLE_US`` × U to (``IDLE_US`` + 1) × U + 8, the 8 cycles covering the pacing of a Gen 1 PCS
   * - ``CUT_LINES``
     - last byte of line ``CUT_LINES`` of the DPP on ``rx_sym_i``, to the first symbol of the DPH taken
     - 1 to 40

The specification gives no figure for "as soon as" in the cut-through rule and no tolerance for the idle
interval. The two windows above are the testbench's own rules, taken from the timer rule and from the 40-cycle
forwarding target.

Arbitration check
-----------------

In top_type2_wait every header that waits behind the full window is stored and holds a credit of its class when
the LGOOD_n are let go. The specification does not say whether a header without a credit counts as ready, nor
whether a header is sent when the hub takes it into its transmit window or when it is on the wire. The check takes
a header as sent when the hub picks it for its transmit window, which can happen before the window has room
(``doc/units/router_sched.rst``). Fill headers that lead after the release are therefore skipped. The rest must
follow this rule: a Type 1 header goes next while Type 1 headers remain and either no Type 2 header remains or
fewer than ``TYPE2_WAIT`` Type 1 headers have gone since the last Type 2 header, and otherwise a Type 2 header
goes. The check relies on the hub's window toward the host holding fewer than the ten fill headers, and the test
fails if it held all of them.

Results
-------

The figures below were measured by ``make test-top_perf`` on the small build, with the per-test random
initial state of ``dv/top/rules.mk``. Speeds are given as ingress to egress. Every DPH figure includes the time
to receive SDPSTART and the first ``CUT_LINES`` line of its DPP, about 32 cycles at Gen 1 and 13 at Gen 2.

.. list-table::
   :header-rows: 1

   * - Figure
     - Gen 1 to Gen 1
     - Gen 1 to Gen 2
     - Gen 2 to Gen 1
     - Gen 2 to Gen 2
     - Target
   * - TP forwarding latency (cycles)
     - 24
     - 24
     - 23
     - 23 to 24
     - 40
   * - DPH forwarding latency (cycles)
     - 75
     - 969 to 977
     - 53
     - 51 to 52
     - 40

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - acknowledgment latency, every port loaded, worst case
     - 310 cycles
     - 120 cycles
   * - the same with no packet in progress on that link
     - 18 cycles
     - 120 cycles
   * - LBAD latency, idle links, worst case
     - 11 cycles
     - 120 cycles
   * - LBAD latency, every port loaded, worst case
     - 404 cycles
     - 120 cycles
   * - bulk IN throughput, small build
     - 1.132 GB/s
     - 1.10 GB/s

top_perf fails because the DPH forwarding latency misses its target at every speed pair and the loaded
acknowledgment and LBAD latencies miss theirs. Link commands go out only between packets, so under load an LBAD
waits behind a packet in progress as LGOOD_n does (R9). In the same run every header was delivered exactly once
and in order.

In ``make test`` every other top-level test passes, top_goodput with a goodput ratio of 0.857 against its target
of 0.80 on its reduced count, and ``make test-long`` gives 0.822 over 20,000 transactions. The lost-header phase of
top_errors sends Type 2 DPs behind the lost TP, because the hub advertises a single Type 1 credit and the lost TP
holds it. top_type2_wait runs on the large build and the others on the small build, top_random on both. The
figures of the timer, idle and cut-through tests are below.

.. list-table::
   :header-rows: 1
   :widths: 34 30 22 14

   * - Figure
     - Measured
     - Allowed
     - Make target
   * - PENDING_HP_TIMER at ``US_CYCLES`` 450
     - 4,873 cycles
     - 4,500 to 4,970
     - ``make test-top_timers``
   * - CREDIT_HP_TIMER at ``US_CYCLES`` 45
     - 225,020 cycles
     - 225,000 to 225,085
     - ``make test-top_timers``
   * - idle interval, ``IDLE_US`` 3 at ``US_CYCLES`` 450
     - 1,797 to 1,799 cycles
     - 1,350 to 1,808
     - ``make test-top_idle``
   * - idle interval, ``IDLE_US`` 20 at ``US_CYCLES`` 450
     - 9,447 to 9,450 cycles
     - 9,000 to 9,458
     - ``make test-top_idle``
   * - idle interval, ``IDLE_US`` 20 at ``US_CYCLES`` 45
     - 940 to 945 cycles
     - 900 to 953
     - ``make test-top_idle``
   * - DPH after the last byte of line ``CUT_LINES``, 1 to 7
     - 35 to 37 cycles
     - 1 to 40
     - ``make test-top_cut_lines``

In top_type2_wait two fill headers led after the release in every round, and the six headers behind them left
as 121211, 112112, 111212 and 111122 (by type) for ``TYPE2_WAIT`` 1 to 4, as the rule gives. In top_egress_down
exactly one DPP was cut off at each link loss, and the full advertisement was back on every idle link.

``make test-top_slow_egress`` measured the figures below on the small build in the same run. Each throughput runs
from the first transfer of the test to the last good DPP of its stream. The OUT stream to the Gen 2 port runs at
about the rate of the Gen 1 port. The host alternates the two streams, and DPs that wait for the Gen 1 egress can
hold both of the upstream port's Type 2 buffers, which is the known limitation of R4. Buffer occupancy itself was
not observed. The IN stream stays above the 1.10 GB/s bulk IN target.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - OUT throughput to the Gen 1 port
     - 0.392 GB/s
     - none
   * - OUT throughput to the Gen 2 port
     - 0.395 GB/s
     - none
   * - IN throughput from the Gen 2 port
     - 1.126 GB/s
     - none

Coverage
========

``make coverage`` measures the line and branch coverage of ``rtl/`` with Verilator's own line coverage
(``--coverage-line``). It builds the top-level testbench of the small and the large build and the unit
testbenches once more with coverage, each in its own folder under ``build/coverage``. Every test of these
testbenches then runs with the seeds and plusargs of ``make test`` and writes its own coverage data, which
``verilator_coverage`` merges. The target is 90 % of lines and 90 % of branch arms, and it is met only when both
figures reach it and every run passed. The result and the per-file table are written to
``build/coverage/merge/report.txt``. The target is not part of ``make ci``.

Verilator places a line point on every block of statements, every ``case`` item and every branch of an
``else if`` chain. It places a branch point on each arm of every ``if`` (an ``if`` without ``else`` gets an
implied arm) and of every ``?:`` operator. A source line counts as covered when a point that spans it was hit in
any run, as ``verilator_coverage --write-info`` reports it. A branch arm counts as covered when it was hit in
any instance in any run. Case items are counted only as lines, and conditions inside an expression, toggles and
FSM arcs are not measured.

Exclusions
----------

The exclusions are listed in ``dv/coverage/exclusions.txt``, one region with its reason per line. They are applied
to the coverage data by file and line before the merge, and no pragma is placed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Region
     - Reason
   * - ``ifndef LNH_NO_SVA`` blocks of every RTL file
     - Assertions and the shadow state they check, left out of synthesis
   * - ``ifndef SYNTHESIS`` blocks of ``lnh_ram_1p`` and ``lnh_ram_1r1w``
     - Backdoor tasks of the behavioural arrays for testbenches
   * - Size helpers and CRC mask functions of ``lnh_pkg``
     - Called only for localparams, so they run at elaboration and never in simulation

Results
-------

The figures below were measured by ``make coverage`` from 34 runs. They are the top-level tests on both builds,
the unit tests of the link units and of ``lnh_buf``, ``hubctl_regs`` and the five smoke tests.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branch arms
   * - total
     - 98.4 % (2,089 of 2,123)
     - 99.1 % (628 of 634)
   * - ``pkg/lnh_pkg.sv``
     - 75.5 %
     - none
   * - ``top/lnh_port.sv``
     - 91.2 %
     - 100 %
   * - ``core/lnh_buf_writer.sv``
     - 97.1 %
     - 94.1 %
   * - ``link/lnh_rx_ack.sv``
     - 98.1 %
     - 100 %
   * - ``link/lnh_rx_deframer.sv``
     - 98.1 %
     - 100 %
   * - ``core/lnh_router.sv``
     - 98.9 %
     - 100 %
   * - ``link/lnh_tx_replay.sv``
     - 99.0 %
     - 98.6 %
   * - ``link/lnh_tx_framer.sv``
     - 99.4 %
     - 96.3 %
   * - ``core/lnh_hubctl_mbx.sv``
     - 99.5 %
     - 100 %
   * - ``common/lnh_fifo.sv``
     - 100 %
     - 100 %

``make coverage`` reports PASS with these figures, from 34 runs. ``top_perf`` is a known failure and stops at
``$fatal``, which writes no coverage data, so it adds nothing. ``top_models_loopback`` is not run
because it contains no RTL. The unit tests of ``rtl/common`` and the two SVA testbenches are not run under
coverage.

The uncovered lines of ``lnh_pkg`` are the body of ``lnh_lc_kind``. It decodes every link command at run time
from continuous assignments, yet Verilator counts no hit in it. The cause was not investigated, and the function
stays counted as uncovered. The test plan defines no cover points and no ``cover property`` exists in the RTL or
the testbenches, so that part of the coverage requirement is not measured yet.

Planned tests
=============

These tests belong to parts that are not built yet and are written when the parts are.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - top_u3_stranded
     - A 1,024-byte OUT DP is queued for a port that the controller sends to U3, then the upstream link passes
       through Recovery. The DP must come back upstream as deferred, its buffer must be freed and the host must
       still get a Type 2 credit and reach the controller (second review case S2).
   * - top_lgo_crossing
     - The hub's LGO_U2 and the device's LGO_U1 cross on an idle downstream port. Exactly one entry succeeds and
       both ends reach the same state (second review case S5).
   * - top_lgo_gate
     - A header routed to a downstream port in the cycles around LGO_U2 and around LAU is deferred or held and
       never sent while the entry gate is set (design review R3, required corner case 5).

Not covered
===========

* ITP multicast and Correction, LMP exchange and power management commands are not in this release, and no
  test sends an ITP or an LMP.
* ECC errors in the pool and the header store (``ECC_CORR``, ``ECC_UNCORR``, ``HS_DROP``) are not injected,
  because they need access inside the design.
* CREDIT_HP_TIMER runs only at ``US_CYCLES`` 45 (225,045 cycles), and only for Type 1 on a Gen 2 link. It is
  not run at full length, because 2.25 million cycles would take the test past its time budget. PENDING_HP_TIMER
  runs at full length, but only for a held-back LGOOD_n, not for a missing advertisement.
* ``US_CYCLES`` is checked through the two timers and the idle interval at 45 and 450 only, not at its limits.
* The ``ECC_UNCORR`` and ``MBX_TX_DONE`` interrupt causes are not checked, and neither is a Recovery that the
  partner starts. Whether ``MBX_RX`` can be cleared while a packet still waits is not specified and not tested.
  The delay of one cycle from status to ``irq_o`` is checked only as "within two cycles of the write".
* ``TYPE2_WAIT`` is checked only at 1 to 4, at the upstream egress, in the large build, and with at most four
  Type 1 headers waiting. Values above 4 and a downstream egress are not checked.
* ``CUT_LINES`` is checked only between Gen 2 ports and only on the time of the DPH, not on a Gen 1 egress or
  with a slower ingress, where the DPH must wait for the whole DPP.
* R5 is checked through the credits the partners hold and through later full-size traffic. Pool lines are not
  visible at the ports, so a leak that leaves the credits whole and stays below the traffic's needs is not seen.

.. include:: units/link_unit_tests.rst
.. include:: units/buf_unit_tests.rst
