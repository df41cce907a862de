==============
Protocol model
==============

The header replay and credit protocol of one link is checked in Rumur by two models in ``dv/rumur``. The message
model (``lnh_link.m``) runs the link-layer rules on both ends of one link at the level of whole messages. The
pipeline model (``lnh_replay_pipe.m``) follows ``lnh_tx_replay`` cycle by cycle, with its pointers, tables and
registers, against a partner that receives headers and returns link commands. Both are run by ``make model``,
which is outside CI. Each model is run twice, once with Gen 1 constants and once with Gen 2 constants. The message
model is also run twice with one direction of port 0 filling its sequence window, at Gen 2x2 and at Gen 1 (see
Window runs). A third model (``lnh_lpm.m``), also run by ``make model``, checks the power management handshake of
one link and is described under Power management model.

Message model
=============

Each end has a transmitter and a receiver that run the same rules. Each direction of the link is a queue of
messages: headers, LGOOD_n, LBAD, LRTY and LCRD_x. A header carries its sequence number, class and DL. A link
command carries a valid flag for each of its two copies. Every send and receive is one atomic step, and the
steps of the two ends interleave freely. Headers are sent in order of an identity number, which the checks use
and the protocol never reads.

The receiver applies the acknowledgment rules in this order: the ignore-until-LRTY state, the CRC result, the
sequence number, then the free buffer. A good header in sequence with a free buffer is delivered and draws
LGOOD_n. A bad or out-of-sequence header draws LBAD and sets the ignore state, and the third failure in a row
requests Recovery instead. Buffers are freed at any time and each free returns LCRD_x with the next letter of
its class.

The transmitter sends a new header when it has a credit of the header's class and fewer unacknowledged headers
than the sequence window of the mode (15 at Gen 2, 7 at Gen 1). Resends are not limited by the window. On LBAD it
sends LRTY at once and resends every unacknowledged header from the oldest, with DL set. A resend consumes a
credit only if the header has not yet consumed one since the last entry to U0. An LGOOD_n that is not for the
oldest unacknowledged header, an LCRD_x out of letter order and an LCRD_x that would raise the count above the
mode's maximum request Recovery. The maximum and the letter count are four (A to D) at x1 and seven (A to G) at
x2. A header goes from the transmitter onto the link in one step, so nothing waits between the buffer and the link and
no header can come between an LBAD and its LRTY. The framer's queue and the withdraw on LBAD are modeled in the
pipeline model only.

Recovery empties both queues and is followed by entry to U0 on both ends in one step. Each receiver clears its
ignore state and failure count and sends LGOOD_n for the last header it received, then LCRD_x for each free
buffer from A. Each transmitter restarts its credits at zero and its letter at A, waits for the partner's
LGOOD_n, drops the headers it acknowledges within the unacknowledged window and resends the rest with DL set. The
transmitter measures that window in sequence numbers, from the oldest unacknowledged header to the next new one,
because the advertisement names a sequence number and nothing else. A window of the full modulus therefore reads
as empty, which the window rule prevents.

The channel may lose any message, corrupt a header (its CRC fails at the receiver) and hit one copy of a link
command. A command with one hit copy is accepted from the other copy, and a command with both copies hit is
ignored. PENDING_HP_TIMER and CREDIT_HP_TIMER can expire whenever they run, which requests Recovery.

Window runs
-----------

Review case G2 needs a transmitter with more unacknowledged headers than credits. The partner acknowledges a header
with LGOOD_n and frees its buffer with LCRD_x, and the two travel apart. When two LGOOD_n are lost and their
LCRD_x still arrive, a transmitter at x2 with seven credits in each class can have sixteen headers outstanding,
and the LGOOD_n the partner advertises after Recovery names the same sequence number whether it received none or
all of them. At Gen 1 four credits and four lost LGOOD_n do the same with eight headers. The window rule stops a
new header at 15 (Gen 2) or 7 (Gen 1) unacknowledged headers, whatever the credits.

The two window runs give end 0 the role of port 0 and end 1 that of the host. End 0 sends all the headers and end 1
none. End 1 receives into seven Type 1 and seven Type 2 buffers at x2, and into four buffers of the one class at
Gen 1, so that end 0 can hold the mode's maximum credits. End 0 advertises no buffers at x2, since no header comes
its way. At x2 end 0 sends sixteen headers with two faults, and at Gen 1 eight headers with four faults, which is
the least that reaches the window. The runs are cut down further to finish within the limit of ``make model``, as
listed under Limits.

