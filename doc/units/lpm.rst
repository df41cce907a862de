Power management
================

``lnh_lpm`` runs the power management handshakes of one port. It answers LGO_U1, LGO_U2 and LGO_U3 from the
partner, starts LGO_U1, LGO_U2 and LGO_U3 itself, sends LAU, LXU and LPMA through the framer's pm channel, holds
the scheduler's entry gate and raises the link requests U1, U2, U3 and U0. Parameter ``UPSTREAM`` selects the
upstream rules (LGO_U3 accepted, crossing requests held, initiation tied to the downstream ports and to the hub's
U1 and U2 enables, no LGO_U3 sent).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``link_reset_i``, ``link_state_i``, ``tick_i``
     - in
     - link down, link state and the microsecond tick
   * - ``x2_i``
     - in
     - port 0 runs Gen 2x2. ``lnh_port`` samples the mode at each entry to U0 and holds the bit while the link is
       up. Tied low on downstream ports.
   * - ``cfg_i``
     - in
     - ``lnh_lpm_cfg_t`` of the port. ``u3_req`` and ``resume_req`` are one-cycle pulses.
   * - ``rx_lc_i``, ``rx_lc_valid_i``
     - in
     - link commands received on the port. LGO_Ux, LAU, LXU and LPMA are used while the link is in U0.
   * - ``busy_i``
     - in
     - the port is busy as defined in the specification, registered in ``lnh_port``
   * - ``inflight_i``
     - in
     - a header is in flight or unacknowledged in ``lnh_tx_replay``, registered in ``lnh_port``
   * - ``ds_u1_i``, ``ds_u2_i``
     - in
     - every downstream port is in U1 (U2) or deeper, read only with ``UPSTREAM`` set
   * - ``pm_lc_o``, ``pm_valid_o``, ``pm_ready_i``
     - out, out, in
     - pm channel of the framer. An offer is held until it is taken or the link leaves U0.
   * - ``pm_sent_lc_i``, ``pm_sent_i``
     - in
     - the framer's report that the PCS took the last symbol of a pm channel command, and that command
   * - ``gate_o``
     - out
     - entry gate to ``lnh_sched``, registered
   * - ``req_o``
     - out
     - link request (NONE, U0, U1, U2 or U3), registered
   * - ``recovery_o``, ``lpm_entry_o``, ``lpm_reject_o``
     - out
     - event pulses. ``recovery_o`` is PM_LC_TIMER expiry, the other two count LAU and LXU.

Handshake state
---------------

One state machine serves both roles, because a port never runs two handshakes at once. Every state other than
IDLE sets the entry gate, as does IDLE after PM_LC_TIMER expiry until the link leaves U0, and the machine returns to
IDLE whenever the link is not in U0.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - IDLE
     - no handshake. A received LGO_Ux moves to RESP_SETTLE, a due timeout or a held U3_REQ to INIT_SETTLE.
   * - INIT_SETTLE
     - the gate is set and the port waits ``SETTLE_CYCLES`` (4), or for LGO_U3 until ``inflight_i`` has been low
       for ``QUIET_CYCLES`` in a row. It then checks the start condition of its target again, with ``busy_i``, and
       returns to IDLE if it no longer holds.
   * - INIT_SEND
     - LGO_Ux offered
   * - INIT_WAIT
     - PM_LC_TIMER runs until LAU, LXU or expiry
   * - INIT_LPMA
     - LPMA offered after LAU
   * - RESP_SETTLE
     - the gate is set, and after ``SETTLE_CYCLES`` the answer is chosen from the settings and ``busy_i``
   * - RESP_SEND
     - LAU or LXU offered
   * - ENTRY_WAIT
     - PM_ENTRY_TIMER runs after LAU until LPMA or expiry
   * - REQUEST
     - the state is requested until the link leaves U0

A crossing LGO_Ux that arrives in INIT_SEND or INIT_WAIT sets a flag. On a downstream port the flag owes an LXU,
which the pm channel sends once the own LGO_Ux has been taken. On the upstream port the flag holds the request, and
LXU in INIT_WAIT moves to RESP_SETTLE for it. LAU and expiry clear the flag. A request refused with LXU, and both
U1 and U2 after PM_LC_TIMER expiry, are marked so that they are not started again before ``busy_i`` is seen or the
link leaves U0. A third flag set by PM_LC_TIMER expiry keeps the gate set and blocks every start, LGO_U3 included,
until the link has left U0, since a busy port would otherwise clear the refusal marks while Recovery is pending.

