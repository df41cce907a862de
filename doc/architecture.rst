============
Architecture
============

Lanin-HUB terminates the link layer of every port, keeps every packet it has acknowledged in one shared pool and
forwards it on the egress link with that link's own sequence numbers, credits and replay. Each hop recovers from
errors on its own. The core runs on one clock, so there is no clock-domain crossing inside it.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Unit
     - Instances
     - Function
   * - ``lnh_rx_deframer``
     - per port
     - SKP removal and realignment, framing, header records with CRC results, link commands with the copy rule,
       the Gen 2 Length replica, and the DPP stream with its CRC-32 checked and stripped (``lnh_rx_dpp_strip``).
   * - ``lnh_rx_ack``
     - per port
     - Sequence and error checks, LGOOD_n and LBAD, ignore-until-LRTY, three strikes, the receive buffers and
       their credits, the advertisement on entry to U0.
   * - ``lnh_tx_replay``
     - per port
     - Sequence numbers, remote credits, the Tx header buffer with SECDED and replay, PENDING_HP_TIMER and
       CREDIT_HP_TIMER.
   * - ``lnh_lmp``
     - per port
     - Port configuration exchange, LMPs of the exchange and of the controller, capture of received LMPs for
       the controller.
   * - ``lnh_lpm``
     - per port
     - LGO_Ux, LAU, LXU and LPMA in both roles, the entry gate, PM_LC_TIMER and PM_ENTRY_TIMER, the U1 and U2
       timeouts, U3 and resume, and the link requests U1, U2, U3 and U0.
   * - ``lnh_tx_framer``
     - per port
     - Link commands between packets, header framing with CRC-16 and CRC-5, the replica, the DPP with CRC-32,
       DPPABORT on underrun or a bad DPP, LUP and LDN.
   * - ``lnh_sched``
     - per port
     - Egress queues per source and class, Type 1 ahead of Type 2 with a bounded wait, round robin among
       sources, cut-through eligibility, the port's LMPs and ITP copies, and the return of queued headers from
       a port in U3.
   * - ``lnh_tx_itp_patch``
     - per port
     - Correction and CRC-16 of each ITP copy written into the framer's output as it is taken, and the
       write-back of the Correction to ``lnh_tx_replay``.
   * - ``lnh_router``
     - one
     - One header or U3 return per cycle, arbitrated among the ports, the controller and the returns. Routing,
       deferral and drops, each LMP to its own port and each ITP from the upstream port to ``lnh_itp``.
   * - ``lnh_itp``
     - one
     - The ITP time counter, the one ITP held, its pending copy per downstream port and their replacement.
   * - ``lnh_buf``
     - one
     - The pool with SECDED, the header store, the buffer writers and readers, buffer release.
   * - ``lnh_hubctl``
     - one
     - APB registers, the microsecond tick, counters, interrupts, the controller mailbox (``lnh_hubctl_mbx``),
       and the power and link management registers with the LMP queues (``lnh_hubctl_lmp``).

``lnh_port`` groups the per-port units. It also holds the link request logic and the busy and in-flight flags for
``lnh_lpm``. The port counts as configured while ``lnh_lmp`` reports it.
``lnh_hub`` holds the reset synchronizer, the ports and the shared units, and ``lnh_hub_small`` and
``lnh_hub_large`` fix its configuration. Common blocks (FIFO, skid buffer, round-robin arbiter, RAM wrappers, SECDED
encoder and decoder, reset synchronizer, microsecond timer) sit in ``rtl/common``.

Buffers and credits
===================

A credit given to a link partner is a promise that the hub can store one packet of maximum size, so every credit
is backed by a fixed buffer. Each port owns the three receive buffers of the Credits and buffers section of the
interface specification, and the controller owns one more for the packets it sends. A buffer is 1,024 bytes of
pool (32 lines of 32 bytes) and one header store entry, and it has two descriptors, the second for the copy a
deferral makes.

