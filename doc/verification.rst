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
       corrupted control symbol changes kind. Corrupted symbols are counted. In word-per-cycle mode it delivers a
       word toward the hub in every cycle while its partner has symbols to send, so that every packet arrives as
       one burst of back-to-back words. ``tx_ready_i`` keeps the link rate, as the rate rules of the
       specification require.
   * - LTSSM
     - Trains from DOWN through POLLING (900 cycles) to U0, runs Recovery for 1,350 cycles (3 µs) and returns to
       U0, and answers every ``link_req_o`` value. It enters U1, U2 or U3 on a request of the hub only once the
       partner has agreed to that state in the power management handshake (see below), and it goes from U1 to
       U2 on a U2 request. U1, U2 and U3 are left through Recovery. ``RETRAIN`` takes the link to DOWN, where it
       stays while the request is held, and the link then trains again. A test can take a link down, keep it
       down, send it to U1, U2 or U3 without a handshake, wake it from the partner's side, change its speed and
       lanes in the cycle it reports DOWN, or have it act on a U1, U2 or U3 request only after the request has
       been held for a set number of cycles. In every test the
       port model also checks each U1, U2 or U3 request that the hub raises in U0 as if the LTSSM acted on it in
       that cycle. ``tx_sym_o.valid`` must have been low in the 4 cycles before the request, and when the hub
       started the handshake its LPMA must have been taken on ``tx_sym_o`` after the partner's LAU and before
       the request. The LPMA is recognized from the symbols as the hub sent them, before the PCS model can
       damage them (review case V12).
   * - Link partner
     - Implements the link layer of the interface specification on its own side: framing with three of four
       symbols, CRC-16, CRC-5 and CRC-32, the Gen 2 Length replica, sequence numbers, LGOOD_n and LBAD in header
       order, ignore until LRTY, three failures to Recovery, replay with DL set, restart of a replay on a further
       LBAD, one LRTY for an LBAD with nothing outstanding, credits per class in letter order, and the
       advertisement on every entry to U0. The partner advertises four buffers per class and frees a buffer a set
       number of cycles after the header arrives. On request it drops a set number of its LGOOD_n, holds its
       LGOOD_n back until a test lets them go, withholds its LCRD_x, flips a CRC-16 bit of a chosen resent header,
       or tags one DPP byte so that the cycle it enters the hub is recorded.
   * - LMP exchange
     - After every training from Polling the host and each device run port configuration from their own side.
       Each sends Port Capability. The host sends Port Configuration once the hub's Port Capability has arrived
       and counts as configured when the hub's Response arrives. A device answers the hub's Port Configuration
       with a Response and counts as configured when that Response is acknowledged. Neither sends a TP, DP or
       ITP before it is configured, and each LMP goes ahead of other headers as a Type 1 header with its own
       sequence number and credit. The partner checks the order and subtype of every LMP from the hub, its DW0
       bits 31:9, DW1 and DW2 against the payload registers as last written, and that no TP, DPH or ITP arrives
       before its side of the exchange is complete. A test can delay, withhold, corrupt (bad CRC-16) or lose
       (damaged start set) the next LMP of a subtype, or send any LMP. The exchange runs in every top-level
       test, so no test relies on a port being configured from its entry to U0.
   * - Power management
     - The host and each device answer LGO_U1 and LGO_U2 with LAU when the state is enabled in the model and
       nothing is queued or unacknowledged on their side, and with LXU otherwise, and always accept LGO_U3.
       After LAU they enter the state on LPMA or on PM_ENTRY_TIMER expiry (9 µs). As initiators they send
       LGO_Ux at a test's request, answer LAU with LPMA (unless told to withhold it), stay in U0 on LXU, and
       request Recovery when neither arrives within PM_LC_TIMER (5 µs). Their own headers wait from LGO_Ux or
       LAU until the handshake ends. A device holds a crossing LGO_Ux until the hub answers its own request, and
       the host answers a crossing LGO_Ux with LXU. A test can make the partner refuse, withhold its answer or
       its LPMA, or refuse while one of its own transfers waits for a reply or within 20 µs of an ERDY it sent,
       as a device in the middle of a transaction would (set in the power mix only). The partner reports a hub
       request for U1, U2 or U3 without an accepted handshake for that state, a handshake after which the hub
       does not request the state within PM_ENTRY_TIMER (10 µs allowed), a header that arrives after the hub's
       LGO_Ux or LAU while the link is still in U0 and the request was not refused, LAU, LXU or LPMA with no
       request outstanding, and LAU from a downstream port whose own request crossed the device's.
   * - Host and devices
     - The host sends TPs and DPs to a device by Route String and Device Address and answers every DP from a
       device with an acknowledgment TP, or with a retry TP when its CRC-32 failed, it ended with DPPABORT or it
       was lost. Devices answer requests, acknowledge or retry DPs in the same way, and send their own DPs
       upstream. A deferred header that comes back to the host marks its transfer as deferred, and a device that
       receives a DF copy answers with an ERDY TP, after which the host sends the transfer again. The host keeps
       its acknowledgment and response TPs too, and sends one again when a device answers its DF copy with ERDY,
       because a reply deferred to a device in U1 or U2 reaches that device only as the copy. In top_random
       and top_goodput the host also sends an ITP every 2,250 cycles, which is the bus interval of 125 µs scaled
       down by 25. Each device model checks the ITP copies it receives (see Scoreboard checks).
   * - APB driver and mailbox
     - Accesses registers from the register table and checks that every access outside reset completes in two
       cycles. A polling task drains ``MBX_RX`` into the scoreboard and a task sends controller packets through
       ``MBX_TX``.
   * - Wire monitor
     - Parses the symbols taken on ``tx_sym_o`` and those presented on ``rx_sym_i`` of chosen ports into headers,
       link commands and DPP start and end sets, each with the cycles of its first and last symbol, and records
       every change of ``link_req_o``. The power management tests of ``lnh_tb_tests_pm.svh`` time the timers and
       check the order on the wire from these records.

Each header carries a unique identifier in DW2 (the origin in bits 31:28 and a serial number below it). The
testbench protocol uses DW1 bits 3:0 for its own message kind and bits 31:16 for a DPP length or for the serial
number that a reply refers to. The DPP bytes are a function of the identifier, so every receiver can check them.

Simplifications
---------------

The partner runs PENDING_HP_TIMER at 12 µs (within the +50 % tolerance of 10 µs) and requests Recovery on
expiry. It does not run CREDIT_HP_TIMER, sends LUP or LDN only when top_idle asks, and checks every LUP and LDN
(see Scoreboard checks). It sends LGO_Ux only when a test asks and runs no inactivity timers of its own. The
payloads of the LMPs it sends are test patterns, because the digest lays out no LMP field. Polling and Recovery
are much shorter than on a real link, so that tests stay short.

Reference model
===============

``lnh_ref.c`` holds the CRC functions and the hub's routing and ordering rules. It checks its CRCs at start by
the residuals of the specification and by the CRC-32 of the usual nine-digit check string.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Function
     - Use
   * - ``lnh_ref_config``, ``lnh_ref_port``, ``lnh_ref_configured``
     - Hub Depth, DEPTH_VALID, HUB_ADDR and TT_PERIODIC, and the state and speed of each link. A downstream port
       counts as configured from the cycle its device sends the Port Configuration Response
       (``lnh_ref_configured``) until its link goes down.
   * - ``lnh_ref_route``
     - Predicts forwarding to a port, delivery to the controller, a MISROUTE drop, deferral with or without a
       copy (and the DF and Hub Depth values), and the LMP and ITP drops. A Hub Depth above 4 counts as not
       valid.
   * - ``lnh_ref_class``
     - The credit class of a header.
   * - ``lnh_ref_expect``, ``lnh_ref_deliver``
     - Keep one queue per ingress, egress and class in arrival order. A delivery is accepted only at the head of
       its queue. A header that arrives twice, out of its queue order or where it was not expected is reported.
   * - ``lnh_ref_power_mix``
     - While set, a header to a downstream port in U1 or U2 is predicted as forwarded, because in
       top_random_lpm the state a header meets at routing is not known when it is sent. The deferred copy then
       stands for the forwarded header and the DF header at the host is tolerated.
   * - ``lnh_ref_flush``, ``lnh_ref_forget``
     - Mark headers that the hub may discard (a link that goes down, a core reset) or that may never have been
       stored (unacknowledged when the ingress link went down).
   * - ``lnh_ref_itp_unit``, ``lnh_ref_itp_targets``
     - ``ITP_UNIT`` as last written, and the set of downstream ports that get a copy of an ITP from a given
       ingress. A port gets one when it is in U0 and configured, and an ITP from a downstream port gets none.
   * - ``lnh_ref_expect_itp``, ``lnh_ref_itp_supersede``
     - Queue a copy with the host's Type 1 headers to its port, and let the waiting copies be skipped once a
       later ITP is sent or their port leaves U0.
   * - ``lnh_ref_itp_window``
     - The Correction window of a copy from the received Correction C and the residence of R cycles:
       C + floor(R × ``ITP_UNIT`` / 2^16) and one more, each limited to 1FFFh.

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
* In U0 the hub must offer a word on ``tx_sym_o`` before the idle window of Timer and register checks has passed
  since the last word the PCS took, so an idle link gets its LUP or LDN in time. Once the hub offers a word that
  the PCS does not take, this watch stops until a word is taken, and top_idle_stall and the cut-through tests
  (top_cut_stress, top_cut_replay, top_cut_idle) check the interval across such stalls. An interval that starts
  within 1,024 cycles of a write of ``US_CYCLES`` or ``IDLE_US`` is not watched either, because the specification
  does not say when a written value takes effect. The watch runs on every port in every top-level test.
* In top_cut_replay, top_ingress_pause and the replay tests of port 0 each partner checks the answer to its own
  LBAD. A header that starts after the cycle in which the LBAD's last symbol is on ``rx_sym_i`` and before LRTY
  must have the first symbol of its start set on ``tx_sym_o`` within 8 cycles of that cycle, not counting the
  cycles in which ``tx_ready_i`` holds a word back, as the packet in progress of the specification does. At eight
  symbols a cycle two headers can start in that time. LRTY must then follow within the window of Timer and register checks. After LRTY the partner
  must receive, in order and with DL set, every header from the damaged one up to LRTY (a header sent twice
  before LRTY counts once), and each DPH among them with its whole DPP, ended by DPPEND or by DPPABORT. Whether a DPP may end with DPPABORT is left to the DPP
  checks of the test.
* The hub never sends a new header to a partner without a free buffer in its class, so its remote credits stay
  within the advertisement.
* In top_dpp_bad_random, top_errors and top_x2_errors ``DPP_BAD`` of every port must lie in the range that its
  PCS model predicts (see below).
* While ``rst_ni`` is low, ``tx_sym_o`` is not valid, ``link_req_o`` is ``RETRAIN``, and ``irq_o`` and
  ``pready`` are low (concurrent assertions).
* At the end of each phase every expected header has arrived.
* Every LMP from the hub comes in the order of the exchange for its port, with the expected subtype and with DW0
  bits 31:9, DW1 and DW2 equal to the payload registers. No TP, DPH or ITP reaches a partner before its side of
  the exchange is complete.
* The hub requests U1, U2 or U3 only after a handshake that accepted that state, and within PM_ENTRY_TIMER of it.
  No header reaches a partner after the hub's LGO_Ux or LAU while the link is still in U0, unless the request was
  refused.
* Every ITP copy arrives at most once at each port. The reference model queues it as a Type 1 header from the
  upstream port, so it must leave after every Type 1 header the host sent to that port before the ITP and
  ahead of every one sent after it. A copy may be skipped only once the host has sent a later ITP or the port
  has left U0. Its DW0, DW2 and
  every DW1 bit outside Correction are as sent, and DF is clear. A copy that a port skips, because a later ITP
  reached it first, counts as replaced, and on clean links the replaced copies of each port must equal its
  ``ITP_MISS``. On clean links every port that the reference model names gets each ITP or a counted
  replacement, and no other port gets one.
* The Correction of a copy's first transmission lies in the window of ``lnh_ref_itp_window``, with R counted
  from the cycle the last symbol of the ITP is on ``rx_sym_i`` of port 0 to the cycle the first symbol of the
  copy's start set is taken. On clean links the host's accepted (last) transmission is used. Under corruption R
  is counted from the host's first transmission and the lower end of the window is the received Correction,
  because the device may miss a transmission whose start set was hit. Every later transmission of a copy must
  carry DL and the Correction of the first, and on clean links the first transmission carries the DL of the
  host's accepted transmission.

Each PCS model reads the stream toward the hub as the hub gets it, damage included, with a receiver of the
interface specification. It recognizes framing sets by three of four symbols, checks each header's CRC-16, CRC-5,
symbol kinds and sequence number, ignores every header and DPP from a refused header until it accepts an LRTY,
reads the Gen 2 replica, and follows the link out of U0 and down. A DPP that follows an accepted DPH counts in
``DPP_BAD`` when its CRC-32 fails, it ends with DPPABORT, it runs over 1,024 bytes, another set comes before its
SDPSTART, or the link leaves U0 inside it and returns to U0 without going down. The DPP of a refused header, and
every DPP that arrives while the receiver ignores, counts nothing. The prediction is a range, and three cases
widen it by one each, because the specification leaves their count open: a control symbol inside a DPP whose
CRC-32 checks over the bytes, a damaged replica of an accepted DPH, and an accepted DPH whose DPP has not begun
when the link leaves U0. A hit that changes a symbol's kind can move a framing set, and a header accepted less
than 100 cycles before the link leaves U0 may not have been taken by the hub. From either event until the link
goes down the model bounds the count only by the number of DPPs sent. Header faults of the partner and flipped
data bits therefore leave the range exact, but for a hit replica, while the corruption of top_errors, which also
changes symbol kinds, gives a loose upper bound after its first such hit.

Test plan
=========