Pipeline model
==============

One rule firing is one clock cycle of ``lnh_tx_replay``. The model holds the Tx header buffer (eight entries
with read latency 1), the descriptor and class tables, the pointers ``oldest``, ``started``, ``cursor``,
``paid``, ``replay_end`` and ``write``, both sequence counters, the credit and letter of each class, the state
(OFF, ADV_WAIT, ADV_DROP, NORMAL, LRTY, REPLAY), the captured link command, the read and output registers, the
LRTY offer, the ready flags and the Recovery request. Every decision reads the registered values and this
cycle's inputs, as the design states, and the register values for the next cycle are written at the end of the
firing. The stalls and bypasses are those of the design and no others.

The framer holds at most one header taken from the output register, one packet in progress and one LRTY. It
takes a header whenever it holds none, also while a packet is in progress, and starts the pool read of its DPP
at once unless the reader is still busy with the packet in progress. Every header is a DPH, so each one waits
for its read. The held header begins (its first symbol leaves, which advances ``started``) only between
packets and with no LRTY waiting, and the partner then receives it. The packet in progress ends with the last
beat of its DPP, which frees the reader.

No read starts while an LBAD arrives or acts, so the read stage is empty when it acts. An LBAD that acts in
NORMAL or REPLAY withdraws the header in the output register, and LRTY is offered in the next cycle. The framer
takes the LRTY as soon as it is offered and withdraws its held header in that cycle, in which no header begins.
A withdrawn header that held the reader gives it back. The LRTY leaves at the first packet boundary, so only the
packet in progress comes between the LBAD and the LRTY, and at most one header, one that begins in the cycle in
which the LBAD acts. Taking the LRTY returns ``cursor`` and ``started`` to ``oldest``. ``replay_end`` follows
``cursor`` in NORMAL and so marks every header read out, and a withdrawn header is resent after the LRTY with DL
set like the rest. Each DPH is read again from the pool.

The inputs chosen freely in each cycle are a new header offer, a framer step (the held header begins, or the
packet in progress ends), the PCS taking the LRTY, the arrival of the next link command and the partner freeing
a buffer. The partner checks each header as it begins with the receiver rules of the message model and queues
its LGOOD_n, LBAD and LCRD_x toward the transmitter. The link leaves U0 the cycle after a Recovery
request, stays out for one cycle and then delivers ``u0_entry_i``, when the partner sends its advertisement.
Faults are a lost link command, a corrupted header and an early timer expiry.

The run starts in U0 entry with every pointer at 14 and both sequence counters at the modulus minus one, so that
the 4-bit pointers and the sequence numbers both wrap within the run.

Sizes
=====

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Run
     - Modulus
     - Classes
     - Receive buffers
     - Headers
     - Faults
     - Window
   * - ``lnh_link_gen1``
     - 8
     - 1
     - 3
     - 2 each way
     - 2
     - 7, never reached
   * - ``lnh_link_gen2``
     - 16
     - 2
     - 1 (Type 1), 2 (Type 2)
     - 2 each way
     - 2
     - 15, never reached
   * - ``lnh_link_x2_window``
     - 16
     - 2
     - 7 (Type 1), 7 (Type 2) at end 1, none at end 0
     - 16 from end 0
     - 2
     - 15
   * - ``lnh_link_gen1_window``
     - 8
     - 1
     - 4 at end 1
     - 8 from end 0
     - 4
     - 7
   * - ``lnh_replay_pipe_gen1``
     - 8
     - 1
     - 3
     - 3
     - 2
     - 7
   * - ``lnh_replay_pipe_gen2``
     - 16
     - 2
     - 1 (Type 1), 2 (Type 2)
     - 3
     - 2
     - 8