.. list-table::
   :header-rows: 1

   * - Build
     - Ports
     - Buffers
     - Pool used
     - Pool banks
   * - small
     - 5
     - 16
     - 16 KiB of 16 KiB
     - 2 x 256 lines
   * - large
     - 8
     - 27
     - 27 KiB of 32 KiB
     - 4 x 256 lines

In the large build port 0 owns two Type 2 buffers more than the other ports (one Type 1 and four Type 2, five in
all), which use 2 KiB of the pool that the other buffers leave free. Buffer s holds pool lines 32s to 32s+31. With B
banks, line L of buffer s sits at address (32s + L) / B of bank (f + L) mod B, where f is the bank that the
buffer's writer chose for line 0, the bank after the last line that writer wrote before. Consecutive lines of a
packet, and the lines a writer writes one after another, therefore fall in consecutive banks. Each line is stored
as four (72,64) SECDED words (288 bits).

The banks are shared by time. Every fourth cycle belongs to port 0, whose writer and reader each own one bank in
it, the next bank in turn, so port 0 can write and read a line every four cycles (eight bytes a cycle) in both
builds. The other writers and readers own the other cycles in a fixed rotation that reaches the next bank within
seven cycles, faster than the line every eight cycles of four bytes a cycle. A cycle whose owner does not ask goes
to any requester in round-robin order. The rotation, its wait bounds and the sizing of the writers' line queues
are given in ``doc/units/buf.rst`` (Bank arbitration) and checked as listed in ``doc/formal.rst``.
Because every buffer belongs to one (port, class) pair, no free list is needed and an idle link holds only its own
buffers. The fixed split removes any search or reservation logic, at the price of one buffer per idle pair.

A buffer is returned, and its credit sent again, when every live descriptor of the buffer has been released, its
DPP writer has closed and no reader is active. A release that comes before the writer closes is only recorded,
which keeps a writer from filling lines that already belong to another packet.

Port 0 at Gen 2x2
=================

Gen 2x2 carries 2.42 GB/s after coding, 5.38 symbols a cycle at 450 MHz, which a word of four symbols cannot
hold. Port 0 therefore moves eight symbols a cycle in each direction in every mode, and its PCS paces the word at
the rate of the mode it trained to. The downstream ports keep four. ``lnh_hub`` builds every port on port 0's word
type, and a downstream port's deframer and framer, built with ``LANES`` at 4, use only lanes 0 to 3 of it, so
``lnh_port`` is one module for both kinds of port.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - At eight lanes
   * - ``lnh_rx_deframer``
     - SKP removal and realignment over eight lanes (``lnh_rx_align``), a framing scan of every start lane
       (``lnh_rx_scan``), headers and link commands that straddle words, and CRC-32 over eight bytes a cycle in
       ``lnh_rx_dpp_strip``. The header record keeps its lag of ``LNH_RX_RECORD_LAG`` cycles.
   * - ``lnh_rx_ack``
     - Headers sent back to back arrive two and three cycles apart in turn. The unit decides a header in every
       cycle, so that rate needs no change. It binds up to five slots (port 0 of the large build) and runs its
       own LCRD_x letters A to G at x2.
   * - ``lnh_tx_replay``
     - Sixteen Tx header buffer entries on port 0, and the remote credits in ``lnh_tx_credit`` (seven per class
       at x2, the letter order and the CREDIT_HP_TIMERs). A new header is taken only while the unacknowledged
       count is below the smaller of the buffer size and the mode's sequence window.
   * - ``lnh_tx_framer``
     - One to eight symbols a transfer from the lane packer (``lnh_tx_pack``), CRC-32 over eight bytes a cycle
       (``lnh_tx_fr_tail``), link command holding registers (``lnh_tx_fr_lcmd``) and pool reads
       (``lnh_tx_fr_read``). At eight lanes the read of the next DPH is requested while the DPP in progress still
       arrives, so that the next start set can follow DPPEND at once.
   * - ``lnh_lpm``
     - PM_LC_TIMER and PM_ENTRY_TIMER at 8 and 16 µs while port 0 runs x2.
   * - ``lnh_sched``
     - A DPH for port 0 at x2 from a downstream port waits for its whole DPP, because the egress would drain the
       DPP faster than it arrives.