Every test prints one line ``PASS name`` or ``FAIL name: reason``, stops at a cycle watchdog, runs on fixed seeds
and starts the design from random initial values (``--x-initial unique``). ``make test`` runs them through
``dv/top/rules.mk`` and also stops a test after 1,800 s of wall time (``TEST_TIMEOUT``), which then fails,
because a run whose simulation time stops advancing never reaches its watchdog. Finding numbers refer to the
table in the design review document.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - Stimulus and checks
     - Covers
   * - top_models_loopback
     - Host and device models back to back over two PCS models, no hub. Clean and corrupted traffic at Gen 2 and
       Gen 1, a lost header, an LBAD during a replay, a lost LGOOD at the wrap, a lost LRTY, commands with one bad
       copy and with copies that disagree, and a hit Length field. Then the LMP exchange between the two models
       with one LMP hit by a CRC error each way, and the power management handshake with the host in the hub's
       place: U1 from the host, U2 from the device, a refusal, and an LGO_U2 left unanswered until PM_LC_TIMER.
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
     - Random corruption of 300 ppm both ways. Each PCS model counts the headers that its receiver must refuse:
       in each U0 period, the first header whose 16 bytes took a hit, when that hit is the only one in the header,
       its start set and its replica, no two hits of the period so far lie within 24 symbols, and the link then
       stays in U0 for 20 µs. Each port's ``LBAD_SENT`` and each partner's LBADs must reach that count. Rounds of
       40 TPs and empty DPs at 2,000 ppm follow, ten at most, until such a header has passed each way, and the test
       fails if none has. Then a lost TP followed by Type 2 DPs (``SEQ_ERR``), an LBAD during a replay (``REPLAY`` of 2 or
       more), a lost LGOOD at the 15 to 0 wrap in each direction, commands with one bad copy (no Recovery) and
       with copies that disagree (``LCMD_DROP``), a Gen 2 DPH with a hit Length field and an intact replica
       (one LBAD, one ``HDR_ERR``), and a lost LRTY. Last, an LBAD from the hub during the host's replay: the
       host's TP fails its CRC-16 with two DPHs behind it, and in the replay the second resent header fails
       again. The host must meet the second LBAD with its oldest header already resent, replay twice, and port 0
       must count two ``HDR_ERR`` and two ``LBAD_SENT`` and no ``RECOVERY``. ``DPP_BAD`` of every port must lie
       in the range the PCS models predict over the random corruption and its rounds of short headers.
     - Required corner cases 1 to 4, R7, R8, R12
   * - top_random
     - Random traffic on fixed seeds with random speeds, backpressure, SKP insertion and slow partner buffers,
       plus controller traffic and ITPs, in both builds. Four rounds of 120 transfers in ``make test`` and of
       250 in ``make test-long`` (top_random_long_small, top_random_long_large).
     - Ordering and credits under load, ITP under load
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
   * - top_lmp
     - Both builds. The exchange on every port at the reset payloads with every link at Gen 2, then with new
       values in the nine payload registers after every link is taken down in mid-traffic and trained at Gen 1.
       Each partner checks the order, subtypes and payloads, and ``LMP_STATE`` must read DONE on every port 64
       cycles after the partners see the exchange complete. A device withholds its Response: ``LMP_STATE`` must
       not read DONE, a TP and a DP from the host come back deferred without a copy, and a TP from that device
       is acknowledged, dropped and counted (``UNCFG_DROP`` 1) and does not reach the host. The host withholds
       its Port Configuration: a TP and a DP from two devices must not reach it until it sends it.
       A device's Port Capability with a bad CRC-16 (one ``LBAD_SENT``), the hub's Port Capability hit at the
       partner (one LBAD, resent with DL), and the host's Port Configuration lost whole (resent after the host's
       PENDING_HP_TIMER and Recovery). Each defined subtype from the host and from a device reaches the LMP
       receive queue raw with its port and sets ``LMP_RX``, subtypes 0, 9 and 15 count one ``LMP_DROP`` each, and
       configuration LMPs out of order are captured and leave ``LMP_STATE`` at DONE. LMPs written to
       ``LMP_TX_DW0..2`` arrive as written on two downstream ports and the upstream port and set
       ``LMP_TX_DONE``. ``UNCFG_DROP`` reads zero elsewhere.
     - Port configuration, LMP dispatch and capture, LMP payload registers
   * - top_lpm
     - Both builds, ports 0, 1 and 3 at Gen 2 and the others at Gen 1. At the reset ``LPM_CFG`` the hub refuses
       LGO_U1 from a device and LGO_U2 from the host (``LPM_REJECT`` 1 each). With U1 and U2 accepted, every
       downstream port enters U1 and U2 from its device and U1 from the hub's U1 timeout, each left by a device
       wake, and ``LPM_ENTRY`` must read 3. The host takes port 0 to U1 and U2. The hub refuses with a header
       unacknowledged, with headers queued behind withheld credits and with a 1,024-byte DP on its way out, and
       accepts with ``FORCE_PM_ACCEPT`` set and a header unacknowledged. A device refuses the hub (``LPM_REJECT``
       1), and after the port has been busy a device leaves LGO_U1 unanswered: the hub must request Recovery 4 to
       5 µs after the LGO_U1 (100 cycles allowed each way) and count one ``RECOVERY``. A device that withholds
       LPMA must see the hub request U1 8 to 9 µs after its LAU. At ``US_CYCLES`` 45, LGO_U1 must follow the end
       of the last header by 3 to 4 µs at a U1_TIMEOUT of 3, U2 must follow in U1 at 256 to 257 µs for a
       U2_TIMEOUT of 1, and with U1 disabled LGO_U2 must follow at 256 to 257 µs (100 cycles allowed for the
       handshake). These timings start 900 cycles after the write of ``US_CYCLES``, because the first tick after
       a write is not timed. The upstream port sends no LGO_U1 while downstream ports are in U0 and sends it once
       all are in U1. ``U3_REQ`` takes a downstream port to U3 with one LGO_U3, ``RESUME`` brings it back, and a
       device wake from U3 sets its ``PORT_CHANGE`` bit and ``LINK_CHANGE``. The host's LGO_U3 is accepted with
       a header queued. PM_LC_TIMER and PM_ENTRY_TIMER run at ``US_CYCLES`` 450. Every port must have raised a
       U1, U2 or U3 request in U0 that the LTSSM check of the port model timed, and every downstream port one
       that followed an LPMA of the hub. The counts are printed.
     - Power management, both PM timers at full length, V12
   * - top_u3_stranded
     - Both builds, port 1 at Gen 2 in the small build and Gen 1 in the large, Hub Depth 2. ``U3_REQ`` while a
       header to port 1 is unacknowledged: no LGO_U3 may leave until the device lets its LGOOD_n go. Then, in
       two rounds, the device withholds its credits while the host sends six TPs and five DPs more than port
       0 has Type 2 buffers (seven in the small build, nine in the large), of 64 bytes and up, to port 1, so
       that the upstream port's Type 1 buffer holds a TP and every Type 2 buffer holds a DPH when ``U3_REQ``
       takes the port to U3. Those and every header still at the host must reach
       the host deferred, with DF, Hub Depth 2 and no DPP (no SDPSTART on port 0 meanwhile), in their queue
       order, and the device must receive nothing more. After a device wake the host and every partner must
       hold the hub's full advertisement again, and the same thirteen headers must reach the device.
     - U3 with headers queued (S2), LGO_U3 with nothing unacknowledged
   * - top_lgo_crossing
     - Both builds, ``US_CYCLES`` 45 and a Recovery of 300 cycles in the LTSSM model. Port 1's device sends LGO_U1
       at 51 points 4 cycles apart after the write of a U1_TIMEOUT of 2, around the hub's own LGO_U1, and the host
       sends LGO_U1 at 31 points 4 cycles apart after the last downstream port reaches U1. At least one request
       per port must cross the hub's, every round must end with exactly one entry to U1, and a downstream port
       must answer a crossing request with LXU.
     - Crossing requests (S5)
   * - top_lgo_gate
     - Both builds, port 1 at Gen 2 in the small build and Gen 1 in the large, ``US_CYCLES`` 20 and a Recovery of
       300 cycles in the LTSSM model. A TP from the host to port 1 in every cycle from 24 before to 48 after the
       device's LGO_U2, and in every cycle from 20 before to 20 after the hub's LGO_U2 from its U2 inactivity
       timeout (timed from a primer TP, the delay taken from a round without a probe). Each TP must reach the
       device exactly once, directly or as a deferred copy after a wake, no header may arrive after the hub's
       LGO_U2 or LAU while the link is still in U0, and no word may be sent to the port outside U0.
     - Entry gate (R3), required corner case 5 with the request from the hub and from the device
   * - top_lpm_faults
     - Both builds, ports 0, 1 and 3 at Gen 2 and the others at Gen 1. The partner model damages both copies of one
       of its own link commands on the wire, drops one LPMA of the hub as lost on the wire, or sends its LGO_Ux
       just after the hub's has reached it, so that the hub sees a crossing. A lost LGO_U1 and LGO_U2 of a device
       and a lost LGO_U1, LGO_U2 and LGO_U3 of the host must get no answer and no entry, and end in the partner's
       own PM_LC_TIMER and Recovery. A device and the host that withhold LPMA must see the hub request the state 8
       to 9 µs after its LAU (U2 at a device, U1, U2 and U3 at the host). At ``US_CYCLES`` 45: a device refuses the
       hub's LGO_U2 (``LPM_REJECT`` 1, the link stays in U0). A device's LAU to the hub's LGO_U2 is lost, and the
       hub must request Recovery 4 to 5 ticks after the LGO_U2 (100 cycles allowed each way) and count one
       ``RECOVERY``. With ``U3_REQ`` the LAU to the first LGO_U3 is lost, and the port must send LGO_U3 again after
       the Recovery and reach U3. Lost twice in a row, the port must give the request up after two LGO_U3 and stay
       in U0. The hub's LPMA after LGO_U1, LGO_U2 and LGO_U3 on a downstream port is lost, and the device must
       enter once on its own PM_ENTRY_TIMER. The hub's LGO_U2 and LGO_U3 are crossed by a device's LGO_U1 and the
       hub's LGO_U1 by a device's LGO_U2, and each must end in the hub's state with ``LPM_ENTRY`` and
       ``LPM_REJECT`` 3. The upstream port, with every downstream port in U1 and then in U2, sends LGO_U1 and
       LGO_U2, and the host refuses each, loses its LAU to each (Recovery 4 to 5 ticks later), enters on its own
       PM_ENTRY_TIMER after a lost LPMA, and crosses LGO_U1 with LGO_U2 and LGO_U3 and LGO_U2 with LGO_U1, reaching
       its own state. Last, traffic both ways on every downstream port.
     - Power management faults, crossings of LGO_U2 and LGO_U3
   * - top_lost_response_ack
     - Both builds. The upstream link is trained again six times, and each time the host damages the CRC-5 of
       both copies of its LGOOD_n for the hub's Port Configuration Response. The host's first header after the
       Response is a TP, a DPH or an ITP at Gen 2, and a DPH at Gen 1, and no other header follows it for
       1,000 cycles. In two more rounds (a TP at Gen 1, an ITP at Gen 2) the host holds its Port Configuration
       for 2,000 cycles while every device sends a TP and a DP upstream, so that the hub sends them behind the
       unacknowledged Response. A TP and a DP each way on every downstream port follow. Every header must arrive
       exactly once and in order, the ITP must reach every downstream port, ``UNCFG_DROP`` must stay at zero on
       every port, ``LCMD_DROP`` and ``RECOVERY`` of the upstream port must read 1 and ``LMP_STATE`` must read
       DONE.
     - T2
   * - top_lost_advertisement
     - Both builds, port 1 at Gen 2 and port 2 at Gen 1. The device starts Recovery, a U1_TIMEOUT of 01h is
       written while the link is in Recovery, and the device damages both copies of its advertisement on the
       return to U0. The hub must send no LGO_U1 until PENDING_HP_TIMER has taken the link through Recovery
       again (10 to 11 µs after the U0 entry, 20 cycles allowed), and in a second round it must answer the
       device's LGO_U1, sent 300 cycles after the U0 entry, with LXU. After the second Recovery the hub must
       send LGO_U1 at least 1 µs after the U0 entry and the link must reach U1. ``RECOVERY``, ``LCMD_DROP`` and
       ``LPM_ENTRY`` must read 1, and ``LPM_REJECT`` 1 in the second round and 0 in the first.
     - T6
   * - top_lost_advertisement_u2
     - Both builds, ``US_CYCLES`` 45, port 1 at Gen 2 and port 2 at Gen 1. As top_lost_advertisement, with U1
       disabled and a U2_TIMEOUT of 01h written while the link is in Recovery. The device sends LGO_U2 100 cycles
       after the U0 entry, and the hub must answer LXU and send no LGO_U2 until PENDING_HP_TIMER has taken the link
       through Recovery again (10 to 11 µs after the U0 entry, 20 cycles allowed). After the second Recovery the
       hub's LGO_U2 must follow the U0 entry by 256 to 257 µs (100 cycles allowed) and the link must reach U2.
       ``RECOVERY``, ``LCMD_DROP``, ``LPM_REJECT`` and ``LPM_ENTRY`` must read 1. The hub's own LGO_U2 is not
       tried with the advertisement missing, because the shortest U2 timeout (256 µs) is far longer than
       PENDING_HP_TIMER.
     - T6 with U2_TIMEOUT
   * - top_pm_timers
     - Both builds, ``US_CYCLES`` 45, port 1 at Gen 1 and the others at Gen 2. Each timer is started behind a
       1,024-byte DP that is leaving on the same link, on a Gen 1 and on a Gen 2 link. PENDING_HP_TIMER: a TP
       follows the DP (from the Gen 2 host to port 1 by cut-through, and from device 1 at Gen 1 to the upstream
       port, stored whole) and the partner withholds the TP's LGOOD_n. PM_LC_TIMER: a U1_TIMEOUT of 01h is
       written once the DPH has left, on ports 1 and 2, and the device leaves the hub's LGO_U1 unanswered.
       PM_ENTRY_TIMER: with ``FORCE_PM_ACCEPT`` the device sends LGO_U1 20 cycles after the DPH has arrived, on
       ports 1 and 2, and withholds LPMA. The time from the word that holds the last symbol of the TP, LGO_U1 or
       LAU to the first cycle of ``RECOVERY`` or ``U1`` on ``link_req_o`` must lie in the window of Timer and
       register checks. Each case also checks that it was reached: the TP or the received LGO_U1 was in the hub,
       or the hub's U1 timeout was due, at least 40 cycles before the DPP's end set, and the TP, LGO_U1 or LAU
       followed that set on the wire within 24 cycles. ``RECOVERY`` must read 1 on the port after each Recovery
       case, and every header must arrive exactly once.
     - Timers from the wire (V10)
   * - top_pm_timers_long
     - top_pm_timers on the small build at ``US_CYCLES`` 450, run by ``make test-long``, without the PM_LC_TIMER
       cases, because the shortest U1 timeout (2 ticks of 900 cycles at most) then outlasts a Gen 2 DP and
       LGO_U1 is no longer decided while the DP leaves.
     - The timers behind a DP at full length
   * - top_u3_picked
     - Both builds, port 1 at Gen 1, Hub Depth 2. In each round a TP for port 1 is ready in the hub (the link in
       U0 with a credit for it) when ``U3_REQ`` is written. First the device holds back its LGOOD_n while the host
       sends one ITP after another, each after the copy of the one before has reached port 1, until a copy does
       not come, which finds the hub's replay window (7 headers at Gen 1). In the next round the copies fill
       exactly that window, the host sends a TP and a 64-byte DP to port 1, ``U3_REQ`` is written 100 cycles after
       the DP is in, and the LGOOD_n are let go 50 cycles later. Then the TP waits behind a 1,024-byte DP to
       port 1 that is still leaving, with a 64-byte DP behind it, the PCS of port 1 holds ``tx_ready_i`` low from
       before the TP arrives until 100 cycles after the write, and the write follows the TP's last symbol on
       ``rx_sym_i`` by 8 to 20 cycles in steps of 2. Every header must reach the device before LGO_U3 or come
       back to the host with DF and Hub Depth 2 and no DPP, never both, and the device must receive nothing after
       LGO_U3. A round reaches the case when its TP had been ready for at least 40 cycles (the forwarding target)
       without being on the wire at the write and came back, and the test fails unless at least one round reaches
       it. The count of such rounds is printed. Only the round behind the full window reaches it, because the hub
       sends the TP in the rounds behind a DP and with ``tx_ready_i`` low, and in the sweep the TP comes back only
       for writes up to 12 cycles after it, before it has been ready for 40.
     - U3 return of a header picked but not yet sent (S2)
   * - top_lpm_enable
     - Both builds, ``US_CYCLES`` 45. ``LPM_CFG`` of ports 0, 1 and N reads back every field as written, with
       U3_REQ and RESUME as zero. With every downstream port in U2, the upstream port at a U1_TIMEOUT of 02h and a
       U2_TIMEOUT of 01h with U1_ENABLE and U2_ENABLE clear must send no LGO_Ux in 300 ticks, and after the host's
       LGO_U1 it must go from U1 to U2 256 to 257 µs (100 cycles allowed) after a TP to the controller.
       U2_ENABLE with U2_TIMEOUT FFh (the host's 00h) must give LGO_U2 and U2, both enables with U2_TIMEOUT 00h
       must give LGO_U1 and U1 and no U2 in 300 ticks, and U1_ENABLE alone with every downstream port in U1 and
       U2_TIMEOUT FFh must give LGO_U1 and no U2 in 300 ticks. Both enables on a downstream port with U1_TIMEOUT
       FFh give no LGO_Ux in 40 ticks.
     - U1_ENABLE, U2_ENABLE, the upstream U2 inactivity timeout (V3)
   * - regs_header
     - Compiles ``sw/include/lnh_regs.h`` with every register offset, the port counters used by the power tests
       and every ``LPM_CFG`` field typed in from the register table of the specification, and fails on any
       difference.
     - Register header
   * - top_random_lpm
     - top_random in both builds with power transitions and errors mixed in, four rounds of 150 transfers. One
       symbol in 2 × 10^4 is corrupted on every link in both directions. Each downstream port has a U1_TIMEOUT of
       1 to 3 µs and a U2_TIMEOUT of 256 µs, and the upstream port accepts U1 and U2 and starts neither. Every 200
       to 2,200 cycles a random partner sends LGO_U1 or LGO_U2, while partners in U1 or U2 wake their link when
       they have something to send or at random. The partners refuse LGO_Ux while they wait for a reply (see
       Power management above). Without that a reply deferred to a device in U1 is asked for again by ERDY and
       meets the link in U1 again, and the traffic drains too slowly for the test. Under this traffic the
       upstream port is nearly always busy, so the host's requests are mostly refused, as the Responder rule
       says. After each round the traffic drains and, with the random requests and wakes held, one quiet window
       follows:

       1. The host sends LGO_U1 once its link has carried nothing in either direction for 20 cycles and it holds
          every credit of the hub. The hub must answer LAU and the link must reach U1 (LXU fails the test).
       2. The same with LGO_U2.
       3. The upstream port gets a U1_TIMEOUT of 2 µs while the downstream ports reach U1 on their own timeouts.
          Port 0 must reach U1 within 40 µs.
       4. The ITP stream is held, because each ITP restarts the upstream port's inactivity count, and
          ``US_CYCLES`` is 45. The upstream port gets a U2_TIMEOUT of 256 µs, the downstream ports go from U1 to
          U2 on their U2 inactivity timeout, and port 0 must reach U2 within 700 ticks. No downstream port may be
          left in U1.

       In windows 3 and 4 port 0 must send no LGO_Ux that its ``LPM_CFG`` does not enable, and none while a
       downstream port is in a shallower state than the one it asks for. A lost command in a window ends the
       handshake at the partner's PM_LC_TIMER, and the request is repeated up to three times. The reference
       model predicts a header to a port in U1 or U2 as forwarded (``lnh_ref_power_mix``), so its deferred copy
       stands for it and the DF header at the host is tolerated. Every header must arrive exactly once and in
       order, no word may reach a port outside U0, no entry gate may be broken, the partners must see no
       LGOOD_n or LCRD_x out of order, and every port, the upstream port included, must have entered U1 and U2.
       ``LPM_ENTRY`` and ``LPM_REJECT`` of each port must equal the LAU and LXU its partner sent and received,
       unless a link command was lost whole on that link.
     - Power management under load and errors, upstream initiation
   * - top_perf
     - Both builds. Forwarding latency for a TP and a DPH at each speed pair, LBAD latency on idle links (one
       header with a bad CRC-16 from each side of every downstream port), and bulk IN throughput from one Gen 2
       port with the upstream link trained first. Every figure is checked against its target except the DPH
       from Gen 1 to Gen 2, which must wait for its whole DPP and is only printed.
     - Targets, R10, R11
   * - top_forward_gen1
     - Both builds, ports 0 and 2 at Gen 1x1. Port 2's partner sends no SKP, and port 0's PCS sets
       ``tx_ready_i`` at the full Gen 1x1 word rate (250 words in 1,800 cycles). Thirty DPHs of 16 to 1,024
       bytes, one at a time, go from port 2 to the host with random idle time between them. The latency from the
       DPH's last symbol on ``rx_sym_i`` to the first symbol of its start set taken on ``tx_sym_o`` is asserted
       at 40 cycles. ``make test-long`` runs 300 DPHs.
     - Forwarding target
   * - top_ack_latency
     - Both builds, every link at Gen 2. Acknowledgment latency with every port loaded (worst case, and worst
       case with no packet in progress on that link) and LBAD latency with every port loaded (every other TP
       in each direction sent once with a bad CRC-16).
     - Acknowledgment target, R9
   * - top_ack_loaded, top_ack_loaded_gen1
     - Both builds, port 0 at Gen 2 (top_ack_loaded) or at Gen 1 (top_ack_loaded_gen1, ``+speeds=aa``), the
       downstream ports at Gen 2 and Gen 1 in turn from port 1. Every partner keeps 1,024-byte DPs queued, the
       host to every downstream port and each device to the host, and sends a TP at random times while it holds
       a credit for one, for 30,000 cycles. Then for another 30,000 cycles on the same load one header in 20
       from every partner carries a bad CRC-16. The worst LGOOD_n of the first window and the worst LBAD of the
       second, over the links of each speed, are asserted at 120 cycles and at the deadline of the
       specification (675 cycles at Gen 2, 1,350 at Gen 1). ``make test-long`` runs both at 200,000 cycles a
       window.
     - Acknowledgment target, R9
   * - top_ack_idle
     - Both builds, every link at Gen 2, with both phases of top_ack_latency. Every LGOOD_n and LBAD for a header
       whose last symbol is on ``rx_sym_i`` while the hub's transmit side of that link is between packets must be
       complete at the partner within 120 cycles of that symbol. A packet runs from the first symbol of its start
       set to the last symbol of the header, or for a DP to the last symbol of its DPP, and a link command is not
       a packet. A start set whose first symbol is taken in the cycle of the header's last symbol counts as a
       packet in progress. Every port must get such a header, and ``RECOVERY`` and ``NO_CREDIT`` must read zero.
     - Acknowledgment target between packets, R9
   * - top_ingress_pause
     - Both builds, device 1 at Gen 1 and device 2 at Gen 2, first with the upstream port at Gen 2 and then at
       Gen 1. Device 1 sends a 1,024-byte DP to the host and, once its DPH is acknowledged, holds the DPP back and
       sends nothing until its link enters Recovery (first round) or goes down for 300 cycles (second round).
       Meanwhile the host and device 2 exchange TPs, the host takes one header from the hub as damaged, and once
       the upstream link has been quiet for 200 cycles the host sends an LBAD of its own, which must draw LRTY.
       Device 2's TPs must reach the host while the DPH waits, because a DPH whose DPP has not begun is not
       ready. The upstream link must take no Recovery and ``RECOVERY`` of port 0 must read zero. Every LGOOD_n
       to the host must arrive within the acknowledgment deadline of the specification (1.5 µs at Gen 2, 3.0 µs
       at Gen 1), and the LRTY and resend checks of Scoreboard checks apply on port 0. The DPH must not reach
       the host while its DPP is held, must reach it exactly once afterwards, and its DPP must end with
       DPPABORT. The device's transfer completes on the host's retry. After the link-down round the retry meets
       port 1 down and comes back deferred, so the test closes the transfer.
     - A Gen 1 ingress that pauses between a DPH and its SDPSTART, W2
   * - top_goodput
     - Bulk IN and OUT with 1,024-byte DPs on every port plus control TPs and ITPs, first clean and then with one
       symbol in 10^4 corrupted on every link in both directions, on the same seed. Every transfer must complete
       and no header may be lost, duplicated or reordered.
     - Recovery under errors, R12, ITP under errors
   * - top_goodput_lpm
     - top_goodput with 150 transfers, both builds, with the power mix of top_random_lpm running through the
       run with errors (without its quiet windows). Every transfer must complete, no header may be lost,
       duplicated or reordered, the entry gate and U0 checks of top_random_lpm apply, and every downstream port
       must have left U0. The ratio to the clean run is printed without a target, because the goodput
       requirement is set for links that stay in U0.
     - Power management under bulk traffic and errors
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
       order, and ``RECOVERY`` reads 1 on the two ports and 0 on the others. Then the partner of port 3 damages
       both copies of the LGOOD_n it sends on entry to U0 after a Recovery, so that the hub never gets the
       advertisement and must request Recovery within the PENDING_HP_TIMER window. ``RECOVERY`` and
       ``LCMD_DROP`` of port 3 must read 1, and TPs both ways pass afterwards.
     - PENDING_HP_TIMER, CREDIT_HP_TIMER
   * - top_timers_long
     - top_timers with CREDIT_HP_TIMER at ``US_CYCLES`` 450 (2.25 million cycles), run by ``make test-long``
       outside ``make test``.
     - CREDIT_HP_TIMER at full length
   * - top_itp
     - Both builds, Gen 1 on ports 1 and 3 and Gen 2 elsewhere. Single ITPs with each egress idle at ``ITP_UNIT``
       010000h and 034000h, behind a 1,024-byte DP already leaving on each port in turn, with ``tx_ready_i`` held
       low in 70 % of the slots on every egress, and with each device rejecting its first copy (the resend must
       keep the Correction and set DL). Received Corrections of 1FFEh and 1FFFh must saturate. An ITP that the
       hub takes only on the host's resend carries DL to every copy. Port 1 withholds its credits while a copy
       waits, so that the next ITP replaces it (``ITP_MISS`` 1), once at the reset ``ITP_UNIT`` and once at
       ``ITP_UNIT`` 0, where both ITPs carry the same stamp. An ITP from port 2 is dropped (``ITP_DROP``).
       Ports in U1, U2, U3 and down, and then a port in Recovery, get no copy and stay in their state. A port
       whose partner withholds its Port Capability after a retrain gets no copy. Last, ITPs between TPs on every
       link. Every copy is checked as under Scoreboard checks.
     - ITP multicast and Correction
   * - top_itp_gen1
     - Both builds, the upstream port at Gen 1. Single ITPs with every downstream port at Gen 1, then behind a
       512-byte DP already leaving on each port in turn. Each downstream port in turn is taken down and trained at
       Gen 2, with ITPs after each change, then ITPs at ``ITP_UNIT`` 034000h with every egress at Gen 2, and each
       port in turn back to Gen 1. The upstream port is then trained at Gen 2 with every egress at Gen 1. Last,
       ITPs between TPs on every link. Every copy is checked as under Scoreboard checks, and ``ITP_MISS`` must
       match the copies the devices saw replaced.
     - ITP multicast at every speed pair on every port
   * - top_stream
     - Both builds. Every downstream port streams 1,024-byte DPs to the host and receives them from it, with SKP
       in 2 % of the lanes and inside each DPP as far as the margin of the rate rules allows
       (``lnh_tb_pcs_limit``), first with a Gen 2 host and then a Gen 1 host, with ports 1, 3, 5 and 7 at Gen 1 and the
       others at Gen 2, so that every speed pair is crossed. Any DPP that ends with DPPABORT or a bad CRC-32 fails
       the test, as do a retry and a nonzero ``TX_EDB`` or ``DPP_BAD``.
     - DPPABORT of a clean DPP under load
   * - top_cut_stress
     - Both builds. Every downstream port streams 1,024-byte DPs to the host and receives them from it, in runs
       of one to four with random pauses of up to 2,500 cycles, so that streams start and stop in the middle of
       packets on other links. Three phases: a Gen 2 host with Gen 1 devices on the odd ports, a Gen 1 host
       with the same devices, and Gen 2 throughout, five DPs per stream and phase. The PCS models
       (``lnh_tb_pcs_limit``) hold the rate rules at their limits. ``tx_ready_i`` is set as often as the rule
       of at most ⌈n·R⌉ in any n cycles allows, between random stalls of up to 600 cycles. Inside each DPP the
       ingress spends the SKP margin on SKP lanes and empty cycles, in three DPPs of five as one burst at a
       random byte among the first 200, and checks exactly that every window inside the DPP still carries
       ⌊4·n·R⌋ - 16 DPP symbols. For stretches of 100 to 1,500 cycles an ingress delivers a word in every
       cycle. Every DPP must arrive with a good CRC-32 and the bytes sent, none may end with DPPABORT, every
       header must arrive exactly once and in order, no transfer may be retried, ``TX_EDB``, ``DPP_BAD``,
       ``REPLAY``, ``HDR_ERR``, ``NO_CREDIT`` and ``RECOVERY`` must read zero, and no partner may send LBAD.
       Every speed pair of a phase must carry DPPs, and every pair that may cut through must have DPHs that
       left within 259 cycles of their header's arrival, before the whole DPP can have arrived. ``make
       test-long`` runs it with 100 DPs per stream and phase on another seed. ``IDLE_US`` stays at its reset
       value of 10, so LUP and LDN meet the stalls (``+idle_us=`` sets another value). From 2,000 cycles after
       the reset the monitor of top_idle_stall watches every port. Each LUP and LDN must be offered
       ``IDLE_US`` × ``US_CYCLES`` + 1 to (``IDLE_US`` + 1) × ``US_CYCLES`` + 4 cycles after the word before it
       was taken, also when a stall held that word across the end of the interval, and after every word taken
       another word must be offered within the upper limit. The test prints how many LUP and LDN were timed,
       the closest of them, and how many words were offered before the earliest expiry and taken after it.
     - Cut-through from the writer's window and from the pool, rate rules at their limits
   * - top_cut_replay
     - Both builds. The streams and PCS models of top_cut_stress on mixed speeds (ports 0, 2, 5 and 6 at
       Gen 2), eight DPs per stream, while a partner takes one header in 1,500 to 4,500 cycles as damaged, so
       that the hub replays DPPs whose ingress may still be writing them. The checks of top_cut_stress apply,
       except that the partners send LBAD, and ``REPLAY`` of each port must equal the LBADs of its partner.
       Each partner checks the LRTY and the resend that answer its LBAD (see Scoreboard checks), and at least
       one LRTY and one resent header must be seen.
     - Replay of a cut-through DPP, LRTY after LBAD under egress stalls
   * - top_cut_idle
     - Both builds. top_cut_stress at ``IDLE_US`` 1, so that an egress stall of up to 600 cycles can outlast the
       idle interval of 450 to 900 cycles while ``tx_ready_i`` holds a word. Its checks apply, and every LUP and
       LDN must come at least ``IDLE_US`` ticks after the previous symbol from the hub. ``make test-long`` runs
       it with ten DPs per stream and phase (top_cut_idle_long_small, top_cut_idle_long_large).
     - A LUP or LDN that falls due during a stall (review case A2)
   * - top_wire_rate
     - Large build, every link at Gen 2 with its PCS in word-per-cycle mode and no SKP, so that every port
       receives a word in every cycle while its partner has packets, and every egress reads the pool at the link
       rate. Every downstream port streams 1,024-byte DPs both ways. Every DP must arrive whole without a retry, and every port must have seen a burst of at least
       260 words, one whole DP. The FIFO assertions of the pool writers stop the run on an overflow.
     - Bank wait and pool writer queues at a word per cycle
   * - top_ecc
     - Both builds. A single-bit error in every stored word of the pool and the header store, repeated every
       700 to 1,300 cycles during bulk traffic on every port: every DPP arrives good, ``ECC_CORR`` counts, and
       ``ECC_UNCORR`` and ``HS_DROP`` stay at zero. Then single-bit and double-bit errors in a DP and in a TP held
       for port 1 while its link is in Recovery (see ECC backdoor). A single-bit error is corrected. A double-bit
       error in the DP ends its DPP with DPPABORT, counts ``ECC_UNCORR`` of port 1 and sets the interrupt, and the
       host's retry completes. A double-bit error in the TP drops it, counts ``HS_DROP`` 1 and ``ECC_UNCORR`` 1 of
       port 1 and sets the interrupt, and the host gets its credit back. Traffic on every port follows.
     - ``ECC_CORR``, ``ECC_UNCORR``, ``HS_DROP``, the ``ECC_UNCORR`` interrupt
   * - top_txecc
     - Both builds. Resends, every link at Gen 2: headers are held in the Tx header buffer of port 2 (one TP and
       two DPs from the host) and of the upstream port (a TP and a DP from each of devices 1 to 3), and their
       words are flipped before the partner's LBAD makes the hub resend them (see ECC backdoor). Single-bit: every
       held header reaches the partner intact and in the reference model's order, and ``ECC_CORR`` of the port
       counts one per resend and no other port counts. Double-bit: no header start set leaves the port after the
       flip, ``ECC_UNCORR`` of the port counts 1 and sets the interrupt, ``link_req_o`` shows RETRAIN until the
       LTSSM model reports DOWN, the link returns through Polling, the held headers are the only ones missing,
       and every credit comes back. Every other link stays in U0 without Recovery, and on the downstream port the
       other devices send DPs upstream throughout.

       First transmissions, on port 2 and the upstream port at Gen 2 and then with both at Gen 1: the port's PCS
       holds ``tx_ready_i`` low while N headers wait for it, and every word is flipped before ``tx_ready_i``
       rises. N is 3 on port 2 (one TP and two DPs from the host) and 8 or 4 on the upstream port (a TP and a DP
       from each of devices 1 to 4 at Gen 2, and from devices 1 and 2 at Gen 1). Single-bit: every held header
       reaches the partner intact and in order, no partner sends LBAD, ``REPLAY`` stays at zero, and ``ECC_CORR``
       of the port lies between N − 2 and N − 1 (N when no start set was offered during the hold), while no
       other port counts. Fewer events than N − 2 fail the test as a lost flip. Double-bit: ``ECC_UNCORR`` of the
       port counts 1 and sets the interrupt, RETRAIN is held until DOWN, no more than the two headers read
       before the flip begin on the port or reach the partner, the link returns through Polling, and the
       transfers that follow complete with every credit back.
     - Check bits of the Tx header buffer on resends and first transmissions, ``ECC_CORR``, ``ECC_UNCORR`` and
       RETRAIN on an uncorrectable word
   * - top_itpecc
     - Both builds, every link at Gen 2. The partner of port 2 rejects the copy of one ITP and is paused, so the
       copy waits in the Tx header buffer with its Correction written back, and the stored Correction is flipped
       before the partner's LBAD makes the hub resend it (see ECC backdoor). Single-bit: the resent copy carries
       DL and the Correction of its first transmission, which must lie in the reference model's window, and
       ``ECC_CORR`` of port 2 counts 1. Double-bit: no header start set leaves port 2 after the flip,
       ``ECC_UNCORR`` of port 2 counts 1 and sets the interrupt, ``link_req_o`` shows RETRAIN until the LTSSM
       model reports DOWN, the link returns through Polling, and the held copy is the only one missing. Every
       other downstream port gets its copy and every link other than port 2 stays in U0 without Recovery. The
       upstream port never sends an ITP, so its round instead puts a double-bit error in every stored
       Correction while a TP and a DP from devices wait for the host's LBAD, and the resends must arrive intact
       with no ECC event, because only an ITP copy's read checks the Correction. Then ``tx_ready_i`` is held
       low on every downstream port while an ITP arrives and every header store entry is hit by a double-bit
       error. ITP copies are made from the ITP that ``lnh_itp`` holds and read nothing from the header store,
       so every eligible port must get its copy with a Correction in the window, and ``HS_DROP``, ``ECC_CORR``
       and ``ECC_UNCORR`` stay at zero with no interrupt.
     - Check bits of the stored ITP Correction, double-bit errors in the header store while the copies of an ITP
       wait
   * - top_ecc_load
     - Both builds. DPs of 1 to 1,024 bytes both ways and TPs both ways on every downstream port, with the ITP
       stream, eight rounds per port (``+count=``). Every 150 to 550 cycles one to three pool words and one header
       store entry that the hub wrote since the last round are hit by a single-bit or a double-bit error (see ECC
       backdoor). No header or DPP may arrive changed under a good CRC, and every DPP must arrive good or end with
       DPPABORT, the latter only if a double-bit error hit one of its lines. Every header that is not delivered
       must be one whose entry took a double-bit error, and the reference model lets only those be skipped.
       ``HS_DROP`` must equal the headers lost, ``TX_EDB`` of each port the DPPABORTs its partner saw, and
       ``ECC_UNCORR`` of each port must be at least its DPPABORTs and its lost headers. ``ECC_UNCORR`` and
       ``ECC_CORR`` may not exceed the words hit by double-bit and single-bit errors, and ``IRQ_STATUS.ECC_UNCORR``
       and ``irq_o`` must be set exactly when an uncorrectable error was counted. Transfers broken by a lost
       header are started again once no traffic moves, and they may not outnumber the lost headers. The ITP
       checks, ``HDR_ERR``, ``NO_CREDIT``, ``RECOVERY`` and ``DPP_BAD`` at zero and the idle credits then apply.
     - ECC under traffic, ``HS_DROP``, ``TX_EDB``
   * - top_ecc_tail
     - Both builds. Single and double-bit errors in the codewords of a DPP's last line that hold no byte of the
       DPP, for DPs of 1,000, 13 and 56 bytes held for port 1 as in top_ecc. The DPP must arrive good without a
       retry, and ``ECC_CORR``, ``ECC_UNCORR``, ``TX_EDB`` and ``HS_DROP`` must stay at zero with no interrupt.
       A double-bit error in codeword 3 of the last line of a 1,024-byte DP comes first and must end it with
       DPPABORT, count ``ECC_UNCORR`` 1 and ``TX_EDB`` 1 on port 1 and set the interrupt, which shows that the
       flipped bits lie in a checked codeword.
     - Codewords past the end of a DPP (``doc/interface.rst``, Errors)
   * - top_idle
     - Idle links at ``IDLE_US`` 3 and 20 with ``US_CYCLES`` 450, and 20 with ``US_CYCLES`` 45, ports at Gen 1 and
       Gen 2. Over eight intervals every port must receive at least seven LUP (port 0) or LDN (ports 1 to 4), each
       within the idle window. The host then sends LDN and every device LUP, and ``LCMD_DROP`` and ``RECOVERY``
       must stay at zero. Traffic follows with the partners checking every LUP and LDN.
     - ``IDLE_US``, LUP, LDN
   * - top_idle_stall
     - Both builds, ``IDLE_US`` 2 at ``US_CYCLES`` 100. Two phases, first with the upstream port at Gen 2, device 1
       at Gen 1 and device 2 at Gen 2, then with each of the three at the other speed. Ports 0, 1 and 2 run rounds
       in turn, each starting once the port's LUP or LDN has been taken. The PCS of the port then holds
       ``tx_ready_i`` low for (``IDLE_US`` + 1) × ``US_CYCLES`` + 64 cycles, so that the interval ends inside the
       hold. The rounds hold an idle link, a link that gets a header, a link command (the LGOOD_n of a TP from its
       partner) or a DP of 512 bytes at steps of 80 cycles (``+step=``, 40 in ``make test-long``) on either side of
       the expiry, and a link whose DPP is leaving, with the hold starting at steps of twice that. A monitor parses
       the words taken and times every word offered. Each LUP and LDN must be offered no earlier than ``IDLE_US`` ×
       ``US_CYCLES`` + 1 and no later than (``IDLE_US`` + 1) × ``US_CYCLES`` + 4 cycles after the previous word was
       taken, where the 4 cycles are the allowance of the Timers section of ``doc/interface.rst``, and after every
       word taken another word must be offered within that upper limit. An LUP or LDN may not share a word with
       earlier symbols, and nothing but SDPSTART may follow a DPH that is not deferred. Each port of each phase
       must see an LUP or LDN fall due during a hold, and a header, a link command and a DPP each offered before
       the earliest expiry and held across it. The scoreboard checks apply, and ``HDR_ERR``, ``NO_CREDIT`` and
       ``RECOVERY`` must read zero.
     - LUP and LDN across a stalled PCS, a word held across the expiry (review case A2)
   * - top_irq
     - ``IRQ_ENABLE`` at reset, clear of ``IRQ_STATUS``, a Recovery request while masked (``irq_o`` must stay low
       and the status must read ``RECOVERY``), a write of zero, enable, mask by another bit, enable and clear, a
       Recovery request while enabled, and a TP to the controller with ``MBX_RX`` enabled, cleared after the
       mailbox has released it. A DP from the controller through ``MBX_TX`` with ``MBX_TX_DONE`` enabled: the bit
       must read 0 in every poll after which ``MBX_TX_STATUS`` still reads BUSY, must read 1 with ``irq_o`` high
       once BUSY has cleared, and must clear on a write of one. Recovery is caused by a held-back LGOOD_n.
       ``irq_o`` is sampled two cycles after each write.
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
     - Large build, the upstream port at Gen 1, where the host's four credits form one class. Once every credit
       is back at the hub, the host withholds its LCRD_x while four Type 2 DPs from ports 1 to 4 use them up. Every downstream port then
       sends one TP and ports 6 and 7 one DP each, and the host lets its LCRD_x go. No queued header may reach
       the host before the release, and the classes that reach it after must follow the arbitration rule for
       ``TYPE2_WAIT`` 1, 2, 3 and 4 (see Arbitration check).
     - ``TYPE2_WAIT``
   * - top_type2_wait_2x1, top_type2_wait_2x2
     - Both builds, port 0 at Gen 2x1 and at Gen 2x2. Port 0 trains again, the host holds back its Port
       Configuration until the hub's Port Capability is acknowledged, and then holds the LGOOD_n of the hub's
       Response. Meanwhile every downstream port sends two Type 2 DPs and then one TP, the controller sends a TP, and
       the host withholds every LCRD_x after its advertisement. The LGOOD_n then configures port 0 with every header
       stored and the host's whole advertisement at the hub. The classes that reach the host must follow the
       arbitration rule for ``TYPE2_WAIT`` 1, 2, 3 and 4 until the credits of a class run out, and every header must
       arrive once the host lets its LCRD_x go (see Arbitration check).
     - ``TYPE2_WAIT`` on a Gen 2 upstream link
   * - top_type2_wait_down
     - Both builds, port 2 at Gen 2x1. Port 2 sends LGO_U1 at a U1 timeout of 1 µs, which the device does not
       receive. While the entry gate holds, the host sends the port's Type 2 buffers of DPs to device 2, an ITP and a
       TP, and the controller an LMP. The device then sends LXU, and the classes it receives must follow the
       arbitration rule for ``TYPE2_WAIT`` 1 to 4. At ``TYPE2_WAIT`` 1 the round is repeated without the ITP and
       without the LMP.
     - ``TYPE2_WAIT`` at a downstream Gen 2 egress
   * - top_cut_lines
     - ``CUT_LINES`` reads 0 after reset. A 1,024-byte DP from the host to port 1 and from port 2 to the host, Gen 2
       throughout, at ``CUT_LINES`` 0, 1, 3, 7 and 2, and a 100-byte DP at 7. The DPH must leave after the cycle in
       which the start byte is on ``rx_sym_i``, and at most 40 cycles later. The start byte is the larger of the
       Gen 2 to Gen 2 start threshold of the specification and 32 x ``CUT_LINES``, or the last CRC-32 byte of a
       shorter DPP.
     - start threshold, ``CUT_LINES``
   * - top_x2_smoke, top_x2_errors, top_x2_defer, top_x2_itp, top_x2_lmp, top_x2_lpm, top_x2_random
     - The tests of the same names without ``x2``, run with ``+up_mode=2x2`` on both builds, so port 0 carries
       eight symbols a word at the Gen 2x2 rate and the host runs seven credits per class. ``top_x2_random`` runs
       120 transfers.
     - Gen 2x2 on the traffic mixes of release 1.0
   * - top_x2_cut_stress, top_x2_cut_replay, top_x2_cut_idle, top_x2_slow_egress, top_x2_ecc_load,
       top_x2_ecc_tail, top_x2_txecc, top_x2_itpecc
     - top_cut_stress, top_cut_replay, top_cut_stress at ``IDLE_US`` 1, top_slow_egress, top_ecc_load,
       top_ecc_tail, top_txecc and top_itpecc with ``+up_mode=2x2``, each on the binaries of its own test and on
       both builds, except top_x2_slow_egress, which runs on the small build like top_slow_egress. The checks of
       each test apply. top_x2_cut_stress and top_x2_cut_idle leave out the Gen 1 upstream phase, because with port
       0 fixed at Gen 2x2 it would repeat the first phase. Both run five DPs a stream and phase, as top_cut_stress
       does, and ten in ``make test-long-x2`` (top_x2_cut_stress_long_* and top_x2_cut_idle_long_*). The speed pairs
       that must carry DPPs and early DPH starts are taken from the speeds the links trained at. The Gen 1 rounds
       of top_x2_txecc train port 0 at Gen 1x1.
     - Cut-through, replay, LUP and LDN under stalls, a slow egress and ECC with port 0 at Gen 2x2
   * - top_window, top_x2_window
     - Large build, port 0 at Gen 2x1 and at Gen 2x2. The host holds its LGOOD_n while the devices fill every
       buffer toward it, so the hub's unacknowledged count reaches the sequence window of 15. The host model fails
       the test when the count of headers it accepted less the LGOOD_n it delivered exceeds the window.
     - G2, the window cover points
   * - top_x2_credit_letters
     - The hub's advertisement is one plus ``up_type2`` credits. LCRD_x letters run A to G and wrap to A in both
       classes and both directions, and the hub fills all seven host buffers of each class.
     - Credits at x2
   * - top_x2_credit_faults
     - An LCRD_x that would raise a count above seven, and one out of letter order, in each class. Each must end in
       a Recovery request counted in ``RECOVERY``, with ``NO_CREDIT`` at 0.
     - Credit errors at x2
   * - top_x2_window14, top_x2_window_g2
     - Headers toward the host across the sequence wrap from 15 to 0 with one LGOOD_n lost, and with two LGOOD_n
       damaged while their LCRD_x arrive. Never more than 15 unacknowledged, Recovery, and nothing lost,
       duplicated or resent out of order. The small build's twelve downstream buffers reach 11 and 12 outstanding,
       the large build 14 and 15.
     - G2, the lost LGOOD at the wrap
   * - top_x2_lbad_replay
     - A second LBAD cuts the first replay short, and the second replay resends every unacknowledged header in
       order. ``REPLAY`` counts 2.
     - LBAD during a replay at x2
   * - top_x2_tp_burst
     - A TP and two DPHs from the host with their last symbols two and three cycles apart, each acknowledged in
       order and forwarded once. Then three TPs back to back, for which the host has one credit: the first is
       acknowledged and the port counts ``NO_CREDIT`` and requests Recovery, and all three are forwarded once.
     - G3
   * - top_x2_mode_change
     - Port 0 goes from Gen 2x2 to Gen 2x1 and back through link down in mid-traffic. ``UP_LINK`` shows the mode,
       the letters wrap after D or G, and the hub fills four or seven host buffers.
     - Mode change
   * - top_x2_resets
     - Port 0's link goes down in mid-traffic, and the core reset is applied in mid-traffic with an APB read of
       ``ID`` in the first cycle after its deassertion takes effect.
     - Resets at x2
   * - top_x2_gen1x2
     - Port 0's LTSSM reports Gen 1x2 in U0. No word is offered on port 0, ``UP_LINK`` shows U0, Gen 1 and x2,
       ``LMP_STATE`` stays IDLE, and traffic resumes when the port trains to Gen 2x2.
     - Unsupported mode
   * - top_x2_gen1x2_reset
     - A core reset of 2 cycles while port 0's LTSSM reports Gen 1x2 in U0 and acts on RETRAIN only after 40
       cycles. ``RETRAIN`` must stay until the LTSSM reports DOWN. Small build only.
     - Core reset in the unsupported mode
   * - top_x2_targets
     - Forwarding of a TP each way and of a DPH from port 0 to a Gen 2x1 port with the hub idle, asserted at 40
       cycles, and LGOOD_n and LBAD on an idle link, asserted at 120. The loaded acknowledgment figure is printed.
     - Targets at x2
   * - top_x2_perf_bulk_in2, top_x2_perf_bulk_in1, top_x2_perf_out2
     - Bulk IN of 1,024-byte DPs from two and from one Gen 2x1 port to port 0 at Gen 2x2, asserted at 2.20 and
       1.10 GB/s, and OUT from port 0 to two Gen 2x1 ports, reported with port 0's Type 2 buffers as its limit.
     - Throughput at x2
   * - top_x2_perf_dp_gap
     - Ports 1 and 2 at Gen 2x1 each send 100 DPs of 1,024 bytes to port 0 at Gen 2x2 with no SKP, and the host
       frees each of its seven buffers per class as soon as it takes the header. A gap counts the cycles with
       ``tx_ready_i`` set and nothing offered on port 0 from the word that ends a DPP to the first word of the
       next start set. It is counted only when the next DP's DPP had been whole on ``rx_sym_i`` of its ingress
       for at least 20 cycles when the previous DPP ended, the DP being found by the origin in its DW2. Every
       such gap is asserted at 2 idle cycles, and the throughput after the first eight DPs of each port at
       2.20 GB/s.
     - G4
   * - top_x2_perf_forward
     - DPH and TP forwarding from port 0 at Gen 2x2 to Gen 2x1 and Gen 1x1 ports and back, asserted at 40 cycles.
       A DPH into port 0 from a downstream port waits for its DPP and is reported.
     - Forwarding at x2
   * - top_x2_perf_goodput
     - ``top_goodput`` with port 0 at Gen 2x2, 600 transfers, asserted at 0.80 of the clean run. ``make test-long``
       runs it at 20,000 transfers.
     - Goodput at x2
   * - top_x2_perf_itp
     - The cycles that an ITP stream adds to a loaded OUT window, reported.
     - ITP cost on a loaded egress
   * - top_periodic_gen1
     - Both builds, ``TT_PERIODIC`` 20h. The host at Gen 2x1 advertises one Type 1 and two Type 2 buffers and keeps
       its Type 1 buffer after a TP from a device. A DPH with TT 5 and a TP behind it from port 3 at Gen 2x1, the
       same from port 2 at Gen 1x1, and a DPH with TT 0 from port 2 under ``TT_PERIODIC`` 01h must not reach the
       host until it frees that buffer, and must then arrive in order with a good DPP. The same round runs from
       the host at Gen 1x1 to port 1 at Gen 2x1, whose device keeps its one Type 1 buffer. ``NO_CREDIT`` stays 0.
     - Credit class of a periodic DPH from a Gen 1 link
   * - top_skipped_dpp
     - Small build. Six DPHs of 1 to 1,024 bytes fail their CRC-16 on the first transmission with a good replica
       and a good DPP, from port 1 at Gen 2x1, from the host at Gen 2x1 and from port 2 at Gen 1x1. Each draws
       one LBAD and is forwarded after its resend, and the ingress port must count 6 ``HDR_ERR`` and no
       ``DPP_BAD``.
     - The DPP skipped behind a failed DPH
   * - top_hub_depth
     - Small build. ``HUB_CFG`` must read back 0000000Dh and every ``HUB_DEPTH`` of 4 to 7 written with
       ``DEPTH_VALID`` set. A TP and a DPH from the host with nibble 1 at depth 4 must reach port 1 at
       ``HUB_DEPTH`` 4 and the controller's mailbox at 5, 6 and 7, with ``MISROUTE`` at 0.
     - Hub Depth above 4
   * - top_lpm_hold
     - Small build, ``US_CYCLES`` 20 and U1_TIMEOUT 01h on port 1, whose LTSSM model acts on a U1, U2 or U3
       request only after it has been held for 200 cycles. The host holds the LGOOD_n of a TP from port 1 until 4
       cycles after the hub requests U1 on port 1, so the TP's buffer is freed after the request. ``link_req_o`` of
       port 1 must stay U1 until the link is in U1, and the host's LGOOD_n must have reached the hub in between,
       so that an LCRD_x is owed on port 1 while U1 is requested.
     - A U1 request held until the state is reached
   * - top_speed_at_down
     - Small build. Port 0 in U0 at Gen 2x2 reports DOWN and Gen 1x1 in the same cycle, trains and carries
       traffic, goes down the same way to Gen 2x2 and then to Gen 1x2, and port 1 goes from Gen 2 to Gen 1 and
       back the same way. No assertion of the design may fail, and traffic in both directions must follow each
       step.
     - Speed and lane count changing as a link goes down
   * - top_down_at_handover
     - Both builds. The link of port 1 goes down 0 to 39 cycles after the last symbol of a TP or a 64-byte DPH from
       the host is on ``rx_sym_i``, and the link of port 0 0 to 39 cycles after a header from port 1. No
       assertion of the design may fail and nothing may leave a port outside U0. Every partner must hold the
       hub's full advertisement again within 2,000 cycles of the end of each round, and after the last round
       traffic must pass on every port.
     - A link going down as a header is handed over
   * - top_down_back_to_back
     - Both builds. The rounds of ``top_down_at_handover`` run back to back, each starting once the header of the
       round before has reached its egress or been discarded, with no wait for the partners' credits. Once every
       transfer is closed, every partner must hold the hub's full advertisement within 2,000 cycles, and traffic
       in both directions on every downstream port must then complete with full credits returned. That traffic
       includes a 256-byte DPP from every downstream port to the host, which ends on a line boundary of the pool.
     - Link loss at handover without pauses between rounds
   * - top_dpp_bad_ignore
     - Both builds, port 2 at Gen 1x1 and the other ports at Gen 2x1, then the host at Gen 2x2. Each round reads
       the ingress port's counters over APB before and after. A DPH of 0 to 1,024 bytes from port 2 fails its
       CRC-16 because Type bit 2 is flipped (08h reads 0Ch), or its CRC-5 because DF is flipped, and its DPP of
       good CRC-32 follows. An ITP from the host fails its CRC-16 because Type bit 2 is flipped, so that it reads
       as a DPH with DF clear, and no DPP follows. A TP with one bit of DW2 flipped is followed at once by a DPH
       whose DPP fails its CRC-32 on the first transmission only, from port 1 at Gen 2x1 and from port 2 at
       Gen 1x1. The DPH and ITP rounds and the TP rounds run again from the host at Gen 2x2, and a DPH that fails
       its CRC-16 with a good replica runs from port 1 at Gen 2x1 and from the host at Gen 2x2. Every round must
       draw one LBAD and count one ``HDR_ERR`` and no ``DPP_BAD``, ``SEQ_ERR`` or ``RECOVERY``, and the resends
       must reach their egress once with a good DPP and no retry. A good DPH with a bad CRC-32 from each ingress
       and mode must count exactly one ``DPP_BAD``. At Gen 2x2 the DPH with its Type hit still starts with
       DPHSTART and a good replica, so it takes the replica skip like the good-replica rounds.
     - No ``DPP_BAD`` for a DPP ignored after a failed header
   * - top_dpp_bad_seq
     - Both builds, from port 2 at Gen 1x1, port 1 at Gen 2x1 and the host at Gen 2x1 and Gen 2x2, reading the
       ingress port's ``DPP_BAD``, ``HDR_ERR``, ``SEQ_ERR``, ``LBAD_SENT`` and ``RECOVERY`` over APB before and
       after each round. A DPH of 16 or 1,024 bytes with good CRCs carries the sequence number after the expected
       one and is followed by a DPP that fails its CRC-32. It must draw one LBAD and count one ``SEQ_ERR`` and no
       ``DPP_BAD``, and its resend after LRTY must reach the egress once with a good DPP. In a further round of
       200 bytes the partner holds its LRTY and sends a 64-byte DPP with no DPH in front of it, at least 20
       cycles after the failed header's last symbol, which must not be counted. The same stray DPP with no wait
       in progress must count one ``DPP_BAD``. A good DPH of 1,024 bytes is acknowledged while its DPP is still
       arriving, and the partner then starts Recovery or takes the link down, once the DPH has reached its egress
       where it may go cut-through. The DPP must count one ``DPP_BAD`` after Recovery and reach the egress with
       DPPABORT, and none after DOWN, with the DPH at its egress once and its DPP not good. A good DPH with a bad
       CRC-32 from each ingress and mode must count exactly one ``DPP_BAD``.
     - ``DPP_BAD`` around a sequence error, a stray DPP and a DPP cut off by the link
   * - top_lr_pending, top_lr_pending_2x1, top_lr_pending_1x1
     - Both builds, port 0 at Gen 2x2, Gen 2x1 and Gen 1x1, ``US_CYCLES`` 45. PENDING_HP_TIMER of port 0 read
       from the wire. The host withholds the LGOOD_n of a header, and the Recovery request must follow the word
       that held the header's last symbol by 10 × ``US_CYCLES`` + 1 to 11 × ``US_CYCLES`` + 4 cycles. The host
       lets the LGOOD_n of the first of two headers go 5 ticks after it left, and the request must follow that
       LGOOD_n by the same window, with 20 cycles allowed for decoding it. The host takes a header as damaged
       and its PCS then takes no word from the hub until 13 ticks after the header left, so no Recovery may
       follow (the timer is stopped from LBAD until the resend leaves), and one LRTY and one resend must come.
       Last, the host damages its advertisement after a Recovery of its own, and the request must follow the
       entry to U0 by 10 to 11 ticks (20 cycles allowed). ``RECOVERY`` 3, ``LCMD_DROP`` 1 and ``REPLAY`` 1.
     - PENDING_HP_TIMER of port 0 in every mode
   * - top_lr_lbad_idle, top_lr_lbad_idle_2x1, top_lr_lbad_idle_1x1
     - Both builds, port 0 in the three modes. Three times the host sends LBAD while nothing is unacknowledged
       toward it. Each must draw exactly one LRTY and no resend, ``REPLAY`` 1 and no Recovery, and traffic both
       ways must follow.
     - LBAD with nothing unacknowledged
   * - top_lr_entry, top_lr_entry_2x1, top_lr_entry_1x1
     - Both builds, port 0 in the three modes, each round after a Recovery started by the host. The host sends
       its LCRD_x ahead of its advertisement, and the hub must take them and fill every host buffer. A TP from
       the host waits in the hub's Type 1 buffer while device 2 holds its LGOOD_n, which it lets go during the
       Recovery or 300 cycles after the entry to U0. The hub must then send exactly one LCRD_x per buffer in
       that stay in U0 (the advertisement without the taken buffer in the second case). Last, the host takes
       the first of two headers as damaged, starts Recovery before its LBAD leaves, and advertises a sequence
       number outside the two unacknowledged headers. Both must be resent with DL in order. ``RECOVERY``,
       ``LCMD_DROP`` and ``NO_CREDIT`` stay at zero.
     - Entry to U0: credits before the advertisement, a buffer freed outside U0, an advertisement outside the
       window
   * - top_lr_order, top_lr_order_2x1, top_lr_order_1x1
     - Both builds, port 0 in the three modes. While a 1,024-byte DPP leaves toward the host with 80 % of the
       ``tx_ready_i`` slots dropped, the host sends a TP to device 2 and, once the device has it, an LBAD. At
       the end of the DPP the hub must send the TP's LGOOD_n, then LRTY, then the LCRD1_x of the freed buffer,
       before any other packet. Two rounds.
     - Order of link commands at a packet boundary
   * - top_lr_framing, top_lr_framing_2x1, top_lr_framing_1x1
     - Both builds, port 0 in the three modes. TPs and DPs from the host with one symbol of four changed to a
       data symbol in HPSTART or DPHSTART, SDPSTART and DPPEND, each position in turn, must pass whole without
       an LBAD, a retry, ``HDR_ERR`` or ``DPP_BAD``. A DPP ended by END END EPF EPF must reach its device ended
       with DPPABORT and count one ``DPP_BAD``. At Gen 1x1 a DPH framed by DPHSTART must pass as one framed by
       HPSTART. Every header from the hub toward the host is checked for its start set: DPHSTART for a DPH
       that is not deferred on a Gen 2 link, HPSTART for every other header, a DPH deferred from a port that is
       down included.
     - Framing sets with three of four symbols, the early DPPEND, DPHSTART on Gen 1
   * - top_lr_mode
     - Small build, and the large build through ``make test-top_lr_mode-large``, whose run takes about three
       times as long. Port 0 goes from Gen 2x2 to Gen 2x1, back to Gen 2x2 and then to Gen 1x1 through link down,
       each time with eight headers unacknowledged toward the host and its credits spent. After each entry from
       Polling the hub's first LGOOD_n must be LGOOD_15 at Gen 2 and LGOOD_7 at Gen 1, its advertisement one
       LCRD1_x and ``up_type2`` LCRD2_x at Gen 2 and three LCRD1_x and no LCRD2_x at Gen 1, and its headers must
       carry 0, 1, 2 and so on. The hub must fill every host buffer, keep its LCRD_x letters in the order of the
       mode, and with every LGOOD_n held and the host's LCRD_x flowing send exactly as many headers as the
       window allows (7 at Gen 1, 15 at Gen 2 in the large build, the twelve sources of the small build at
       Gen 2). An LCRD_x over the maximum of the mode and one out of its letter order (a letter of E or later
       in x1) must each request Recovery.
     - Change of mode across an entry to U0 with headers and credits outstanding
   * - top_fwd_cut
     - Both builds, port 1 at Gen 2 and port 2 at Gen 1, port 0 at Gen 2x2, then Gen 2x1, then Gen 1x1. A DP of
       320 bytes each way between port 0 and each of the two ports, at ``CUT_LINES`` 0 and 3 (Gen 2x1 at 0 only).
       Where the ingress runs at least at the egress rate in symbols per cycle, the DPH must leave 1 to 40 cycles
       after byte 8 of its DPP, or byte 96 at ``CUT_LINES`` 3, is on ``rx_sym_i``. Every other DPH, which includes
       every DPH into port 0 at Gen 2x2, must leave after the last CRC-32 byte of its DPP is on ``rx_sym_i``.
     - Start threshold per speed pair, store-and-forward into a faster egress
   * - top_fwd_bad_dpp
     - Both builds, speeds as in top_fwd_cut. DPs with a bad CRC-32 and DPs ended with DPPABORT, of 0 to 1,024 bytes,
       each way between port 0 and ports 1 and 2, at Gen 2x2, Gen 2x1 and Gen 1x1 on port 0. Each DPH must reach
       its egress once with its DPP ended by DPPABORT, and ``DPP_BAD`` of the ingress and ``TX_EDB`` of the egress
       must each read 1 once the agents' clean retry has passed. At Gen 2x2 also a DPP of 1,030 bytes to port 2
       (DPPABORT, ``DPP_BAD`` and ``TX_EDB`` 1), a DP with a bad CRC-32 to the controller (``MBX_RX_INFO`` DPP bad,
       ``DPP_BAD`` 1), and a 1,024-byte DPP that device 1 holds back after its DPH until the link enters
       Recovery (``DPP_BAD`` 1) or goes down (``DPP_BAD`` 0). In both the DPH must reach the host once, with
       DPPABORT, and ``TX_EDB`` of port 0 must read 1.
     - Bad DPPs forwarded, ``DPP_BAD``, ``TX_EDB``
   * - top_dpp_bad_random
     - Both builds, ports 0, 2, 5 and 7 at Gen 2 and the other downstream ports at Gen 1. Two rounds of 120
       random TPs and DPs of 0 to 1,024 bytes each way between port 0 and every downstream port, with port 0 at
       Gen 2x1 and then, after every link has gone down and trained again, at Gen 1x1. On its first transmission
       one header in three fails its CRC-16 or CRC-5 or carries a control symbol, and one other DP in six has a
       bad CRC-32 or ends with DPPABORT. After one transfer in eight the same partner also sends two DPs, the
       first with a bad CRC-16 and the second with a bad CRC-32, and each round ends with one such pair from
       the host and from a device of each speed, sent with all their credits back. ``DPP_BAD`` of every port must
       equal the PCS
       model's prediction (see Scoreboard checks) with no margin, and over the test devices at Gen 1, devices at
       Gen 2 and the host must each have sent bad DPPs that the hub had to ignore. Then 60 transfers each round
       with data bits flipped toward the hub at 1,000 ppm, checked against the predicted range, which stays exact
       unless a replica is hit or a link leaves U0. With ``+dpp_trace`` the models print each refused header, each
       ignored DPP with its outcome and each predicted count, and the test reads ``DPP_BAD`` every 64 cycles.
     - ``DPP_BAD`` for the DPP of a refused or ignored header
   * - top_fwd_route
     - Both builds, port 0 at Gen 2x2, Hub Depth 1. A TP for every nibble from 1 to 15, a DP to every downstream
       port, a TP to the hub address and a DP to another address at nibble 0, a TP with a Route String from every
       downstream port and a DP from the controller. Then a header for port 1 with ``DEPTH_VALID`` 0 and one at
       ``HUB_DEPTH`` 5. ``MISROUTE`` must equal the reference model's count, which must be 16 - N, and the
       controller must get three headers.
     - Routing, ``MISROUTE`` and depths above 4 on both builds
   * - top_fwd_release
     - Both builds, port 0 at Gen 2x2. The egress partner holds its LGOOD_n for a 64-byte DP from the host to port
       1, from port 1 to the host and from the host to port 2 (Gen 1). The ingress partner must hold one Type 2
       credit less in each of the 1,500 cycles after the DPP has arrived at the egress, and must get it back within
       2,000 cycles of the LGOOD_n.
     - Packet release after the egress acknowledgment
   * - top_fwd_down_queued
     - Both builds, port 0 at Gen 2x2 and then at Gen 1x1. Three rounds, each with the partner of the egress
       keeping every buffer it fills, so that headers the hub has acknowledged wait in its buffers of the ingress:
       port 0 goes down with headers queued for port 1, port 1 goes down with headers from it queued for port 0,
       and port 1 goes down with headers queued for it. The headers queued for a port that goes down, and those
       from port 0 when it goes down, must never arrive, the headers from port 1 must reach the host with good
       DPPs, and every partner must hold the hub's full advertisement after each round. Traffic both ways on
       every downstream port follows.
     - Links going down with packets queued for them or arriving from them
   * - top_init_values
     - top_smoke on both builds with the random initial values of ``+verilator+seed+4``, ``11``, ``13``, ``50``,
       ``62`` and ``145`` instead of the fixed ``+verilator+seed+7`` of every other test.
     - The core reset from other initial values
   * - top_lpm_resend
     - Both builds. The partner takes a TP from the hub as damaged and starts Recovery before its LBAD leaves, then
       advertises no buffer of the TP's class, so the hub's resend waits for a credit. The partner sends LGO_U3 on
       port 0, and LGO_U1 on port 1 with ``FORCE_PM_ACCEPT`` set and U1_TIMEOUT 00h. The hub must answer LAU, and
       after the partner returns its buffers 600 cycles after the LAU, the resend must leave with DL set before
       ``link_req_o`` shows U3 or U1, which must follow within 2,000 cycles. The TP must arrive exactly once, and
       ``NO_CREDIT`` and ``RECOVERY`` stay 0.
     - Headers taken before the entry gate after an LAU given whatever the traffic
   * - top_fast_retrain
     - Both builds, ``US_CYCLES`` 100. The host holds its LGOOD_n while TPs and DPs from every device wait in port
       0's replay buffer (12 on the small build, 15 on the large), then port 0 reports DOWN and Polling for 1 and
       1, 1 and 4, and 2 and 6 cycles at Gen 2x1, and 1 and 1 and 2 and 6 cycles at Gen 2x2, so that the host's
       advertisement is on ``rx_sym_i`` fewer cycles after DOWN than headers were outstanding. Port 0 must request
       no Recovery in the 15 ticks after the entry to U0, must send a header in them, and must then fill every
       buffer the host advertised.
     - The partner's advertisement right after link down
   * - top_short_recovery
     - Both builds. The partner of port 1 and then of port 0 sends a TP and reports Recovery 1 to 3 cycles after
       the cycle of the TP's last symbol, for 1 to 6 cycles, then U0 (36 rounds). The hub must count no
       ``NO_CREDIT``, request no Recovery and leave the partner holding exactly one credit per buffer of the hub
       once idle, and the TP must reach its egress exactly once, whether the hub acknowledges it or the partner
       resends it.
     - A header in the receive path at a short Recovery
   * - top_pm_forward
     - Both builds, port 1 at Gen 2 with a 256-byte DP and port 2 at Gen 1 with a 128-byte DP from the host, the
       device sending no reply and its LTSSM model acting on a U2 request only after 40 cycles. The device sends
       LGO_U2 at offsets from 20 cycles before the DPH is due on ``tx_sym_o`` (timed by a round without a request)
       to 20 cycles after its DPP ends, in about 25 steps. Each round is classed by where the LGO_U2's last symbol
       found the DP: before the DPH, with the DPH unacknowledged, with the DPP leaving, or after it, and every
       class must be reached, with at least one LXU while the DPH was unacknowledged. Once the DPH's LGOOD_n has
       reached the hub the answer must be LAU, because nothing is queued, picked or unacknowledged. After an LAU
       every header started on the link must have had its LGOOD_n in before the LAU left, the LAU must follow
       the end of the DPP, the link must reach U2 once and ``link_req_o`` must hold U2 until it does. After an LXU
       the link stays in U0. The DP must arrive exactly once, directly or as a deferred copy, and ``LPM_ENTRY``
       and ``LPM_REJECT`` must equal the LAU and LXU the devices saw.
     - Required corner case of a downstream port entering U2 while a header is forwarded to it
   * - top_pm_queued
     - Both builds, port 1 at Gen 2 and port 2 at Gen 1. The device withholds its LCRD_x while four TPs use up
       the hub's Type 1 credits, so that a header for the port waits for a credit. An ITP copy waiting so does not
       make the port busy: the device's LGO_U1 must be accepted, the link must stay in U1 for 2,000 cycles, and
       after the device's wake the copy must never arrive and ``ITP_MISS`` must stay 0. The same with ``U3_REQ``,
       which must reach U3 with the copy queued. A TP and then a controller LMP waiting so must draw LXU, and
       with ``FORCE_PM_ACCEPT`` LAU, after which the port must wake its link from U1 on its own and send the
       header. An LMP waiting at ``U3_REQ`` must not hold back U3 or wake the link, and must arrive after
       RESUME. On port 0 an LMP waiting for the host's credit must draw LXU to LGO_U1 and LAU to LGO_U3, and
       must arrive after the host's wake. The LPM counters are checked as in top_pm_forward.
     - Entry with an ITP copy, an LMP or a TP waiting for a credit
   * - top_pm_replay
     - Both builds, ports 1 (Gen 2) and 2 (Gen 1). The device takes the first of three 512-byte DPs as damaged,
       and sends LGO_U1 once the hub's LRTY has arrived. The hub must answer LXU, and with ``FORCE_PM_ACCEPT``
       LAU, after which every resend must reach the device before the link enters U1. Every DP must arrive
       exactly once.
     - Entry during a replay
   * - top_recovery_edges, top_recovery_edges_1x1, top_recovery_edges_2x2
     - Both builds. A TP, a DPH with a 128-byte DPP and a Vendor Device Test LMP, each sent to the hub by the
       partner and sent by the hub to the partner, with the link reporting Recovery (40 cycles) or DOWN at every
       offset from 3 cycles before to 3 cycles after the cycle of the header's last symbol, and Recovery once more
       with the offset taken on the resend after an LBAD and LRTY. top_recovery_edges covers port 1 at Gen 1x1,
       port 2 at Gen 2x1 and port 0 at Gen 2x1, the other two port 0 at Gen 1x1 and Gen 2x2.
       Toward the hub the partner's PCS delivers a word in every cycle without SKP, so offsets of 0 and less are
       found ahead in its queue and the hub sees a cut header. From the hub they are counted in words of the
       header, and an offset that falls between two of the hub's words is listed, not failed. The header must
       reach its egress once after a Recovery and at most once after DOWN, a DPH resent by the partner must bring
       a good DPP, a DPP cut behind an acknowledged DPH must end with DPPABORT and count once in ``DPP_BAD``, no
       ``DPP_BAD`` may count at DOWN or for a cut header, and ``NO_CREDIT``, Recovery requests and the partners'
       LGOOD_n and LCRD_x errors stay at zero. The LMP, which the scoreboard does not follow, is given 3,000
       cycles after the round settles to arrive and as long again for a second copy. Each round ends with the
       partner holding exactly the hub's buffers as credits.
       ``make test-long`` runs all three cuts (Recovery, DOWN and Recovery on the resend) of every kind, direction
       and offset, 126 rounds a port (top_recovery_edges_long, top_recovery_edges_1x1_long and
       top_recovery_edges_2x2_long, each with the suffix of its build). ``make test`` runs 42 rounds a port
       (``+cut_rotate``), in which each kind, direction and offset takes only the cut numbered (offset + 3 + kind +
       direction + port) mod 3, with the kinds TP 0, DPH 1 and LMP 2, the direction 1 toward the hub and 0 from it,
       and the cuts numbered as listed. Each port thus sees every kind at every offset in both directions, every
       cut at every offset in both directions and every cut with every kind in both directions. The three ports of
       top_recovery_edges together run each of the 126 combinations once, each on one port. With port 0 at Gen 1x1
       and Gen 2x2 the other 84 rounds of the port run only in ``make test-long``.
     - Recovery and DOWN at a header's edges, on every kind of port and in each mode of port 0

Every top-level test also runs two checks in the partner model. Each accepted LCRD_x raises the partner's count
of the hub's credits in its class, and each header it sends on one of them lowers it. The count may never exceed
the hub's buffers of that class for that port, build and mode (one Type 1 and two Type 2 on a downstream Gen 2
link, three on a Gen 1 link, one Type 1 and the build's ``up_type2`` Type 2 on port 0 at Gen 2x1 and Gen 2x2) or
fall below zero, and a Type 2 LCRD_x on a Gen 1 link fails the test. In the loopback of the models the other
model's buffers bound it. The sum of held credits and headers sent on them and not yet acknowledged is only
reported, because it exceeded the buffers in ``top_cut_replay``, ``top_ecc_load`` and the loopback of the models,
where a buffer can be freed and its LCRD_x sent before the LGOOD_n of its header arrives, and whether the hub's
order of the two allows that was not settled. The hub's advertisement LGOOD_n at each entry to U0 must name the
header before the partner's oldest unacknowledged one, or an unacknowledged header that reached the hub whole.

Metrics
-------

``top_perf``, ``top_ack_latency``, ``top_ack_idle`` and ``top_goodput`` print each figure as ``METRIC name value
unit target`` and fail when a target is missed. The DPH from Gen 1 to Gen 2 must wait for its whole DPP, so top_perf prints its
figure marked as a listed miss and does not check it. ``top_slow_egress`` prints its throughputs in the same format with the target given as ``-``, because the
specification sets none for them, and only its ordering and data checks decide the result. Latency is counted in
cycles from the cycle the last header symbol is presented on ``rx_sym_i``. The forwarding latency ends at the
cycle the first symbol of the header is taken at the egress, and the acknowledgment latency at the cycle the
partner holds the complete LGOOD_n or LBAD. The DPH is measured with a 1,024-byte DP and the registers at their
reset values, so that a cut-through DPH starts at the threshold of its speed pair. Throughput and goodput count
the data bytes of DPPs that arrive with a good CRC-32, at 450 MHz.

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
     - ``make test-top_ack_latency``
   * - LGOOD_n and LBAD latency between packets, every port loaded
     - 120 cycles
     - ``make test-top_ack_idle``
   * - LBAD latency, idle links
     - 120 cycles
     - ``make test-top_perf``
   * - LBAD latency, every port loaded
     - 120 cycles
     - ``make test-top_ack_latency``
   * - DPH forwarding latency from a Gen 1 port to port 0 at Gen 1x1
     - 40 cycles
     - ``make test-top_forward_gen1``
   * - LGOOD_n and LBAD latency with every link loaded by 1,024-byte DPs, each link speed
     - 120 cycles
     - ``make test-top_ack_loaded``, ``make test-top_ack_loaded_gen1``
   * - idle cycles between DPs at port 0's egress at Gen 2x2
     - 2 cycles
     - ``make test-top_x2_perf_dp_gap``
   * - bulk IN throughput
     - 1.10 GB/s
     - ``make test-top_perf``
   * - goodput at one symbol in 10^4 against the clean figure
     - 80 %
     - ``make test-top_goodput`` (600 transfers), ``make test-long`` (20,000)

Timer and register checks
-------------------------

A timer of T µs expires on the T+1-th tick after it starts, so with a tick of U cycles the expiry falls between
T × U and (T+1) × U cycles after the start. Where the start is not visible at the ports, each check widens the
window by the cycles between a visible event and the start. The timers of top_pm_timers start on the wire, as
the Timers section of the specification states, and are checked against its window without widening.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Check
     - Measured from, to
     - Window in cycles
   * - PENDING_HP_TIMER
     - first symbol of the header taken at the egress, to the cycle the LTSSM model sees ``RECOVERY`` requested
     - 10 × U to 11 × U + 20, the 20 cycles covering the time the header takes to leave
   * - PENDING_HP_TIMER, advertisement missing
     - the LTSSM model's entry to U0, to the cycle it sees ``RECOVERY`` requested
     - 10 × U to 11 × U + 20, the 20 cycles covering the hub's view of the link state
   * - PENDING_HP_TIMER, PM_LC_TIMER and PM_ENTRY_TIMER behind a DP (top_pm_timers)
     - the word that holds the last symbol of the TP, LGO_U1 or LAU taken at the egress, to the first cycle of
       ``RECOVERY`` or ``U1`` on ``link_req_o``
     - T × U + 1 to (T + 1) × U + 4, and for the U1 request on PM_ENTRY_TIMER expiry T × U + 1 to 1.5 × T × U
       (the +50 % tolerance), because that request also waits for a quiet transmitter
   * - CREDIT_HP_TIMER
     - last symbol of the header at the ingress, to the Recovery request on the egress
     - 5,000 × U to 5,001 × U + 40, the 40 cycles being the forwarding target for the routing of the header
   * - idle interval
     - previous symbol taken from the hub, to the first symbol of LUP or LDN, and on an idle link to the first
       word the hub offers
     - ``IDLE_US`` × U to (``IDLE_US`` + 1) × U + 8, the 8 cycles covering the pacing of a Gen 1 PCS
   * - LRTY after an LBAD
     - the cycle the LBAD's last symbol is on ``rx_sym_i``, or the end of the packet in progress and of the one
       header allowed after it, to the LRTY complete at the partner
     - at most 120, counting only cycles in which ``tx_ready_i`` is set
   * - cut-through start
     - start byte of the DPP (see top_cut_lines) on ``rx_sym_i``, to the first symbol of the DPH taken
     - 1 to 40

The specification gives no figure for "as soon as" in the cut-through rule, no tolerance for the idle
interval and no time for LRTY once the packets allowed ahead of it have left. These three windows are the
testbench's own rules, taken from the timer rule, the 40-cycle forwarding target and the 120-cycle acknowledgment
target.

Arbitration check
-----------------

In top_type2_wait every queued header is stored when the host lets its LCRD_x go. On a Gen 1 link one credit
serves both classes, so each LCRD_x makes the waiting headers of both classes ready in the same cycle, and the
hub picks one of them for its transmit window. A header counts as sent when it is picked, as the specification
states. The headers must follow this rule: a Type 1 header goes next while Type 1 headers remain and either no
Type 2 header remains or fewer than ``TYPE2_WAIT`` Type 1 headers have gone since the last Type 2 header, and
otherwise a Type 2 header goes. A fill header still unsent at the release would be skipped while it leads, and the
test fails if the fill did not use up every credit or a queued header arrived before the release.

On a Gen 2 link each class has LCRD_x of its own, and they reach the hub one link command at a time, so a withheld
credit would make one class ready ahead of the other, and the hub may pick a header on a credit received before the
advertisement. The Gen 2 tests therefore hold the headers behind a condition that ends in one cycle for both
classes. At the upstream egress this is the configuration of port 0, which ends with the host's LGOOD_n for the
Response, since a header queued for the upstream port waits until the port is configured. The Response is picked
before any header is queued, so no reading of the rule can count it. At a downstream egress it is the entry gate of
the port's own LGO_U1, which ends with the device's LXU. A header is ready while it is queued and its class holds a
credit, and the expected order is computed from the numbers of headers and credits of each class (function
``type2_expected`` of ``dv/top/lnh_tb_tests_type2.svh``). Each Type 1 pick made while a Type 2 header is ready adds
one to the run, and each Type 2 pick clears it. A Type 1 header goes next when it is ready and either no Type 2
header is ready or the run is below ``TYPE2_WAIT``, and otherwise a Type 2 header goes. The host withholds its
LCRD_x, so the order is checked until both classes have no header or no credit. With 4 credits a class at Gen 2x1
the hub runs out of Type 1 credits after four Type 1 headers, so ``TYPE2_WAIT`` 4 is told apart from strict
priority only at Gen 2x2 (7 credits a class), where 8 Type 1 headers wait in the large build and 5 in the small
build. At a downstream egress port 0 holds at most one TP for it in its one Type 1 buffer, so the LMP and the ITP
copy bring the Type 1 headers to three. The LMP goes ahead of every header and counts as a Type 1 header, and the
order of the ITP copy and the TP is free, so only the classes are compared. ``TYPE2_WAIT`` 3 and 4 give the same
order there.

ECC backdoor
------------

top_ecc writes errors into the behavioural arrays of ``lnh_ram_1p`` (one per pool bank,
``u_hub.u_buf.g_bank[b].u_bank.u_ram``) and ``lnh_ram_1r1w`` (the header store, ``u_hub.u_buf.u_hstore.u_ram``)
through their ``flip_bit`` tasks, by hierarchical reference from the testbench. The RTL has no switch for it.
The layout of a RAM word is not read from the design. A single-bit error flips bit 2 of a word and a double-bit
error bits 2 and 4, which lie in one codeword whether the word holds its codewords side by side or interleaved
two ways. Flipping every word again at bit 2 restores a word that was not rewritten in between, so the repeated
single-bit rounds never make a double error.

To hit exactly one packet, the link of port 1 is held in Recovery, so that a DP or TP from the host for it is
stored and waits (a header for a port in Recovery is queued, not deferred). The testbench copies the arrays,
lets the host send, waits until the hub has acknowledged the header and the DPP is in, and then flips only the
words that changed. No other traffic runs in that window, so the changed words belong to that packet. The link
is then let back to U0.

top_txecc reaches the Tx header buffer of port p as ``u_hub.g_port[p].u_port.u_tx_replay.u_buffer``, an
``lnh_ram_1r1w`` of eight words, through the same ``flip_bit`` task, and flips bit 2 (single-bit) or bits 2 and 4
(double-bit) of all eight words. To hold headers there, the partner of the port counts the first header it receives
as damaged and is paused, so it answers nothing and ignores the rest. The hub thus keeps every header it sent
unacknowledged, and only these words are read again. Once the held headers have left and the flip is made, the
partner is let go, and its LBAD makes the hub read the flipped words for the resend. A word never read after the
flip causes no event. Under the rule for the Tx header buffer in ``doc/interface.rst`` (Errors), an
uncorrectable word takes the link down and discards the whole replay buffer, so the scoreboard drops the held
headers from its expectations before the partner is let go and first checks that nothing else waits for the
port (for any port, when it is the upstream one).

For a first transmission the PCS model of the port holds ``tx_ready_i`` low, and the headers for the port are
sent only once every one has been acknowledged at its ingress and 500 further cycles have passed, so each is
written into the buffer with a credit of the partner. The partner's four credits per class bound N to 8 at Gen 2
and 4 at Gen 1, and the host's three receive buffers at the hub bound it to 3 on port 2. While ``tx_ready_i`` is
low the framer keeps the first header in its holding register and the replay unit the second in its output
register (``doc/units/tx_replay.rst``), so at least N − 2 flipped words are read for the first time after the
flip. ``doc/interface.rst`` does not say how far the port reads ahead, so the test accepts any count from N − 2
up to N − 1, or N when no start set was offered during the hold, and a double-bit round lets the headers read
before the flip go out until the link falls.

top_itpecc reaches the stored Correction of port p as ``u_hub.g_port[p].u_port.u_tx_replay.corr_q``, a flop
array of eight codewords of 19 bits (13 data and 6 check bits). It is written by hierarchical reference from the
testbench, which Verilator accepts, so the RTL has no task for it. Its layout is not read from the design, and
bit 2 or bits 2 and 4 of a codeword are flipped. The entry of the held copy is the one Correction that changed
between a copy of the array taken before the ITP and the cycles after the copy's first start, and the test fails
unless exactly one changed. The flipped value is read back two cycles later, before the partner is let go, so a
flip that the hub overwrote is reported. On the upstream port all eight Corrections are flipped at bits 2 and 4
while the held headers wait, and each is read back.

For the header store round the test copies the header store array, holds ``tx_ready_i`` low on every downstream
port, sends the ITP and waits until the host has its LGOOD_n. It then reports how many entries changed and
whether one holds the ITP's DW0 to DW2 in a row. The hub wrote no entry for the ITP in the run of the small
build, and the specification does not ask for one, so every entry is flipped at bits 2 and 4 and read back. No
start set can leave a downstream port before the flips, so every copy is sent after them. Once every copy has
arrived, each entry must still hold its flip, and is then flipped back. A TP sent afterwards must be found in an
entry that changed, which shows that the scan sees the entries the hub writes.

top_ecc_load and top_ecc_tail use the same tasks and the RAM word layout of ``doc/units/buf.rst`` (Header store),
in which codeword w occupies bits 72·w to 72·w+71 with its data in the low 64 bits. A bit is flipped at 72·w+2,
and a double-bit error adds 72·w+4. Under traffic the words cannot be isolated, so each word is named by its
contents before it is hit. A header store word names the header whose DW0 to DW2 it holds in a row, matched
against every header sent. A pool word at bank b and address a holds line L = a·B + b of the pool (B banks), so
line L mod 32 of the DPP in buffer L / 32, and it names the DP whose payload bytes it holds at that position. The
header in the buffer's header store entry is tried first, and any DP of the run after it, which must then match
at least eight bytes. A word that names nothing is hit only by a single-bit error. A double-bit error in the
header store is placed only on a TP or DP header, never on an ITP, because the copies of a dropped ITP are not
counted the same way as replaced ones. A pool word is hit only in a codeword that holds bytes of its DPP, so that
top_ecc_load does not depend on the rule for codewords past the end, which top_ecc_tail checks on its own.

Each round of top_ecc_load copies both arrays right after its flips, and the next round picks only words that
differ from that copy. A word is therefore hit again only after the hub has written it again, and two rounds
never add up to a double-bit error. Words whose buffer's header store entry names a header that has not yet
reached its egress partner are picked first, because the hub may still read them. A flip made in the cycle before the hub writes the word is lost, so the hit
headers and DPPs are those that may be affected, not those that were.

Results
-------

The figures below were measured on both builds by the make targets named, and are the same on both unless two
figures are given (small, large), with the per-test random initial state of ``dv/top/rules.mk``. Speeds are
given as ingress to egress. Every cut-through DPH figure includes the time to receive SDPSTART and the first 16
bytes of its DPP, about 18 cycles at Gen 1 and 9 at Gen 2, because the start threshold of 8 bytes is in the
writer once the deframer has released them. The figures of top_perf, top_ack_latency, top_ack_idle and
top_ingress_pause were measured on the present RTL by their make targets, with the plusargs of
``dv/top/rules.mk``.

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
     - 23 to 24
     - 23 to 24, 24
     - 23 to 24, 23 to 25
     - 40
   * - DPH forwarding latency (cycles)
     - 39
     - 962 to 965, 962
     - 31 to 34, 31 to 35
     - 31 to 33
     - 40

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Make target
   * - LBAD latency, idle links, worst case
     - 11 cycles
     - 120 cycles
     - ``make test-top_perf``
   * - bulk IN throughput
     - 1.132 GB/s
     - 1.10 GB/s
     - ``make test-top_perf``
   * - acknowledgment latency, every port loaded, worst case
     - 392, 383 cycles
     - 120 cycles
     - ``make test-top_ack_latency``
   * - the same with no packet in progress on that link
     - 13, 14 cycles
     - 120 cycles
     - ``make test-top_ack_latency``
   * - LBAD latency, every port loaded, worst case
     - 61, 60 cycles
     - 120 cycles
     - ``make test-top_ack_latency``

top_perf passes on both builds and top_ack_latency fails on the loaded acknowledgment latency on both. Link
commands go out only between packets, so under load an LGOOD_n waits behind a packet in progress (R9). A
measurement counts as one with no packet in progress when the link is idle at the header's last symbol. Before
the framer held new starts for a header being checked, the worst such LGOOD_n on the large build became due just
after the start set of a cut-through DPH had left on the same link and waited for that DPH's DPP (review case A1).
In the same runs every header was delivered exactly once and in order.

top_goodput gives a goodput ratio of 0.873 against its target of 0.80 on its reduced count (``make
test-top_goodput``, 62 CPU s in 115 s of wall time on a loaded machine). top_stream's gen
1 phase ended DPPs with DPPABORT while its PCS models exceeded the SKP margin of the Rates section. With the margin held it passes on both builds. top_cut_stress passes on both
builds (240 DPPs small, 420 large), and top_cut_replay and top_ack_idle pass on both in ``make ci``. Neither is in
``dv/known_failing.txt``. top_dpp_bad_ignore, top_dpp_bad_seq and top_dpp_bad_random pass on both builds. On the
deframer before its count waited for the bind, top_dpp_bad_random counted every ignored DPP that was itself bad. On the RTL before the last writer fix the goodput run of ``make test-long`` found bytes
992 to 995 of a 1,024-byte DPP changed under a good CRC-32 eight times (review case W7). The lost-header phase of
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
   * - DPH after the start byte, ``CUT_LINES`` 0 to 7
     - 26 to 29 cycles
     - 1 to 40
     - ``make test-top_cut_lines``

In top_type2_wait every fill header left before the release, no queued header reached the host before it, and
the nine queued headers left as 121211111, 112112111, 111211121 and 111121112 (by type) for ``TYPE2_WAIT`` 1 to 4,
as the rule gives. Without the wait for every credit of the host, the first round began with one LCRD_x still
on its way, and only three of the four fill headers left.

In top_type2_wait_2x1 no queued header reached the host before its LGOOD_n, and the first eight headers left as
12121212, 11211222, 11121222 and 11112222 (by type) for ``TYPE2_WAIT`` 1 to 4 on both builds. In
top_type2_wait_2x2 they left as 121212121222, 112112122222, 111211222222 and 111121222222 on the small build and
as 12121212121212, 11211211212222, 11121112122222 and 11112111222222 on the large build, as the rule gives, and
every header arrived once the host let its LCRD_x go. In top_type2_wait_down the device received LMP, DPH, ITP
copy, DPH and TP at ``TYPE2_WAIT`` 1 (classes 12121 on the small build and 1212122 on the large), with the start
sets taken 17, 28, 47, 66 and 86 cycles after the LXU was queued on the small build. At ``TYPE2_WAIT`` 2, 3 and 4,
and at 1 with only the LMP or only the ITP beside the TP (1212 on the small build and 121222 on the large), the
order also followed the rule. Before the scheduler counted a Type 1 pick made while a stored DPH moved up behind
a popped one, the ITP copy and the TP left in a row at ``TYPE2_WAIT`` 1 (12112 and 1211222). Each run of the three tests ends within about 31,000 cycles.

In top_idle_stall at steps of 40 cycles every port of each phase had 5 to 13 LUP or LDN fall due during a hold and
held 3 to 9 headers, 5 to 7 link commands and 2 to 8 DPPs across the expiry, with the same counts on both builds.
At steps of 80 cycles (``make test-top_idle_stall``) the counts were 4 to 9 LUP or LDN, 1 to 5 headers, 2 to 3 link
commands and 1 to 4 DPPs, again the same on both builds. Before, the test read the held word into the four-lane
type ``lnh_tx_sym_t``, which shifts every lane kind of the eight-lane word by one bit, so the link commands on
every port and the headers on port 0 were not recognized and those checks failed.

In top_egress_down
exactly one DPP was cut off at each link loss, and the full advertisement was back on every idle link.

top_cut_stress at the reset value of ``IDLE_US`` (10) was run on seeds 37 to 59 (``+seed=``) on both builds, with
the other plusargs of ``dv/top/rules.mk`` and the monitor at the offer described in the test plan, and all 46 runs
passed. The partners timed no LUP or LDN closer than ``IDLE_US`` µs to the word before it. The monitor timed 245
LUP and LDN on the small build and 1,605 on the large build, the closest offered 4,505 cycles after the word
before it against 4,501 allowed. 8 (small) and 41 (large) words were offered before the earliest expiry and taken
after it, the stimulus of review case A2, against 190 and 96 in single runs of top_cut_idle. Seeds 1 to 36 were
run before the monitor existed, with the partners' check alone.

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

The ITP, streaming, wire-rate and ECC figures below were printed by the runs of the simulation binaries that
``make test-top_itp``, ``make test-top_stream``, ``make test-top_ecc``, ``make test-top_txecc``,
``make test-top_ecc_load``, ``make test-top_ecc_tail``, ``make test-top_wire_rate`` and ``make test-top_random``
build, with the seeds and plusargs of ``dv/top/rules.mk``. Every run listed passed. The
ITP counts of top_goodput are cumulative over the test.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Run
     - Small build
     - Large build
   * - top_itp
     - 34 ITPs, 120 copies checked, 4 resent, 8 saturated, 2 replaced, residence 19 to 2,018 cycles
     - 34 ITPs, 223 copies checked, 7 resent, 14 saturated, 1 replaced, residence 19 to 2,014 cycles
   * - top_random
     - 121 ITPs, 414 copies, 70 replaced (each counted in ``ITP_MISS``), residence 19 to 1,067 cycles
     - 117 ITPs, 795 copies, 24 replaced, residence 19 to 1,910 cycles
   * - top_goodput
     - clean links: 62 ITPs, 248 copies, none resent or replaced, residence 19 to 49 cycles. With errors: 134
       ITPs and 536 copies, none resent or replaced, residence 19 to 49 cycles. 1.531 GB/s clean and 1.336 GB/s
       with errors (99 symbols corrupted, 82 DPPs caught), goodput ratio 0.873
     - not run
   * - top_stream, Gen 2 host then Gen 1 host, before the window and before its SKP was held to the margin
     - 48 and 48 good DPPs, 1.414 and 0.707 GB/s through the hub, no DPPABORT
     - 84 and 84 good DPPs, 1.568 and 0.830 GB/s through the hub, no DPPABORT
   * - top_ecc, words hit by a double-bit error
     - 32 pool words (``ECC_UNCORR`` 32 on port 1) and 1 header store word (``HS_DROP`` 1, ``ECC_UNCORR`` 1 on
       port 1)
     - the same
   * - top_txecc
     - ``ECC_CORR`` 3 on port 2 and 6 on port 0 for the single-bit rounds, ``ECC_UNCORR`` 1 on the hit port for
       each double-bit round, every other port 0. RETRAIN 13 cycles after the partner's LBAD was let go, DOWN in
       the cycle the LTSSM model saw it. Seeds
       2 to 5 (``+seed=``) were also run once on both builds and passed. First transmissions, on the RTL before the
       pool writers' line queues were sized against the link budget: ``ECC_CORR`` 1 on port 2 (3
       held) at Gen 2 and Gen 1, 6 on port 0 (8 held) at Gen 2 and 2 (4 held) at Gen 1, so N − 2 in every
       round. In each double-bit round one held header began before DOWN and RETRAIN came 10 to 16 cycles
       after ``tx_ready_i`` rose. The run took 25 s on the small build and 62 s on the large one.
     - the same
   * - top_itpecc
     - Correction entry 2 of port 2 hit by the single-bit error, ``ECC_CORR`` 1 on port 2. Entry 3 hit by the
       double-bit error, ``ECC_UNCORR`` 1 on port 2, RETRAIN 14 cycles after the partner was let go and DOWN in
       the cycle the LTSSM model saw it. No header store entry written for the ITP, no ECC event from the header
       store round or the upstream round. Run by hand from the binary that ``make test-top_itpecc`` builds,
       with the plusargs of ``dv/top/rules.mk``
     - not run
   * - top_ecc_load, seed 1
     - 49 single-bit and 46 double-bit flips (16 in the header store), no header lost. 12 DPPs ended with
       DPPABORT, all toward the host, with ``TX_EDB`` 12 and ``ECC_UNCORR`` 15 on port 0, and ``ECC_CORR`` 16
       on port 0
     - 96 single-bit and 64 double-bit flips (20 in the header store), 1 header lost (``HS_DROP`` 1) and its
       transfer started again. 13 DPPs ended with DPPABORT toward the host, with ``TX_EDB`` 13 and
       ``ECC_UNCORR`` 18 on port 0, and ``ECC_CORR`` 24 on port 0
   * - top_ecc_tail
     - ``ECC_UNCORR`` 1 and ``TX_EDB`` 1 on port 1 for the error in the last bytes, all counters at zero for the
       five cases past the end
     - the same
   * - top_wire_rate
     - not run (large build only)
     - 168 DPs whole, longest burst 529 to 829 words per port, port 0 received a word in 23,353 of 37,335
       cycles

