=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who had only the requirements
and the plan. They worked concrete cases through it and reported faults they could show. A second review of the
revised plan followed, with the same method. The table keeps each finding, its fix and the test or run that covers
it. "Not covered yet" means that no test exercises the case in the current suite.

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
       the return to U0. The power unit is not in this release, which never sends LGO_Ux or LAU.
     - not built yet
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
       returned upstream as deferred and their buffers freed. Part of the power unit, which is not in this
       release.
     - not built yet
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
     - A cut-through DPH waits until ``CUT_LINES`` lines of its DPP are stored. Bank waits are bounded and
       asserted.
     - ``buf_directed`` (cut-through read behind a slow writer), ``top_cut_lines`` (``CUT_LINES`` of 1, 2, 3
       and 7), the bank-wait assertion of ``lnh_buf``
   * - S5
     - Crossing LGO_Ux requests could both be accepted and leave the two ends in different states.
     - medium
     - A downstream port that has sent LGO_Ux answers a crossing request with LXU. An upstream port in that
       position waits for the partner's answer first. Part of the power unit, which is not in this release.
     - not built yet