``lnh_port`` takes the lane count at each entry to U0 and holds it while the link is up. ``lnh_hub`` shows port
0 to every unit as down while it reports Gen 1x2, and shows the reported state and mode only to the register block
and to the RETRAIN hold of ``lnh_port``, which ends when the LTSSM reports ``DOWN``.
The pool side of the mode, the bank schedule that gives port 0 a line every four cycles, is described under
Buffers and credits.

Packet flow
===========

On ingress the deframer delivers header records to ``lnh_rx_ack`` and the DPP stream to the pool writer of its
port. ``lnh_rx_ack`` checks each header, acknowledges it, binds it to a free buffer of its class and tells the
writer whether the DPP that follows belongs to that buffer or is to be discarded. The writer stages the stream
until that decision arrives, then writes whole lines. The header waits in the Rx header buffer until the router
takes it.

The router writes the header store entry of the buffer and places a descriptor in a queue of the egress scheduler.
The scheduler picks a queue head, reads its header store entry and hands it to ``lnh_tx_replay``, which assigns
the sequence number, consumes a remote credit and keeps the header for replay. The framer sends it and pulls the
DPP from the pool reader of its port. When the partner acknowledges the header with LGOOD_n, ``lnh_tx_replay``
releases the descriptor.

On port 0 the framer asks for the read of the next DPH while the DPP in progress still leaves. The reader takes
that request as soon as the last lines of the current read are in its buffers, and it fetches the next read's
lines into the buffers that the current read frees, so the next DPP's first beat can follow the last beat of the
one before. An LMP or ITP copy that the scheduler picks while earlier headers are still being read from the
header store or wait in its prefetch buffer leaves right after them, and the queues are not picked from until it
has left.

Cut-through forwarding
======================

A cut-through DPH no longer waits for its DPP in the pool. The reader of the egress that is bound to the slot
takes the DPP from its writer's window, the writer's open line as the assembler holds it, and the pool read
with its bank wait and SECDED is only the fallback for a line the reader did not take from the window. The
start rule has two parts:

- ``lnh_sched`` picks a cut-through DPH once its slot reports ``cut_ready`` (from the bind on with ``CUT_LINES``
  at 0) and ``begun``, which the slot state raises in the cycle after the writer takes the DPP's first beat,
  from a source port of either speed. ``begun`` follows the writer's open stream directly, one cycle ahead of the
  registered length, because the Gen 1 to Gen 1 latency has no cycle to spare. The header then travels through
  the header store, ``lnh_tx_replay`` and the framer while the next bytes arrive. Until the threshold is in,
  the framer holds the header and sends only link commands.
- The reader gives the framer the DPP's first beat, and the framer sends the start set only with that beat,
  once the writer has taken in the start threshold x = 8 bytes (``LNH_CUT_GATE_BYTES``), the same for every
  speed pair and both builds, and every line ahead of the first line the reader takes from the window is in the
  reader's buffer. A read that took no line from the window (the slot was closed, or the writer was already
  more lines ahead than the reader holds) waits for its first two lines as before.

The window, the fallback and the reader's rules are described in ``doc/units/buf.rst`` (Window, Readers). The
budget below counts cycles of ``clk_i`` and names every term. It has three parts: the latency with the hub
idle, the window path under the worst load the Rates section allows, and the fallback to the pool.