The top_ecc_load and top_ecc_tail rows were printed by binaries built with ``DV_TOP_OPT=-O0``, with the lines of
``lnh_buf_reader`` that leave out the codewords past the end of a DPP. top_ecc_load also passed at ``+seed=2`` to
``+seed=4`` on both builds, with 0 to 3 headers lost per run. Over the eight runs every DPPABORT and all but three
of the ``ECC_UNCORR`` and ``ECC_CORR`` counts fell on port 0, because a downstream egress takes most of its lines
from the writer's window and so rarely reads a hit line from the pool. That reason is inferred, not traced in a
waveform.

``make test-top_cut_stress`` and ``make test-top_cut_replay`` gave the figures below on the small build, on
earlier RTL with the writer's window, before its line queues were sized against the link budget, and, where
named, with the design before it (the same testbench, six DPs per stream and the replay phase still part of
top_cut_stress). The table gives the small build, and both tests run on both builds in ``make ci``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - Small build
   * - top_cut_stress
     - Passes, 240 DPPs in 65 s of simulation. DPHs that left before their DPP was in: 15 of 40 Gen 2 to
       Gen 2 and 9 of 20 Gen 2 to Gen 1 with a Gen 2 host, 15 of 40 Gen 1 to Gen 1 and none of 20 Gen 2 to
       Gen 1 with a Gen 1 host (its egress is always loaded), 29 of 80 with Gen 2 throughout. Up to 66 SKP
       symbols inside one DPP where a word-per-cycle stretch earned them, and egress stalls of up to 599 cycles.
       The three phases also passed before the window.
   * - top_cut_replay
     - Failed with and without the window, on the RTL before the withdrawal of held headers on LBAD. After 10
       LBADs from the partners and 10 replays, ``RECOVERY`` read 1 or 2 on three ports, from PENDING_HP_TIMER
       after an LRTY held behind further packets. Every DPP, the replayed ones included, arrived with a good
       CRC-32 and the bytes sent. It passes on the present RTL in ``make ci``.