The remote credit maximum is seven per class in ``lnh_link_x2_window`` and four in every other run. Headers
alternate between Type 1 and Type 2 on Gen 2, so in the pipeline model the third header waits for a
returned Type 1 credit whenever the partner still holds the first. The message model starts its sequence numbers
so that the last header carries sequence number 0, which puts the wrap from the modulus minus one to 0 inside
every run. Each direction of
the message model holds up to 12 messages (40 in ``lnh_link_x2_window`` and 24 in ``lnh_link_gen1_window``), and the link-command queue of the pipeline model holds up to 6. An
overflow is reported as an error, so the bound never hides a behavior.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Check
     - Model
     - Form
   * - Each header delivered exactly once and in order
     - both
     - Assertion at every delivery on the identity number
   * - Remote credits within zero and the advertised buffers
     - both
     - Invariant that credits held plus buffers occupied at the partner never exceed the buffers of the class. The
       credit counter's range (message model) or an assertion (pipeline model) catches a count below zero.
   * - Acknowledged headers are never lost, across Recovery too
     - both
     - Assertion at every release that the partner holds the header. The message model also has an invariant
       that the oldest unacknowledged header is never beyond the partner's received count.
   * - Progress
     - both
     - Liveness property that from every reachable state a state is reachable in which every header is delivered
       and acknowledged (released)
   * - No exit from ignore-until-LRTY except through LRTY or the U0-entry clear (design review R7)
     - message
     - Invariant that the ignore state is set only after an LBAD sent in the same U0 session
   * - DL exactly on resends
     - pipeline
     - Assertion at every header read into the output register that it carries DL exactly when it was offered
       before, withdrawn offers included, or was buffered at the last entry to U0
   * - Nothing but the packet in progress between LBAD and LRTY
     - pipeline
     - Assertion at the partner that no header begins after the cycle in which the LBAD acts and before its
       LRTY leaves
   * - The framer and the unit agree on the withdrawn headers
     - pipeline
     - Invariant that a header held by the framer is the entry at ``started``, with its sequence number, and
       invariant that in NORMAL and REPLAY the entries from ``started`` to ``cursor`` are exactly those in the
       read stage, the output register and the framer
   * - Pool read released
     - pipeline
     - Invariant that the reader works only for the held header or the packet in progress, and assertion that
       every DPP leaves with its own read
   * - Deadlock
     - both
     - Rumur deadlock detection (``stuck``)
   * - Sequence number written with the header
     - pipeline
     - Assertion at the partner on every started header
   * - Pointer order
     - pipeline
     - Invariant on offsets from ``oldest`` that started, cursor, paid and write are in that order, write is at
       most the window, started is at most replay_end, which is at most write, and cursor is at most
       replay_end in REPLAY and at least replay_end in NORMAL
   * - Unexpected messages
     - both
     - Error on LBAD before the advertisement or in LRTY and ADV_DROP, LRTY while the receiver is not
       ignoring, an advertisement outside the window and a header without a credit
   * - Advertisement placed in the window (design review G2)
     - message
     - The error on an advertisement outside the window, which a full window of the modulus triggers, and the
       delivery assertion, which a resend taken as a new header triggers

A copy of the pipeline model with the rule before the withdraw, in which the framer sends its held header ahead
of the LRTY, fails the check that nothing but the packet in progress comes between LBAD and LRTY (see Results).

Each run must also reach these scenarios (Rumur ``cover``, which fails the run when never reached):

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Scenario
     - Model
   * - LGOOD lost at the sequence wrap, followed by full delivery (design review R8)
     - message
   * - A good header with a sequence mismatch at the wrap draws LBAD (design review R8)
     - message
   * - A link command with one hit copy is accepted, followed by full delivery
     - message
   * - LBAD during a replay, followed by full delivery
     - both
   * - A new header with a credit waits for the window alone (design review G2)
     - message, window runs
   * - LBAD acts in the cycle a new header is accepted
     - pipeline
   * - LGOOD acts in the cycle a new header is accepted
     - pipeline
   * - Recovery during a replay, followed by full release
     - pipeline
   * - LBAD withdraws the header in the read stage or the output register, followed by full release
     - pipeline
   * - LRTY withdraws a held header while a packet is in progress, followed by full release
     - pipeline
   * - LRTY withdraws a held DPH whose pool read has started, followed by full release
     - pipeline

The window scenario can be reached only with more headers than the window, so the two-header runs state it as
reached and cannot fail it. The window runs have no copy hits and state the one-copy scenario as reached in the
same way. Full delivery after the window scenario follows from the progress property.