Terms
-----

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Term
     - Meaning
     - Value
   * - R_i, R_e
     - ingress and egress rate in words per cycle
     - 1210/1800 (Gen 2), 500/1800 (Gen 1)
   * - D
     - deframer: beat j of a DPP is on ``dpp_i`` of ``lnh_buf`` this many cycles after the word that holds data
       byte 4j+11 is on ``rx_sym_i`` on a downstream port, whose beats carry bytes 4j to 4j+3, and data byte
       8j+15 on port 0, whose beats carry bytes 8j to 8j+7. The bytes are counted on through the CRC-32 and the
       DPPEND set, because the CRC-32 strip holds four bytes back and the deframer four more symbols, so the
       final beat, which carries ``last`` and ``bad``, leaves with the DPPEND set
     - 4 (measured on both kinds of port, ``make test-top_perf`` traced)
   * - P_w
     - window path, from the cycle a beat is on ``dpp_i`` to the cycle the framer can take it: writer input
       register, staging FIFO, assembler (count and line), window register in ``lnh_buf``, reader line buffer,
       reader output queue, framer skid buffer
     - 7
   * - G
     - gate to start set: from the cycle the beat that brings the writer to x bytes (the gate beat) is on
       ``dpp_i`` to the cycle the start set is first offered on ``tx_sym_o``: writer (3), window register,
       reader line buffer, from which the first beat leaves (5 in all), reader output queue, framer skid
       buffer, with which the framer takes the header, framer item register and output register (4)
     - 9
   * - k_e
     - items the framer generates, one per cycle with ``tx_ready_i``, from the cycle the start set is taken up
       to its first data word: the second to fourth header words, the replica on Gen 2, SDPSTART (the first
       header word is generated while the output is still empty)
     - 5 (Gen 2), 4 (Gen 1)
   * - H
     - header path of a DPH at idle, from its first beat on ``dpp_i``: the header store's grant of the
       scheduler's request (6: writer 3, the scheduler's registered ready flag, its request register, the
       grant), the header store, the prefetch buffer and ``lnh_tx_replay`` to the framer (7), the framer's read
       request (2), the reader's first beat (2), and the framer's skid buffer, item register and output register
       (3). A TP reaches the header store request 13 cycles after its last symbol
     - the start set is offered 20 cycles after the first beat is on ``dpp_i``
   * - W
     - bank wait bound of a reader other than port 0's, M + ⌈M/3⌉ - 1 with M = 2·NE-2
     - 13 (small), 21 (large)
   * - P_p
     - pool path after a grant: bank select register, RAM, capture, correction, reader line buffer, reader
       output queue, framer skid buffer
     - 7
   * - L
     - lines a reader other than port 0's holds, 1 + ⌈(W+8)/11⌉
     - 3 (small), 4 (large)

Latency with the hub idle
-------------------------

Every DPH that cuts through goes to or from port 0. With the hub idle the header path sets its latency, because
the gate beat is in before the header reaches the framer. The start set is offered D + H = 24 cycles after the
word that holds the byte the first beat waits for, data byte 11 from a downstream port and data byte 15 from
port 0, and it is taken at the first ``tx_ready_i`` from then on. After the last header symbol that word comes
20 symbols later from a Gen 2 port (the replica, SDPSTART and 12 bytes, five words) and 16 later from a Gen 1
port (four words). From port 0 it comes 24 symbols later at Gen 2 (three words of eight) and 20 later at Gen 1x1,
which is two words when the header ends in lanes 0 to 3 of its word and three when it ends in lanes 4 to 7.

The budget assumes words at the link rate R in both directions, no SKP, and words spaced as evenly as the rate
allows, as the PCS models of ``dv/top`` deliver and take them. Then n words arrive within ⌈n/R⌉ cycles, and the
wait for ``tx_ready_i`` is at most ⌈1/R⌉ - 1 cycles: 1 on a Gen 2 port, 3 on a Gen 1 port, 2 on port 0 at Gen
2x1 and 7 at Gen 1x1. A link command or a header arriving on either link during the forwarding is outside it.
Nothing in the path depends on the build, because the window has no bank in it.