The runs below were made with the idle watch on every port and the LRTY and resend checks, on simulation
binaries built from this testbench with the plusargs of ``dv/top/rules.mk``. On the small build every other
top-level test was run once with the idle watch and passed, apart from the listed top_ack_latency (top_random on
its default seed 1, not on seed 3). On the large build only the four tests in the table were run. These runs were
made on the RTL before the withdrawal of held headers on LBAD and the start hold, and the failures of
top_cut_replay and top_ack_idle below are those of that RTL. Both tests pass on the present RTL in ``make ci``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Run
     - Small build
     - Large build
   * - top_idle
     - Passes. The idle intervals are 1,797 to 1,799, 9,447 to 9,450 and 940 to 945 cycles, as before.
     - not run (small build only)
   * - top_cut_stress at ``IDLE_US`` 10
     - Passes, with 203 to 349 egress stalls of up to 600 cycles per phase.
     - Passes, with 387 to 906 egress stalls of up to 600 cycles per phase.
   * - top_cut_replay
     - Failed. Seven LBADs were followed by a second header before LRTY, and ``RECOVERY`` read 3, 1 and 1 on
       ports 1 to 3. 18 LBADs drew LRTY and 8 resent headers were checked, with no header out of order or
       without DL.
     - Failed. Two LBADs were followed by a second header before LRTY, and ``RECOVERY`` read 1 on port 5.
       12 LBADs drew LRTY and 12 resent headers were checked, with no header out of order or without DL.
   * - top_ack_idle
     - Failed. 491 LGOOD_n between packets, worst 404 cycles (five above 120). 35 LBAD between packets, worst
       17 cycles.
     - Failed. 877 LGOOD_n between packets, worst 405 cycles (four above 120). 56 LBAD between packets, worst
       14 cycles.
   * - top_ingress_pause
     - Passes in all four rounds. LGOOD_n to the host within 11 cycles with the upstream port at Gen 2 and 14
       cycles at Gen 1, two LRTY and one resent header checked in each round. Before the DPH waited for its
       first beat, both rounds with the upstream port at Gen 1 failed, because no header reached the host while
       the DPH waited.
     - The same as the small build.