Results
=======

Every run below passed with no error, every liveness property proved and every scenario reached. The figures
are those printed by one ``make model`` run on two threads, which took 365 s in all with the Rumur and C builds.
The machine was shared with other jobs at a one-minute load average between 12 and 16 on eight cores, so the times
are wall times under load. The time of each run is its own and covers the search and the liveness proof.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - States
     - Time (s)
   * - ``lnh_link_gen1``
     - 561,029
     - 25
   * - ``lnh_link_gen2``
     - 915,391
     - 39
   * - ``lnh_link_x2_window``
     - 876,878
     - 57
   * - ``lnh_link_gen1_window``
     - 694,897
     - 27
   * - ``lnh_replay_pipe_gen1``
     - 171,287
     - 88
   * - ``lnh_replay_pipe_gen2``
     - 71,579
     - 78

The two-header runs of the message model keep the state counts they had before the window rule and the x2 credit
maximum were added, because neither can act with two headers. The pipeline runs grew from 46,034 and 25,816
states with the framer's held header, packet in progress, pool read and LRTY slot. ``lnh_replay_pipe_gen1`` is
the closest to the limit of 300 s. It took 177 s, and a previous revision of it with 178,471 states took 247 s,
in a run at a load average between 33 and 38.

No counterexample to the protocol rules was found at these sizes. The faults below, each applied to a copy of a
model, show that the checks can fail. These are deliberate test faults, they are not part of any run, and no make
target applies them. The first two were run on the message model of release 1.0, the next four on the Gen 1
pipeline model with the withdraw, and the last two on the message model as it is now, with the constants of the
named run.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Fault
     - Run
     - Result
   * - U0-entry clear of the ignore state removed
     - ``lnh_link_gen1``
     - The R7 invariant fails after a corrupted header and an early PENDING_HP_TIMER expiry. With that invariant
       taken out, progress fails. A corrupted header draws LBAD, the LBAD is lost, and every later Recovery
       leaves the receiver ignoring the resends.
   * - Good header with a wrong sequence number requests Recovery instead of drawing LBAD
     - ``lnh_link_gen1``
     - The scenario of a sequence mismatch at the wrap is never reached.
   * - The rule before the withdraw: the framer keeps its held header and takes the LRTY only once that header
       has begun
     - ``lnh_replay_pipe_gen1``
     - The check that nothing but the packet in progress comes between LBAD and LRTY fails after 4,938 states
       in 1 s. Header 0 is corrupted, and the LBAD acts while the framer takes header 1, which then begins after
       header 0 and ahead of the LRTY.
   * - ``replay_end`` follows ``started`` instead of ``cursor``, so that only headers that began are resent
       with DL
     - ``lnh_replay_pipe_gen1``
     - The DL check fails after 13,523 states in 5 s, because a withdrawn header goes out again without DL.
   * - A withdrawn DPH keeps its pool read
     - ``lnh_replay_pipe_gen1``
     - The pool-read invariant fails after 4,409 states in 1 s.
   * - The output register is not withdrawn on LBAD
     - ``lnh_replay_pipe_gen1``
     - The invariant that the entries from ``started`` to ``cursor`` are in the read stage, the output register
       and the framer fails after 13,087 states in 4 s.
   * - The window rule removed (the line ``& tx[s].sent - tx[s].oldest < WINDOW`` of the rule that sends a new
       header)
     - ``lnh_link_x2_window``
     - The advertisement check fails after 243,328 states in 7 s. Two LGOOD_n toward end 0 are lost while their
       LCRD_x arrive, end 0 sends all sixteen headers, the next LGOOD_n requests Recovery, and the advertisement
       of the fourteenth header cannot be placed in a window that reads as empty. A further copy whose
       transmitter also counts its unacknowledged headers in full, and so reads a full window of sixteen as all
       acknowledged, passes (876,890 states in 50 s). The fault therefore needs a transmitter that places the
       advertisement by sequence numbers, as the Entry to U0 rules do, and the window rule makes that reading
       safe.
   * - The window rule removed, as above
     - ``lnh_link_gen1_window``
     - The advertisement check fails after 327,485 states in 6 s, after four lost LGOOD_n and eight headers sent.

