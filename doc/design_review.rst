=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who had only the requirements
and the plan. They worked concrete cases through it and reported faults they could show. A second review of the
revised plan followed, with the same method. A third review worked cases through the specification and the
architecture documents, without the RTL, for ITP multicast, link management, power management and the
cut-through start rule. Later reviews, test runs, models and proofs added the cases of the last five tables.

Each table keeps the failing case, its severity, the fix or the reason for none, and what covers it. A test name
is a test of ``make test`` (``dv/*/rules.mk``), run by ``make test-NAME``. An assertion named there runs in every
simulation of its unit. ``make formal``, ``make model``, ``make coverage``, ``make mutants`` and ``make gls`` are
named with the job, model, bin or row that covers the case. Which RTL each of these last ran on is given in the
README (Sign-off status). "None" marks a case that no test or run of the repository checks, with the reason, and
"specification only" a fix that changed only the specification, so there is nothing in the RTL to test.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A DPH from a slower source (Gen 1 device to the Gen 2 upstream port, or the controller) was scheduled as
       soon as it was routed, so the framer waited about 900 cycles between DPH and DPP and blocked every
       acknowledgment on the link.
     - high
     - A DPH is eligible only when its DPP can follow without a pause: at once for a same-speed or slower egress,
       after the whole DPP otherwise. The Gen 2 Length replica comes from a valid ingress replica or the stored
       byte count. Since W2 and F2 a cut-through DPH also waits for its DPP's first beat.
     - ``top_routing`` (DPH and DPP contiguous across speed pairs), ``top_perf`` (Gen 1 to Gen 2 DPH waits for its
       DPP), ``top_stream`` (no DPPABORT of a clean DPP on any speed pair)
   * - R2
     - A header for a port in Recovery was deferred with no copy, so a second deferred endpoint never reached the
       device. Copies sat in a separate queue and could pass earlier headers.
     - high
     - Headers for a port in Recovery are queued and held. The DF copy for U1 and U2 is an ordinary entry in the
       port's own queue.
     - ``top_defer`` (copy, wake and delivery for ports in U1 and U2, a header to a port in Recovery queued)
   * - R3
     - After the hub sent LGO_U1 or LAU, the scheduler still saw U0 and sent a header that then sat
       unacknowledged in U1.
     - high
     - The power unit holds an entry gate that stops new headers from LGO_Ux or LAU until LXU, timer expiry or
       the return to U0, and decides on LGO_Ux or LAU only after the gate has been set for 4 cycles.
     - ``lpm`` (gate and settle time on every command), ``a_gate_before_entry_command`` of ``lnh_lpm`` and
       ``a_gate_no_pick`` and ``a_no_header_after_lgo`` of ``lnh_port``, ``top_lgo_gate`` (a TP in every cycle
       around the device's and the hub's LGO_U2), the entry gate check of ``top_random_lpm`` and
       ``top_goodput_lpm``, ``make model`` (``lnh_lpm``, no header started in a handshake)
   * - R4
     - The per-egress pool cap could not be enforced, so a slow Gen 1 egress could take the whole shared pool.
     - medium
     - Superseded by fixed buffers per port and class (case S3), which leaves no shared pool. A slow egress can
       still hold the upstream port's Type 2 buffers and so slow OUT traffic to other ports to its drain rate.
       This is listed as a known limitation.
     - ``top_slow_egress`` (OUT to the Gen 2 port slowed to 0.395 GB/s by a Gen 1 egress, no loss)
   * - R5
     - A descriptor and its pages could be freed while the ingress writer was still filling them, so the writer
       overwrote another packet.
     - high
     - A buffer is freed only when every copy is released, its DPP is completely received and no reader is active.
     - ``buf_directed`` (release before the writer closes, ingress and egress port down in mid-DPP, then reuse),
       ``top_egress_down`` (egress link lost in mid-DPP, then full-size traffic on every port)
   * - R6
     - A core reset in mid-traffic left every link in U0 with partners holding state the core had lost.
     - high
     - Every port requests a retrain from the core reset until its link reports down.
     - ``top_reset``
   * - R7
     - The ignore-until-LRTY state had no exit but LRTY, so a lost LBAD or LRTY left the receiver ignoring the
       resends forever after a Recovery.
     - high
     - Entry to U0 clears the ignore state and the failure count and ends any replay.
     - ``rx_ack_directed``, ``tx_replay_directed``, ``make formal`` (``rx_ack_*``, whose checker clears the
       ignore state and failure count on entry to U0, and ``p_offer_oldest`` of ``tx_replay_*``), ``make model``
       (``lnh_link_gen1``, ``lnh_link_gen2``)
   * - R8
     - A good header with the wrong sequence number went to Recovery, while the requirements ask for LBAD.
     - medium
     - A sequence mismatch draws LBAD and counts toward the three strikes.
     - ``rx_ack_directed``, ``tx_replay_directed`` (lost LGOOD at the wrap), ``top_errors`` (a lost TP counted
       in ``SEQ_ERR``, a lost LGOOD at the wrap both ways), ``p_events`` of ``make formal`` (``rx_ack_*``),
       ``make model`` (``lnh_link_gen1`` and ``lnh_link_gen2`` must reach a lost LGOOD and a sequence mismatch
       at the wrap), ``make coverage`` (``cg_lgood_wrap``, ``lnh_tx_replay_tb_wrap_cg``)
   * - R9
     - The 120-cycle acknowledgment target cannot be met while a DP is leaving on the same link, because link
       commands may not interrupt a packet.
     - high
     - None possible. The target is measured as stated and its miss is listed with the worst case and the worst
       case with no packet in progress.
     - ``top_ack_latency`` (fails as listed in ``dv/known_failing.txt``, the worst case and the worst case with
       no packet in progress), ``top_ack_idle`` (every header that arrives between packets, against 120 cycles),
       ``top_perf`` (LBAD on idle links)
   * - R10
     - In the small build bulk IN could be held to one credit, which gives only 1.08 GB/s.
     - high
     - Every downstream port has two Type 2 buffers of its own (case S3).
     - ``top_perf`` (bulk IN with the upstream link trained first, checked against 1.10 GB/s)
   * - R11
     - A DPH from a Gen 1 port to the Gen 2 upstream port cannot meet the 40-cycle forwarding target, because
       its DPP must follow without a pause.
     - medium
     - None possible. Listed as a known miss for that speed pair with its measured figure.
     - ``top_perf`` (the figure is printed as a listed miss and not checked)
   * - R12
     - Ignoring every link command whose copies differ turned one command in about 2,500 into a Recovery.
     - medium
     - A command is accepted when exactly one copy checks or both check and agree.
     - ``deframer_directed`` (every copy combination), ``top_errors`` (one bad copy and copies that disagree),
       ``top_goodput``, ``make coverage`` (``cg_copies``, ``lnh_link_tb_copies_cg``)

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A hub behind another hub is enumerated at depth 1 while its depth register still reads 0. The router reads
       the wrong nibble, sends the host's first SETUP to a downstream port, and the controller never sees the
       packet that would set the depth.
     - high
     - A depth-valid bit, cleared by the core reset. While it is clear every TP and DPH from the upstream port
       goes to the controller.
     - ``router_smoke``, ``top_routing`` (DEPTH_VALID clear)
   * - S2
     - A DP queued for a port that enters U3 stays there and holds the upstream port's only free Type 2 buffer,
       so the host cannot send even the request that resumes the port.
     - high
     - LGO_U3 is sent only with nothing unacknowledged, and headers still queued for a port that reaches U3 are
       returned upstream as deferred and their buffers freed.
     - ``lpm`` (LGO_U3 only with nothing in flight), ``a_lgo_u3_quiet`` of ``lnh_lpm`` and
       ``a_lgo_u3_nothing_unacked`` of ``lnh_port``, ``sched_smoke`` (the return of picked and queued headers,
       deferred copies released) and ``router_smoke`` (returns enqueued upstream), ``top_u3_stranded`` (queued
       headers), ``top_u3_picked`` (a TP ready but not yet sent, reached only behind a full replay window. Behind a
       DP and with ``tx_ready_i`` low the TP leaves before the gate.)
   * - S3
     - Idle links kept shared buffer space they had been granted, which starved the streaming port and left the
       controller with no buffer.
     - high
     - Fixed buffers: one Type 1 and two Type 2 per port and one for the controller, 16 KiB of 16 KiB in the
       small build and 25 KiB of 32 KiB in the large.
     - ``buf_random``, ``top_perf`` (bulk IN with the upstream link trained first), ``top_egress_down`` (the full
       advertisement on every idle link)
   * - S4
     - Cut-through with no start threshold underran on error-free packets, through line fill, ECC, bank waits
       and SKP inside the DPP.
     - high
     - A cut-through DPH waits until its ingress has received the start threshold of its speed pair, which
       covers line fill, one bank wait and the SKP margin of the rate rules. Bank waits are bounded by owner
       cycles, proved and asserted.
     - ``buf_directed`` (cut-through read behind a slow writer), ``top_cut_lines`` (threshold and
       ``CUT_LINES`` of 0, 1, 2, 3 and 7), ``top_stream``, ``top_cut_stress`` (rate rules at their limits),
       ``make formal`` (``buf_arb_*``), ``buf_arb_sva``, ``a_wait_bound`` of ``lnh_buf_bank``
   * - S5
     - Crossing LGO_Ux requests could both be accepted and leave the two ends in different states.
     - medium
     - A downstream port that has sent LGO_Ux answers a crossing request with LXU. An upstream port in that
       position waits for the partner's answer first.
     - ``lpm`` (both port kinds), ``top_lgo_crossing``, ``top_lpm_faults`` (crossings of LGO_U1, LGO_U2 and
       LGO_U3), ``make model`` (``lnh_lpm``, at most one of two crossing requests accepted)

Third review
============

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A downstream port decides to send LGO_U1 and sets its entry gate. Two cycles later, inside the 4-cycle
       settle time and before anything is sent, the partner's LGO_U1 arrives. The crossing rule covers only a
       port that has sent LGO_Ux, so the request is ignored as one received while the port already handles one.
       The port then sends its own LGO_U1, which a partner under the upstream rules holds until its own request
       is answered. Neither request is answered, both PM_LC_TIMERs expire and the link goes through Recovery.
       The same gap stays open for the whole quiet wait before LGO_U3.
     - medium
     - An LGO_U1 or LGO_U2 received during the settle time or the quiet wait ends the initiation unsent and is
       answered by the responder rule, with the gate kept set and the settle time restarted. A held U3_REQ stays
       held. ``lnh_lpm`` already left the initiation for the responder state, and the specification now states it.
     - ``lpm`` (LGO_U1 in the settle time on both port kinds, LGO_U1 in the quiet wait before LGO_U3 with the
       U3_REQ still held), ``make model`` (``lnh_lpm`` must reach an LGO_Ux received in the settle time)
   * - T2
     - Both copies of the host's LGOOD_n for the upstream port's Port Configuration Response fail their CRC-5,
       so the command is ignored. The host then sends its first DPH. The port is not configured, so the DPH is
       acknowledged, dropped and counted in ``UNCFG_DROP``, and the host never resends it. The port sends no
       other header that a later LGOOD_n could acknowledge, so it is configured only after PENDING_HP_TIMER
       expires and the advertisement after Recovery acknowledges the Response. Every TP, DPH and ITP of those
       10 µs is lost in the same way.
     - high
     - In CFG with its Response sent, the upstream port also becomes configured on a good TP, DPH or ITP, which
       the host may send only after it has received the Response, and that header is routed as coming from a
       configured port.
     - ``lmp_upstream`` (one LGOOD_n for the Response in three lost), ``top_lost_response_ack``
   * - T3
     - ITPs can reach ``lnh_itp`` in consecutive cycles, which ``a_arrival_spacing`` forbids. In the small build
       the upstream port presents ITP A while the other six router inputs each hold a header and the round-robin
       pointer has just passed port 0. A is granted six cycles later, and ITP B, received five cycles after A,
       is granted in the next cycle because the other inputs are then empty. A port that takes the copy of A in
       the cycle B arrives gets no miss, and its ``itp_valid_o`` stays high into the copy of B without the
       rising edge by which the scheduler tells a new copy from the old one. The copy of B can then be lost
       without a count in ``ITP_MISS``. In the large build A can wait nine cycles. A host that sends one ITP per
       bus interval never meets the case.
     - low
     - ``lnh_itp`` holds every ``itp_valid_o`` low in the cycle of each arrival, so no copy is taken then, every
       copy still pending is counted as replaced, and every new copy starts with a rising edge one cycle after
       the router's valid, whatever the spacing or the stamp.
     - ``itp`` unit test (arrivals in consecutive cycles, repeated stamps), ``a_arrival_gap``
   * - T4
     - The cut-through budget, recomputed from the terms of its table with every line due at the framer no
       later than the cycle in which the egress needs it, gives 60 bytes for Gen 2 to Gen 2 in the small build,
       76 bytes in the large build and 48 bytes for Gen 1 to Gen 1 in the small build. The listed 56, 72 and
       44 bytes follow only from the -1 in P + W - S - 1, a cycle of credit that no term of the table names. If
       that cycle does not exist, a clean DPP that meets the rate rules with every line waiting the full bank
       bound and the full SKP margin reaches the framer one cycle late and is ended with DPPABORT. Gen 2 to
       Gen 1 and the large Gen 1 to Gen 1 figure do not change.
     - medium
     - The budget table now names the cycle: one cycle of beat rounding in the writer, less the two cycles in
       which the framer moves words while its output is empty. The start term also counts the framer's
       first-beat handshake, which sets the thresholds of the Forwarding table.
     - ``top_stream`` (no DPPABORT of a clean DPP), ``top_cut_stress`` (the SKP margin and the bank wait at
       their limits), ``top_cut_lines``
   * - T5
     - The first symbol of an ITP copy's start set is taken in cycle t, and in cycle t+1 the link enters
       Recovery. The specification fixes the Correction at this first transmission for every resend. The
       write-back to ``lnh_tx_replay`` comes two cycles after the start, but ``flush_i`` clears the tracking of
       ``lnh_tx_itp_patch`` from cycle t+1, and no document says whether the pending write-back survives the
       flush or whether ``lnh_tx_replay`` takes it outside U0. If it is lost, the resend after Recovery is patched
       again with a later T1 and a larger Correction. The ``tx_itp_patch`` test as described drives no flush.
     - low
     - State that ``flush_i`` leaves the Correction and write-back registers alone and that ``lnh_tx_replay``
       takes a write-back in every link state but down, and add a flush in the two cycles after a start to the
       ``tx_itp_patch`` test.
     - ``tx_itp_patch`` (flushes in the two cycles after a start, write-back required), ``tx_replay_random``
       (write-backs around Recovery)
   * - T6
     - A downstream port with U1_TIMEOUT of 01h returns to U0 from Recovery with nothing queued, and both copies
       of the partner's advertisement LGOOD_n fail their CRC-5. The busy rule does not include an awaited
       advertisement, so the inactivity count expires on the second tick and the port sends LGO_U1 1 to 2 µs
       after U0 entry while PENDING_HP_TIMER still waits for the advertisement. The USB 3.2 packet formats and
       timers digest (section 8) allows a low-power entry only after both advertisements are complete. A
       responder answers LAU in the same position when the partner's LGO_Ux arrives first.
     - medium
     - A port counts as busy in U0 until it has sent its own advertisement and received the partner's.
       ``lnh_port`` holds busy from U0 entry until the first LGOOD_n received and while an LGOOD_n, LBAD or
       LCRD_x is owed.
     - ``top_lost_advertisement`` (U1_TIMEOUT of 01h at Gen 1 and Gen 2), ``top_lost_advertisement_u2``
       (U2_TIMEOUT of 01h and the device's LGO_U2 at Gen 1 and Gen 2)

Fourth review
=============

A fourth review read the RTL of power and link management against the specification and the USB 3.2 packet
formats and timers digest: ``lnh_lpm``, ``lnh_lmp``, ``lnh_hubctl_lmp``, the power wiring of ``lnh_port`` and the
entry gate and U3 return of ``lnh_sched``. Cases V1 and V12 were reproduced in standalone simulations of
``lnh_lpm``, the second one together with ``lnh_tx_framer``. The gap in the busy signal of case V11 was reproduced
in a standalone simulation of ``lnh_sched``. The other cases come from reading the RTL and the documents. Cases
V12 to V14 were found in the fixes of earlier cases of this review.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - The framer's pm channel is still ready in the first cycle after the link leaves U0, because its ready is
       registered from the state of the cycle before. ``lnh_lpm`` counts an LGO_U3 offered in that cycle as
       taken. It drops U3_REQ and starts PM_LC_TIMER while its state returns to IDLE, and the framer discards the
       command. The port comes back from Recovery in U0 with no request held and ``a_lc_timer_only_waiting``
       fails. An LAU taken in the same way starts PM_ENTRY_TIMER in IDLE and counts in ``LPM_ENTRY``, and an owed
       LXU counts in ``LPM_REJECT``, although neither is sent.
     - medium
     - ``lnh_lpm`` counts a take of the pm channel only in U0, so no timer starts outside its state and only a
       command taken in U0 is counted.
     - ``lpm`` (LAU and LGO_U3 offered in the first cycle of Recovery)
   * - V2
     - U3_REQ is dropped when the framer takes LGO_U3. If the link then enters Recovery before the command has
       left, or the device's LAU is lost and PM_LC_TIMER expires, or the device answers LXU, the port returns to
       U0 with no request held. The controller sees only the moves to Recovery and back to U0, as for any
       Recovery, and nothing tells it that the suspend did not happen.
     - medium
     - U3_REQ is held until the link is in U3 or down, or LXU refuses LGO_U3. After a lost LGO_U3, an expiry or a
       Recovery the port sends LGO_U3 again in U0.
     - ``lpm`` (second LGO_U3 after an expiry), ``top_lpm_faults`` (LGO_U3 sent again after a lost LAU and
       Recovery)
   * - V3
     - The U2 Inactivity Timeout LMP from the host is written to U2_TIMEOUT of port 0, where it sets when the
       upstream port sends LGO_U2 in U0. The upstream port never moves from U1 to U2 on inactivity. After the
       host's port leaves U1 for U2 on its own timeout, the hub's upstream port stays in U1, and the two ends of
       the link are in different states. A value of 00h from the host also makes port 0 refuse every LGO_U2 with
       LXU.
     - medium
     - A port in U1 moves to U2 on the U2 inactivity timeout on both port kinds, and the controller writes a
       received 00h as FFh on the upstream port. The upstream port's own LGO_U1 and LGO_U2 need the hub's U1 and
       U2 enables (U1_ENABLE and U2_ENABLE of ``LPM_CFG``), so U2_TIMEOUT no longer lets it send LGO_U2.
     - ``lpm`` (upstream port, U2 on the 257th tick without U2_ENABLE, nothing from the timeouts without the
       enables, each enable alone), ``hubctl_regs`` (the enables read back and reach ``lpm_cfg_o``),
       ``top_lpm_enable``
   * - V4
     - The initiator requests U1 or U2 in the cycle after its framer takes LPMA. An LTSSM that leaves U0 before
       both words of LPMA have been taken by the PCS cuts the command off, and the framer discards the rest. The
       partner then waits in U0 for its whole PM_ENTRY_TIMER while the hub's end is already in U1.
     - low
     - Replaced by the fix of V12.
     - see V12
   * - V5
     - A Type 2 DPH and then a Type 1 TP are queued for a downstream port that goes to U3. The scheduler drains
       its queues through a round-robin arbiter over the two classes, and the TP can go back upstream ahead of
       the DPH. The specification promises the order of queueing, while the design keeps it within each class
       only, as does the upstream port's queue for deferred headers.
     - low
     - The specification now keeps the order within each class only, and a Type 1 header can go back ahead of an
       earlier Type 2 header.
     - specification only
   * - V6
     - Port 0 decides to send LGO_U1 while every downstream port is in U1. One cycle later a device starts a U1
       exit and its port reports Recovery. The decision 4 cycles later checks only that port 0 is not busy.
       LGO_U1 is sent, and port 0 enters U1 just before the device's first header wakes it again. A write of 00h
       to U1_TIMEOUT in the same window is also followed by LGO_U1.
     - low
     - At the end of the settle time the port sends LGO_Ux only if the start condition of its target still holds.
     - ``lpm`` (U1_TIMEOUT written to 00h, and a downstream port leaving U1, during the settle time)
   * - V7
     - An LGO_Ux that arrives after a port has decided to send its own LGO_Ux, but before the framer takes it, is
       handled as a crossing request. The specification applies the crossing rule only to a port that has sent
       LGO_Ux and the restart rule only to a port still deciding. A model written from it can ignore the command
       instead.
     - low
     - The specification applies the crossing rule from the decision to send, and the LXU is sent once the own
       LGO_Ux has gone.
     - specification only
   * - V8
     - The digest lists U1_MIN_RESIDENCY_TIMER (3 µs). A port that reaches U1 while busy requests U0 in its first
       cycle there, and the specification places the minimum residency on neither the core nor the LTSSM.
     - low
     - The LTSSM holds a U0 request made in U1 until U1_MIN_RESIDENCY_TIMER has run.
     - specification only (an LTSSM rule)
   * - V9
     - An LAU that arrives after PM_LC_TIMER has expired is ignored and not counted. The specification counts
       every LAU the port sends or receives in ``LPM_ENTRY`` and every LXU in ``LPM_REJECT``, and does not say
       whether an ignored command counts.
     - low
     - An ignored LAU or LXU is not counted, as the specification now says.
     - specification only
   * - V10
     - On a Gen 1 link with U1_TIMEOUT of 01h, the framer can take LGO_U1 up to about 1 µs before the end of a
       1,024-byte DPP that is still leaving. PM_LC_TIMER starts at the take. Measured from the command on the
       wire, it expires after 3 to 4 µs, below the 0 to +50 % tolerance of the digest. PM_ENTRY_TIMER starts
       early behind a DPP in the same way.
     - low
     - The framer reports the cycle in which the PCS takes the last symbol of a header or power management
       command, and PENDING_HP_TIMER, PM_LC_TIMER and PM_ENTRY_TIMER start on that report.
     - ``lpm`` (commands reported 2 to 40 cycles after the take, expiry counted from the report),
       ``link_loopback`` (reports checked against the symbols taken), ``tx_replay_directed`` (headers that leave
       up to six ticks after their start),
       ``top_pm_timers`` (PENDING_HP_TIMER, PM_LC_TIMER and PM_ENTRY_TIMER behind a 1,024-byte DP at Gen 1 and
       Gen 2, ``US_CYCLES`` 45), ``make test-long`` (``top_pm_timers_long`` at ``US_CYCLES`` 450, without
       PM_LC_TIMER)
   * - V11
     - A header is enqueued for a downstream port two cycles before the port decides how to answer the device's
       LGO_U1. The enqueue itself makes the port busy for one cycle, and the scheduler reports the queued header
       one cycle after that. The busy signal is low in exactly the decision cycle, and the port answers LAU with a
       header queued, enters U1 and is woken again at once. The initiator sends LGO_U1 or LGO_U2 in the same way.
     - medium
     - ``lnh_port`` keeps an enqueue in its busy signal for two more cycles and a received header for three.
     - ``a_enq_busy`` in every top-level simulation, ``top_lgo_gate``
   * - V12
     - The rule first written for V4 let the LTSSM leave U0 once the last word on ``tx_sym_o`` had been taken and
       ``valid`` had then been low for a cycle. With the framer otherwise idle, the U1 request appears two cycles
       after the framer takes LPMA and one cycle before the first word of LPMA is on ``tx_sym_o``. The condition
       already holds in that cycle, and an LTSSM that acts at the earliest moment the rule allows cuts LPMA off
       every time.
     - low
     - ``lnh_port`` passes a U1, U2 or U3 request to the LTSSM only when the pm holding register is empty and
       ``tx_sym_o`` has been idle for four cycles, so LPMA is on the wire before the LTSSM can act.
     - The port model of ``dv/top`` in every top-level test (``doc/verification.rst``, Models), counted in
       top_lpm. Each U1, U2 or U3 request in U0 must follow 4 cycles with ``tx_sym_o.valid`` low, and after a
       handshake the hub started, its LPMA must have been taken before the request. In top_lpm on the small build
       each of the 9 requests that followed an LPMA of the hub came 5 cycles after the last word on ``tx_sym_o``,
       and the check failed on all of them when it asked for 5 idle cycles.
   * - V13
     - The counting rule first written for V1 and V9 says that a command the framer holds as the link leaves U0
       is neither sent nor counted. A command taken in U0 stays in the framer's holding register for at least two
       cycles, and ``lnh_lpm`` counts it in ``LPM_ENTRY`` or ``LPM_REJECT`` at the take. If the link leaves U0 in
       that time, the command is discarded although it was counted.
     - low
     - A command counts, and its timer starts, when the framer takes it in U0, even if the link leaves U0 before
       it is on the wire. The specification says so.
     - specification only
   * - V14
     - With the first fix of V2, a downstream port holds U3_REQ until its link is in U3. A partner that never
       answers LGO_U3 keeps the port in a loop of LGO_U3, PM_LC_TIMER expiry and Recovery. Headers queued for the
       port go back upstream only at U3. They stay queued and hold the upstream port's buffers for as long as the
       loop lasts, and the controller can end it only with ``PORT_RETRAIN``, which the specification does not
       name for this purpose.
     - low
     - U3_REQ is dropped after a second PM_LC_TIMER expiry in a row for LGO_U3. ``PORT_RETRAIN`` also ends a held
       request.
     - ``lpm`` (two unanswered LGO_U3, then silence), ``top_lpm_faults`` (two lost LAU in a row, the request
       given up)
   * - V15
     - The controller writes ``LMP_TX_CTRL`` for a downstream port two cycles before the port decides how to answer
       the device's LGO_U1. The port has taken the LMP, but the LMP reaches the busy signal only when it is loaded
       for sending one cycle later. The port answers LAU with an LMP waiting, enters U1 and is woken again at once.
     - low
     - ``lnh_port`` keeps a controller LMP in its busy signal from the take until it is loaded for sending.
     - ``a_ctl_lmp_busy`` in every top-level simulation

Fifth review
============

A review read the ahead rule of the pool (``lnh_buf_bank``, ``lnh_buf_reader``, ``lnh_buf_arb`` and the parts of
``lnh_buf`` and ``lnh_buf_writer`` they connect to) against Reader and writer timing in the packet buffer
specification, the cut-through section of the architecture and the bank arbitration proof. Case P1 was found in a
standalone random simulation of ``lnh_buf`` in the small and large builds, which compares every byte read with the
bytes written and the first beat of each read with the timing table. Case P2 was found in the RTL and then run in
the same simulation with two readers on each slot. No read returned wrong data, including reads of a line whose
write had passed one or two cycles before and reads whose forward went to another reader.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Row 4 of the timing table bounds the first beat of a read by the start edge and the last beat of line 0,
       max(c, s) + 9 + W. The first beat also waits for line 1 when the reader's copy of the slot state shows it
       stored. A store-and-forward read under load gave its first beat at s + 23 against s + 20 in the small
       build, because line 1 was granted at the reader's owned cycle of the next bank. A cut-through read whose
       line 1 was forwarded just before the framer's request gave it at r + 3 against r + 2. Row 2 gives exactly
       r + 2 only when the slot was already closed at the early start, which the row does not say.
     - medium
     - The table bounds the first beat by the later of line 0 and line 1 (max(c1, s + K) + 9 + W), and row 2
       requires the slot to be closed at the early start.
     - the line 1 bound of the unit testbench (``doc/units/buf_unit_tests.rst``, Checks) on the first beat of
       every read whose egress takes every beat, in ``buf_directed``, ``buf_random``, ``buf_random_large``,
       ``buf_x2`` and ``buf_x2_large``. The last two fail with fewer than 50 such reads.
   * - P2
     - A request placed before the write of its line takes the line from that write only when its reader is the
       lowest endpoint waiting for the line. Every other reader waiting for it becomes a read in the next cycle
       and can wait up to 2·NE-1 more cycles, which the rule of Reader and writer timing, stated for every
       request, does not allow. No data is wrong, and the hub never has two egresses reading one slot at once.
     - low
     - ``doc/units/buf.rst`` states the rule for the lowest reader waiting for a line. Every other reader waiting
       for it reads the line within 2·NE-1 cycles.
     - specification only

Sixth review
============

A review read the feature-complete block, its RTL and one ``make ci`` and ``make synth BUILD=small`` run, and
reported the cases K1 to K6. The lag budget of the writer's window (``doc/architecture.rst``, Cut-through
forwarding) was then read before the RTL was written (cases W1 to W4), and the RTL of the window was read
against it and worked through cycle by cycle in standalone simulations of ``lnh_buf`` (cases W5 and W6).

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - A cut-through DPH left 48 to 54 cycles (Gen 2 to Gen 2) and 75 to 82 (Gen 1 to Gen 1) after its last
       symbol with the hub idle, against 40, because each byte waited for its whole line, a bank wait at its
       bound and the pool read.
     - high
     - The egress reader takes the DPP from its writer's window and reads the pool only for lines it could not
       take. 32 to 34 cycles on every pair that cuts through, both builds, at the time of the fix.
     - ``top_perf`` (both builds), ``top_cut_stress``, ``top_stream``, ``top_cut_lines``, ``buf_directed``
   * - K2
     - PM_LC_TIMER and PM_ENTRY_TIMER started when the framer took the command, so behind a leaving DP they
       expired up to about 2.1 µs early measured from the wire.
     - medium
     - The framer reports the PCS take of the last symbol, and the timers, PENDING_HP_TIMER included, start on
       that report (V10).
     - ``top_pm_timers``, ``lpm``, ``link_loopback``, ``tx_replay_directed``
   * - K3
     - On the upstream port U2_TIMEOUT was both the U2 inactivity timeout and the enable of the port's own
       LGO_U2.
     - medium
     - U1_ENABLE and U2_ENABLE in LPM_CFG enable the upstream port's own LGO_U1 and LGO_U2.
     - ``top_lpm_enable``, ``lpm``, ``hubctl_regs``, ``regs_header``
   * - K4
     - The testbench had no functional coverage, ``lnh_tx_replay`` was proved to depth 20 only, the newer units
       had one mutant each, and the netlist had never been simulated.
     - medium
     - Covergroups and cover points with a failing ``make coverage``, unbounded proofs of ``lnh_tx_replay``,
       mutant rows in every unit, and ``make gls``.
     - ``make coverage`` and ``make gls`` (``gls-cells``, ``gls-xcheck``, ``gls-top_smoke`` and
       ``gls-top_errors``), both passing on the present RTL, ``make formal`` (every job unbounded),
       ``make mutants`` and ``make mutant-proofs``.
   * - K5
     - Only four units had been laid out, and ``lnh_lmp`` failed hold repair at its boundary.
     - medium
     - A unit run times its minimum input delay from a register clock of the unit, and more units are laid out.
     - ``make pnr-unit`` for the 17 units and both configurations of ``lnh_port`` listed in
       ``doc/implementation.rst`` (Layout). None for the glue logic of the hubs, which has no layout of its own.
   * - K6
     - The upstream port's LMP dispatch goes through the controller, because the digest gives no bit positions
       for Force_LinkPM_Accept or the timeout value.
     - low
     - Kept, stated in the specification.
     - specification only
   * - W1
     - The budget compared the wire time of a data word with the time its beat is in the framer's skid buffer,
       which would overstate every slack by the framer's two output stages.
     - medium
     - The deadline is the cycle in which the framer generates the word and tests for an underrun, and k_e
       counts the framer's items from the start set. No change of the slack.
     - ``top_cut_stress`` (``tx_ready_i`` at the highest rate the Rates section allows)
   * - W2
     - A DPH picked at its bind waits in the framer for its first beat, and the Rates section does not bound the
       time before SDPSTART, so a pausing ingress holds the egress and its LRTY.
     - medium
     - A DPH is picked only once its first beat is in, from a Gen 2 port first and, after case F2, from a Gen 1
       port too.
     - ``top_cut_stress``, ``top_ingress_pause``, ``sched_smoke`` (mutant M126)
   * - W3
     - The Gen 1 to Gen 1 latency of 31 to 34 cycles would reach about 42 with an SKP ordered set of two words
       in the first 16 bytes.
     - low
     - The budget states the PCS pattern its figures hold for.
     - ``top_perf`` (single SKP symbols only). No test sends an SKP word in those bytes, and the case is a known
       issue in the README.
   * - W4
     - The specification kept a start set window of 1 to 40 cycles from the threshold byte and a threshold per
       build.
     - low
     - The Forwarding section gives one threshold of 8 bytes for every pair and build.
     - ``top_cut_lines`` (Gen 2 to Gen 2, small build), ``buf_directed`` and ``buf_random`` (no first beat
       before 8 bytes)
   * - W5
     - Seven assertions of the reader restated the expressions that drive its outputs and could not fail.
     - medium
     - Removed. The rules they named are checked by the model of the buffer testbench (``doc/units/buf.rst``,
       Assertions).
     - ``buf_directed``, ``buf_random``, ``buf_random_large``
   * - W6
     - The fallback after a full buffer reaches the bank 2 cycles after the buffer frees, so a pool line arrives
       within 20 (small) and 26 (large) cycles, not 18 and 24.
     - low
     - The budget gives 20 and 26, which leaves 3 cycles at Gen 2 in the small build.
     - ``top_cut_stress``, ``buf_directed``, the cover statements of the fallback in ``lnh_buf_reader`` under
       ``make coverage``. That the fallback is always in time rests on the budget and is not proved.
   * - W7
     - At 1,024 bytes the window still showed line 31 while the empty final beat of a full DPP was written into
       the writer's line register. A reader that got room for line 31 in the cycles before it saw the slot
       closed copied bytes 992 to 995 as the empty beat left them, and the DPP left the hub with those bytes
       wrong under a good CRC-32. Found by the 20,000-transfer goodput run, once in about a million cycles.
     - high
     - A beat without data, or past 1,024 bytes, leaves the line register as it is.
     - ``buf_directed`` (the stall ending at every cycle around the close, fails on the old RTL),
       ``make test-long`` (``top_goodput_long``)

Cases from test runs
====================

These cases were found by a test of the suite that failed or in test runs, not by a review. A2 was seen in an
early run of ``top_cut_stress`` at ``IDLE_US`` 10.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - An LBAD was answered with LRTY only after every header already read out of the replay buffer had left,
       each DPH with its DPP: the one in the framer's holding register and the one in the replay buffer's output
       register or read stage. In ``top_cut_replay`` a Gen 2 partner's LBAD was followed by three more headers
       before LRTY, and with egress stalls PENDING_HP_TIMER took the link to Recovery about 4,860 cycles after the
       damaged header. The specification allowed only the packet in progress ahead of the LRTY.
     - high
     - The replay buffer withdraws its output register and read stage when the LBAD acts and offers LRTY at once.
       The framer withdraws a held header that has not begun when it takes the LRTY, begins no header in that
       cycle, and ends the withdrawn header's pool read with ``rd_abort_o``. ``hdr_start_o`` reports the begin
       of a start set. Every header read out before the LBAD, withdrawn or begun, is resent with DL.
     - ``tx_link_lbad`` (fails on the RTL before the fix), ``link_loopback``, ``tx_replay_directed``,
       ``top_cut_replay`` and ``top_ingress_pause`` (LRTY and resend checks), ``make formal`` (``p_withdraw``,
       ``p_rty_prompt`` and ``p_offer_once`` of ``tx_replay_*``), ``make model`` (``lnh_replay_pipe_gen1`` and
       ``lnh_replay_pipe_gen2``, nothing but the packet in progress between LBAD and LRTY), ``make mutants``
       (M122 to M125)
   * - A1
     - On the large build an LGOOD_n for a header that arrived with no packet in progress on the link took 399
       cycles against 120. The framer had started a DPH while the header was still in the deframer and
       ``lnh_rx_ack``, and the LGOOD_n then waited for the DPH's 1,024-byte DPP.
     - high
     - The framer starts no packet while the deframer or ``lnh_rx_ack`` of its port holds a header that is not
       yet acknowledged, for at most 48 held cycles per packet. Link commands are not held.
     - ``link_loopback`` (the hold and its limit), ``rx_ack_directed``, ``deframer_directed`` (the busy flags),
       ``top_ack_latency`` (13 and 14 cycles with no packet in progress, 399 on the large build before),
       ``top_ack_idle`` (every header that arrives between packets, against 120 cycles)
   * - A2
     - LDN reached a device 4 cycles after the previous symbol from the hub, against ``IDLE_US`` (10 µs). The
       specification did not say what becomes of a LUP or LDN that falls due while ``tx_ready_i`` holds another
       word. The framer kept the expiry as due while that word left and then sent LDN right behind it.
     - medium
     - An expiry that is due is dropped when the PCS takes any word or the framer takes any other item first,
       and LUP or LDN is taken only in a cycle in which no word leaves. The specification states the rule.
     - ``link_loopback`` (a command held across the expiry in three rounds), ``top_cut_idle`` (``IDLE_US`` 1),
       both failing on the old RTL, ``top_idle_stall`` (a header, a link command and a DPP held across the
       expiry on each speed, not run on the old RTL) and the idle interval check of every top-level test. The
       one early LDN at ``IDLE_US`` 10 was not reproduced, so its cause is not confirmed.
   * - F2
     - With the upstream port at Gen 1, a Gen 1 device sent a DPH and then held its DPP until its link entered
       Recovery or went down. The DPH was picked for the upstream port at its bind, although the Ordering section
       counts a header as ready only once its DPP has reached the start threshold, so no header from another port
       reached the host for about 2,300 cycles. The host's LGOOD_n and LRTY stayed within their bounds, and the
       DPH arrived once with its DPP ended by DPPABORT.
     - medium
     - A DPH from a Gen 1 port is picked, like one from a Gen 2 port, only once the writer has taken its DPP's
       first beat. The slot state shows that beat (``begun``) one cycle ahead of the length, which keeps Gen 1 to
       Gen 1 at 35 to 39 cycles (``doc/architecture.rst``, Latency with the hub idle).
     - ``top_ingress_pause`` (failed on the old RTL), ``sched_smoke``, ``make mutants`` (M126)

Cases from the models, proofs and gate-level runs
=================================================

These cases were found by a Rumur model, a SymbiYosys proof or a run of ``make gls``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - With the withdraw on LBAD, the specification had a withdrawn header that never began carry DL, while
       ``lnh_tx_replay`` sent it with DL clear, because ``replay_end`` follows the started headers. The bounded
       transmit proof failed ``p_resend_dl`` 14 cycles from reset: header 0, taken by the framer in the cycle in
       which the LBAD acted and withdrawn with the LRTY, was offered again without the resend flag.
     - medium
     - ``replay_end`` follows the cursor in NORMAL again, and no read starts while an LBAD arrives or acts, so
       every header read out before the LBAD is resent with DL, withdrawn ones included, as the specification
       states. The transmit checker and the pipeline model check that rule.
     - ``make formal`` (``p_resend_dl`` of ``tx_replay_*``), ``tx_replay_sva``, ``make model`` (the DL check of
       ``lnh_replay_pipe_gen1`` and ``lnh_replay_pipe_gen2``)
   * - M2
     - The bounded job ``buf_writer_small_owner`` of the pool writer's line queue failed in step 62. Three accepted
       streams filled the queue while their lines waited for bank 0, where line 0 of every slot lies, and the
       empty beat of a rejected DPH then waited one cycle, because the writer stepped any stream only with room in
       the queue, although a rejected stream queues nothing.
     - low
     - A rejected stream is stepped whatever the room in the queue. The assertion ``a_line_queue_room`` applies to
       accepted streams. That an accepted stream never waits is not proved, and the staging FIFO takes the beats
       while it would.
     - ``make formal-buf_writer`` (``buf_writer_small_owner``, undecided after step 62 on the present RTL),
       ``a_line_queue_room`` and ``a_stage_no_overflow`` in every simulation
   * - N1
     - The flat netlist of the small hub, started from X in ``make gls-xcheck``, failed in cycle 704. The controller's
       pool writer keeps the line it assembles in a register without reset and wrote bytes 16 to 31 of the line
       of a 16-byte DPP to the pool as X. Two of the line's four SECDED codewords were X, so the reader's error
       flags, which were then the OR over all four codewords, the bad flag of the DPP's last beat and the framer's
       choice between END and DPPABORT were X.
     - medium
     - The writer starts every line from zeros. The reader checks only the codewords of a DPP's last line that
       hold bytes of the DPP, so an error in the bytes past its end is neither counted nor makes the DPP bad.
     - ``make gls`` (``gls-xcheck``), on the netlist of the present RTL, and
       ``make test-buf_directed`` (errors past the end of every length class)

Review of the Gen 2x2 plan
==========================

One reviewer read the requirements and the plan with its Gen 2x2 section for port 0 and worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A second owned bank cycle per round gives port 0 no more line rate. In the small build the round grows to
       14 cycles and lines written in bank order still get one bank every 7 cycles (4.6 bytes a cycle against
       5.39 at Gen 2x2), so a 1,024-byte DPP from the host overflows the writer's staging and port 0's reader
       underruns on every IN DP. The large build gets one line every 5 cycles.
     - high
     - Every fourth cycle belongs to port 0, whose writer and reader each own the next bank in turn in it, so
       both move a line every four cycles in both builds. The other requesters share the other cycles. Every
       writer writes its lines to the banks in turn across streams, and the pool takes eight bytes a cycle from
       port 0 for any length of time.
     - ``buf_x2``, ``buf_x2_large``, ``make formal`` (``buf_arb_*`` wait bounds, unbounded; ``buf_writer_*``
       line queue, bounded to depth 30)
   * - G2
     - With sixteen Tx header buffer entries, two lost LGOOD_n whose LCRD_x still arrive let sixteen headers be
       outstanding (2 to 15, 0 and 1). After Recovery the partner's LGOOD_1 means both none and all, and sixteen
       duplicates are resent. Port 0 at Gen 1 fails the same way after four lost LGOOD_n.
     - medium
     - No new header starts while the unacknowledged count equals the mode's sequence window (15 at Gen 2, 7 at
       Gen 1), whatever the credits.
     - ``tx_replay_x2``, ``top_x2_window_g2``, ``make formal`` (``tx_replay_x2_window``), ``make model``
       (``lnh_link_x2_window``, ``lnh_link_gen1_window``)
   * - G3
     - Headers sent back to back at x2 complete two and three cycles apart in turn, so a receiver that takes a
       header at most every three cycles drops or overwrites the second of three.
     - medium
     - ``lnh_rx_ack`` decides a header in every cycle. Because port 0 has one Type 1 buffer, three headers back
       to back from the host are a TP and two DPHs, and three TPs draw Recovery for want of credit.
     - ``rx_ack_x2_directed``, ``top_x2_tp_burst``
   * - G4
     - At x2 a 1,024-byte DP with the acknowledgment commands of the host's ACK TP takes 199.7 cycles and
       2.20 GB/s allows 209.5. Picking the next DPH only after the previous DPPEND spends the margin.
     - medium
     - The framer at eight lanes requests the pool read of the next DPH while the DPP in progress still
       arrives, so its start set can follow DPPEND at once. The pool reader takes that request once every line
       of the read in progress is in its buffers, fetches the next read's lines into the buffers as they free
       and gives its first beat right after the last beat of the read before. The scheduler's pick of a DPH whose DPP is whole starts that
       fetch early when it comes after the read in progress has all its lines.
     - ``top_x2_perf_dp_gap`` (hub, both builds, at most 2 idle cycles), ``buf_x2``, ``buf_x2_large``,
       ``buf_random`` and ``buf_random_large`` (reads taken behind a read still sending), ``tx_wide_gap``
       (framer alone), the Gen 2x2 throughput tests of ``make test``