``make test-top_ack_idle`` measured a worst LGOOD_n of 14 cycles and a worst LBAD of 11 cycles for a header that
arrives while its link is between packets (target 120), on both builds of the present RTL (520 LGOOD_n and 35 LBAD
on the small build, 909 and 62 on the large). ``make test-top_ingress_pause`` passed all four rounds on both
builds of the present RTL, with LGOOD_n to the host within 11 cycles with the upstream port at Gen 2 and 10 at
Gen 1.

A corrected single-bit error counts ``ECC_CORR`` once for every word read, so a DP of 1,024 bytes with one error
in each of its lines and in its header counted 33 on port 1. ``make test-top_timers`` measured 4,766 cycles for
PENDING_HP_TIMER with the advertisement missing (allowed 4,500 to 4,970).

``make -j2 test-long`` was run on the present RTL on a shared machine at a load average of 13 to 38. It built
both binaries and passed ``test-long-x2`` (top_x2_pm_timers_long on both builds) and the small build of
``test-long-x2-perf``. The target's own recipe starts only after those two prerequisites and makes its runs one
after another, so its runs were started by hand beside it from the same binaries with the target's plusargs and
run names. The target itself was stopped during top_x2_perf_goodput_long_large, after 18 minutes and 1,026 CPU s
of its run, so ``make test-long`` has not finished as a whole on the present RTL. The runs gave these results:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Run
     - Result
     - Note
   * - top_x2_pm_timers_long_small, top_x2_pm_timers_long_large
     - pass
     - in ``make -j2 test-long``
   * - top_x2_perf_goodput_long_small
     - pass
     - in ``make -j2 test-long``, 1,474 CPU s in 4,620 s of wall time
   * - top_x2_perf_goodput_long_large
     - not run to the end
     - stopped by hand, at a pace that would have needed about 40 more minutes
   * - top_timers_long, top_pm_timers_long
     - pass
     - 480 and 10 CPU s
   * - top_ack_loaded_long_small, top_ack_loaded_long_large, top_ack_loaded_gen1_long_small,
       top_ack_loaded_gen1_long_large
     - fail
     - the listed miss of R9 (``dv/known_failing.txt``, top_ack_loaded and top_ack_loaded_gen1), 84 to 208 CPU s
   * - top_forward_gen1_long_small, top_forward_gen1_long_large
     - fail
     - the listed miss of top_forward_gen1, 128 of 300 DPHs over 40 cycles on each build, 174 and 371 CPU s
   * - top_cut_stress_long_large
     - pass
     - 1,180 CPU s in 3,027 s of wall time, 821 LUP and LDN timed, the closest 4,505 cycles after the word before
       it (4,501 allowed)
   * - top_cut_stress_long_small
     - pass
     - 315 CPU s in 324 s of wall time, 135 LUP and LDN timed, the closest 4,510 cycles after the word before it
   * - top_goodput_long
     - not run to the end
     - stopped by hand after 345 CPU s, at a pace that would have needed about two more hours

No run failed other than the listed misses. The figures of the table below come from these runs, except the
goodput of top_goodput_long, which is from the RTL of release 1.0 and was not measured again.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure (``make test-long``)
     - Measured
     - Target or allowed
   * - goodput, clean links (top_goodput_long, release 1.0)
     - 1.578 GB/s
     - none
   * - goodput at one symbol in 10^4 (release 1.0)
     - 1.291 GB/s
     - none
   * - goodput ratio (release 1.0)
     - 0.818
     - 0.80
   * - symbols corrupted, DPPs caught by CRC-32 or EDB (release 1.0)
     - 4,507 symbols, 3,676 DPPs
     - none
   * - ITPs, clean links and with errors (release 1.0)
     - 2,081 and 4,626, residence 19 to 54 and 19 to 438 cycles, 5 resent, none replaced
     - none
   * - goodput with port 0 at Gen 2x2, clean links and at one symbol in 10^4 (top_x2_perf_goodput_long_small)
     - 2.347 GB/s and 1.944 GB/s, ratio 0.828, 4,562 symbols corrupted, 3,700 DPPs caught
     - 0.80
   * - ITPs of the same run, clean links and with errors
     - 1,399 and 3,089, residence 19 to 632 and 19 to 641 cycles, 4 resent, none replaced
     - none
   * - PENDING_HP_TIMER at ``US_CYCLES`` 450 (top_timers_long)
     - 4,803 cycles
     - 4,500 to 4,970
   * - CREDIT_HP_TIMER at ``US_CYCLES`` 450 (top_timers_long)
     - 2,250,290 cycles
     - 2,250,000 to 2,250,490
   * - PENDING_HP_TIMER with the advertisement missing (top_timers_long)
     - 4,815 cycles
     - 4,500 to 4,970
   * - PENDING_HP_TIMER from the wire (top_pm_timers_long)
     - 4,687 cycles (Gen 1, port 1), 4,700 (Gen 2, port 0)
     - 4,501 to 4,954
   * - PM_ENTRY_TIMER (top_pm_timers_long)
     - 3,745 cycles (Gen 1, port 1), 3,832 (Gen 2, port 2)
     - 3,601 to 5,400
   * - PM_LC_TIMER with port 0 at Gen 2x2 (top_x2_pm_timers_long, both builds)
     - 4,041 cycles
     - 3,601 to 4,054
   * - PM_ENTRY_TIMER with port 0 at Gen 2x2 (the same runs)
     - 7,425 cycles
     - 7,201 to 10,800
   * - worst LGOOD_n, every link loaded (top_ack_loaded_long, top_ack_loaded_gen1_long)
     - 395, 390 cycles on Gen 2 links, 957, 956 on Gen 1 links
     - 120, and 675 (Gen 2) or 1,350 (Gen 1) by the deadline
   * - worst LBAD in the same runs
     - 392, 391 cycles on Gen 2 links, 28, 936 on Gen 1 links
     - the same
   * - DPH from a Gen 1 port to port 0 at Gen 1x1 (top_forward_gen1_long)
     - 38 to 43 cycles to the take, offered within 39, on each build
     - 40

``make test-top_lost_advertisement`` measured PENDING_HP_TIMER with the advertisement missing at 4,573 to
4,698 cycles over its four rounds on both builds (allowed 4,500 to 4,970), and the hub sent no LGO_U1 and
answered the device's LGO_U1 with LXU before it expired. In ``make test-top_u3_stranded`` the upstream port held
one TP and two DPHs for port 1 at each U3 entry, with two headers still at the host in the small build and six in
the large build, where port 1 runs at Gen 1.

The large-build runs used a testbench without the ``ITP_UNIT`` 0 round of top_itp, because the large binary
was built before that round was added.

``make test-top_random_lpm`` and ``make test-top_goodput_lpm`` gave the figures below, and all four runs passed.
top_goodput_lpm was run on the present RTL, and top_random_lpm on earlier RTL, before the writer's line queues
were sized against the link budget.
Entries count moves from U0 to U1 and to U2, and moves from U1 to U2 are counted with U2. In every run
``LPM_ENTRY`` and ``LPM_REJECT`` equalled the partner's counts on every port and no link command was lost whole.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Run
     - Small build
     - Large build
   * - top_random_lpm
     - 245,000 cycles. Port 0 entered U1 twice and U2 twice. The downstream ports entered U1 4 to 9 times and
       U2 2 or 3 times each, once from U1 on the inactivity timeout. Each port saw 2 to 59 LXU, most of them
       devices refusing the hub's LGO_Ux. No reply of the host was deferred.
     - 229,000 cycles. Port 0 entered U1 twice and U2 twice. The downstream ports entered U1 4 to 7 times and
       U2 2 to 4 times each, once from U1 on the inactivity timeout. Each port saw 12 to 68 LXU, most of them
       devices refusing the hub's LGO_Ux. Three replies of the host were sent again after an ERDY.
   * - top_goodput_lpm
     - Clean 1.461 GB/s, with power transitions and errors 0.604 GB/s (0.413 of clean). Port 0 entered U1
       once and U2 4 times. 13 replies of the host were sent again after an ERDY.
     - Clean 1.498 GB/s, with power transitions and errors 0.615 GB/s (0.410 of clean). Port 0 entered U1
       twice and U2 twice. 14 replies of the host were sent again after an ERDY.

Common cells
============

The cells of ``rtl/common`` have testbenches of their own in ``dv/common``, each checked against a model in the
testbench on random traffic from a fixed seed, and run as tests of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Tests
     - Checks
   * - ``common_fifo_d1``, ``common_fifo_d3``, ``common_fifo_d4``, ``common_skid``
     - ``lnh_fifo`` at depths 1, 3 and 4 and ``lnh_skid``: valid, ready, count and data against a queue model in
       every cycle, nothing valid or ready in reset
   * - ``common_rr_arb_n1``, ``common_rr_arb_n5``, ``common_rr_arb_n8``
     - ``lnh_rr_arb`` with 1, 5 and 8 requesters: no grant without a request, the granted index against a
       round-robin model, and no waiting requester passed over more than N - 1 times
   * - ``common_ram_1p``, ``common_ram_1r1w``, ``common_fakeram_1p``, ``common_fakeram_1r1w_64``,
       ``common_fakeram_1r1w_200``, ``common_fakeram_1r1w_32``
     - the RAM wrappers as behavioural arrays and tiled from ``fakeram7_256x32`` models: read data against a
       model, and the backdoor tasks ``fill_random`` and ``flip_bit``
   * - ``common_secded``
     - the (72,64) code: data carried in the code word, every single-bit error corrected and every double-bit
       error flagged. The wider codes of the Tx header buffer are tested through ``lnh_tx_replay``
       (``make test-tx_replay_ecc``, ``tx_replay_ecc_sva`` and the decoder job ``tx_replay_ecc_decode``)
   * - ``common_rst_sync``
     - ``lnh_rst_sync``: the output falls at once with the reset and rises two clock edges after it is released
   * - ``common_tick_timer``
     - ``lnh_tick_timer``: running and expiry against a model, with stops and restarts, up to the largest limit
   * - ``common_crc``
     - the CRC-32, CRC-16, CRC-5 and link command functions of ``lnh_pkg`` against bit-serial models, and the
       residuals

Gate-level simulation
=====================

``make gls`` simulates the synthesized netlist of ``lnh_hub_small`` (``1_2_yosys.v`` of the flow's synthesis
step, which it runs first when the netlist is missing or out of date). The netlist keeps one module per unit
instance (``doc/implementation.rst``, Unit hierarchy). Icarus reads the platform's behavioural models, the
``*RVT*.v`` files and ``empty.v`` of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``, where they lie. Verilator
reads the same files except the sequential one, and takes the flip-flops and latches from
``dv/gls/lnh_gls_seq.v`` instead, which describes each as one plain process. The fakeram macros are modelled in
``dv/gls/lnh_gls_fakeram.v`` from the ports and timing arcs of their LEF and Liberty views. Both ports of a macro
act at the rising clock edge, and a read returns the word before a write at the same edge. The read port drives X
after a cycle without a read, and an unknown enable or address makes the addressed word or the whole array
unknown. ``make gls`` is not part of ``make ci``.

The earlier build of the small hub's netlist (51,920 flip-flops) spent more than 80 minutes in Verilator's front
end. One cause was found in the platform's flip-flop, a sequential UDP clocked by a delayed copy of its clock
pin, with a second UDP that flags an unknown clock edge. Verilator's scheduling step that orders these processes
(``sched-create-nba`` in ``--stats``) grows faster than the square of their number. Copies of the router's
synthesized netlist (10,701 cells, 2,087 flip-flops) side by side show it. One run of Verilator each, on a
shared machine, gave the times below.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Copies of the router netlist
     - Flip-flop models
     - ``verilator --cc --timing`` (s)
     - ``sched-create-nba`` (s)
   * - 1
     - platform
     - 19
     - 0.7
   * - 4
     - platform
     - 57
     - 6.4
   * - 8
     - platform
     - 213
     - 40.0
   * - 16
     - platform
     - 750
     - 467.3
   * - 8
     - ``lnh_gls_seq.v``
     - 120
     - 5.4

``make gls-cells`` compares the models of ``lnh_gls_seq.v`` with the platform's in Icarus
(``dv/gls/lnh_gls_seq_tb.v``). The platform's sequential file is read with its module names changed, so that
both models of every cell can be instantiated side by side. Random changes of the data, clock and reset pins
are applied in two phases of 100,000 changes, and the outputs are compared after every change wherever the
platform's output is known. The check fails on any difference, or when fewer than half of the comparisons could
be made. ``DFFASRHQNx1`` is compared with ``RESETN`` toggling while ``SETN`` is held high, and then the other way
round, which is how synthesis connects every one of them in the netlist. With both pins toggling, a release of
``SETN`` while ``RESETN`` is low is not seen by the plain process. The check took 6 seconds and found no
difference in 2,999,956 comparisons. Two deliberate faults in a copy of ``lnh_gls_seq.v`` (``DFFLQx4`` clocked on
the rising edge, ``SETN`` of ``DFFASRHQNx1`` giving 1) each made it fail.

The top-level testbench cannot run in Icarus 13. Icarus stops with a syntax error at the first named assignment
pattern of a struct in ``lnh_pkg`` (``LNH_CFG_SMALL``), and it has no DPI-C, which ``lnh_tb_pkg`` imports for
the reference model. The RTL cannot be read by Icarus for the same first reason. The work is therefore split
between two simulators.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Check
     - Simulator
     - What it does
   * - ``gls-cells``
     - Icarus 13
     - ``lnh_gls_seq.v`` against the platform's sequential models, as described above.
   * - ``gls-xcheck``
     - Icarus 13
     - ``dv/gls/lnh_gls_tb.v``, plain Verilog. Every register of the netlist starts at X, and those without a
       reset stay at X until they are written. After reset every control output (``tx_sym_o`` valid,
       ``link_req_o``, ``apb_rsp_o`` ready and error, ``irq_o``) and every valid symbol word must be known in
       every cycle. Ports 0 and 1 are wired to each other over three cycles and port 2 to itself at Gen 1, so
       that the link commands, the LMP exchange and the credits run between the hub's own ports. The controller
       reads ``ID``, writes ``HUB_CFG`` and sends a DPH with a 16-byte DPP upstream through ``MBX_TX``. The DPH
       comes back on port 1, is routed upstream again and keeps circulating, and its DW0 and a DPP word must each
       be seen at least twice on port 0. The counters of ports 0 to 2 are read at the end.
   * - ``gls-xcheck``
     - Verilator
     - The same testbench on the RTL, from random initial values. Every output of the netlist must match the
       RTL's in every cycle (``trace.txt``), with symbol words compared only while valid and APB read data only
       in the access phase.
   * - ``gls-top_smoke``, ``gls-top_errors``
     - Verilator
     - top_smoke and top_errors of ``dv/top`` on the netlist, built with ``LNH_GLS`` defined. Registers start
       from random values (``--x-initial unique``, ``+verilator+rand+reset+2``), because Verilator has no X.
       ``LNH_GLS`` replaces the backdoors of top_ecc, top_txecc and top_itpecc, which have no arrays to reach in
       the netlist, by a failure.

Results
-------

On the netlist of the present RTL (``make synth BUILD=small``, 426,101 cells and 18 ``fakeram7_256x32`` macros)
``gls-cells`` and ``gls-xcheck`` passed with the comparison count and the unknown outputs of the table below, and
so did ``gls-top_smoke``, ``gls-top_errors`` and ``gls-top_x2_smoke`` (1.5, 29.5 and 1.3 CPU seconds,
``doc/implementation.rst``, Gate-level simulation). Its netlist run of
``gls-xcheck`` reports 175 words sent by port 0, 116 by port 1 and 26 by port 2, and the mailbox DW0 23 times and
the DPP word 46 times on port 0. On the netlist of release
1.0 (361,853 cells) ``make -j2 gls`` passed all four checks in 80 minutes on shared cores at a load average near 15,
after the synthesis, of which Verilator's conversion of the netlist took 55 minutes on one thread and 6.7 GB. It
printed the same comparison count, unknown outputs and mailbox counts as the table below, and top_smoke and
top_errors took 2.3 and 52.3 CPU seconds. The other figures of the table come from the netlist before the check bits (349,251 cells, of
which 46,904 are flip-flops without reset and 8,454 with an asynchronous reset), on which each target was first
started on its own, on two cores of a shared machine, with ``gls-xcheck`` beside the build of
``gls-top_smoke``. ``make gls`` then passed all four checks from the finished builds in 6.2 minutes, with the
same figures except 31.5 CPU seconds for top_errors.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Check
     - Result line
     - Finding
   * - ``make gls-cells``
     - ``PASS gls-cells``
     - 2,999,956 comparisons, no difference.
   * - ``make gls-xcheck``
     - ``PASS gls-xcheck``
     - The netlist, started from X, has no unknown output after reset and matches the RTL run in every output
       of all 2,035 cycles of the trace. The target took 7.8 minutes (Verilator build and run of the RTL,
       Icarus build, and Icarus run of the netlist). The netlist run reports the mailbox DW0 24 times and the
       DPP word 47 times on port 0 and 334 words sent by port 0, and the RTL run 24, 46 and 333. The counts of
       the last falling edge and the end of the test run in the same edge, and the simulators can order those
       processes differently. The traces are written 0.2 ns after each edge, so they end before that edge and
       are identical. This reading comes from the testbench and was not checked in a waveform.
   * - ``make gls-top_smoke``
     - ``PASS gls-top_smoke``
     - The netlist under the top-level testbench, built with ``lnh_gls_seq.v`` and the platform's other cell
       models. The target took 70 minutes with ``make -j2``. Verilator's conversion ran for 52 minutes on one
       thread and allocated 6.3 GB, and the 243 C++ files were then compiled in two jobs. The run took 1.0 CPU
       seconds.
   * - ``make gls-top_errors``
     - ``PASS gls-top_errors``
     - The same binary, 19.2 CPU seconds.

An earlier run, on the flat netlist of the RTL before the pool writer started every line from zeros, failed
in cycle 704. The controller's writer (``u_buf.g_writer[5]``) keeps the line it assembles in ``line_q``, which
has no reset, and wrote bytes 16 to 31 of the line of a 16-byte DPP to the pool as X. Two of the line's four
SECDED codewords and their check bits were X, so the reader's ``corr`` and ``uncorr`` flags, which were the OR
over all four codewords, were X, and with them the bad flag of the DPP's last beat and the framer's choice
between END and DPPABORT. The writer now starts every line from zeros. The reader also leaves out the
codewords of a DPP's last line that hold none of its bytes (``doc/interface.rst``, Errors), so a double error
there no longer marks a good DPP bad. The runs on the netlists of release 1.0 and of the present RTL, described
above, include both changes and show no X there.

Coverage
========

Line, branch and functional coverage are measured with Verilator's own coverage (``--coverage-line`` and
``--coverage-user``) on the runs of ``make test``, and no run is made for coverage alone. Every testbench of
``make test`` is built once, with coverage, and every run writes its own data file to ``build/test/coverage``.
The file is named after the test, or after the test and its build, seed or port kind when the test makes more
than one run (``top_itp_large``, ``rx_ack_random_23``, ``lpm_upstream``). Only the points of ``rtl/`` are
counted, so the testbenches and the formal harnesses are built without line and branch points
(``dv/coverage/testbench.vlt``). Their covergroups are kept.

The coverage step of ``make ci`` starts after every run of the job pool has ended. It takes the data of every
test that passed, merges it with ``verilator_coverage`` and applies ``dv/coverage/report.sh``, which writes the
per-file table, every functional bin with its count and the result to ``build/coverage/merge/report.txt``.
``make coverage`` runs the builds and runs of ``make test`` and then the same step, so it gives the same result
by itself. ``top_models_loopback`` and ``regs_header`` hold no RTL and write no data. Mutant runs, which choose a
row with ``MUTANT_ARGS`` or run on a copy of ``rtl/``, are built without coverage, and their data never reaches
the merge.

The requirement asks for 90 % of lines and branches. The coverage step fails below 98 % of lines or below 95 % of
branch arms, when a functional bin or cover statement is not hit and not excluded, when a test fails that is not
listed in ``dv/known_failing.txt``, when a test passes without its data file, and when a coverage file is missing
or holds a line that cannot be parsed. A listed test that fails gives no data from any of its runs and is
reported as ``KNOWN-FAIL``, one line per run.

Verilator places a line point on every block of statements, every ``case`` item and every branch of an
``else if`` chain. It places a branch point on each arm of every ``if`` (an ``if`` without ``else`` gets an
implied arm) and of every ``?:`` operator. A source line counts as covered when a point that spans it was hit in
any run, as ``verilator_coverage --write-info`` reports it. A branch arm counts as covered when it was hit in
any instance in any run. Case items are counted only as lines, and conditions inside an expression, toggles and
FSM arcs are not measured.

Functional coverage
-------------------

Verilator's ``get_coverage()`` returns 0 and ``binsof`` is ignored, so the bins are read from the coverage data,
and crosses hold every combination of their coverpoints. A covergroup bin is named by its covergroup, coverpoint
or cross and bin, and Verilator gives a covergroup declared in a class the prefix ``__vlAnonCG_``. Bins of the
same name are merged over instances and runs. Every cover statement (``cover property``) found in the data is a
bin of its own, named by its file and label (``rtl/core/lnh_buf_reader.sv:c_window_line``) and merged over every
instance and every testbench that holds it, like a branch arm. This includes the statements in the
``ifndef LNH_NO_SVA`` regions that line coverage leaves out. Counted by hierarchy, each statement would have to be
hit in every reader of every testbench, the smoke testbench of the pool included. The bins of the required corner cases are listed in ``dv/coverage/rules.mk``
(``COV_PROTECTED_BINS``), and the coverage step fails when an exclusion names one of them.

The top-level covergroups are in ``dv/top/lnh_tb_cov.svh``. They are sampled by the partner models, the
scoreboard and the ITP checker, so they see the hub from its ports. The unit covergroups sample the ports of
the unit or the stimulus of the testbench.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_forward``
     - Each TP and DPH that reaches a partner where the reference model expects it, except a deferred header
       at the host
     - Type (TP, DPH), ingress and egress speed (four pairs), egress (upstream, ports 1 to 7), crossed
   * - ``cg_itp_path``
     - Each ITP copy accepted by a device
     - Speed pair, port 1 to 7, crossed
   * - ``cg_local``
     - A TP or DPH routed to the hub address (at its send), and a deferred header at the host
     - Type, speed of port 0, hub address or deferral, crossed
   * - ``cg_command``
     - Each link command accepted by a partner (sent by the hub) or sent by a partner with a good copy
       (received by the hub)
     - Direction, port side (upstream, downstream), class (LGOOD_n, LCRD_x, LRTY, LBAD, LGO_U1, LGO_U2, LGO_U3,
       LAU, LXU, LPMA, LUP, LDN), crossed
   * - ``cg_copies``, ``lnh_link_tb_copies_cg``
     - Each link command sent to the hub, and to ``lnh_rx_deframer``
     - Both copies good and equal, one good, both good and different, neither good
   * - ``cg_lbad_replay``, ``lnh_tx_replay_tb_replay_cg``
     - An LBAD from a partner for a header resent with DL, an LBAD from the hub while the oldest header of
       the partner has been resent, and an LBAD to ``lnh_tx_replay`` with resends left
     - Replaying side (hub, partner), and Gen 1 or Gen 2 in the unit
   * - ``cg_lgood_wrap``, ``lnh_tx_replay_tb_wrap_cg``
     - A lost LGOOD_15 at Gen 2 in each direction, and a lost LGOOD_n in the unit
     - 15 to 0 both ways at the top, 15 to 0 at Gen 2 and 7 to 0 at Gen 1 in the unit
   * - ``cg_length_hit``, ``lnh_link_tb_replica_cg``
     - A Gen 2 DPH whose Length field is hit while its replica is sent intact, and a hit replica
       (``lnh_rx_deframer``)
     - Length hit with the replica intact, replica hit
   * - ``cg_u2_forward``
     - A downstream port entering U2 from U0 while the reference model holds a header for it
     - Handshake started by the device or by the hub
   * - ``cg_credits``, ``lnh_tx_replay_tb_credit_cg``
     - The remote credits of the hub (from the free buffers of the partner) and those of the partner, and
       ``credit_o`` of ``lnh_tx_replay``
     - Holder, class (Type 1, Type 2, the Gen 1 class), zero or the advertised maximum, crossed
   * - ``cg_deferral``
     - Each header that the reference model defers, with the state of the port it is routed to
     - Type, cause (U1, U2, U3, link down, not configured), crossed
   * - ``cg_handshake``, ``lnh_lpm_tb_handshake_cg``
     - Each power management handshake as a partner sees it, and at the ports of ``lnh_lpm``
     - Initiator, port side, target state, outcome (accept, reject, PM_LC_TIMER expiry, PM_ENTRY_TIMER expiry,
       crossing), crossed. In the unit the timer is the one the port runs in its role.
   * - ``cg_itp``
     - A copy with Correction 1FFFh, a replaced copy, and an ITP sent while a port in U0 is not configured
     - One bin each
   * - ``cg_ecc``
     - Each backdoor injection of ``top_ecc``
     - Pool or header store, single or double error, crossed
   * - ``cg_irq``, ``lnh_hubctl_tb_irq_cg``
     - Each read of ``IRQ_STATUS``
     - Every cause bit
   * - ``lnh_buf_arb_sva_tb_wait_cg``
     - A request that has waited the bound of NUM_REQ - 1 cycles, in the small and the large arbiter
     - One bin each
   * - ``cg_up_mode``
     - Each training of port 0 to U0
     - Mode reported for port 0 (Gen 1x1, Gen 2x1, Gen 2x2, Gen 1x2)
   * - ``cg_up_letter``
     - Each LCRD_x on port 0 at Gen 2x2, sent by the hub or by the host
     - Direction, class (Type 1, Type 2), letter (E, F, G, and A after G), crossed
   * - ``cg_up_window``
     - Port 0 at Gen 2 with as many headers unacknowledged as its sequence window allows, seen by the host
     - Gen 2x1, Gen 2x2
   * - ``cg_up_header_gap``
     - Two successive headers completed on port 0 at Gen 2x2, sent by the hub or by the host
     - Direction, two or three cycles apart, crossed
   * - ``cg_up_bank``
     - Each cycle of the bank arbiters in which port 0's writer or reader is granted, or in which a wide cycle
       that it owns goes to another requester
     - Requester (writer, reader), path (granted in its own wide cycle, granted in round robin, own cycle left
       to another requester), crossed
   * - ``cg_up_dp_gap``
     - A DPH start set that follows the DPPEND of the DP before it on port 0's egress with no symbol between
     - Gen 2x2

The partner sees the hub only from outside, so a few bins stand for the event one step early or late. The hub's
remote credits are taken at their maximum when the partner sends the last LCRD_x with every buffer free, and a
handshake that the partner leaves unanswered, or whose LAU the partner model loses on the wire, counts as a
PM_LC_TIMER expiry of the hub. LMPs are not routed and are left out of the path covergroups. The cut-through
window and its fallbacks to the pool are covered by the cover statements of ``lnh_buf`` and ``lnh_buf_reader``.

``cg_up_bank`` and ``cg_up_dp_gap`` are sampled by ``dv/top/lnh_tb_tests_cov.svh`` rather than by a partner.
The first reads the arbiter of every bank of the pool (``lnh_buf_arb``) through its hierarchical path, and the
second reads the symbols of port 0 in the order the host model takes them.

The port 0 points were checked on the small build with coverage, built at ``-O0``, by running single tests and
merging their data with ``verilator_coverage``. A failing run was left out, as the coverage step leaves it out.
The large build was not run for these points.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Covergroup
     - Bins hit
     - Runs (small build)
   * - ``cg_up_mode``
     - All four modes
     - ``top_itp_gen1`` (Gen 1x1), ``top_smoke`` (Gen 2x1), ``top_x2_gen1x2`` (Gen 1x2), ``top_x2_mode_change``
   * - ``cg_up_letter``
     - All 16
     - ``top_x2_credit_letters``, ``top_x2_tp_burst`` and every other x2 run
   * - ``cg_up_bank``
     - All 6
     - ``top_x2_credit_letters``, ``top_x2_gen1x2``, ``top_x2_targets`` and others
   * - ``cg_up_dp_gap``
     - Gen 2x2
     - ``top_x2_perf_bulk_in2``, ``top_x2_window14``, ``top_x2_lbad_replay`` and others
   * - ``cg_up_header_gap``
     - Three of four. Two cycles apart from the hub is not hit.
     - ``top_x2_tp_burst`` and ``top_x2_mode_change`` (toward the hub), ``top_x2_targets`` (from the hub)
   * - ``cg_up_window``
     - None
     - The small runs never reach the window. ``top_window`` and ``top_x2_window`` reach it only in the large
       build, where they run in ``make test``.