Rules decided for the models
============================

The models needed the rules on the advertisement and on the letters after it that the Entry to U0 section of the
interface specification now gives. They also needed the following rules, which the RTL follows.

* The receiver checks the CRC results and K symbols first, then the sequence number, then the free buffer. A
  resent copy of a header already received therefore draws LBAD and is never taken as a header without a
  credit.
* Headers dropped in the ignore state do not count toward the three failures and are not checked for credit.
* An advertised number that is neither inside the unacknowledged window nor the number just before the oldest
  unacknowledged header cannot come from a conforming partner. The models treat it as an error and never reach it.
* A link command that reaches the act stage of ``lnh_tx_replay`` in the cycle of ``u0_entry_i`` is discarded.
  The models lose every message in flight at Recovery, so they never act on a command while the link is out of
  U0. The unit processes LGOOD_n and LCRD_x there and discards LBAD.
* LBAD that arrives in ADV_WAIT, ADV_DROP or LRTY, and LRTY that arrives while the receiver is not
  ignoring, cannot come from a conforming partner, because the receiver sends nothing between its LBAD and the
  LRTY and every queue is emptied by Recovery. The models treat them as errors and never reach them. The RTL
  ignores them.
* The bypass for LGOOD acting in the cycle of the LRTY handshake cannot be reached with a conforming partner,
  because the LGOOD_n for every header before the failed one precedes the LBAD on the link. The RTL keeps the
  bypass, and only the unit testbench of ``lnh_tx_replay``, which drives the two inputs together, reaches it.
* The packet in progress is the one that has begun by the end of the cycle in which the LBAD acts. The framer
  learns of the LBAD only when it takes the LRTY one cycle later, so a held header can still begin in the cycle
  of the act. In the next cycle the LRTY is always taken, because the framer's LRTY slot is empty whenever an
  LBAD acts (the partner sends no LBAD before it has received the previous LRTY).
* The transmitter places the advertisement in its unacknowledged window measured in sequence numbers, so it
  cannot tell a window of the full modulus from an empty one. The window rule keeps the count below the modulus,
  and the window runs show that the advertisement is then always placed.
* A withdrawn header counts as a resend and carries DL, as the Transmitting headers section of the interface
  specification states. ``replay_end`` therefore follows ``cursor`` in NORMAL, as before the withdraw.
* No read starts in the cycle in which an LBAD arrives or in the cycle in which it acts, so the read stage is
  empty when it acts and every header counted in ``cursor`` has been offered.
* A header accepted in the cycle of ``u0_entry_i`` would lie after ``replay_end``, which is set from ``write``
  before the accept. This cannot happen, because the LTSSM reports a state other than U0 for at least one cycle
  before every entry to U0, and the ready flags are cleared in that cycle.

Limits
======

The models leave out the following. They are not cut down for run time except where stated.

* The message model carries two headers in each direction instead of three, because with three it does not finish
  within the five-minute limit of ``make model`` on the loaded machine (with three, Gen 2 took 166 s while the
  load average rose to 24, and did not finish in 300 s at a load average near 30). It therefore never has a header
  wait for a credit of its class while the other class has one. The pipeline model keeps three headers.
* The two-header runs and the pipeline model allow at most two faults per run, to keep every run well within that
  limit.
* In the two-header runs the sequence window never holds more than two headers. Only the window runs fill it, in
  one direction and with the cuts below.
* The window runs are cut down so that each finishes well within the limit. Without the cuts
  ``lnh_link_x2_window`` had not finished its search after 300 s and 25 million states, and with all but the
  limit of two headers in flight it took 143 s for 2.3 million states, most of it in the liveness proof, on the
  same shared machine. The receiver frees every buffer as it takes the header, so its LCRD_x follows the LGOOD_n
  at once and never waits for a later header. At most two headers are on the link toward the receiver, and the
  transmitter waits while two are, so the others wait as LGOOD_n on the way back. Link command copies are not
  hit, and only whole commands are lost. The far end sends no headers and, at x2, the near end advertises no
  buffers. Two faults at x2 and four at Gen 1 are the fewest that reach the window.