.. list-table::
   :header-rows: 1

   * - Ingress to egress
     - First beat on ``dpp_i``
     - Start set offered
     - ``tx_ready_i`` wait
     - Start set taken, bound
     - Measured, small
     - Measured, large
   * - port 0 at Gen 2x1 to a Gen 2 port
     - 12 to 13
     - 32 to 33
     - 0 to 1
     - 34
     - 33
     - 33
   * - a Gen 2 port to port 0 at Gen 2x1
     - 11 to 12
     - 31 to 32
     - 0 to 2
     - 34
     - 31
     - 31
   * - port 0 at Gen 2x1 to a Gen 1 port
     - 12 to 13
     - 32 to 33
     - 0 to 3
     - 36
     - 34
     - 35
   * - a Gen 2 port to port 0 at Gen 1x1
     - 11 to 12
     - 31 to 32
     - 0 to 7
     - 39
     - 31
     - 31
   * - port 0 at Gen 1x1 to a Gen 1 port
     - 18 to 19, or 25 to 26 for a header that ends in lanes 4 to 7
     - 38 to 39, or 45 to 46
     - 0 to 3
     - 42, or 49
     - 39
     - 39
   * - a Gen 1 port to port 0 at Gen 1x1
     - 18 to 19
     - 38 to 39
     - 0 to 7
     - 46
     - 39, and 38 to 43
     - 39, and 38 to 43
   * - port 0 at Gen 2x2 to a Gen 2 port
     - 8 to 9
     - 28 to 29
     - 0 to 1
     - 30
     - 29
     - 29
   * - port 0 at Gen 2x2 to a Gen 1 port
     - 8 to 9
     - 28 to 29
     - 0 to 3
     - 32
     - 32
     - 32
   * - Gen 1 to Gen 2, and a downstream port to port 0 at Gen 2x2
     - not cut through
     - after the whole DPP
     - as above
     - none, a listed miss
     - 962 to 965 (Gen 1 to Gen 2)
     - 962 (Gen 1 to Gen 2)

Cycles count from the last header symbol on ``rx_sym_i``. The measured figures are samples, one per direction
and speed pair from ``make test-top_perf_small`` and ``make test-top_perf_large``, the Gen 2x2 rows from ``make
test-top_x2_perf_forward``, and the range of 30 DPHs per build from ``make test-top_forward_gen1``.

Port 0's eight-symbol word is what separates these pairs. As an egress it is taken at half the word rate of a
downstream port at Gen 2x1 and a quarter at Gen 1x1 (a word every 3.0 and 7.2 cycles), so the start set waits
up to 2 or 7 cycles for ``tx_ready_i`` instead of 1 or 3. As an ingress its deframer passes eight-byte beats, so
the first beat waits for data byte 15. At Gen 2x1 that word comes 8 to 9 cycles after the last header symbol,
against 7 to 8 for data byte 11 from a Gen 2 port, and at Gen 1x1 it comes a whole word later when the header
ends in lanes 4 to 7. The rest of the path, from the first beat to the offer, is 20 cycles in every traced sample
on both kinds of port.

Two pairs exceed the 40 cycles of the Forwarding section. From a Gen 1 port to port 0 at Gen 1x1 the start set
is offered within 39 cycles and taken within 46, the listed miss of ``top_forward_gen1``. From port 0 at Gen 1x1
to a Gen 1 port it is taken within 42 cycles, or 49 when the header ends in lanes 4 to 7. No test has shown the
second pair past 40, because the models start every header in lane 0 and the one sample per build was taken
with no wait for ``tx_ready_i``.

Each SKP symbol between the last header symbol and the byte the first beat waits for delays the start set by
about 0.4 cycles at Gen 2 and 0.9 at Gen 1, and on port 0 at Gen 1x1 it can push that byte into the next word,
7.2 cycles later. The PCS models put single SKP symbols in at random (5,000 per million lanes), except where a
test turns them off. The start set from a Gen 1 port is offered about 28 cycles after the threshold byte (data
byte 7). If the 16-symbol SKP margin of the Rates section is spent between that byte and data byte 11, it is
offered about 42 cycles after it, past the 40 cycles of the Forwarding section. Both are estimates from this
budget, and no test provokes them. Gen 1 to Gen 2 cannot cut through, because the egress would drain the DPP
faster than it arrives, and it waits for its whole DPP.