A command counts as sent when the framer takes it in U0. The framer's ready is registered from the previous
cycle's link state and the framer drops a held command when the link leaves U0, so a take in the first cycle out
of U0 would otherwise count an LAU or LXU that never left. PM_LC_TIMER starts on ``pm_sent_i`` for LGO_Ux in
INIT_WAIT and PM_ENTRY_TIMER on ``pm_sent_i`` for LAU in ENTRY_WAIT. The report comes in order and names the
command, so an LXU owed to a crossing request, or one left from an earlier answer, that leaves ahead of LGO_Ux
does not start PM_LC_TIMER. A command cut off by the link leaving U0 is never reported, and the state machine is
back in IDLE by then. U3_REQ is held until the
link is in U3 or down, LXU refuses LGO_U3, or PM_LC_TIMER expires for LGO_U3 a second time in a row, so an LGO_U3
lost to Recovery or to one expiry is sent again in U0.

Busy, in flight and the settle time
-----------------------------------

``lnh_port`` registers ``busy_i`` from the scheduler's ``pending_o`` (queued or picked and not yet taken by
``lnh_tx_replay``), ``lnh_tx_replay``'s ``idle_o``, an enqueue in progress, an LMP waiting in ``lnh_lmp``, and, in
U0 only, a received header record, a header waiting for the router and an LGOOD_n or LBAD owed. An enqueue is
kept in ``busy_i`` for two more cycles, a controller LMP taken by ``lnh_lmp`` for two more and a received header
record for three, which covers the stages before ``pending_o``, ``lmp_tx_valid`` and ``ack_valid_o`` show them.
``a_enq_busy`` and ``a_ctl_lmp_busy`` check the first two. A header picked in
the cycle before the gate rises reaches ``pending_o`` one cycle later and ``busy_i`` one cycle after that, so the
decision 4 cycles after the gate sees it. ``inflight_i`` is ``lnh_tx_replay`` not idle, registered. While the
gate is set the scheduler offers no header to ``lnh_tx_replay``, and a header it picked before stays with it and
is returned upstream at U3. A header taken in the last cycle before the gate clears ``idle_o`` two cycles later,
so ``QUIET_CYCLES`` is 6.

Timers and requests
-------------------

The inactivity count is 17 bits, saturating, and counts ticks while the port is not busy and the link is in U0 or
U1. Two registered compares against U1_TIMEOUT and U2_TIMEOUT × 256 mark each timeout as due. A downstream port
starts LGO_U1 and LGO_U2 on these compares. The upstream port starts either only with its enable (``u1_enable``,
``u2_enable``) and its downstream condition, on the U1_TIMEOUT compare, and uses the U2_TIMEOUT compare only for
the move from U1 to U2. PM_LC_TIMER and
PM_ENTRY_TIMER are 5-bit ``lnh_tick_timer`` instances with limits 4 and 8, or 8 and 16 while ``x2_i`` is set, so
they expire on the fifth and ninth tick at x1 and on the ninth and seventeenth at x2. The x2 lengths are those of
the *USB 3.2 packet formats and timers digest*, section 8. A limit changes only while the link is out of U0, so it
never changes under a running timer.

``req_o`` is U0 while the link is in U1 or U2 and ``busy_i`` or a held U3_REQ is set, and while RESUME is held in
U3. A wake is kept through Recovery until U0. Otherwise it is U2 for a link in U1 whose U2 timeout is due, on both
port kinds, and otherwise the target of the REQUEST state. ``lnh_port`` gives RETRAIN, link-layer RECOVERY
(PM_LC_TIMER expiry included) and the router's wake precedence over ``req_o``. It holds RETRAIN from the core
reset, and from the cycle after ``ecc_uncorr_o`` of ``lnh_tx_replay``, until the LTSSM reports ``DOWN``, and while
the port's ``PORT_RETRAIN`` bit is set. The hold ends on ``reported_down_i``, the state as the LTSSM reports it,
because ``lnh_hub`` shows port 0 as down while it reports Gen 1x2. It passes U1, U2 and U3 in U0 on to
``link_req_o`` only once the pm channel's holding register and the framer's header register are empty, every
header of ``lnh_tx_replay`` has been handed to the framer, and ``tx_sym_o`` has been quiet for 4 cycles since, so
LPMA and every header taken before the entry gate are on the wire before the LTSSM can act. ``lnh_tx_replay``
reports the handover on ``handed_over_o``, and ``lnh_port`` also holds the request while an LBAD arrives or LRTY
waits. This matters after an LAU given whatever the traffic, when a resend may still wait for a credit. From then on
the request stays on ``link_req_o`` until the link leaves U0, also while link commands such as LCRD_x leave, so an
LTSSM that samples it late still sees it.

Assertions
----------

``lnh_lpm`` asserts that LGO_Ux and LAU are offered only with the gate set, that LGO_U3 is taken only with
``inflight_i`` low and never on the upstream port, that an offer is held until taken, that each PM timer runs
only in its own state, that PM_LC_TIMER and PM_ENTRY_TIMER start only in the cycle LGO_Ux or LAU is reported
on the wire, that ``x2_i`` does not change while the link stays in U0, and that U1, U2 and U3 are requested from
U0 only for the state of the last LGO_Ux that an LAU answered since the link entered U0 (``a_request_agreed``).
The assertion follows the LGO_Ux, LAU and LXU taken on the pm channel and received on ``rx_lc_i``. ``lnh_port`` asserts that no header store request is issued after a cycle with the gate set
(the scheduler starts no header), that no header starts from the LGO_U1 or LGO_U2 it sent until the gate falls, and
that LGO_U3 leaves with ``lnh_tx_replay`` idle.