* The Tx header buffer of sixteen entries is not modeled. The transmitter keeps every unacknowledged header.
* The pipeline model follows ``lnh_tx_replay`` with eight entries and four credits per class. Port 0's
  transmitter at x2, with sixteen entries, seven credits and the window rule, is checked only at the level of the
  message model.
* DPPs, the Length replica, framing, SKP, the deframer and the framer's ordering of link commands at packet
  boundaries are not modeled. In the message model a receiver's LGOOD_n or LBAD may follow or precede its own
  transmitter's next header in any order. In the pipeline model a DPP is reduced to the reader being busy, a
  packet to the cycles from its first symbol to its end, and the link command order to LRTY going ahead of
  the next header. The framer's own delay between a header beginning and ``hdr_start_i`` is not modeled, and
  every header is a DPH.
* Both ends enter Recovery and U0 together, and Recovery loses every message in flight. The link going down
  (DRAIN in ``lnh_tx_replay``), Polling with a reset partner, and the low-power states are not modeled in
  these two models.
* A link command whose copies are both valid and differ needs an undetected CRC-5 error, which the channel does
  not produce. The copy rule for that case is in the model and never used.
* Timers are events, not counts. A timer expiry before the link is quiet costs a fault, so the models do not
  show that 10 µs and 5,000 µs are long enough.
* In the pipeline model the partner's link commands can be lost, while headers can only be corrupted and the
  LRTY is never lost. The partner is a protocol model, not ``lnh_rx_ack``.

Power management model
======================

``lnh_lpm.m`` runs the power management rules of interface.rst on both ends of one link. End 0 follows the
downstream port rules and end 1 the upstream port rules, so the model covers a hub's downstream port facing a
hub's upstream port. Each end has the handshake states of ``lnh_lpm`` (IDLE, INIT_SETTLE, INIT_WAIT,
RESP_SETTLE, ENTRY_WAIT and REQUEST), the entry gate, a held crossing request, the refusal marks of U1 and U2, U3_REQ, FORCE_PM_ACCEPT, its link request and its own LTSSM state.
FORCE_PM_ACCEPT is chosen at the start for each end, so the run covers all four settings.

Each direction of the link is a queue of up to four messages: LGO_U1, LGO_U2, LGO_U3, LAU, LXU, LPMA, a header
and LGOOD_n. A message toward an end outside U0 is lost, and an end that leaves U0 loses its queue. Every send
and receive is one atomic step, and the steps of the two ends interleave freely.

Traffic is reduced to three flags per end. A header can be queued for an end at any time while its link is in
U0, U1 or U2. The scheduler starts it when the link is in U0, the gate is clear and the previous header has been
acknowledged. The partner receives it, holds it and acknowledges it with LGOOD_n as a separate step. An end is
busy while a header is queued for it, its own header is unacknowledged, or, in U0, it holds a received header.
The settle time is the step between setting the gate and deciding, so a header queued or received in between is
seen as busy. An owed LGOOD_n is sent ahead of every power management command, as the link command order at a
packet boundary requires. Entry to U0 acknowledges every received header and resends every unacknowledged one.

The inactivity timeouts are free choices of U1 or U2 in U0 while the end is idle, not busy and not marked as
refused for that state. U3_REQ can be written on end 0 at any time outside U3 and Recovery, and RESUME on
either end in U3. PM_LC_TIMER expires in INIT_WAIT and PM_ENTRY_TIMER in ENTRY_WAIT, each only when its answer
can no longer arrive (no answer, LGO_Ux or LPMA in flight and no partner about to answer). U3_REQ stays held
through one PM_LC_TIMER expiry of LGO_U3 and is dropped at LXU or at a second expiry in a row. The LTSSM of an end
takes U0 to U1, U2 or U3 on its request, U1 to U2 on the inactivity timeout of either end, and U1, U2 or U3 to U0
through Recovery on a wake or RESUME. A Recovery request in U0 takes both ends to Recovery, and both enter U0
together. A Recovery request takes precedence over a U1, U2 or U3 request.