Two cycles apart from the hub was not hit in the 16 passing runs of the small build (``top_smoke``,
``top_window``, ``top_itp_gen1`` and thirteen x2 tests). Whether port 0's egress can send headers that close together was not
worked out, so the bin has no exclusion and stays a gap of the coverage step until a run hits it or a reason is
found.

Exclusions
----------

The exclusions are listed in ``dv/coverage/exclusions.txt``, one region or bin with its reason per line. Regions
are applied to the coverage data by file and line before the merge, and no pragma is placed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Region or bin
     - Reason
   * - ``ifndef LNH_NO_SVA`` blocks of every RTL file
     - Assertions and the shadow state they check, left out of synthesis
   * - ``ifndef SYNTHESIS`` blocks of ``lnh_ram_1p`` and ``lnh_ram_1r1w``
     - Backdoor tasks of the behavioural arrays for testbenches
   * - Size helpers and CRC mask functions of ``lnh_pkg``
     - Called only for localparams, so they run at elaboration and never in simulation
   * - ``cg_command``, the hub sending LGO_U3 or LDN on port 0, or LUP on a downstream port
       (``hub_sent_x_upstream_x_lgo_u3``, ``hub_sent_x_upstream_x_ldn``, ``hub_sent_x_downstream_x_lup``)
     - Port 0 faces upstream and sends LUP, and never LGO_U3. Downstream ports send LDN.
   * - ``cg_command``, the hub receiving LUP on port 0, or LDN or LGO_U3 on a downstream port
       (``hub_received_x_upstream_x_lup``, ``hub_received_x_downstream_x_ldn``,
       ``hub_received_x_downstream_x_lgo_u3``)
     - The host's port faces downstream and sends LDN. A device's port faces upstream, sends LUP and never
       sends LGO_U3.
   * - ``cg_handshake``, U3 started by port 0 or by a device, every outcome (``hub_x_upstream_x_u3_x_*``,
       ``partner_x_downstream_x_u3_x_*``)
     - Only a downstream-facing port sends LGO_U3. The hub's refusal of a device's LGO_U3 is covered in
       ``lnh_lpm_tb``.
   * - ``cg_handshake``, U3 refused by a device or by port 0 (``hub_x_downstream_x_u3_x_reject``,
       ``partner_x_upstream_x_u3_x_reject``)
     - LGO_U3 must be accepted, and the device models and the upstream port always accept it
   * - ``lnh_lpm_tb_handshake_cg``, U3 started by the upstream port, or refused by it
       (``upstream_x_hub_x_u3_x_*``, ``upstream_x_partner_x_u3_x_reject``)
     - The upstream port never sends LGO_U3 and accepts every LGO_U3
   * - ``lnh_lpm_tb_handshake_cg``, U3 accepted by a downstream port, or ended by its PM_ENTRY_TIMER
       (``downstream_x_partner_x_u3_x_accept``, ``downstream_x_partner_x_u3_x_timer``)
     - A downstream port refuses every LGO_U3, so no LAU starts its PM_ENTRY_TIMER
   * - ``lnh_lpm_tb_handshake_cg``, LGO_U3 from a device crossing a request of the port
       (``downstream_x_partner_x_u3_x_crossing``)
     - A device never sends LGO_U3, and the test sends one only to check that the port refuses it

Results
-------

The coverage step of ``make ci`` lists 127 runs: every top-level test on its build, the tests that run on both
builds once per build, the three seeds of each random unit test and every other unit test, the SVA testbenches
of ``dv/formal_sva`` included. ``top_ack_latency`` (once per build) is a known failure, so 125 runs are merged.
The figures below come from the coverage step of the clean-clone ``.ci/run`` of release 1.0 on two cores (see Run
time of make ci).

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - Lines
     - 99.1 % (2,984 of 3,012)
     - 98 %
   * - Branch arms
     - 99.6 % (990 of 994)
     - 95 %
   * - Functional bins and cover statements
     - 412 of 412 hit, 26 more excluded
     - every bin not excluded

The coverage step reported PASS with these figures. Every file of ``rtl/`` not listed below has 100 % of its
lines and branch arms, except seven that hold no coverage point (the two build tops, the SECDED package, encoder
and decoder, the buffer package and the fakeram stubs). Conditions inside an expression are not measured, so
whether the start hold ever reached its cut-off of 48 cycles is not known. The arm of ``lnh_tx_framer`` that is not hit is a replica with no DPP behind it.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branch arms
   * - ``pkg/lnh_pkg.sv``
     - 75.5 %
     - none
   * - ``core/lnh_buf_writer.sv``
     - 97.6 %
     - 95.0 %
   * - ``link/lnh_rx_ack.sv``
     - 98.1 %
     - 100 %
   * - ``link/lnh_rx_deframer.sv``
     - 98.5 %
     - 100 %
   * - ``link/lnh_tx_framer.sv``
     - 100 %
     - 99.1 %
   * - ``core/lnh_router.sv``
     - 99.1 %
     - 100 %
   * - ``link/lnh_tx_replay.sv``
     - 99.3 %
     - 98.9 %
   * - ``core/lnh_hubctl_mbx.sv``
     - 99.5 %
     - 100 %

These figures were measured before the Tx header buffer, its read stage and its check bits moved from
``link/lnh_tx_replay.sv`` to ``link/lnh_tx_hdr_buf.sv``, and ``make coverage`` has not been run since. The row of
``link/lnh_tx_replay.sv`` therefore counts both files.

The uncovered lines of ``lnh_pkg`` are the body of ``lnh_lc_kind``. It decodes every link command at run time
from continuous assignments, yet Verilator counts no hit in it. The cause was not investigated, and the function
stays counted as uncovered.

Every bin of the required corner cases is hit: an LBAD during a replay of the hub and during a replay of the host
(top level) and in ``lnh_tx_replay``, a lost LGOOD_15 at the wrap in both directions (top level) and a lost
LGOOD_15 and LGOOD_7 in ``lnh_tx_replay``, link command copies that disagree (top level and ``lnh_rx_deframer``),
a Gen 2 DPH with a hit Length field and an intact replica (top level and ``lnh_rx_deframer``), and a downstream
port entering U2 while a header is on its way to it, after a handshake started by the device and by the hub. Most
of the top-level corner bins are hit once or twice in all runs together, so a change of stimulus can lose them.

Before the testbenches of ``make test`` were built with coverage, a ``make coverage`` with its own builds
(``COV_JOBS=4``, four shared cores) made 115 runs on the RTL before the check bits of the Tx header buffer and the
reader's rule for codewords past the end of a DPP, and passed with 99.1 % of lines, 99.6 % of branch arms and 410
of 410 bins in 53 minutes of wall time from nothing. 114 of those runs are runs of ``make test`` with the same
testbench, seeds and plusargs.

Mutants
=======

A mutant is a deliberate one-line fault, applied to a copy of ``rtl/`` and never to ``rtl/`` itself. The table
``dv/mutants/mutants.tsv`` holds one row per mutant with its unit, file and line, its class (control or data), the
old and the new text of the line and the test that must fail with it. A row is killed when its test fails. A
build error, a line that no longer holds the old text and a run past 1,800 s count as not run and fail the target.

``dv/mutants/run.sh`` runs a row on a copy of its own. It copies ``rtl/`` to ``build/mutants/<id>``, replaces the
line, builds the row's test against the copy through ``RTL_DIR`` and runs it. ``make mutants-copies`` runs every
row this way. It is the reference for the faster schemata below and is not part of ``make ci``.

Schemata
--------

``make mutants``, which ``make ci`` runs, builds each test once for all of its rows. ``dv/mutants/schemata.py``
writes a schemata under ``build/mutants/schemata`` from a copy of ``rtl/`` and the table, one per test or per
group of tests that share a testbench binary (``MUTANT_SHARED`` in the Makefile). The schemata is generated on
every run and never committed. A row is chosen at run time by the plusarg ``+mutant=<id>``, which the Makefile
passes through ``MUTANT_ARGS`` to the test's run command. With no row chosen the schemata behaves as ``rtl/``.

Every module that a row mutates is copied once per row, with that row's line changed, and once unchanged. The
module itself becomes a wrapper with the same name, parameters and ports. It instantiates every copy and passes
on the outputs of the chosen one. The copies not chosen are held in reset through ``rst_ni``, because every
assertion of the design is disabled in reset. A module that a testbench, an assertion or its parent reaches into by a
hierarchical path (the assertions of ``lnh_rx_deframer`` read ``u_align``), or that has no ``rst_ni``, keeps its
name instead. A row whose line is a whole statement, an ``if`` or a named port connection then gets the line
rewritten as a choice between its old and new text on the plusarg. A parameter override is not a port
connection in this sense, because its value must stay constant. The line form is taken wherever it fits, because it adds no logic. A row that fits
neither form (a line of a package or a fragment of a statement that spans several lines) runs on a copy of its
own.

``dv/mutants/schemata.sh`` builds the schemata of a group and first runs each of its tests with no row chosen.
This run must pass, otherwise every row of the group runs on a copy of its own. It then hands each row to
``run.sh`` with ``MUTANT_SCHEMATA`` set. The result on the schemata is taken only when it agrees with the lists
below: a kill of a row that no list names, or the survival of a row in ``equivalent.txt``, ``waived.txt`` or
``open.txt``. Any other result and a time-out are decided again on the row's own copy. A new row therefore needs
only its line in the table, and a new test only its name in the table.

Drawing rows
------------

Rows are drawn only by ``dv/mutants/draw.sh``, for one unit, class and test at a time. It lists the logic lines
of ``lnh_<unit>.sv`` and ``lnh_<unit>_*.sv`` (or of ``lnh_<unit>.sv`` alone with ``only``) and leaves out
comments, declarations and assertion blocks. A line is a control line when it names a valid, ready, state, count,
pointer, request, grant, start, stop, flush, reset or enable, and a data line otherwise. Lines that already have a
row are left out, and ``shuf`` draws from the rest with the fixed random source ``dv/mutants/seed_bytes``. With
``MUTANT_SINCE`` set to a revision, only the lines that ``git diff -U0`` reports as added or changed since that
revision are drawn. The fault is the first operator of the list below that fits the line.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Old text
     - New text
   * - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``+``, ``-``
     - ``-``, ``+``
   * - ``if (c) begin``
     - ``if (!(c)) begin``
   * - ``c ? a : b``
     - ``c ? b : a``
   * - ``1'b1``, ``1'b0``, ``'0``
     - ``1'b0``, ``1'b1``, ``'1``
   * - ``>=``, ``<``, ``>``
     - ``>``, ``<=``, ``>=``
   * - ``&``, ``|`` (bitwise)
     - ``|``, ``&``
   * - ``N'dK``
     - ``N'd(K+1)``

Rows M122 to M125 were not drawn. They were placed on the lines that withdraw headers on LBAD (the framer's
withdraw condition and the abort of a withdrawn read, the state in which the replay buffer's replay end follows
its cursor, and the discard of the read in flight), and each takes the first operator of the list that fits. All
four run ``tx_link_lbad``. Row M126 was not drawn either. It drops the wait for the DPP's first beat from the
pick condition of a cut-through DPH in ``lnh_sched`` and runs ``sched_smoke``.

Rows M129 to M164 were drawn on the lines added or changed since release 1.0 (``MUTANT_SINCE=b9bcd38``), one call
per file with ``only``, over the units that are new or changed since then, asking for one row of a class at a time. Of the 36 rows 16 are
control rows. ``lnh_hubctl`` has no changed line of either class, ``lnh_hubctl_mbx`` only a control line that
takes no operator of the list, and ``lnh_sched`` and ``lnh_lpm`` no changed control line, so these files have
no new control row.
Each row runs the unit test of its file in ``make ci``, or ``top_lgo_gate-small`` or ``top_lmp-small`` for
``lnh_hub`` and ``lnh_port``, and ``buf_directed`` for ``lnh_pkg``. All of these tests already had rows, so
the draw adds no schemata build.

Later draws must only add rows, and a row may leave the table only when it does not build or its line is gone.
The rows that changed or left otherwise are listed in History of the table below. The ``unit`` column holds the
name given to the draw, so the early rows of the parts of ``lnh_buf`` and ``lnh_hubctl`` are listed under
``buf`` and ``hubctl``. No operator swaps two branches of a priority chain, because such a chain spans several
lines.

History of the table
--------------------

Row ids have been renumbered as rows were added, so the history of the table is read by the file, old text
and new text of each row. Apart from added rows and line numbers that followed edits of the
RTL, the table changed in the places below. Of the rows concerned, only those of the Gen 2x2
rewrite were listed in ``waived.txt``, ``equivalent.txt`` or ``open.txt``, as the item states, and no run is
recorded that showed one of the others surviving.

* M009 was drawn on the line of ``lnh_sched`` that selects the class of a header leaving the output,
  ``leave_out[c] = (take || out_drain) && pkt_o.entry.cls == lnh_class_e'(c);``, with ``==`` changed to ``!=``.
  When the scheduler began to take local LMP and ITP headers, the line became
  ``leave_out[c] = out_pop && out.pkt.entry.cls == lnh_class_e'(c);``, and the row was rewritten with the same
  fault on the new line. It kept its id.
* M019 changed ``||`` to ``&&`` in ``cut_q <= closed_next || (lines_next >= LNH_LINE_CNT_W'(cut_lines_i));`` of
  ``lnh_buf_slots``. When the slots began to compare a byte count with the cut-through threshold, the line became
  ``cut_q <= closed_next || (len_next >= LNH_LEN_W'({cut_lines_i, 5'd0}));`` and the row was removed, although
  that line still sets ``cut_q``. The same fault on that line is row M127.
* The rows first placed on the withdrawal on LBAD were five. The two in ``lnh_tx_framer`` are M122 and M123. The
  three in ``lnh_tx_replay`` changed ``&&`` to ``||`` in the comparison of the replay end with the headers
  started (``if (end_follows && (ptr_t'(started_d - oldest_d) > ptr_t'(replay_end_q - oldest_d))) begin``), the
  first ``==`` to ``!=`` in the states that allow it (``assign end_follows = (state_q == StateNormal) || ...``),
  and the first ``&&`` to ``||`` in ``rd_pending_q <= read_issue && !flush && !lbad_act;``. When the replay end
  was made to follow the cursor in normal operation, the first two lines were deleted. No line compares the
  replay end with the headers started any more, and the line that now sets it carries M124, which is the fault
  of the second row on its state test. The third line lost its LBAD term, which moved to ``hdr_valid_d`` (M125),
  but still sets ``rd_pending_q``. Its row was removed nonetheless, and the same fault on the present line is
  row M128.
* The test of M107 and M108 was narrowed from ``top_lgo_gate`` and ``top_lmp``, which run on both builds, to
  their runs on the small build (``top_lgo_gate-small``, ``top_lmp-small``), so that the two rows share one
  top-level build.
* The test of M158 was changed from ``top_lmp-small`` to ``buf_directed``. The row changes a line of
  ``lnh_pkg``, so it runs on a copy of its own, and with ``buf_directed`` that copy builds the pool testbench
  instead of the top-level one. ``buf_directed`` kills it (6 errors, the first at cycle 31,522, 17 reads
  qualified for the early start check where at least 24 are expected).

* M140 was drawn with ``link_loopback`` and run once with it, which it survived. Its test was changed to
  ``tx_link_lbad``, the unit test of the framer that withdraws pool reads.

* When port 0 gained Gen 2x2, the deframer, the framer, the ITP patch, ``lnh_tx_replay``, ``lnh_lpm`` and the
  pool were rewritten or split, and rows whose old text was gone were placed on the line that now plays the same
  role, with the same fault operator, keeping their ids, classes and tests: M020, M021 and M123 (reads of the
  framer, now in ``lnh_tx_fr_read``), M101 (the end mark of an output word, now in ``lnh_tx_pack``), M115 and
  M116 (the start hold and the due LUP or LDN in ``lnh_tx_framer``), M122 (the withdrawal test, on
  ``hdr_open``), M039, M041 and M042 (the Correction enable, the residence time and the lane loop of
  ``lnh_tx_itp_patch``), M096 (the x1 limit of PM_ENTRY_TIMER), M024, M053, M055, M056, M059 and M120 (the DPH
  decision, the owed stream, the safe byte count now in ``lnh_rx_scan``, the join loop of
  ``lnh_rx_dpp_strip`` and the early header-busy flag), M052 (the owner rotation of ``lnh_buf_arb``) and M112
  (the full-beat test of ``lnh_buf_reader``). M004 moved with the credit loop to ``lnh_tx_credit``, M022 to
  ``lnh_tx_pack`` and M058 to ``lnh_rx_dpp_strip``. M057 was removed, because the deframer no longer copies a
  header's record into a holding register while its replica arrives and no line makes that decision. M039 is
  no longer equivalent at eight lanes and is killed by ``tx_itp_patch_wide``, which is now its test. M004, M022
  and M059 stay proved equivalent on the rewritten files. M056 and M023 are listed in ``open.txt``: M056 changes a
  branch of ``lnh_rx_scan`` that no buffer count reaches, with no tool proof, and M023 is proved equivalent at
  four lanes only. M018 of the pool writer, killed in release 1.0, survives ``buf_directed`` on the present pool
  and is listed there too.
* When the Tx header buffer moved from ``lnh_tx_replay`` to ``lnh_tx_hdr_buf``, M005, M063, M066, M125 and M128
  moved with their lines. The read strobe, the flush and the LBAD withdrawal reach the buffer as ports, so three
  of these rows name the ports with the same fault as before: M005 (``if (read_i) begin``), M125
  (``!flush_i && !withdraw_i`` in ``hdr_valid_d``) and M128 (``rd_pending_q <= read_i && !flush_i;``).
* When the line queues of the pool writers were made one line deeper, the depths on the line of M164 in
  ``lnh_writer_lines`` changed from 6 and 5 to 7 and 6, and the row keeps its fault (``==`` to ``!=`` on
  ``endpoint == 0``) on the new text.
* M163 changed ``+`` to ``-`` in the stride of ``lnh_bank_step`` of ``lnh_buf_pkg``, a function that nothing in
  ``rtl/``, ``dv/`` or ``formal/`` called. The function was removed from the package, and the row left the table
  with its line.

M127 and M128 were run with ``dv/mutants/run.sh`` on copies of their own and through the schemata of their
tests, as ``make mutants`` runs them, and both are killed. In ``buf_directed`` a slot closes without ``cut_ready`` under M127, and under M128
the assertion ``a_first_not_resend`` of ``lnh_tx_replay`` fails in ``tx_link_lbad``.

Survivors
---------

A row that passes its test is proved equivalent, waived or listed as open. A proof is entered in
``dv/mutants/equivalent.txt`` with its reason and command, and its jobs are placed in ``dv/mutants/equiv`` under
the row's id. The proof is an eqy job (``<id>.eqy``) or a SymbiYosys job (``<id>.sby``), which
``dv/mutants/equiv/prove_reset.sh`` runs on the original and the mutated module side by side from reset. Both
read the copy that ``run.sh`` leaves in ``build/mutants``. ``dv/mutants/waived.txt`` holds at most two waivers,
each with its reason.
``dv/mutants/open.txt`` lists every other survivor with its reason, and these are known issues. ``run.sh`` reports
such rows as SURVIVED or KNOWN-SURVIVED and passes them, and any other survivor fails ``make mutants``.

``make mutant-proofs`` reruns every proof and is not part of ``make ci``. For each row of ``equivalent.txt``, and
for each row of ``waived.txt`` or ``open.txt`` that has a job in ``dv/mutants/equiv`` (M084),
``dv/mutants/equiv/prove.sh`` first makes the copy with ``run.sh``, which must report the row as proved equivalent,
waived or open. It then runs the row's eqy or SymbiYosys job and every further job of the row
(``<id>_<name>.sby``, such as the neighbour jobs of M059 and M138). The target prints one PASS or FAIL line per row
and the number of each. A row fails when one of its jobs fails, ends undecided or is stopped by ``timeout``, which
allows 1,200 s for the job of ``prove_reset.sh`` and 3,600 s for any other job (``PROOF_TIMEOUT``). A row of
``equivalent.txt`` without a job and a job whose row is in none of the lists fail as well. The job of M084 proves
the unit only, so that row stays waived when it passes. The jobs name ``build/mutants``, ``build/eqy`` and
``build/equiv`` directly, and these folders do not follow ``BUILD_DIR``.

A row of ``equivalent.txt`` whose test still fails on its copy only because of the simulator is listed in
``dv/mutants/simulator_kills.txt`` with its reason. ``run.sh`` reports such a row as killed and counts it so, a
kill of it on the schemata is taken as it is, and ``prove.sh`` expects the kill instead of a survival. M004 is
the only such row. Its extra pass of the class loop of ``lnh_tx_credit`` writes ``gain[2]``, ``consume[2]`` and
``available[2]`` of two-bit vectors. slang and Yosys drop these writes, and the eqy job proves the copy equal to
the original. Verilator 5.052 instead wraps a past-the-end bit select on a write (a small module that writes bit
2 of a two-bit vector in a loop sets bit 0), so ``available[0]`` takes the out-of-range read ``credit_d[2]``,
which is 0, and ``tx_replay_directed`` fails.

M056 and the eight-lane jobs of M023 rest on the same bounds of the receive deframer. ``M056_fv.sv`` places
``lnh_rx_deframer`` at four lanes on the four-lane word, at four lanes on port 0's word and at eight lanes, with
every input free and reset in the first cycle, and asserts that the buffer count never exceeds LANES + 3, so the
branch of ``lnh_rx_scan`` that M056 changes is never taken. A copy of the mutated ``lnh_rx_scan`` beside each
deframer takes the same inputs as its own scan, and every output of the two is asserted equal. k-induction
closes at depth 1 with three further bounds: the packed word holds at most LANES symbols, the buffer holds at
most LANES symbols while a header, replica or link command is being collected, and the index of that item stays
below its length. With these bounds as invariants the miter of M023 also closes at eight lanes
(``M023_wide.sby``) and at four lanes on port 0's word (``M023_wide_word.sby``). A run of the M056 job on a scan
whose reachable branch was changed by hand (the safe count LANES - 2 instead of LANES - 3) does not pass.

M162 fills the bits of a downstream port's entry of ``port_rx_sym`` in ``lnh_hub`` outside ``valid`` and lanes 0
to 3 with ones. ``lnh_port`` passes ``rx_sym_i`` only to ``lnh_rx_deframer``, which runs at four lanes on port
0's word. ``M162.eqy`` proves the deframer at four lanes on port 0's word equivalent with lanes 4 to 7 given as
zeros and as ones (``M162_lanes.sv``). The three nets that carry the whole word into the deframer and its
alignment stage are left unmatched. A run that matched them failed on their 48 bits of lanes 4 to 7 each (144
partitions) and on no other partition. The path from ``lnh_hub`` to the deframer was read and is not part of the
proof.