Unit testbench
--------------

``dv/lpm`` drives ``lnh_lpm`` for a downstream port (``make test-lpm_downstream``) and for the upstream port
(``make test-lpm_upstream``) with a tick every 10 cycles, a framer model that takes pm commands in 60 % of cycles
and reports each on the wire 2 to 5 cycles later, or 10 to 40 cycles later for three in ten as if behind a DP,
and an LTSSM model that follows ``req_o`` and goes through Recovery for a wake and after ``recovery_o``. The
expected answers and times come from the rules of the interface specification, not from the unit.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Cases
   * - reset values
     - no LGO_Ux over 60 µs, LXU to LGO_U1 and LGO_U2, LGO_U3 accepted on the upstream port and refused downstream
   * - responder
     - LAU with and without LPMA, PM_ENTRY_TIMER expiry on the ninth tick after LAU left, LXU when busy, when busy rises inside
       the settle window, and when the state is disabled, FORCE_PM_ACCEPT with traffic, stray LAU, LXU and LPMA
   * - initiator
     - LGO_U1 on the U1_TIMEOUT + 1-th tick, LXU followed by LGO_U2 on the 257th tick, busy at the decision,
       PM_LC_TIMER expiry on the fifth tick after LGO_U1 left with the gate held and no new LGO_Ux before Recovery,
       U1 to U2 on the 257th tick, wake on traffic. On the upstream port, with the U1 enable only, no LGO_U2 after
       the refused LGO_U1 and U1 to U2 on the 257th tick without the U2 enable
   * - upstream condition
     - no LGO_U1 or LGO_U2 until ``ds_u1_i`` or ``ds_u2_i`` is set, nothing from the timeouts without the
       enables, LGO_U2 on the U2 enable alone with U2_TIMEOUT FFh on the U1_TIMEOUT + 1-th tick, LGO_U1 and never
       LGO_U2 on the U1 enable alone with U2_TIMEOUT 01h, no LGO_U2 with U2_TIMEOUT 00h, nothing with U1_TIMEOUT
       FFh
   * - downstream enables
     - no LGO_Ux from the enables with both timeouts FFh
   * - U3
     - LGO_U3 only after ``inflight_i`` has been low for the quiet time, queued headers allowed, no wake in U3 for
       queued headers, RESUME, U3_REQ in U1 waking the link first, U3_REQ ignored upstream, RESUME ignored in U0
   * - crossing
     - downstream LXU to the crossing request and its own request completed, upstream answer held until LXU and
       dropped after LAU
   * - outcomes
     - LGO_U2 sent on the 257th tick with U1 disabled and refused, crossed by LGO_U1 (downstream LXU and its own
       request completed, upstream answer held until LXU) and left unanswered (PM_LC_TIMER expiry), LGO_U1 ended by
       PM_ENTRY_TIMER, LGO_U2 with LPMA, upstream LGO_U3 ended by PM_ENTRY_TIMER, downstream U3_REQ crossed by
       LGO_U1, and upstream LGO_U3 crossing the port's own LGO_U1
   * - decision
     - no LGO_Ux after U1_TIMEOUT is written to 00h in the settle time, or (upstream) after ``ds_u1_i`` falls in it
   * - take at the exit
     - LAU and LGO_U3 reported taken in the first cycle of Recovery are neither counted nor timed, LGO_U3 sent
       again after that and after one PM_LC_TIMER expiry on the fifth tick after it left, U3_REQ dropped once the
       link is in U3, and dropped after two expiries in a row
   * - link down
     - gate and request cleared in the middle of a handshake
   * - x2
     - after a new training with ``x2_i`` set, PM_ENTRY_TIMER expiry on the seventeenth tick after LAU to LGO_U1 and
       to LGO_U2 left, and PM_LC_TIMER expiry on the ninth tick after LGO_U1 left. After a further training with
       ``x2_i`` clear, the x1 lengths again for both timers.

Every command taken is checked against the gate and the settle time, every request against the link state it
may come from, and the LPM_ENTRY, LPM_REJECT and recovery pulses against the counts the cases expect. Every
expiry of a timer of T µs is checked in ticks and in cycles, from the cycle of ``pm_sent_i`` to the cycle in which
``recovery_o`` or ``req_o`` shows it. The cycle count must lie in the window of the Timers section of the
interface specification, T × 10 + 1 to (T + 1) × 10 + 4 cycles at a tick every 10 cycles. The unit's share is
checked there, and the path from ``recovery_o`` to ``link_req_o`` in ``lnh_port`` is not part of this test.