Window path under load
----------------------

The DPP must reach the framer before the egress needs it while the ingress delivers at the lower bound of the
Rates section, with its 16-symbol SKP margin spent right after the gate, and the egress takes a word in as many
cycles as ``tx_ready_i`` may be set. Times count from the cycle c_g in which the gate beat g = x/4 - 1 is on
``dpp_i``; the start set is taken at its earliest, T_s = c_g + G, because a later start only adds slack.

- Beat j > g is on ``dpp_i`` by c_g + n(4(j - g)), where n(m) is the least n with ⌊4·n·R_i⌋ - 16 ≥ m. The
  final beat, with ``last``, follows the same rule, because D counts through the CRC-32 and DPPEND.
- The framer can take beat j at c_j + P_w.
- The framer generates data word j, and tests for an underrun, in the (k_e + 1 + j)-th cycle with
  ``tx_ready_i`` counted from T_s, which with at most ⌈n·R_e⌉ such cycles in any n is no earlier than
  T_s + ⌊(k_e + j)/R_e⌋. The deadline is this cycle, in which the framer takes the beat from its skid buffer.
  The word itself leaves through the item and output registers two cycles with ``tx_ready_i`` later, as the
  start set did, so those registers are not part of the slack.

The slack of beat j is T_s + ⌊(k_e + j)/R_e⌋ - c_j - P_w. Its least value over every beat of a 1,024-byte DPP:

.. list-table::
   :header-rows: 1

   * - Ingress to egress
     - x = 4
     - x = 8 (chosen)
     - x = 12
   * - Gen 2 to Gen 2
     - 2 (beat 1)
     - 3 (beat 36)
     - 5
   * - Gen 2 to Gen 1
     - 12
     - 15
     - 16
   * - Gen 1 to Gen 1
     - 1 (beat 2)
     - 4 (beat 4)
     - 8

The slack does not depend on the build and is the same for any length. x = 8 leaves at least 3 cycles on every
pair. A beat without ``last`` is sent only when it cannot be the DPP's final beat: the writer has taken in a
later byte, the DPP's length from the request shows more to come, or the request carries no length. The
framer checks a beat against the Length replica only on a DPH that has one, and then the request carries that
length (``lnh_sched`` gives length 0 for a DPH without a replica while its slot is open, which only a Gen 1
egress can be), so no beat waits for the next one on any pair. The ending reaches the framer on the same path:
the window carries the stream's end and its ``bad`` flag (CRC-32, EDB, a DPP cut off by the ingress going
down, an overrun), the reader puts them on its last beat, and the framer ends the DPP with DPPABORT.

Fallback to the pool
--------------------

A reader copies the window's line into its own buffer in every cycle in which the window shows the line the
reader takes next, so it never misses a line while it has room: the writer shows each line full for at least
one cycle before it opens the next. A line goes to the pool only in these cases, each made safe as follows.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Why the line arrives in time
   * - late start: the writer had completed the line when the read started (the egress was sending another
       packet, or a resend)
     - The first beat waits until every pool line ahead of the first window line is in the reader's buffer,
       or, with no window line, until the first two lines are. The start is then at least the pool path
       later than the data was in the writer, and every later line is buffered, from the window or one of the
       cases below. A reader that is L lines or more behind is a store-and-forward reader of an open slot.
   * - full buffer: the writer opened the next line while the reader held L lines, because the egress is
       slower (Gen 2 to Gen 1), ``tx_ready_i`` stopped, or the PCS delivered faster than R
     - The line is asked for when a buffer frees, with L-1 full lines still buffered. The egress needs the
       line no earlier than ⌊8(L-1)/R_e⌋ cycles later, 23 (small) and 35 (large) at Gen 2 and 57 and 86 at
       Gen 1. The request reaches the bank 2 cycles after the buffer frees (the owned count, then the pending
       request register), so the line arrives within 2 + W + P_p = 22 (small) and 30 (large), which leaves 1
       cycle at Gen 2 in the small build. Port 0's reader holds 4 lines (small) or 6 (large) and waits at most
       7 or 15 cycles, so at Gen 2x2 (a line in 5.9 cycles) the line arrives within 16 or 24 cycles against 17
       or 29. A line already written is a read, one
       still in the writer's line queue is handed to the reader at its write, both within W.
   * - behind: the reader had room but was still waiting for the grant of its previous pool line
     - Only in the two cases above, after which each pool line is placed in the cycle after the previous grant
       and granted within K cycles of it (``doc/units/buf.rst``, Reader and writer timing), faster than the
       egress takes a line (K is 7 or 6 against 12 cycles at Gen 2, and 4 against 5.9 at port 0 in Gen 2x2).