M155 sets ``first_valid_q`` of ``lnh_buf_writer`` in reset, so in the first cycle after reset ``lnh_buf`` writes
the unreset ``first_bank_q`` of every writer into ``slot_bank_q`` at its unreset ``first_slot_q``. The table is
read only by the readers, each of which takes its slot's entry into ``snap_bank_q`` and sends it as the bank of a
pool request while ``pending_q`` is set. The row is proved equivalent in four parts, and the last part assumes four
assertions of ``lnh_buf_reader`` that are checked in simulation and not proved. The jobs are listed below. The
readers, banks and header store of ``M155_slots_fv.sv`` are the black boxes of ``M155_boxes.sv``, whose outputs are
free (``cutpoint -blackbox``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Jobs
     - Claim
   * - ``M155.sby``, ``M155_down.sby``, ``M155_large.sby``, ``M155_large_down.sby``
     - The original and the mutated writer at endpoint 0 and 1 of both builds, side by side from a shared
       power-up state and reset with every input free, have equal outputs in every cycle, except
       ``first_valid_o`` in the first cycle after a reset, in which the original never sets it (k-induction,
       depth 1). The other endpoints differ from endpoint 1 only in ``FIRST_SLOT`` and ``OWN_SLOTS``, which only
       the assertions read.
   * - ``M155_slots.sby``, ``M155_slots_large.sby``
     - In ``lnh_buf`` with every input free, a slot whose entry of ``slot_bank_q`` has not been written since reset
       has no lines, a length of zero, and no valid window at any reader (k-induction, depth 1, with the line
       queue of every writer and the window select as invariants).
   * - ``M155_reader.sby``, ``M155_reader_down.sby``, ``M155_reader_large.sby``, ``M155_reader_large_down.sby``
     - ``lnh_buf_reader`` at endpoint 0 and 1 of both builds, with every input free under the rule of the slot
       job, has ``pending_q`` set only while ``snap_bank_q`` was taken from a written entry or from a slot number
       past the last slot, or while a request that waited into the start of the next read is held (abc pdr).
   * - ``M155_carry.sby``, ``M155_carry_down.sby``, ``M155_carry_large.sby``, ``M155_carry_large_down.sby``
     - ``lnh_buf_reader`` at endpoint 0 and 1 of both builds, with every input free while ``a_lines_in_stream``,
       ``a_return_expected``, ``a_window_grows`` and ``a_tail_known`` hold, never has a pool request waiting
       when the next read starts (k-induction, depth 2, with the order of the line buffers, the lines in flight
       and the read position as invariants).
   * - ``M155_carry_cover.sby``, ``M155_carry_cover_down.sby``
     - Under the same assumptions at endpoint 0 and 1 of the small build, the reader ends a read after a line
       from the pool, takes the next read behind a whole read, and ends that previous read while a request of the
       next one waits (cover, depth 40, all reached within 8 steps).

The step from the writers' outputs to ``slot_bank_q`` and from ``req_bank_o`` to the banks, where it is routed
only with ``req_valid_o``, was read and is not part of the proof. The reader and carry jobs hold of each reader of
``lnh_buf``, so a pending request always takes its bank from an entry written since reset, which is the same in
both copies.

The carry jobs rest on four assertions of ``lnh_buf_reader``, rebuilt in ``M155_carry_fv.sv`` because the jobs read
the reader without its assertions. ``a_lines_in_stream`` says that no buffer of the current read holds a line at or
past the end of its stream, ``a_return_expected`` that pool data comes back only while a line is in flight,
``a_window_grows`` that the window never shows fewer bytes of the bound line than its buffer holds, and
``a_tail_known`` that a previous read still sending has never sent more than its length. Every simulation of
``lnh_buf`` checks them, and ``buf_directed``, ``buf_random``, ``buf_random_large``, ``buf_x2`` and ``buf_x2_large``
pass. No proof shows that the slot state, the windows and the banks of ``lnh_buf`` keep them for every input, so
the row rests on simulation for these four rules.

With the reader's inputs free a request is carried into the next read in 13 steps, in which the window reports the
stream ended at 0 bytes after a line was asked for. A bounded run of the carry job at endpoint 1 without
``a_lines_in_stream`` and without the invariants finds a carried request in 8 steps, in which the slot state shows
the stream closed at 8 bytes after line 1 was asked for from the pool. A run of the writer miter with
``first_valid_o`` compared in every cycle fails in its base case, the reader job fails in step 5 without the rule on
the length, and a bounded run of the slot job that leaves endpoint 0 out of the written entries fails on the window.
Before the carry jobs, abc pdr did not decide a reader job with one final length per read as a model of the slot
state within 20 minutes, nor the carry job without its invariants within 12 minutes at endpoint 0 and 22 minutes at
endpoint 1.

M137 and M142 are new rows of the framer that change a default or a reset value. M137 is proved by eqy on
``lnh_tx_pack`` at the three widths of the framer (``M137_widths.sv``). ``M142_miter.sv`` is the framer miter of
M109 with ``tail_pos_q`` in place of the idle timer as the register left out of the state comparison. It is
compared while the generator is in ``GenTail``, the only state that reads it.

M018, M146, M150, M153 and M161 are killed by checks added for them. M018 needs an overrun whose last beat carries
no bytes, which ``buf_directed`` had only at four-byte beats. Port 0 now carries eight-byte beats, so its overrun
of LNH_MAX_DPP + 4 bytes ends with a short beat, and the case now also overruns port 0 by a whole beat and a slot
of port 1 by four bytes. M153 emits a beat without ``last`` that completes the DPP, which ``buf_directed`` now
rejects, as ``doc/units/buf.rst`` (Readers) requires. M161 lets a DPH from a downstream port cut through to port 0
at x2, and ``sched_smoke`` now drives ``x2_i`` of its upstream scheduler and checks that such a DPH waits for its
whole DPP. M146 keeps the slots advertised before an entry to U0 out of the owed slots for one cycle. In
``rx_ack_directed`` a Type 2 slot is now freed at Gen 2 while the framer takes no LCRD_x, so it is still owed at
the entry, and the first LCRD_x after the entry must be LCRD1_A for slot 0, as ``doc/units/rx_ack.rst`` (Credit
return, Entry to U0) requires. Under M146 LCRD2_A leaves first. M150 makes ``lnh_buf`` write the bank of each
writer's last stream start into ``slot_bank_q`` in every cycle without a start, also after a rejected start, whose
bind may name a slot that still holds data. ``buf_directed`` now holds three lines in a slot of every writer and
rejects a bind that names that slot before it is read. Under M150 ``lnh_buf`` takes the writer's next bank as the
bank of the slot's line 0, the reader asks for the slot's lines on the wrong banks, and the assertion
``a_read_written`` of ``lnh_buf`` fails.

M059 and M138 are equivalent only under a rule that the neighbour of the mutated module keeps. Their jobs assume
the rule, and a second job proves it of the neighbour with every input of the neighbour free, so the two form an
assume-guarantee proof. M059 was first run as a bounded check (``mode bmc``, depth 20), which found no
difference, and then closed by k-induction. M039 was proved the same way until it became a real fault at eight
lanes (History of the table).

* M059 (``lnh_rx_dpp_strip``) assumes at most four DPP bytes per event (Link framing, Receive deframer), and
  ``M059_deframer.sby`` proves it of ``lnh_rx_deframer``. The job turns every read past the end of an array into
  a free value in each copy (``setundef -anyseq``), so the proof does not rest on the value that a tool gives such
  a read. The extra byte reaches only held bytes past the held count, which are never read, and never ``dpp_o``,
  so every output is compared in every cycle, the bytes of ``dpp_o`` past the beat's count included.
* M138 (``lnh_tx_fr_tail``) fills the upper half of ``item_bits`` with ones. At eight lanes ``item_data_i``
  overwrites it, and at four lanes the CRC-32 step reads it only when the step covers more than four bytes or
  follows a shifted set. ``M138_miter.sv`` holds the original and the mutated unit side by side at four lanes and
  assumes that the step, wherever its result is used, covers at most four bytes and none behind a shifted set.
  ``M138_framer.sby`` and ``M138_framer_word.sby`` prove of ``lnh_tx_framer`` at four lanes, on both words and for
  both values of ``UPSTREAM_FACING``, that no item in its item register breaks this rule. The framer turns a last
  beat of more than LANES bytes into EDB, so no rule of the pool reader is needed. ``M138_wide.sby`` runs the
  miter at eight lanes with nothing assumed.

Bounded runs of modified copies of these jobs, which are not kept, show that the assumptions and the free values
matter. With every held byte compared, the copies of M059 differ one cycle after reset, while the original compared
with itself in the same way does not, so the free byte does reach the mutated copy. Without its assumption the M138
miter at four lanes fails in step 0. The neighbour jobs fail when the bound they prove is lowered by one, the job
of M138 in step 11.

A reset-value proof places the original and the mutated module side by side in a miter. Both start from the same
arbitrary power-up state with reset asserted in the first cycle. The miter asserts that the outputs are equal and,
where the argument needs it, that the other registers match, so that k-induction closes at depth 1. The rx_ack
miters run at PORT 1 and the mailbox and slot state miters in the small build. An output may be left free only
where the unit's page defines no value for it, and the row in ``equivalent.txt`` then names the page and the
section. The table below lists the proofs that compare less than every output in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Comparison
   * - M001
     - ``rx_lc_o`` only while ``rx_lc_valid_o`` is set (``doc/units/rx_ack.rst``, Link commands)
   * - M061
     - ``bind_o`` only while ``bind_valid_o`` is set (``doc/units/rx_ack.rst``, Header decision)
   * - M013
     - every output of the mailbox but the tags of ``bind_o`` and ``dpp_o``, and every output of the pool
       writer of the controller endpoint, the only reader of the tag, which the miter includes
   * - M084
     - ``slot_stat_o`` of a slot only once it has been bound or closed since reset. The consumers are not
       covered, so the row is waived in ``waived.txt``.

``read_slang`` turns a case statement into a ROM, and a k-induction step starts from any state, including any
ROM contents. The two copies then disagree on a decode such as the mailbox's word hit, and the induction fails
with no real difference. The mailbox and slot state miters (M013, M079 and M084) therefore read the sources with
``--no-proc`` and run ``proc -norom``.

The miters of M001, M013, M061, M079 and M084 were each checked once outside CI. M001 and M061 also pass at PORT 0
and PORT 7, and M013, M079 and M084 (at 25 slots) in the large build. With the qualified comparison of M001, M061
and M084, or the comparison of ``rx_bad_q`` in M079, made unconditional, the job fails in its base case. Cover runs
reach an accepted bind with a link command passed (M001, M061), a bind of the controller whose tags differ while
the writer commits a line (M013), a shown packet marked bad (M079) and a bound slot that reports begun while
another slot's status differs (M084), in 2 to 9 steps.

Before rows M129 to M164 were drawn, with the 17 rows of ``equivalent.txt`` (M001 and M061 on one miter of
``lnh_rx_ack``, ``lnh_rx_ack_miter.sv``, whose parameter ``QUALIFY_BIND`` picks the output compared only while
valid) and the waived M084, ``taskset -c 0,1 make -j2 mutant-proofs`` passed on a clean clone in 2,613 s of wall
time and 37 CPU minutes of user time, measured with GNU time, beside two layout runs and other jobs that shared
the two cores. The times per row below are from an earlier run, in which
``taskset -c 0-4 make -j2 mutant-proofs`` passed on the table of 127 rows, with the 16 rows of ``equivalent.txt``
and M084, in 1,535 s of wall time and 22 CPU minutes (1,039 s user and 283 s system, measured with GNU time) on
five cores shared with other jobs. The time of each row below includes its copy and the test that ``run.sh``
builds and runs on it. The eqy job of M012 sets the wall time, and it took 845 s in an earlier run of the target
that also passed.

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Row
     - Jobs
     - Wall time (s)
   * - M001
     - ``M001.sby``
     - 12
   * - M004
     - ``M004.eqy``
     - 227
   * - M012
     - ``M012.eqy`` (6,417 partitions)
     - 1,289
   * - M013
     - ``M013.sby``
     - 67
   * - M017
     - ``M017.sby``
     - 76
   * - M022
     - ``M022.eqy``
     - 184
   * - M023
     - ``M023.sby``
     - 47
   * - M039
     - ``M039.sby``, ``M039_framer.sby``
     - 14
   * - M046
     - ``M046.eqy``
     - 232
   * - M048
     - ``M048.sby``
     - 44
   * - M049
     - ``M049.eqy``
     - 365
   * - M059
     - ``M059.sby``, ``M059_deframer.sby``
     - 28
   * - M061
     - ``M061.sby``
     - 11
   * - M073
     - ``M073.eqy``
     - 237
   * - M079
     - ``M079.sby``
     - 30
   * - M084
     - ``M084.sby`` (unit only, row waived)
     - 64
   * - M090
     - ``M090.sby``
     - 6

The proofs added since then were each run with ``dv/mutants/equiv/prove.sh`` on its own row, beside other jobs
that loaded the machine, so their times are not given. ``make mutant-proofs`` as a whole has not been run on the
present table.

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Row
     - Jobs
     - Result
   * - M004
     - ``M004.eqy``, with the kill on the copy expected (``simulator_kills.txt``)
     - PASS
   * - M023
     - ``M023.sby``, ``M023_wide.sby``, ``M023_wide_word.sby``
     - PASS
   * - M056
     - ``M056.sby``
     - PASS
   * - M137
     - ``M137.eqy``
     - PASS
   * - M138
     - ``M138.sby``, ``M138_framer.sby``, ``M138_framer_word.sby``, ``M138_wide.sby``
     - PASS
   * - M142
     - ``M142.sby``, ``M142_wide.sby``, ``M142_wide_word.sby``
     - PASS
   * - M162
     - ``M162.eqy``
     - PASS
   * - M155
     - the sixteen jobs of Survivors
     - PASS

Results
-------

The table has 161 rows. Each count below is from a run of ``dv/mutants/run.sh`` on the row when it was
drawn or added, and each proof was last run by ``make mutant-proofs`` or by its own command (Survivors). The
whole table runs in ``make ci``. M004 is counted here as equivalent, although ``make mutants`` reports it as
killed (Survivors).

.. list-table::
   :header-rows: 1

   * - File
     - Rows
     - Control
     - Killed
     - Equivalent
     - Waived
     - Open
   * - ``lnh_buf``
     - 1
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_buf_arb``
     - 5
     - 3
     - 5
     - 0
     - 0
     - 0
   * - ``lnh_buf_bank``
     - 4
     - 2
     - 2
     - 2
     - 0
     - 0
   * - ``lnh_buf_hstore``
     - 2
     - 1
     - 2
     - 0
     - 0
     - 0
   * - ``lnh_buf_pkg``
     - 1
     - 1
     - 0
     - 0
     - 0
     - 1
   * - ``lnh_buf_reader``
     - 6
     - 3
     - 6
     - 0
     - 0
     - 0
   * - ``lnh_buf_reader_ecc``
     - 1
     - 0
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_buf_slots``
     - 6
     - 2
     - 5
     - 0
     - 1
     - 0
   * - ``lnh_buf_writer``
     - 5
     - 3
     - 3
     - 2
     - 0
     - 0
   * - ``lnh_fifo``
     - 1
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_hub``
     - 1
     - 0
     - 0
     - 1
     - 0
     - 0
   * - ``lnh_hubctl``
     - 3
     - 1
     - 2
     - 1
     - 0
     - 0
   * - ``lnh_hubctl_counter``
     - 1
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_hubctl_lmp``
     - 5
     - 2
     - 4
     - 1
     - 0
     - 0
   * - ``lnh_hubctl_mbx``
     - 5
     - 3
     - 3
     - 2
     - 0
     - 0
   * - ``lnh_itp``
     - 5
     - 3
     - 5
     - 0
     - 0
     - 0
   * - ``lnh_lmp``
     - 5
     - 3
     - 5
     - 0
     - 0
     - 0
   * - ``lnh_lpm``
     - 12
     - 9
     - 12
     - 0
     - 0
     - 0
   * - ``lnh_pkg``
     - 2
     - 0
     - 2
     - 0
     - 0
     - 0
   * - ``lnh_port``
     - 3
     - 2
     - 3
     - 0
     - 0
     - 0
   * - ``lnh_router``
     - 4
     - 2
     - 4
     - 0
     - 0
     - 0
   * - ``lnh_rr_arb``
     - 1
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_rx_ack``
     - 9
     - 5
     - 7
     - 2
     - 0
     - 0
   * - ``lnh_rx_align``
     - 2
     - 1
     - 2
     - 0
     - 0
     - 0
   * - ``lnh_rx_deframer``
     - 8
     - 5
     - 7
     - 1
     - 0
     - 0
   * - ``lnh_rx_dpp_strip``
     - 4
     - 2
     - 3
     - 1
     - 0
     - 0
   * - ``lnh_rx_scan``
     - 4
     - 2
     - 3
     - 1
     - 0
     - 0
   * - ``lnh_sched``
     - 9
     - 5
     - 8
     - 1
     - 0
     - 0
   * - ``lnh_secded_dec``
     - 1
     - 0
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_secded_enc``
     - 1
     - 0
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_secded_pkg``
     - 1
     - 0
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_skid``
     - 1
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_tick_timer``
     - 1
     - 1
     - 0
     - 1
     - 0
     - 0
   * - ``lnh_tx_credit``
     - 3
     - 1
     - 2
     - 1
     - 0
     - 0
   * - ``lnh_tx_fr_lcmd``
     - 1
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ``lnh_tx_fr_read``
     - 4
     - 4
     - 4
     - 0
     - 0
     - 0
   * - ``lnh_tx_fr_tail``
     - 1
     - 0
     - 0
     - 1
     - 0
     - 0
   * - ``lnh_tx_framer``
     - 9
     - 7
     - 7
     - 2
     - 0
     - 0
   * - ``lnh_tx_itp_patch``
     - 5
     - 2
     - 5
     - 0
     - 0
     - 0
   * - ``lnh_tx_pack``
     - 4
     - 2
     - 2
     - 2
     - 0
     - 0
   * - ``lnh_tx_replay``
     - 14
     - 10
     - 14
     - 0
     - 0
     - 0
   * - all
     - 161
     - 93
     - 137
     - 22
     - 1
     - 1

Of the 18 survivors among the rows before M129, ten change the reset value of a register that no port shows while it matters, or a default
that is overwritten wherever it is read. The one exception is M013, whose tag does reach a port but is read
only by an assertion of the pool writer. Five run a loop one step past its last lane, class or port, M012 adds
where the design subtracts in a field that wraps to the same value, and M039 moves the CRC-16 update of a
patched ITP into a cycle of slack. M109 restarts the LUP and LDN interval only on words taken, which the drop
of a due LUP or LDN on every word taken has made harmless (see Proof of M109). M052, which gives every bank
cycle to requester 0, passed the earlier checks of ``buf_directed`` and is killed by the bank owner check added
for it.

Of the 35 rows M129 to M164 still in the table, 30 are killed and M137, M138, M142, M155 and M162 are proved
equivalent. M140, M146, M150, M153 and M161 survived at first and are killed by the change of test or the checks
described in Survivors. M164, which gives port 0's writer a line queue one line shorter, survived ``buf_directed``
and is killed by ``buf_line_queue``, in which the large build's queue of six makes the assembler wait in cycle 50
(``doc/units/buf_unit_tests.rst``, Writer line queue). M155 changes a reset value that is overwritten before any
read, and the last part of its proof assumes four assertions of the pool reader that simulation checks
(Survivors).

On a copy of its own, a row of ``rtl/common`` takes about 5 s of CPU time and a row of ``hubctl_regs`` or
``buf_directed`` 60 to 100 s, most of it in building the testbench, and the 113 rows take about 85 CPU minutes
in all. On the schemata the group of ``deframer_directed`` and ``link_loopback`` (15 rows) took 107 CPU
seconds, of which 73 went to its build. The schemata of ``buf_directed`` and ``hubctl_regs`` runs more slowly
than ``rtl/``, because every wrapped copy is simulated, and its rows took 5 to 16 s each. The rows M107 and
M108 of ``lnh_port`` are port connections in the line form and share one top-level build at ``-O1``. On the present table 13 rows run on copies of their own: M088, M106, M158 and M164 (a
line of a package), M020, M032, M114, M129 and M159 (part of a statement over several lines), M055, M130 and
M132 (a line that fits no line form or shares it with M056, in ``lnh_rx_scan``, which has no ``rst_ni``, or in
``lnh_rx_align``, which the deframer reaches into) and M157 (a parameter override in ``lnh_port``).

Measured while M163 was still in the table and before the checks that kill M146 and M150, the rows M129 to
M164 added about 520 CPU seconds to ``make mutants`` without M157, M158 and M162, and about 1,400 s with them.
The six of them that ran on copies of their own, each with its own testbench build, took 314 s of that (M129
49 s, M130 63 s, M132 63 s, M159 20 s, M163 61 s and M164 58 s, user and system time with GNU time). The others ran on the build of their group and took 0.1 s
(``rx_ack_directed``) to about 25 s (``buf_directed``) each, about 200 s in all. M157 and M158 each built the
top-level testbench at ``-O0`` on a copy of their own (338 s and 274 s), and M162 ran ``top_lgo_gate-small`` on its schemata to the end, about 125 s
of simulation.

When the table had 113 rows, 90 took the line form, 19 ran behind wrapped copies (M002, M004, M010, M022, M024, M029,
M031, M042, M043, M046, M051, M059, M073, M093, M096, M099, M100, M107 and M108) and four ran on copies of their
own. The schemata was checked against ``dv/mutants/run.sh`` on copies of their own for a sample of rows, each
with the same result on both: M012, M014, M017, M047, M054, M079, M089 and M110 of the line form, and M004,
M010, M042, M051 and M073 behind wrapped copies. In the clean-clone run of ``.ci/run`` on two cores (see Run time
of make ci) every group passed its test with no row chosen, no row was sent to its own copy for disagreeing with
the lists, and the 113 rows gave the results that they have in the table above.

Proof of M109
-------------

M109 drops ``idle_taken`` from the restart of the framer's LUP and LDN interval, so the interval restarts only on
a word taken by the PCS, on entry to U0 and when the timer has stopped with nothing due. ``dv/mutants/equiv/M109_miter.sv`` holds the
original and the mutated ``lnh_tx_framer`` side by side with shared inputs, once for each value of
``UPSTREAM_FACING``, and asserts every output equal in every cycle. The only assumptions are a reset in the first
cycle and the same power-up value in both copies for the registers without a reset. No rule of the framer's
neighbours is assumed and no small setting is used (``idle_us_i`` keeps its 16 bits), so the result holds for
every input sequence, legal or not.

The copies part only when the generator takes an item in a cycle in which no word leaves, because only the
original restarts its interval then. The item's start set reaches the empty output register within two cycles,
and the generator takes nothing more until the PCS takes that word, which restarts both intervals and drops both
due flags. Leaving U0 stops both timers and drops both flags. Three assertions strengthen the induction:

* Every register other than the idle timer and the due flag is equal in the two copies.
* The timers' running and expired flags and the due flags are equal, and so are the counts while the timers run,
  unless a word is in the output register or a start set of four symbols waits in front of it.
* ``out_q.valid`` equals ``out_valid_q`` out of reset, because only the second has a reset.

``bmc_M109.sby`` runs the same miter as a bounded check of the outputs alone, with the strengthening left out
(``MITER_OUTPUTS_ONLY``). Both jobs take the renamed copy that ``prove_reset.sh`` writes, so the bounded check is
started after it and in a folder of its own. Its name does not begin with the row's id, so
``make mutant-proofs`` leaves it out.

.. list-table:: Runs of the M109 miter (smtbmc with bitwuzla)
   :header-rows: 1
   :widths: 50 30 20

   * - Command
     - Result
     - Time
   * - ``dv/mutants/equiv/prove_reset.sh M109``
     - PASS, k-induction closed at depth 1
     - 90 CPU s, 2.8 min wall
   * - ``cd dv/mutants/equiv && sby -f -d ../../../build/equiv/bmc_M109 bmc_M109.sby``
     - PASS, no difference in steps 0 to 14 (depth 15)
     - 46 CPU min, 50 min wall
   * - The bounded check on a copy that drops ``sent`` instead of ``idle_taken``
     - ``sym_o`` differs in step 10
     - about 1 min wall

The last run is a check of the miter itself and used a copy made by hand, which is not kept.

Run time of make ci
===================

``make ci`` runs lint, elab, every test, every job of ``formal/rules.mk`` and the mutant rows in one job pool, and
``.ci/run`` gives it one job per core. The reports of the tests, of coverage, of the formal jobs and of the mutants
follow once every job has ended. Coverage adds no build and no run of its own. Its cost is the coverage counters
in the RTL of every testbench of ``make test``, which make each build and each run longer.

The pool is given its goals in this order: the two top-level testbench builds, the mutant groups and rows, the
formal jobs with the longest first (``FORMAL_LONG`` in ``formal/rules.mk``), the tests and then lint and elab.
The top-level tests cannot start before their builds, so make starts them after every other goal, the longest
first (``LATE_TESTS``). The long mutant groups and formal jobs are thus started early and the pool ends on the
shorter top-level tests.

On the present tree, with 197 tests, 28 formal jobs and 161 mutant rows, a clean-clone ``.ci/run`` on all eight
cores of an otherwise idle machine (``make -j8 ci``) took 21 minutes 10 seconds of wall time and 160 CPU minutes
(9,211 s user, 364 s system) and passed. The same tree but for two testbench changes took 39 minutes 25 seconds
and 176 CPU minutes restricted to five cores (``taskset -c 3-7``) beside the large hub's placement and the
gate-level build, and 54 minutes 58 seconds and 194 CPU minutes beside a unit layout's detailed route and the
large hub's synthesis. It was not timed on two cores (see Estimate for two cores). On the tree
before it, with the full-length Recovery edge runs in ``make test`` (194 tests), a clean-clone ``.ci/run`` on
all eight cores of an otherwise idle machine took 52 minutes 6 seconds and 336 CPU minutes (19,763 s user,
399 s system) and passed, of which the top-level runs took 117 CPU minutes, as the Verilator lines of their logs
give. The six runs of top_recovery_edges, top_recovery_edges_1x1 and top_recovery_edges_2x2 took 24 of those
minutes at full length, which ``make test-long`` now holds, and ``make test`` runs their short form (Short form
of the Recovery edge runs). A tree with 188 tests took 164 CPU minutes on three cores. How much of the spread of
these CPU times comes from the number of jobs sharing the machine was not measured. Earlier, with port 0 at
Gen 2x2 added, 135 tests, 27 formal jobs and 126 mutant rows, a clean-clone run at eight jobs took 17 minutes and
126 CPU minutes.

Parts of the run
----------------

The parts below were measured on earlier RTL, before the pool writers' line queues were sized against the link
budget and before the pool reader took a read behind another, except where the present RTL is named. They were
pinned to two cores (``taskset -c 6,7``, ``make -j2``), in a clean build folder with an empty ccache. A wrapper
given as ``SHELL`` put ``/usr/bin/time`` around every recipe, and CPU time is the user and system time of a recipe and its children. The other six cores ran
layouts and the builds of other work trees, whose unpinned jobs also ran on cores 6 and 7, at a load average
between 14 and 29 on eight cores. A recipe got between a quarter and a half of a core, so the wall times are
several times those of an idle machine and the CPU times are longer as well. The figures compare parts with
each other and are not summed to a whole run.

.. list-table::
   :header-rows: 1
   :widths: 50 14 36

   * - Part
     - CPU s
     - Measured by
   * - C++ of the large top-level build
     - 544
     - ``make -j2 test``, the recipe of ``build/test/top/large/sim``
   * - C++ of the small top-level build
     - 457
     - the same, ``build/test/top/small/sim``
   * - Verilator front end of both top-level builds
     - 162
     - the same two recipes
   * - Top-level runs on both builds, the longest
     - top_random 169, top_lgo_gate 165, top_random_lpm 143, top_cut_idle 116, top_cut_stress 112,
       top_x2_perf_goodput 105, top_idle_stall 94, top_goodput_lpm 84, top_lpm_faults 83, top_lpm 75. On the
       present RTL, unpinned at a load average near 30, top_x2_perf_goodput took 144 and top_goodput_lpm 95
       (``make test-top_x2_perf_goodput``, ``make test-top_goodput_lpm``)
     - ``make -j2 test``, the recipe of ``build/results/<test>.rc``
   * - Top-level run on the small build
     - top_goodput 56, and 62 on the present RTL, unpinned at a load average near 30 (``make
       test-top_goodput``)
     - the same
   * - Unit testbench builds with coverage
     - rx_ack 60, rx_ack_x2_small 58, rx_ack_x2_large 66, bufdv small 57, hubctl 32, hubctl_large 34,
       common_crc 23, router_smoke 19, every other below 13
     - ``make -j2 test``, the build recipes
   * - Unit test runs
     - buf_directed 25, buf_smoke 21 (its build included), buf_slots_sva 12, tx_replay_ecc_sva 10, every other
       measured one below 10
     - the same
   * - Formal job ``tx_replay_x2``
     - 89, proved unbounded
     - ``sby`` on a copy of ``formal/lnh_tx_replay.sby`` with absolute paths
   * - Formal job ``buf_arb_large``
     - 253, proved unbounded
     - the same, with ``formal/lnh_buf_arb.sby``
   * - Mutant group ``buf_directed``, 21 rows
     - 360, of which 41 for the build and 15 for the run with no row chosen (the rows in the next table)
     - ``make build/mutant_results/buf_directed.group``
   * - Mutant group ``lpm``, 11 rows
     - 25, all 11 rows killed
     - ``make build/mutant_results/lpm.group``
   * - Mutant group ``hubctl_regs``, 14 rows
     - 124, of which 32 for the build and 6 to 7 for each of the 15 runs, 10 rows killed and 4 proved equivalent
     - ``make build/mutant_results/hubctl_regs.group``

That run of ``make -j2 test`` built both top-level testbenches and every unit testbench, ran every unit test
and 10 of the top-level tests, and took 50.7 CPU minutes in 73 minutes of wall time. Its other result files
were overwritten by a dry run of ``make -n ci``, so the other 63 top-level tests were run again through their
result rules (``taskset -c 6,7 make -j2 build/results/<test>.rc ...``) at a load average near 13, in
1,765 CPU s. Every one of the 135 tests gave its result: 131 passed and the 4 tests of
``dv/known_failing.txt`` failed as listed. Note that ``make -n ci`` runs the result rules, because their recipes
call ``$(MAKE)``, and overwrites the files of ``build/results`` with the commands that it prints.

.. list-table:: CPU time of make test by part
   :header-rows: 1
   :widths: 60 40

   * - Part
     - CPU s
   * - Both top-level builds
     - 1,163
   * - Every unit testbench build
     - 785
   * - Every unit test run
     - 271
   * - Every top-level test run (73 tests)
     - 2,582

The testbench of ``lnh_buf`` counts its errors and reports them when the test ends, so only a row that trips an
assertion stops early. The 21 rows of the ``buf_directed`` group ran as follows.

.. list-table::
   :header-rows: 1
   :widths: 44 26 30

   * - Rows
     - Result
     - CPU s per run
   * - M015, M016, M050, M051, M083, M110, M111, M113
     - killed, stopped by an assertion
     - under 1
   * - M031, M047, M052, M082, M127
     - killed at the end of the test
     - 15 to 23
   * - M014, M081, M112
     - killed at the watchdog
     - 42 to 47
   * - M017, M018, M048, M049, M084
     - survived, each listed (equivalent, open or waived)
     - 15 to 16

The eight killed rows that ran to the end or to the watchdog took 222 of the group's 360 CPU s.

The following were tried and not kept:

* The top-level testbench built with ``-O2`` in place of ``DV_TOP_OPT`` (the Verilator makefile run again on a
  copy of ``build/test/top/small``). The optimized files of the small build took 396 CPU s to compile instead
  of 166 s, and top_errors on the small build then ran in 10.4 CPU s instead of 9.4 s, so the runs did not get
  faster.
* The schemata of ``buf_directed`` built at ``-O1`` with the C++ split at Verilator's default size. The first of
  its 19 files alone had taken 187 CPU s when the build was stopped, against 41 s for the whole build at
  ``-O0``.
* ``tx_replay_x2`` with ``smtbmc yices`` in place of ``smtbmc bitwuzla``. The induction step was still undecided
  at depth 0 after 9 minutes of wall time and was stopped, while bitwuzla proved the job in 89 CPU s.
* ``buf_arb_large`` with ``smtbmc yices`` in place of ``abc pdr``. The induction step failed on
  ``p_wait_bound``, so the job ended undecided and is no proof.

Shorter runs and cheaper mutant tests
-------------------------------------

The runs below were measured on the present tree, in a clean build folder of this work tree, with the other
cores running layouts and the runs of other work trees at a load average between 19 and 39 on eight cores. The
top-level binaries were built by ``make -j3 build/test/top/small/sim build/test/top/large/sim`` with
``CCACHE_RECACHE=1``, so that every file was compiled, and took 1,147 CPU s for both (1,025 s user, 122 s
system, under GNU time). Each test run is one run of those binaries with the plusargs of ``dv/top/rules.mk``
before and after the change, its own coverage data file, and GNU time around it. Each mutant row was run with
``make build/mutant_results/<id>.rc`` under GNU time and ``CCACHE_RECACHE=1``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Change
     - Before (CPU s)
     - After (CPU s)
     - Small and large build, or the runs
   * - top_random at 120 transfers a round instead of 250
     - 183.1
     - 88.8
     - 60.3 to 31.9, 122.8 to 56.9
   * - top_cut_stress at five DPs a stream and phase instead of ten
     - 129.5
     - 65.9
     - 28.7 to 15.2, 100.8 to 50.7
   * - top_cut_idle at five DPs a stream and phase instead of ten
     - 142.1
     - 62.2
     - 29.2 to 15.4, 112.9 to 46.7
   * - top_idle_stall at steps of 80 cycles instead of 40
     - 108.1
     - 58.4
     - 34.9 to 18.9, 73.1 to 39.6
   * - top_x2_cut_stress at five DPs a stream and phase instead of ten
     - 55.7
     - 31.2
     - 15.4 to 9.6, 40.3 to 21.5
   * - top_x2_cut_idle at five DPs a stream and phase instead of ten
     - 54.7
     - 30.5
     - 12.4 to 11.1, 42.3 to 19.4
   * - M158 on its own copy with ``buf_directed`` instead of ``top_lmp-small``
     - 366.2, a top-level build at ``-O0`` and the run
     - 72.7, a pool testbench build and the run
     - killed by both tests
   * - The group ``top_lgo_gate-small+top_lmp-small`` built at ``-O1`` instead of ``-O0``
       (``MUTANT_SCHEMATA_OPT`` in ``dv/mutants/schemata.sh``)
     - 758.5
     - 558.9
     - the build, both runs with no row chosen and M107, M108 and M162, with the same results

Together the six tests take 336 CPU s less, M158 294 s less and the top-level group 200 s less, about 14 CPU
minutes at the measured load. The group was run with ``make BUILD_DIR=build/grpO0
build/grpO0/mutant_results/top_lgo_gate-small+top_lmp-small.group`` and the same at ``-O1``, side by side. Both
killed M107 and M108 and left M162 surviving as proved equivalent, and both passed their tests with no row chosen.
The copy of M157 still builds at ``-O0``, because it builds for a single run.

Every run passed. The full lengths stay in ``make test-long`` (top_random_long_*, top_idle_stall_long_*,
top_cut_idle_long_*, top_x2_cut_stress_long_* and top_x2_cut_idle_long_*, each on the small and the large
build), and top_cut_stress_long runs 100 DPs a stream and phase there as before. No assertion or check of the
tests was changed.

The shortened runs still reach their cases. In top_cut_stress and top_cut_idle every pair that may cut through had
DPHs that left before their DPP was in (3 to 17 per pair on the small build and 8 to 23 on the large build), and so
did top_x2_cut_stress and top_x2_cut_idle (4 to 12 per pair on the small build and 7 to 21 on the large build).
top_cut_idle still had 47 and 87 words offered before the earliest expiry and taken after it (99 and 213 at ten
DPs), and top_x2_cut_idle 35 and 44 (56 and 99). top_idle_stall held a header, a link command and a DPP across the
expiry on every port of both phases, with the counts given with its results above.

The coverage data of the runs before the change was compared with that of the runs of the new ``make ci`` that
were made here, counted as ``dv/coverage/report.sh`` counts them: a line by file and line, a branch arm by file,
line, column and arm, a cover statement by file and name over every instance, and a covergroup bin by name. The
runs after the change were the six shortened tests on both builds, and, unchanged, top_random_lpm,
top_x2_random and top_x2_cut_replay on both builds, top_goodput_lpm, top_lgo_gate, top_lmp, top_u3_stranded,
top_u3_picked, top_x2_perf_bulk_in2, top_x2_perf_out2 and top_x2_perf_dp_gap on the small build, and
hubctl_regs and hubctl_regs_large. Of the 1,909 points that the old runs of the six tests hit, every one was hit
by these runs. On its own, each shortened test lost a few of its points: top_random one line of
``lnh_hubctl_mbx`` on the large build (hit by hubctl_regs), top_idle_stall a cover statement of
``lnh_buf_reader`` and a branch arm of ``lnh_buf_bank``, top_cut_idle a branch arm and two cover statements of
``lnh_buf_reader`` on the large build, and top_x2_cut_stress and top_x2_cut_idle two bins of
``cg_up_header_gap`` and two cover statements of ``lnh_buf_reader`` each. The other runs hit each of them.
top_cut_stress lost none. The merge of a whole ``make ci`` was not made.

The following were measured and not kept:

* top_random_lpm at 75 transfers a round lost 25 points on the large build (lines and branch arms of the
  deframer, the scanner and ``lnh_rx_ack``, and covergroup bins of link commands and handshakes), for 53 to 35
  and 100 to 65 CPU s. top_goodput_lpm at 75 transfers lost 21 points on the small build for 31 to 17 CPU s,
  and its goodput ratio is a figure of the README at 150 transfers. top_x2_random at 60 transfers, for 21 to
  12 and 35 to 23 CPU s, left the bin ``correction_saturated`` of ``cg_itp`` unhit by the runs above. Another
  test may hit it, but the run that would show it was not made.
* A shorter watchdog of the controller testbench for M045, which ended at the watchdog in an earlier tree. On
  the present tree ``make build/mutant_results/M045.rc`` kills it with ``pslverr`` on a read in 59 CPU s, so
  there is nothing to gain.

Short form of the Recovery edge runs
------------------------------------

``make test`` runs top_recovery_edges, top_recovery_edges_1x1 and top_recovery_edges_2x2 with ``+cut_rotate``,
42 rounds a port instead of 126, and ``make test-long`` runs them at full length. The test plan gives the rounds of
each form. Each run below was made from the binaries of ``make -j2 build/test/top/small/sim
build/test/top/large/sim`` on the present tree, with the plusargs of ``dv/top/rules.mk``, its own coverage data
file and GNU time around it, two runs at a time. Other work trees built and ran their tests on the same machine at
a load average between 9 and 12 on eight cores. The full length was run from the same binaries without
``+cut_rotate``, which gives the rounds of the rule before the change.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Full length (CPU s)
     - Short form (CPU s)
   * - top_recovery_edges, small and large build
     - 151.2, 341.8
     - 55.1, 116.9
   * - top_recovery_edges_1x1, small and large build
     - 47.8, 104.3
     - 17.3, 36.4
   * - top_recovery_edges_2x2, small and large build
     - 50.2, 106.9
     - 16.9, 35.9
   * - All six
     - 802.2
     - 278.6

Every run passed in both forms. The six runs took 13.4 CPU minutes at full length and 4.6 in the short form. The
eight-job run above gave 24 CPU minutes for the full length at another load, and the cause of the difference was
not measured. Both forms listed the rounds from the hub on port 0 whose offset falls between two of the hub's words
(see Not covered), 18 of 126 in each mode at full length, and 6 of 42 at Gen 1x1 and 7 of 42 at Gen 2x1 and Gen 2x2
in the short form. Every round that the short form listed was listed at full length as well.

The coverage data of the three runs of each build was compared, with a line or branch arm counted by file, line,
column and arm and a cover statement by file and name, each over every instance. On the large build the short
runs hit all 1,801 points that the full runs hit. On the small build they hit 1,790 of 1,791 and missed the then
arm of the condition at line 249, column 62 of ``rtl/core/lnh_buf_bank.sv``. Whether another test of ``make ci``
hits that arm was not checked.

Formal engines and shared binaries
----------------------------------

The runs below were made on the present tree in a clean build folder of this work tree, at a load average
between 12 and 20 on eight cores, with layouts and the builds of other work trees on the same cores. CPU time is
that of GNU time around the command, or the process time that SymbiYosys reports.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Change
     - Before (CPU s)
     - After (CPU s)
     - Measured by
   * - ``buf_arb_large`` runs ``scleanup``, ``dc2`` and ``scorr`` of ABC ahead of ``abc pdr``
     - 542
     - 143, and 381 in a later run at a higher load
     - ``sby`` on copies of ``formal/`` and ``rtl/``, both side by side, and ``make build/formal/buf_arb_large.line``
       for the later run, each proved unbounded
   * - ``buf_line_queue_over`` runs on the binary of ``buf_line_queue``
     - 26.3 for its own build, of which 21.6 in the Verilator runtime
     - none
     - ``make build/test/buf_line_queue/sim`` with an empty ccache

``scorr`` merges only the signals that it proves equal by induction in every state reachable from reset, and
``scleanup`` and ``dc2`` keep the function of every output, so a proof on the reduced model holds for the model
that ``sby`` writes. The other three jobs of ``formal/lnh_buf_arb.sby`` keep plain ``abc pdr`` and passed with it
in this folder. ``abc pdr`` gives up on a property for a while after a time limit and comes back to it later, so
its CPU time depends on the load, which is why the two runs of the changed job differ. In ``make ci`` the
Verilator runtime of a unit build comes from ccache after the first build, so the shared binary saves about
5 CPU s.

The two top-level builds took 1,866 CPU s in this folder without ccache (the Verilator front end 107 s for the
small build and 149 s for the large build, their C++ 720 s and 890 s), by ``make -j2 build/test/top/small/sim
build/test/top/large/sim``. That is more than the 1,147 s of Shorter runs and cheaper mutant tests, because of
the load.

The following were measured and not kept:

* The same three commands ahead of ``abc bmc3`` in the line queue jobs, with ``bmc3`` on glucose (``-g``). On the
  model that ``sby`` wrote for ``buf_writer_small_owner`` (2,680 AND gates and 163 latches, 1,776 and 160 after
  the commands), ``yosys-abc`` took 101.8 CPU s to depth 30 against 162.8 s for the command of ``make ci``, both
  side by side. Through their rules, with the change, ``buf_writer_large_owner`` and
  ``buf_writer_large_arbiters`` ran past their limit of 1,800 s of wall time at depths 27 and 25, after about
  340 CPU s each in ABC, and failed. The large jobs were not run side by side without the change, so the change
  was left out.
* Glucose alone, or the three commands alone, on the same model of ``buf_writer_small_owner``. They took 117
  and 119 CPU s, at another load than the side-by-side runs.
* ``btor btormc`` in place of ``abc bmc3`` on ``buf_writer_small_owner``. It had reached depth 9 when ``abc
  bmc3`` beside it had reached depth 18, and was stopped.
* Compiling the C++ files of a top-level build in groups, with one file that includes several. A file with only
  the precompiled header takes 0.9 CPU s to compile, but 12 of the files compiled at ``DV_TOP_OPT`` took 43.8
  CPU s one by one and 43.7 s as one file, and 20 files of the slow list took 42.3 s one by one and 44.2 s as one
  file.

Estimate for two cores
----------------------

The clean-clone run on eight cores on the present tree took 160 CPU minutes (Run time of make ci), which are 80
minutes of two fully used cores. An hour on two cores needs the CPU time below about 100 CPU minutes with the
machine to itself, and a run on two cores was not made, so ``make ci`` is not expected to finish within an hour
on two cores. This figure is an estimate.

Parts of the run on release 1.0
-------------------------------

The parts below were measured on an earlier tree of release 1.0 in a clean build folder, with ``make -j2`` and
``/usr/bin/time`` around every recipe that make started (a wrapper given as ``SHELL``). CPU
time is the user and system time of a recipe and its children. The other six cores ran layout and other builds
at a load average near 15, which makes every CPU time longer than on an idle machine, so the figures compare
parts with each other and are not summed to a whole run. After is the tree with the two changes below.

.. list-table::
   :header-rows: 1
   :widths: 30 24 22 24

   * - Part
     - Before (CPU s)
     - After (CPU s)
     - Measured by
   * - Verilator front end of the top-level testbench, small and large build
     - 46 and 68
     - unchanged
     - the recipe of ``build/test/top/<build>/sim``
   * - C++ of the small top-level build with coverage
     - 923, of which about 620 in the 14 files of initial processes at ``-O1``
     - about 410, of which 108 in the 14 files at ``-O0``
     - the same recipe, and the new rule run again on a copy of its folder with the 14 objects removed
   * - C++ of the large top-level build with coverage
     - 1,028, of which 617 in the 14 files of initial processes at ``-O1``
     - about 520, estimated with the small build's ratio and not built
     - the same recipe
   * - ccache on an empty cache
     - 0.3 per C++ file of a top-level build (341 files in both) more than the compiler alone
     - unchanged
     - two files of the small build compiled both ways
   * - Mutant rows M107 and M108 of ``lnh_port``
     - about 690, estimated as two top-level builds at ``-O0`` on copies (335 each, as the schemata build) and the
       same two runs
     - 576, one schemata build (335), the runs with no row chosen (162 and 62) and the two rows (2 and 15)
     - ``make build/mutant_results/top_lgo_gate-small+top_lmp-small.group``, both rows killed
   * - Mutant group ``buf_directed`` (21 rows on the schemata)
     - 594, of which 125 for the build at ``-O0`` and 526 for 22 runs
     - unchanged
     - the group's recipe and its runs
   * - Mutant group ``hubctl_regs`` (14 rows)
     - 363, of which 321 for 15 runs, 154 of them in M045, which ends at the watchdog
     - unchanged
     - the same
   * - Mutant group ``deframer_directed`` and ``link_loopback`` (22 rows)
     - 174, of which 144 for the build with the Verilator runtime and 93 for 23 runs
     - unchanged
     - the same
   * - Mutant group ``lpm`` (11 rows)
     - 32
     - unchanged
     - the same
   * - Top-level test runs on the ``-O1`` builds
     - top_lmp 102, top_u3_picked 88, top_lpm_enable 87, top_stream 74, top_itp 59, top_lost_response_ack 56,
       top_lost_advertisement 50, top_u3_stranded 49, top_txecc 45, top_idle 44, top_routing 37, top_wire_rate
       28, top_pm_timers 26, top_slow_egress 21, top_defer 18, top_errors 15, top_egress_down 11, top_cut_lines 9,
       top_type2_wait 8, top_reset 8, top_irq 7, top_smoke 2 (both builds where the test runs on both)
     - a few percent longer, see below
     - the recipe of ``build/results/<test>.rc``, every one passed

Most of the C++ of a top-level build is the initial processes of ``lnh_tb_top`` (test sequences, drivers and
monitors). Verilator writes them to 14 files of their own, about 22 MB of the 44 MB that are compiled at
``DV_TOP_OPT``, and they took two thirds of that compile time. The rule of ``dv/top/rules.mk`` now moves these
files to the slow class list of the Verilator makefile, so they are compiled at ``-O0`` with the slow
precompiled header, which is about five times faster for them. A file is moved only when every function in it is
an initial process, so the design's evaluation stays at ``-O1``. In a profile of top_lpm on the small build
with the new rule (``perf record``), 1.7 % of the samples fall in the initial processes and 83 % in the design's
evaluation. Runs of the same tests on both binaries side by side took 1.05 and 1.10 s (top_smoke), 14.5 and
15.0 s (top_errors), 98.8 and 96.0 s (top_random on the small build), 113.1 and 106.5 s (top_goodput) and 31.2
and 43.3 s (top_lpm on the small build), before and after. The spread is that of the load, and the profile
bounds the real cost to a few percent of the run time. The sources, checks, seeds and plusargs of every test
are unchanged and no test moved to ``make test-long``. The coverage figures were not measured again.

M107 and M108 are port connections of ``lnh_port``, which the testbench reaches into. They ran on copies of
their own, each with its own top-level build, until ``dv/mutants/schemata.py`` gave port connections the line
form. Their group now builds one schemata.

Taken together, the two changes save about 1,000 CPU s of the top-level builds and about 110 CPU s of the
mutants, less a few percent of the top-level run time, so about 18 CPU minutes of the 105 of the clean-clone
run on the earlier tree below. The whole run with the changes is the one of 4,595 s below.

The following were tried and not kept:

* The schemata of ``hubctl_regs`` built at ``-O1`` compiled in 249 s instead of about 40 s and ran with no row
  chosen in 2.8 s instead of 11.4 s. Over its 15 runs that saves about 30 s, which is within the noise.
* The schemata of ``buf_directed`` built at ``-O1`` compiled in 338 s instead of 44 s and ran with no row chosen
  in 2.2 s instead of 71 s. Its 22 runs would save about 200 s in all. The change was not made, because the
  coverage builds of ``lnh_buf_tb`` share the rule and were not measured at ``-O1``.
* Leaving ccache out of the top-level builds would save about 100 s on an empty cache but would lose the hits
  of a developer's rebuild, so it was left in.

The formal jobs, lint, elab, the unit testbench builds with coverage and their runs, the coverage merge, the
remaining mutant groups and copies, and the top-level tests not listed above were not measured in this run. The
order of the job pool was not changed.

Earlier measurements
--------------------

.. list-table::
   :header-rows: 1
   :widths: 44 36 20

   * - Part
     - Measured
     - Source
   * - C++ of the small top-level testbench, as Verilator writes it
     - 44.4 MB without coverage, 54.2 MB with coverage of ``rtl/``, 56.7 MB with the testbench counted too
     - the Verilator step of ``make build/test/top/small/sim``
   * - Build of ``lnh_buf_tb`` (small), Verilator runtime included
     - 68.4 CPU s without coverage, 79.2 CPU s with it
     - ``make -j1 build/test/bufdv/small/Vlnh_buf_tb``, empty ccache
   * - Run of ``buf_random``
     - 38.6 CPU s without coverage, 54.2 CPU s with it
     - ``make test-buf_random``
   * - Build of ``lnh_link_tb``
     - 43.1 CPU s without coverage, 48.2 CPU s with it
     - ``make -j1 build/test/link/sim``
   * - Run of ``link_loopback``
     - 0.7 CPU s without coverage, 1.0 CPU s with it
     - ``make test-link_loopback``
   * - Build of ``lnh_tx_replay_tb``
     - 12.6 CPU s without coverage, 12.9 CPU s with it
     - ``make -j1 build/test/tx_replay/sim``
   * - Three runs of ``tx_replay_random``
     - 5.8 CPU s without coverage, 5.7 CPU s with it
     - ``make test-tx_replay_random``
   * - The 12 formal jobs
     - 1,126 s of wall time at two jobs, at a load average near 16
     - ``make -j2 formal`` (``doc/formal.rst``, Results)

The unit builds and runs without and with coverage were made side by side, one job each, on three shared cores
at a load average near 16, with ccache holding the Verilator runtime after the first build. The CPU time of the top-level builds with and without coverage was not measured. Three such builds,
stopped after 13 to 23 minutes at that load, had compiled fewer than 20 of their 127 to 156 C++ files each.
Leaving the testbench out of line and branch coverage (``dv/coverage/testbench.vlt``) removes 4 % of the C++ of a
top-level build and the counters of every testbench statement from the runs.

A clean-clone run of ``.ci/run`` of release 1.0, restricted to cores 0 and 1 (``taskset -c 0,1``) with an empty
HOME, so ``make -j2 ci``, took 4,595 s (76 minutes 35 seconds) of wall time and 143 CPU minutes (8,409 s user,
187 s system), and passed. The other six cores ran two unit layouts, synthesis of both hubs, ``make gls`` and the
long tests at a load average near 15. The two top-level builds were done after 11 and 13 minutes and the mutant
groups after 28 minutes. The formal jobs, which the job pool started last, ran from 66 to 74 minutes, and the last
test ended after 76 minutes. The run gave lint and elab PASS on both builds, 92 tests passed with
``top_ack_latency`` as the listed failure, coverage of 99.1 % of lines and 99.6 % of branch arms with 412 of 412
bins and cover statements hit (26 excluded) from 125 runs, every one of the 14 formal jobs proved unbounded, and
109 mutant rows killed, 17 proved equivalent, 1 waived and none open.

A run of the same scheme on a tree with three fewer tests, two fewer formal jobs and the older build rule of the
top-level testbench took 3,161 s (52 minutes 41 seconds) and 105 CPU minutes (6,037 s user, 241 s system), at a
load average near 8 on the other cores, with its top-level builds done after 15 and 17 minutes and its formal jobs
ended between 48 and 51 minutes. How much of the difference in CPU time comes from the load was not measured.

An earlier clean-clone run of the same scheme, before the last tests of release 1.0 and the check bits of the Tx
header buffer, was stopped after 81 minutes, when it had used 78 CPU minutes. Its two cores were shared with
top-level builds of four other trees, formal and synthesis jobs on cores 0 to 4 and a layout run on cores 5 to
7, at a load average of 14 to 17, and its top-level builds took 62 minutes.

The measurements below were made before coverage and the formal jobs joined ``make ci``. Before the mutant
schemata, a clean-clone ``make ci`` at eight jobs took 29 minutes of wall time and 214 CPU minutes (204 user, 10
system), about 110 minutes on two cores. The parts below were measured with ``/usr/bin/time`` around each recipe
of ``make ci`` on two cores of the shared machine, a run that was stopped after the top-level builds had begun,
and from the mutant runs above.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Part
     - CPU time
     - Source
   * - Mutant rows, each on a copy of its own (113 rows)
     - about 85 min
     - ``run.sh``, summed over the rows
   * - Verilator front end of the top-level testbench
     - 30 s (small), 46 s (large)
     - ``make ci``
   * - C++ of both top-level testbenches at ``-O1``
     - more than 16 min
     - ``make ci``, stopped before the end
   * - Largest C++ file of a top-level testbench (tasks of ``lnh_tb_top``)
     - 131 s
     - ``make ci``
   * - Unit tests, top-level runs, lint and elab
     - about 100 min
     - the 214 min less the rows above, taking about 15 min for each top-level build
   * - Mutant rows on the schemata, every group but the top-level one, and the four rows on their own copies
     - 15.6 min
     - ``make mutants`` goals at three jobs, with ccache partly filled

Most of the C++ of a top-level testbench is the test tasks of ``lnh_tb_top``, not the design, which Verilator
places in a file of about 1 MB.

With the mutant schemata, a clean-clone run of ``.ci/run`` (``make -j2 ci``) on two cores (``taskset -c 0,1``,
empty HOME) took 36 minutes of wall time and 70 CPU minutes (66 user, 3.4 system) and passed. Both top-level
builds were done after 13 minutes and the last mutant row after 27 minutes. The run was made on the tree before
the count line was added to the mutant report. The two cores were shared with other builds and a layout run at a
load average near 30, so the wall time is longer than on an idle machine. The run
leaves the top-level run lengths and testbench builds as they were, and no run at eight jobs has been made.

On the tree with 125 rows and 86 tests, a clean-clone run of ``.ci/run`` restricted to cores 0 and 1 with an
empty HOME took 2,086 s (34 minutes 46 seconds) of wall time and 69 CPU minutes (3,947 s user, 194 s system),
while the other six cores ran layout and synthesis jobs, and passed: lint and elab of both builds, 84 tests
passed with ``top_ack_latency`` and ``tx_replay_ecc`` as the listed failures, and 107 rows killed, 10 proved
equivalent, 2 waived and 6 open. The same run on all eight cores (``make -j8 ci``) took 607 s and 74 CPU minutes
(4,234 s user, 214 s system) with the same results, while the layout job was paused and only a gate-level link
and two short gate-level simulations ran beside it. Every schemata group passed its tests with no row chosen. An earlier run of the
same scheme fell back to per-row copies for the group of ``deframer_directed`` and ``link_loopback``, because the
group's run with no row chosen drew another random sequence than ``rtl/`` and hit a fault of the
``link_loopback`` testbench (a withdrawn stalled read asked for again without its stall). That run was stopped
before its end, so its time was not measured. The testbench fault was fixed, and ``link_loopback`` passes on seeds 1 to
16.

On the tree with 127 rows and 87 tests, a clean-clone run of ``.ci/run`` restricted to cores 0 and 1 with an
empty HOME took 2,387 s (39 minutes 47 seconds) of wall time and 79 CPU minutes (4,521 s user, 213 s system),
while the other six cores ran two layout jobs, ``make mutant-proofs`` and ``make test-long``, and passed: lint
and elab of both builds, 85 tests passed with ``top_ack_latency`` and ``tx_replay_ecc`` as the listed failures,
and 109 rows killed, 17 proved equivalent, 1 waived and none open. The tree then differed from the present one
in documents, two lines of a comment in ``lnh_tx_framer``, the name of the bounded check of M109, the shared
miter of M001 and M061, and a wrapper of ``fail`` removed from ``top_idle_stall``, which then passed on both
builds with ``make test-top_idle_stall``.

Not covered
===========

* At the top level, top_ecc and top_ecc_load inject errors into the pool banks and the header store. Which port
  counts ``ECC_CORR`` for a corrected word is not checked, only that one does (top_ecc) or that no more are
  counted than words were hit (top_ecc_load). Under traffic (top_ecc_load) a double-bit error lands in the header
  store only on TP and DP headers, and an ITP has no header store entry (top_itpecc), and the lower bounds of ``ECC_UNCORR`` count a lost header and a
  DPPABORT of one port apart, not added up. Nearly every error that top_ecc_load finds is read by the upstream
  egress, so a DPPABORT or a lost header at a downstream egress under traffic is rare. top_ecc and top_ecc_load
  hit only codewords that hold bytes of a DPP, so an error past the end of a DPP, which must not count, is tested
  in ``make test-buf_directed`` and at the top level only with the hub otherwise idle (top_ecc_tail).
* top_txecc flips the Tx header buffer of port 2 and of the upstream port only, always at bit 2 or bits 2 and 4
  of every word. Resends are tested with Gen 2 links, first transmissions at Gen 2 and Gen 1. On a first
  transmission ``ECC_CORR`` is checked against a range and not per header, because the interface does not say
  how many headers a port reads ahead of the framer, and the headers whose words are read are those held behind
  a stalled ``tx_ready_i``, never behind a missing credit (a header without a credit is not written). A pool
  event and a Tx header buffer event of one port in the same cycle are not tested at the top level. top_itpecc
  flips the stored Correction of one ITP copy on port 2 only, on a Gen 2 link and for its resend, and an error in
  the word and the Correction of one read together is not tested. The unit testbench injects no error into the
  Correction.
* CREDIT_HP_TIMER runs at ``US_CYCLES`` 45 in ``make test`` and at 450 only in ``make test-long``, and only for
  Type 1 on a Gen 2 link.
* An ITP whose port leaves U0 or loses its configuration while its copy waits (a withdrawn copy), and a copy
  picked before a Recovery and sent after it, are not provoked on clean links. Under corruption such copies are
  let go without a check. A write of ``ITP_UNIT`` while a copy is in the hub, and a residence long enough for
  the time counter to wrap, are not tested.
* ``US_CYCLES`` is checked through the two timers and the idle interval at 45 and 450 only, not at its limits.
* A Recovery that the partner starts is not checked as an interrupt cause. Whether ``MBX_RX`` can be cleared
  while a packet still waits is not specified and not tested.
  The delay of one cycle from status to ``irq_o`` is checked only as "within two cycles of the write".
* ``TYPE2_WAIT`` is checked only at 1 to 4. On a Gen 1 upstream link it is checked in the large build with
  seven Type 1 and two Type 2 headers waiting, on a Gen 2 upstream link with one advertisement of the host's
  credits and no credit returned during the check, and at a downstream egress only on port 2, with at most three
  Type 1 headers, so ``TYPE2_WAIT`` 4 is told apart from strict priority only with port 0 at Gen 2x2 and not at a
  downstream egress. Values above 4, a downstream Gen 1 egress and credits that return while the classes compete
  are not checked. The Gen 2 tests make both classes ready at once through the configuration of port 0 and the
  entry gate of port 2, not through LCRD_x, because LCRD_x reach the hub one at a time.
* The start threshold and ``CUT_LINES`` are checked only on the time of the DPH, at ``CUT_LINES`` 0 to 3 and 7
  between Gen 2 ports of the small build (top_cut_lines), and at 0 and 3 between port 0 in each of its modes and a
  Gen 2 and a Gen 1 port on both builds (top_fwd_cut), where a DPH into a faster egress must follow its last
  CRC-32 byte. top_cut_stress checks that cut-through DPHs occur on every pair that may cut through, not the byte they start
  at. An ingress that pauses between a DPH and its SDPSTART, which the rate rules do not bound, is provoked only
  in top_ingress_pause, from a Gen 1 device, and there the pause always ends with the link leaving U0, never with
  the DPP following late.
* The lost advertisement of T6 is tested with a U2_TIMEOUT only on the device's LGO_U2 (top_lost_advertisement_u2),
  because the shortest U2 timeout is far longer than PENDING_HP_TIMER. A header that a downstream port has
  picked but not yet sent when it reaches U3 is provoked only on port 1 at Gen 1 (top_u3_picked), and
  top_u3_stranded holds at most one header in each of the upstream port's three receive buffers at U3 entry.
* Power transitions under traffic run on one seed per build in each of top_random_lpm and top_goodput_lpm. The
  upstream port's own LGO_U2 is seen only in the quiet window at ``US_CYCLES`` 45 with the ITP stream held, and
  the partners of the power mix refuse LGO_Ux while they wait for a reply, so a device in U1 with a reply on its
  way is rare there.
* top_lpm_resend builds the header that an LAU given whatever the traffic must let leave first only as a resend
  waiting for a credit. A DPH waiting for its first pool beat is not built, because the rate rules let no pool
  read or cut-through DPP wait as long as the LAU and LPMA take on the wire.
* top_fast_retrain and top_short_recovery rest on Polling and Recovery of a few cycles, which the interface
  allows but a real LTSSM never reports.
* top_recovery_edges times a cut from the hub in words of the header, not in cycles, because the hub chooses
  when it offers each word. On port 0, whose words hold eight symbols, the offsets -3 and -1 from the hub fall
  between two words and are listed in the test's output, not run. Toward the hub every offset is run, with the
  PCS model delivering a word in every cycle and no SKP. Whether a DPP cut behind an unacknowledged DPH counts
  in ``DPP_BAD`` is not checked, because the specification does not say whether a DPH whose last symbol came in
  just before the cut was accepted.
* ``DPP_BAD`` is predicted and checked only in top_dpp_bad_random, top_errors and top_x2_errors. top_goodput,
  top_goodput_lpm, top_random_lpm and top_x2_perf_goodput corrupt symbols but do not read it, and the range of
  top_errors is loose once a hit has changed a symbol's kind.
* The partner model's credit bound counts an LMP against the hub until its LGOOD_n, although the hub releases its
  buffer on receipt. This holds while the hub sends that LGOOD_n ahead of the LCRD_x of the same buffer, which
  the order of link commands at a packet boundary gives whenever both wait together.
* R5 is checked through the credits the partners hold and through later full-size traffic. Pool lines are not
  visible at the ports, so a leak that leaves the credits whole and stays below the traffic's needs is not seen.

.. include:: units/link_unit_tests.rst
.. include:: units/buf_unit_tests.rst