The channel can lose one link command per run or hit both copies of it, which the receiver cannot tell apart.
A command with one hit copy is accepted and is not modeled. Headers and LGOOD_n are never lost here, because the
link-layer models cover their loss.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Form
   * - No deadlock
     - Rumur deadlock detection (``stuck``)
   * - Both ends in the same link state
     - Invariant that the link states are equal whenever both ends are idle, neither requests a state and no
       power management command is in flight
   * - Crossing requests
     - Assertion when the second of two crossing requests ends that at most one was accepted, and, in a run
       without a lost command and with no header queued, started or received during the crossing, exactly one
   * - No header started in a handshake
     - Invariant that no header starts while the end has sent LGO_Ux or LAU and the handshake has not ended,
       and invariant that the gate is set in every handshake state
   * - No entry while busy
     - Error when an end enters U1, U2 or U3 with its own header unacknowledged or a received header not yet
       acknowledged, unless FORCE_PM_ACCEPT is set on that end (U1 and U2), or the end is the upstream end
       entering U3
   * - Every handshake ends
     - Liveness property that from every reachable state a state is reachable in which both ends are idle

Queued headers are left out of the entry check, because a header can be queued for the port at any time and
the wake rule then takes the link back to U0. The upstream end is exempt in U3, because it answers LGO_U3 with
LAU whatever its traffic. The model shows that it then enters U3 with its header unacknowledged, which is resent
or acknowledged after the wake (scenario below).

Each run must also reach these scenarios:

* two crossing requests resolved
* an LGO_Ux received in the initiator's settle time
* the link in U3
* the upstream end entering U3 with a header unacknowledged
* an entry while busy with FORCE_PM_ACCEPT

Rules decided for the model
---------------------------

Four rules of the Power management section, taken as first written, fail a check. The model uses the rule in
the middle column. The RTL of ``lnh_lpm`` keeps the gate set in the first case, holds a crossing LGO_U3 in the
second and keeps the gate set after PM_LC_TIMER expiry until the link leaves U0 in the fourth, and the
specification now states the first and the fourth as the model has them. Each result on the right was found on a
copy of the model with only that rule changed.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Rule as written
     - Rule in the model
     - Result with the rule as written
   * - The gate stays set until LXU is sent or received
     - The LXU that a downstream port sends to a crossing request leaves the gate set
     - The gate invariant fails, and the header invariant fails with the gate invariant taken out
   * - The upstream port holds a crossing LGO_U1 or LGO_U2
     - The upstream port also holds a crossing LGO_U3
     - Neither request succeeds without a lost command. The LGO_U3 is never answered, and PM_LC_TIMER expiry
       takes the link to Recovery
   * - Exactly one of two crossing requests succeeds
     - At most one, and exactly one without traffic or a lost command
     - Both are refused without a lost command when a header is queued for the upstream end before it answers
       the held request
   * - The gate stays set until PM_LC_TIMER expires
     - After the expiry the gate stays set until the link leaves U0
     - With one lost LAU, the upstream end enters U1 with a received header unacknowledged

The earlier rule that ignored an LGO_Ux received in the initiator's settle time or in the LGO_U3 quiet wait
fails the crossing check without a lost command. The rule now in the specification passes. Each of these
copies fails within 30,000 states and 2 s.

Results
-------

The run below passed with no error, the liveness property proved and every scenario reached. The figures are
those printed by the ``make model`` run of the Results section above.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - States
     - Time (s)
   * - ``lnh_lpm``
     - 704,496
     - 12

Removing PM_LC_TIMER from a copy of the model gives a deadlock after one lost command, so the deadlock check can
fail.

Limits
------

* One lost command per run, one header in flight in each direction and four messages per queue. The run is not
  cut down for time.
* Timers are events. The model does not show that 4 µs and 8 µs (8 µs and 16 µs at x2) are long enough, and a
  timer never expires while its answer is on the way.
* Settle and quiet times are single steps. A header picked in the cycle before the gate, the registered
  ``busy_i`` and the 6-cycle quiet wait of ``lnh_lpm`` are not modeled.
* An owed LGOOD_n always leaves ahead of LPMA. A header still being checked when LAU arrives, whose LGOOD_n is
  not yet owed, is not modeled.
* The upstream condition on the downstream ports' states, U1_TIMEOUT and U2_TIMEOUT values of 00h and FFh, the
  inactivity count, the link going down, Polling, deferral at U3 and the advertisement wait after U0 entry are
  not modeled. U1 and U2 are enabled on both ends.
* Both ends run the rules of interface.rst. ``lnh_lpm`` itself is not modeled.
