=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who had only the requirements
and the plan. They worked concrete cases through it and reported faults they could show. A second review of the
revised plan followed, with the same method. The table keeps each finding, its fix and the test or run that covers
it. "Not covered yet" means that no test exercises the case in the current suite.

A third review worked cases through the specification and the architecture documents, without the RTL, for ITP
multicast, link management, power management and the cut-through start rule. "Open" means that no test or run has
been assigned to the case yet.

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
       byte count.
     - ``top_routing`` (DPH and DPP contiguous across speed pairs), ``top_perf`` (Gen 1 to Gen 2 DPH waits for its DPP)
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
     - ``lpm`` (gate and settle time on every command), the gate assertions of ``lnh_port``. Not covered yet at
       the top level.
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
     - ``rx_ack_directed``, ``tx_replay_directed`` and the ``lnh_link`` Rumur invariant
   * - R8
     - A good header with the wrong sequence number went to Recovery, while the requirements ask for LBAD.
     - medium
     - A sequence mismatch draws LBAD and counts toward the three strikes.
     - ``rx_ack_directed``, ``tx_replay_directed`` (lost LGOOD at the wrap) and the ``lnh_link`` Rumur covers
   * - R9
     - The 120-cycle acknowledgment target cannot be met while a DP is leaving on the same link, because link
       commands may not interrupt a packet.
     - high
     - None possible. The target is measured as stated and its miss is listed with the worst case and the worst
       case with no packet in progress.
     - ``top_perf`` (LGOOD_n 310 cycles loaded and 18 with no packet in progress, LBAD 404 loaded and 11 idle)
   * - R10
     - In the small build bulk IN could be held to one credit, which gives only 1.08 GB/s.
     - high
     - Every downstream port has two Type 2 buffers of its own (case S3).
     - ``top_perf`` (1.132 GB/s)
   * - R11
     - A DPH from a Gen 1 port to the Gen 2 upstream port cannot meet the 40-cycle forwarding target, because
       its DPP must follow without a pause.
     - medium
     - None possible. Listed as a known miss for that speed pair with its measured figure.
     - ``top_perf`` (969 to 977 cycles)
   * - R12
     - Ignoring every link command whose copies differ turned one command in about 2,500 into a Recovery.
     - medium
     - A command is accepted when exactly one copy checks or both check and agree.
     - ``deframer_directed`` (every copy combination), ``top_goodput``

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
     - ``lpm`` (LGO_U3 only with nothing in flight), the LGO_U3 assertions of ``lnh_lpm`` and ``lnh_port``,
       ``sched_smoke`` (the return of picked and queued headers, deferred copies released) and ``router_smoke``
       (returns enqueued upstream). The return is not covered yet at the top level.
   * - S3
     - Idle links kept shared buffer space they had been granted, which starved the streaming port and left the
       controller with no buffer.
     - high
     - Fixed buffers: one Type 1 and two Type 2 per port and one for the controller, 16 KiB of 16 KiB in the
       small build and 25 KiB of 32 KiB in the large.
     - ``buf_random``, ``top_perf`` (bulk IN with the upstream link trained first)
   * - S4
     - Cut-through with no start threshold underran on error-free packets, through line fill, ECC, bank waits
       and SKP inside the DPP.
     - high
     - A cut-through DPH waits until its ingress has received the start threshold of its speed pair, which
       covers line fill, one bank wait and the SKP margin of the rate rules. Bank waits are bounded by owner
       cycles, proved and asserted.
     - ``buf_directed`` (cut-through read behind a slow writer), ``top_cut_lines`` (threshold and
       ``CUT_LINES`` of 0, 1, 2, 3 and 7), ``top_stream``, ``make formal`` (``buf_arb_*``), the bank-wait
       assertion of ``lnh_buf``
   * - S5
     - Crossing LGO_Ux requests could both be accepted and leave the two ends in different states.
     - medium
     - A downstream port that has sent LGO_Ux answers a crossing request with LXU. An upstream port in that
       position waits for the partner's answer first.
     - ``lpm`` (both port kinds). Not covered yet at the top level.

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
       U3_REQ still held)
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
     - ``lmp_upstream`` (one LGOOD_n for the Response in three lost). Not covered yet at the top level.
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
     - ``top_stream`` (no DPPABORT of a clean DPP), ``top_cut_lines``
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
     - not covered yet. No test loses the partner's advertisement with a timeout set.