Waiting for the DPP
-------------------

The Rates section bounds the ingress only from SDPSTART on. A DPH is picked only once its first beat is in, so
its wait for the threshold in the framer is bounded by the Rates section, and with the hub idle the threshold is
in before the header reaches the framer. An ingress that pauses between a DPH and its SDPSTART holds only the
headers queued behind that DPH in its own class and source queue, and the egress goes on with every other
source. While a DPH waits in the framer, the egress sends link commands, and every later header of that egress
waits behind it. An LRTY withdraws the waiting DPH, which has not begun, and the DPH goes out again after it. An
ingress link that leaves U0 before SDPSTART ends the DPP when it enters U0 again or goes down: the deframer
closes a DPP it owes to an accepted DPH as an empty bad stream at that point, the closed slot makes the DPH
ready, and the framer sends it with a DPPABORT.

A DPH picked at its bind, before its first beat, made ``make test-top_goodput`` fall to a ratio of 0.791,
because an LBAD on a loaded egress more often found a DPH waiting in the framer and its LRTY then followed that
DPH's whole DPP. That figure was measured before the framer withdrew a header that has not begun when it takes
an LRTY. With the pick after the first beat from every port the ratio is 0.873 on the present RTL.

A reader that leaves the window for the pool takes up the window again when the next line it needs is the
writer's open line. No read holds a line from both sources, and a read stopped by ``rd_abort_i`` or port down
drops its window line with its buffers. The pool keeps every line, so a resend, a second read and a read
after the close are ordinary pool reads.

Gen 1 to Gen 2 stays a listed miss, because the egress would overtake an ingress at less than half its rate.

Acknowledgment latency
======================

An LGOOD_n or LBAD leaves on the link its header came in on. With the link idle its path from the cycle T in
which the header's last symbol is on ``rx_sym_i`` is fixed:

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Step
     - Cycle
   * - header record from the deframer (``LNH_RX_RECORD_LAG``)
     - T + 3
   * - ``lnh_rx_ack`` input stage, then the checks, which push the command into the acknowledgment queue
     - T + 4, T + 5
   * - command offered to the framer, taken into its holding register
     - T + 6
   * - framer generator takes the command between packets
     - T + 7
   * - item register, output register, first symbol offered on ``tx_sym_o``
     - T + 9

The command is taken at the first ``tx_ready_i`` from T + 9 on. The only long wait is a packet on the same link,
because link commands never go inside one. A packet in progress at T can take up to the length of a 1,024-byte
DP, which is review case R9 and a listed miss. A packet that the framer starts from T - 1 to T + 6 is offered only
after T, so it is not in progress at T, yet it would leave ahead of the command and cause the same wait. The
framer therefore holds every new start while ``rx_busy_i`` is set (``doc/units/link_framing.rst``, Transmit
framer), which covers the header from the cycle after its first SHP or DPHP symbol on ``rx_sym_i`` to T + 6. A
start taken in the cycle the hold begins is offered at the earliest two cycles later, and on Gen 2 the first
start symbol is at least four cycles ahead of T, so every start that the hold does not stop is already offered,
and so in progress, before T. A header that finds the link idle at T therefore gets its command at T + 9 plus
the ``tx_ready_i`` wait, a link command the generator had already taken and the acknowledgments of earlier headers
still queued, each of two words. The acknowledgment channel has the first priority among link commands.

With a packet in progress the command waits in the framer's holding register from T + 6 and, because its channel
comes first, is generated right after the packet's last item, so its first symbol leaves in the word that
carries the packet's last symbol or in the next one. The bound below lets the longest packet start as late as
T + 6, the last cycle before the command reaches the generator, behind at most one item and the symbols left
over from the word before (2W - 1 symbols with W symbols a word). It therefore covers a packet in progress at T
and both cases the specification leaves out. The command's first symbol then has at most 2W - 1 + N symbols
ahead of it, where N is the packet's length, and is taken by T + 7 + ⌈n/R⌉ - 1 with n = ⌊(2W - 1 + N)/W⌋ + 1.
The longest packet is a DPH with 1,024 bytes of DPP: 20 symbols of header, 4 of replica on Gen 2, SDPSTART,
the bytes, the CRC-32 and DPPEND, 1,060 symbols on Gen 2 and 1,056 on Gen 1. The bound assumes ``tx_ready_i`` at
the link rate with evenly spaced words, so that n words are taken within ⌈n/R⌉ cycles, and partners that send
at the link rate. A header then takes longer to arrive than an acknowledgment ahead of it takes to leave, so a
header that finds an earlier acknowledgment still waiting is acknowledged sooner after its own last symbol than
that one was. The path to T + 9 of the idle case lies inside the packet's time and adds nothing.

.. list-table::
   :header-rows: 1

   * - Link
     - Longest packet
     - Packet time at R
     - Bound, first symbol
     - Bound, whole command
   * - Gen 2 port
     - 1,060 symbols, 265 words
     - 394.2 cycles
     - 404 cycles
     - 407 cycles
   * - Gen 1 port
     - 1,056 symbols, 264 words
     - 950.4 cycles
     - 964 cycles
     - 971 cycles
   * - port 0 at Gen 2x1
     - 1,060 symbols, 132.5 words
     - 394.2 cycles
     - 408 cycles
     - 411 cycles
   * - port 0 at Gen 2x2
     - 1,060 symbols, 132.5 words
     - 197.1 cycles
     - 207 cycles
     - 209 cycles
   * - port 0 at Gen 1x1
     - 1,056 symbols, 132 words
     - 950.4 cycles
     - 971 cycles
     - 978 cycles

The first-symbol column is the latency as ``doc/interface.rst`` counts it and the figure of the listed miss.
The last column counts to the last symbol of the command, as the tests do. LBAD takes the same path as LGOOD_n
and has the same bound. Every bound is within the deadlines of 675 cycles at Gen 2 and 1,350 at Gen 1. The
latency with no packet in progress has no bound derived here. Its samples are 11 to 14 cycles (README, Results).

The hold costs a packet start at most 48 cycles, and only while the partner sends headers. Forwarding latency
with the hub idle is unchanged, because no header arrives on the egress link then. On earlier RTL bulk IN paid
for it, and ``make test-top_perf`` measured 1.109 GB/s on both builds against 1.132 GB/s without the hold, most
likely because the host's acknowledgment TPs reached the upstream port near the ends of its DPs. That was not
traced. On the present RTL it measures 1.132 GB/s on both builds with the hold.

.. include:: units/link_framing.rst
.. include:: units/rx_ack.rst
.. include:: units/tx_replay.rst
.. include:: units/lpm.rst
.. include:: units/lmp.rst

Router and scheduler
====================

.. include:: units/router_sched.rst
.. include:: units/itp.rst
.. include:: units/buf.rst
.. include:: units/hubctl.rst
