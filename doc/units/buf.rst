Packet buffer
=============

``lnh_buf`` holds every DPP that enters the hub and every routed header. It contains the pool of DPP data, the
header store, one writer per ingress endpoint, one reader per egress endpoint and the slot state that decides when
a slot returns to its port as a credit. Endpoints 0 to NP-1 are the ports (NP = num_ds + 1) and endpoint NP is the
controller. The only parameter is ``CFG`` (``lnh_cfg_t``), and the small build is the default.

Beats (``lnh_dpp_beat_t``, ``lnh_rd_beat_t``) hold up to eight bytes. Endpoint 0 (port 0) writes and reads up to
eight bytes a beat, and every other endpoint up to four, in bytes 0 to 3 with a count of at most 4.

Ports
-----

Every array port is indexed by endpoint unless the table says otherwise. NE = NP + 1 endpoints, NS slots and
NR = 2·NP + 2 release sources.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, active-low asynchronous reset
   * - ``cut_lines_i``
     - in
     - logic [2:0]
     - lines (32 bytes each) a writer must have taken in before its slot reports cut_ready
   * - ``bind_i[NE]``, ``bind_valid_i[NE]``
     - in
     - ``lnh_bind_t``
     - slot binding from ``lnh_rx_ack`` (or the controller)
   * - ``dpp_i[NE]``, ``dpp_valid_i[NE]``
     - in
     - ``lnh_dpp_beat_t``
     - DPP beats from the deframer, no backpressure
   * - ``slot_free_o[NS]``
     - out
     - logic
     - one-cycle pulse, the slot is free again
   * - ``slot_stat_o[NS]``
     - out
     - ``lnh_slot_stat_t``
     - closed, bad, cut_ready, begun and byte count per slot
   * - ``hs_wr_i``, ``hs_wr_valid_i``
     - in
     - ``lnh_hs_wr_t``
     - header store write from the router, at most one per cycle
   * - ``hs_req_i[NE]``, ``hs_req_valid_i[NE]``, ``hs_req_ready_o[NE]``
     - in, in, out
     - logic [5:0]
     - header store read by descriptor, from the schedulers and the controller
   * - ``hs_rsp_o[NE]``, ``hs_rsp_valid_o[NE]``
     - out
     - ``lnh_hs_rsp_t``
     - header store response, LNH_HS_LATENCY cycles after the request handshake
   * - ``rd_req_i[NE]``, ``rd_req_valid_i[NE]``, ``rd_req_ready_o[NE]``
     - in, in, out
     - ``lnh_rd_req_t``
     - start of a pool read, from the framer
   * - ``rd_o[NE]``, ``rd_valid_o[NE]``, ``rd_ready_i[NE]``
     - out, out, in
     - ``lnh_rd_beat_t``
     - DPP bytes to the framer
   * - ``rd_abort_i[NE]``
     - in
     - logic
     - pulse, end the current read and the read taken behind it
   * - ``rel_desc_i[NR]``, ``rel_valid_i[NR]``
     - in
     - logic [5:0]
     - descriptor releases, one per source per cycle
   * - ``port_down_i[NP]``
     - in
     - logic
     - level, the link of the port is down, acted on from the next cycle
   * - ``ecc_corr_o[NE]``, ``ecc_uncorr_o[NE]``
     - out
     - logic
     - one-cycle event pulses for the register block

The release sources are numbered as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Index
     - Source
   * - 0 to NP-1
     - ``lnh_tx_replay`` of port p
   * - NP to 2·NP-1
     - ``lnh_sched`` of port p
   * - 2·NP
     - ``lnh_router``
   * - 2·NP+1
     - the controller

Organization
------------

Slot s owns pool lines 32·s to 32·s+31, which is room for one 1,024-byte DPP, and descriptors 2·s and 2·s+1.
The slot layout comes from the package functions ``lnh_slot_base``, ``lnh_port_slots``, ``lnh_ctl_slot`` and
``lnh_slot_owner``. Port 0 owns slots 0 to ``up_type2`` (slot 0 for Type 1), port p > 0 owns the three slots from
``lnh_slot_base(CFG, p)`` and the controller owns the last slot, so every slot is bound and written by exactly one
ingress. A pool line holds 32 bytes as four (72,64) SECDED words (288 bits). Lines are kept in one-port banks of
256 lines. Line L of slot s is at address (32·s + L) / banks of bank (f + L) mod banks, where f is the bank
that the slot's writer chose for line 0 when the stream started (see Writers). The 32 lines of a slot therefore
fill the same addresses in every bank whatever f is, and consecutive lines lie in consecutive banks.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build
     - small
     - large
   * - ports (NP), endpoints (NE)
     - 5, 6
     - 8, 9
   * - slots (port 0, each other port, controller), descriptors
     - 16 (3, 3, 1), 32
     - 27 (5, 3, 1), 54
   * - banks, pool data used
     - 2, 16 KiB of 16 KiB
     - 4, 27 KiB of 32 KiB
   * - bank requesters, wait bound of port 0 and of the others
     - 12, 7 and 13 cycles
     - 18, 15 and 21 cycles
   * - line queue of port 0 and of the others
     - 6 and 5 lines
     - 8 and 6 lines
   * - reader lines of port 0 and of the others
     - 4 and 3
     - 6 and 4

The header store has one entry per slot in a 1R1W array. The 119-bit ``lnh_hentry_t`` is padded to 128 bits and
kept as two SECDED words.

Writers
-------

Each ingress has a staging FIFO of eight beats, a queue of four pending binds and a queue of assembled lines (see
the table above). Binds and beats pass through one input register before their queues,
because the queues only report room from the first clock edge after reset and a bind may arrive in the first cycle
after reset. A bind with ``has_dpp`` set enters the bind queue, and the first beat of the next stream takes the
bind at the head. The pairing is one-to-one in order, and the tags of beat and bind are compared by an assertion.
The assembler packs beats of four bytes (eight at endpoint 0) into a 32-byte line and queues the line when it is
full or when the stream ends. Every write is a whole line, so no write mask is needed. A stream whose bind was rejected is read from the
staging FIFO and dropped. It queues no line, so it never waits for room in the line queue.

A writer sends its lines to the banks in turn, across streams as within a stream. Each line written takes the
bank after the previous one, so line 0 of a stream takes the bank after the last line of the writer's previous
stream. The writer reports that bank for the slot when the stream starts, and ``lnh_buf`` keeps it per slot
(``slot_bank_q``) for the readers. A stream that is rejected or ends without data moves nothing.

The writer reports the bytes it has taken into the open stream in every cycle, and the slot state shows them as the
slot's length. A line is counted in the slot state as it is written to its bank. The final line of a stream closes
the slot with its exact byte count and the stream's bad flag. A stream that ends on a line boundary queues an empty
closing entry that needs no bank. Bytes past 1,024 are dropped and the slot closes bad, so a runaway stream never
reaches the next slot.

Window
------

Each writer shows its open line to the readers as its window: the slot, the line index, the bytes the stream
has taken in, the line's 32 bytes as the assembler holds them, and, once the last beat is in, the end of the
stream with its ``bad`` flag (CRC-32, EDB, an overrun, a stream cut off by port down). The window is the
assembler's own registers, so it changes with every beat and shows each full line for at least one cycle
before the next line opens. A beat taken at 1,024 bytes leaves the window on line 31. A rejected stream clears
the window's valid flag.

``lnh_buf`` gives each reader the window of the writer that owns the reader's slot, through a select
registered from the reader's slot and a window register, so every reader compares one window with its own
slot and no logic spans all writers. A reader trusts the window once the slot state shows the stream begun,
because before that it can still show an earlier stream of the same slot. ``begun`` comes from the same writer
registers as the window, one cycle ahead of the length. A stream that ends in its first beat
is never shown open and is read from the pool after the close.

``lnh_buf`` registers ``port_down_i`` once and gives the copy to the writers, the readers and the slot state, so
the pool acts on a port down, and on its end, one cycle after the port. While the copy is set, binds and beats at
the inputs are dropped. Beats and binds that were already queued are not flushed. They are written out in order,
and a stream whose last beat arrived before port down therefore closes with its full length and its own bad flag.
Once the queued beats are used up, the stream that was cut off (if any) closes bad with the bytes it has, and every
bind still queued without a stream closes its slot bad with length 0. A queued stream that has no queued bind is
dropped. Beats and binds that arrive after port down wait behind this drain.

Readers
-------

A read starts with the ``rd_req_i`` handshake and streams the slot from byte 0. The reader holds the lines given
in the table above (4 at port 0 and 3 at the others in the small build, 6 and 4 in the large), each taken from
one source. While the slot is open and the window shows the line the reader takes next, the reader binds a buffer to the window and copies the window into it in every
cycle until the line is full or the stream ends. A line that the writer has completed before the reader could
take it, because the read started late or every buffer was in use, is read from the pool: from its bank when it
is stored, or by an ahead request, which takes no part in arbitration and to which the bank hands the line in
the cycle the writer's write is granted. Every line of a closed slot comes from the pool. A reader that left the
window takes it up again when the next line it needs is the writer's open line. The line that an empty last beat
opens at a line boundary holds no byte of the stream and is never taken. One pool request waits for a grant at a
time, and the lines return in grant order.

An idle reader also starts on its own when its endpoint reads a primary descriptor of a live slot from the header
store, which is the scheduler picking its next header. The lines are fetched while the header travels through
``lnh_tx_replay`` to the framer, and nothing leaves the reader until the framer asks for that slot, which then
continues the read. A request for another slot, a slot that is closed with no data or no longer live, or 127
cycles without a request give the early start up, and the lines already granted are dropped as after a stop.
The ECC events of lines fetched by an early start are given when the framer asks for the slot, one per cycle,
and not at all when the early start is given up.

A reader is idle from the cycle after the final beat of its read enters its two-beat output queue, or after a
stop, once every line granted to it has returned. The final beats can still be waiting at ``rd_o`` for
``rd_ready_i`` while the reader takes an early start or the next request.

A reader also takes the next request while its read still sends, once the end of that read is known, every line
of it is in the line buffers and none is granted or bound to the window. The read in progress keeps only its
buffered lines, its length and its bad flag, and the new read fetches its lines into the buffers as they free, in
the same ring. Its first beat enters the output queue in the cycle after the previous read's last beat when its
lines are in. ``slot_o`` and the reader's hold on the slot move to the new slot at the handshake, so the previous
slot can be freed while up to a full line buffer and two beats of it are still to leave the reader. A stop ends
both reads. Port 0's framer asks for its next read this way (``doc/units/link_framing.rst``), and the framers of
the other ports ask only once the last beat is in.

The reader of endpoint 0 also takes an early start behind a read still sending, under the same conditions as the
next request, when the picked slot is closed with data, no ECC event of an earlier early start is still owed, and
every primary descriptor read at the endpoint since the last request the reader took has started a read. The last
rule keeps the early start to the slot that the framer asks for next, because the scheduler picks in the order
in which the headers leave. The lines are fetched as the previous read frees its buffers, and the request for the
slot confirms the early start as for an idle reader. An early start given up behind a read still sending lets
that read finish. No further line is fetched, lines that return are dropped and the slot is no longer held, and
the reader stops as after a stop once the last beat ahead has left, so a request for another slot waits until then.
The other readers take an early start only when idle.

The first beat is the start rule of a cut-through DPH, because the framer sends the start set only with it. It
leaves once the writer has taken in the start threshold of 8 bytes (``LNH_CUT_GATE_BYTES``) or the stream has
ended, and the lines ahead of it cannot fall behind: every pool line before the first window line is buffered,
or, when the read took no line from the window, the first two lines are, as a read of a stored slot always did.
Beats carry four bytes, eight at endpoint 0. The beat with the final byte has ``last`` set once the end is known, from the window or
from the closed slot, and its count holds the remaining bytes. ``bad`` is set on it when the stream ended bad or
an uncorrectable error was read in a codeword of the stream (see ECC events). A beat without ``last`` never
completes the DPP, because the framer checks it against the Length replica. It leaves only when the writer has
taken in a later byte, when the length in ``rd_req_i`` shows more bytes to come, or when that length is 0. ``lnh_sched`` gives the replica's length for a
DPH that has one and 0 for one without a replica whose slot is open, which goes to a Gen 1 egress. When the
reader has sent every byte and the stream then ends on a beat boundary, the final beat carries no data
(count 0).

``rd_abort_i``, or ``port_down_i`` from the cycle after it is set, ends the read, and the next read if one was
taken behind it, and empties the two-beat output queue. Lines already granted a bank still return and are dropped,
and ``rd_req_ready_o`` stays low until they have.

Bank arbitration
----------------

Every bank grants one access per cycle among the NE writers and the NE readers (``lnh_buf_arb``). The cycles
from reset are split into wide cycles (one in four, t mod 4 = 0) and narrow cycles. In the n-th wide cycle the
writer of port 0 owns bank n mod banks and the reader of port 0 owns bank (n + banks/2) mod banks, so in the
small build port 0 owns both banks in every wide cycle. The other 2·NE-2 requesters (M) own the narrow cycles.
With v counting the narrow cycles, requester j of them owns bank b when (v - b·K) mod M = j, where
K = ⌈M / banks⌉ (5 in the small build, 4 in the large). In an owned cycle the owner is granted if it asks.
Otherwise the bank goes to the requesters in round-robin order, so a cycle that its owner leaves is never lost.

A requester holds its request until it is granted. Port 0's writer and reader own each bank once in every
4·banks cycles and wait at most 4·banks-1 cycles (7 small, 15 large). The others own each bank once in every M
narrow cycles, which span at most M + ⌈M/3⌉ cycles, and wait at most M + ⌈M/3⌉ - 1 cycles (13 small, 21 large),
whatever the other requesters do. Both bounds are proved in ``make formal`` and checked by an assertion in every
simulation.

A requester's owned cycles on consecutive banks are 4 cycles apart for port 0 and at most K + ⌈K/3⌉ cycles apart
for the others (7 small, 6 large). Because a writer writes its lines in bank order, and a reader asks for the
lines of a slot in bank order, a requester that is behind is served at that pace: port 0 a line every four cycles,
which is eight bytes a cycle, and the others a line in at most seven, against one in eight at four bytes a cycle.

The line queue needs slack on top of that pace, because a short DPP queues a whole line for a few bytes and a
stream may end with a short line right after a full one. At port 0 the slack comes only from the framing of the
link, since the writer is served at exactly the rate at which it takes in the data of a DPP. A rule on the gap
between two DPPs at ``dpp_i`` is not enough. The receive path can shorten a single gap (the tail beat of
``lnh_rx_dpp_strip`` follows DPPEND by a cycle), and at port 0 such shortened gaps would add up over a run of short
DPPs. The writer therefore relies on a budget that follows the link itself.

.. list-table:: Link budget of a port's writer
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Budget in symbols
   * - every cycle
     - gains one word (8 symbols at port 0, 4 elsewhere), up to its cap
   * - any beat
     - loses the beat's byte count
   * - first beat of a stream with data
     - loses a further 32 (CRC-32, DPPEND, a DPH and DPPSTART)
   * - the empty beat of a stream without data
     - loses 20 (its DPH)
   * - cap, and value after reset
     - 32 + (RX_SLIP + 1) words

RX_SLIP (``LNH_WRITER_RX_SLIP`` of ``lnh_buf_pkg``, 2 cycles) is how much earlier than its link time the receive
path may deliver a beat relative to the beats before it. The cost and the update are the package functions
``lnh_writer_beat_cost`` and ``lnh_writer_budget_next``. The assertion ``a_link_budget`` of ``lnh_port`` checks
in every simulation that no beat the port delivers to its writer costs more than the budget holds. The writers
of the controller endpoint and the beats of the pool testbench are not held to the budget. Because every DPP
costs the link at least one symbol more than its lines take to drain at port 0, the queue cannot grow from one
DPP to the next within the budget. The line queue depths of the table above are those that the line queue jobs
of ``make formal`` check against this budget for the writers of port 0 and of a downstream port in both builds
(``doc/formal.rst``, Pool writer line queue). They assume nothing about how soon the partner sends a DPH after a
credit, and the same jobs check that the staging FIFO holds at most one beat. The assertion ``a_line_queue_room``
checks the queue in every simulation.

A reader's buffer covers one bank wait and eight cycles of return pipeline against its egress at the link rate,
a line in about twelve cycles at Gen 2 and in about six at port 0 in Gen 2x2, which gives 1 + ⌈(W+8)/11⌉ lines,
and 1 + ⌈(W+8)/5⌉ for port 0. A line the reader had no room for is asked for when a buffer frees, with the
other buffers full, so the same sizing covers the fallback to the pool (``doc/architecture.rst``, Cut-through
forwarding).

Reader and writer timing
------------------------

The reader follows the writer through a registered copy of the slot state. Because a slot only grows while it is
held, the reader can never pass the writer. A line read from a bank is captured and corrected before it reaches
the reader. A slot pulses ``slot_free_o`` a short fixed delay after its last release or its writer's close,
whichever comes later.

The reader's copy shows a line three cycles after its write is granted (the writer's commit register, the slot
state and the copy), so a request that the reader places as ahead can name a line whose write was granted one or
two cycles before. Each bank therefore keeps the addresses of its writes of the two previous cycles, and an ahead
request that matches one of them is arbitrated as a read from the cycle it is placed. This gives an exact rule
for every request of a reader:

- A request placed in or before the cycle in which the write of its line is granted takes the line from that
  write and waits for no bank grant of its own.
- A request placed after that cycle is a read, and it is granted within the reader's wait bound.

When several readers wait for the same line, the lowest endpoint takes it from the write and the others are reads
from the next cycle, so the first case and the timing below hold for that reader only. The hub never has two
readers on one slot at once, because a deferred copy carries no DPP.

A request comes after the write of its line only when the reader is behind the writer, and the cut-through start
threshold covers each such case. At the start of a read the first beat waits for the lines it needs (see
Readers), which only moves the DPH start. When the line buffer was full, the request is placed as a line leaves,
and the lines still buffered cover a bank wait and the return pipeline, as the buffer is sized. After a read of
the previous line, the request is placed in the cycle after that read's grant, and it is granted no later than
the reader's owned cycle of the next bank, one owned step after its owned cycle of the previous one. Consecutive
reads therefore take at most 4 cycles per line at port 0, against about six at Gen 2x2, and at most 7 at the
other readers, against about twelve at a Gen 2 egress.

A beat the writer takes in reaches the reader through the window in a fixed path: the writer's input register,
staging FIFO and assembler, the window register and the reader's buffer, so it is at ``rd_valid_o`` 6 cycles
after it is on ``dpp_i`` when the reader has sent every earlier byte and its output is empty.

The table gives the resulting timing at the ports in cycles of ``clk_i``, with W the reader's wait bound and K
its owned step from Bank arbitration (port 0: 7 and 4 small, 15 and 4 large; the others: 13 and 7 small, 21 and
6 large). A handshake, a beat at ``dpp_i`` and the first ``rd_valid_o`` are counted at the clock edge that
samples them. ``rd_ready_i`` is high and the reader has sent every earlier beat of the slot.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - ``rd_valid_o`` with the beat
   * - first beat after the ``rd_req_i`` handshake of an idle reader at edge s, slot closed with two lines or
       more, no other bank request
     - s + 10
   * - first beat after the ``rd_req_i`` handshake at edge r that confirms an early start begun at edge h, slot
       closed at h, r ≥ h + 7 + W + K
     - exactly r + 2
   * - the writer's beat on ``dpp_i`` at edge c that completes the reader's next beat (at endpoint 0 reading a
       four-byte writer, the second of two), the reader following the window with every earlier byte sent and
       its output empty
     - at most c + 6
   * - first beat of a read that started before the start threshold, the threshold's beat on ``dpp_i`` at edge
       c, stream not ended in its first beat
     - at most c + 6, and after c
   * - first beat of a read started at edge s (``rd_req_i`` handshake or early start), last beats of lines 0
       and 1 at edges c0 and c1
     - at most max(c0, s) + 9 + W, or max(c1, s + K) + 9 + W when the reader's copy of the slot state shows
       line 1 stored before the first beat leaves, and not before r + 2 for an early start
   * - first beat of a read taken at edge s while the previous read still sends, that read's last beat at
       ``rd_valid_o`` at edge L
     - after L, and within the row above with s replaced by max(s, L)
   * - first beat of a read whose early start at edge h was taken behind a read still sending and confirmed at
       edge r, that read's last beat at ``rd_valid_o`` at edge L
     - after L and not before r + 2, and within the row for a read started at edge s with s replaced by
       max(h, L), or r + 2 when that is later

When the copy shows line 1 stored, the first beat waits for it. Line 1 is then either taken from its write or read
from the next bank, no later than K cycles after the owned cycle in which line 0 was read. Both cases of the row
for a read started at edge s lie within max(c1, s + K) + 9 + W, since c1 ≥ c0, and the unit testbench checks that
bound on the first beat of every read whose egress takes every beat (``doc/units/buf_unit_tests.rst``). A read
taken behind another has every line buffer free once the previous read's last beat has entered the output queue, so
from L on it is no later than a read started at L, and an early start taken behind it likewise from max(h, L). The
other rows are stated for a reader that was idle at the request.

Header store
------------

``hs_req_ready_o`` is a register. Each cycle one requester that holds its request and is not being served gets
ready for the next cycle, in round-robin order. The response therefore leaves exactly LNH_HS_LATENCY cycles after
the handshake, and no input reaches a ready combinationally. A requester must hold valid and the descriptor
until ready. A read in the cycle of a write to the same slot returns the old entry. An uncorrectable error sets
``bad`` in the response and raises ``ecc_uncorr_o`` of the requester.

The entry RAM is the ``lnh_ram_1r1w`` instance ``u_hstore.u_ram`` inside ``lnh_buf``, and each pool bank is
``g_bank[b].u_bank.u_ram`` (``lnh_ram_1p``). Both hold plain (72,64) codewords side by side. Codeword w occupies
RAM bits 72·w to 72·w+71, with data bits 64·w to 64·w+63 of the line or padded entry in its low 64 bits and the
eight check bits above them.

Slot state and release
----------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Effect
   * - bind with accept, ``has_dpp`` set
     - slot held, writer open, live[2s] set, closed, bad, length and line count cleared
   * - bind with accept, ``has_dpp`` clear
     - slot held and closed with length 0, live[2s] set
   * - bind without accept
     - no slot state changes
   * - header store write of slot s
     - live[2s] set, and live[2s+1] with ``copy``
   * - release of descriptor d
     - live[d] cleared
   * - last line or closing entry written
     - closed, writer closed, length final, bad from the stream
   * - bind with accept and ``has_dpp`` set while the registered copy of ``port_down_i[p]`` is set
     - slot held, closed and bad with length 0, live[2s] set
   * - uncorrectable codeword of the stream read by a reader on the slot
     - bad

A held slot is freed when live[2s] and live[2s+1] are clear, its writer is closed and no reader is on it (a read
starting in that cycle counts). A release that arrives while the writer is still open therefore only clears the
live bit, and the slot is freed once the writer closes. cut_ready is set when the writer has taken in
32·``cut_lines_i`` bytes or the slot is closed. While the writer is open the length counts the bytes it has taken
in, in whole beats, which can be ahead of the lines stored. begun is set while the writer's open stream belongs
to the slot and whenever the length is not zero, so it rises in the cycle after the writer takes the first beat,
one cycle ahead of the length. It is the only field of the status that is not registered in the slot state.
The table and the rules above are proved in ``make formal`` at one port and at the small build (``doc/formal.rst``,
Pool slot state).

``port_down_i`` is a level. The writer closes every open slot of the port through its own queues as described
under Writers, so a slot is never closed ahead of its writer. A beat that arrives after port down without
``first`` is dropped until the next stream starts. The reader of that port is stopped and accepts no request.

Because the pool acts on port down a cycle late, a bind or beat in the first cycle of port down is still taken and
then closed by the drain like any other queued record, and a read request the port withdraws in that cycle is
not seen. A port must send no bind and no beat in the first cycle after its port down ends, which the pool
still counts as port down (``a_quiet_at_up`` in ``lnh_buf``). A slot of the port is freed, and its reader gives up
its requests, one cycle later than the port's own view of the link.

ECC events
----------

A reader checks only the codewords of a pool line that hold bytes of the stream. Codeword w of line L holds bytes
32·L + 8·w to 32·L + 8·w + 7, and it is checked when 32·L + 8·w is less than the slot's length. Only the last
line of a stream can have codewords past its end. Their bytes are the zeros that the writer starts every line
with and are never sent, so an error there, single or double, gives no pulse and does not set ``bad`` on the last
beat or in the slot state. The bank returns the error flags of every codeword with the line, and the reader
records for each line buffer, as it takes the line, which codewords are checked. A line taken before the end of
the stream is known is always full, so every codeword of it is checked.

A pool line with a corrected error in a checked codeword gives one ``ecc_corr_o`` pulse at the egress that read
it, and a line with an uncorrectable error in a checked codeword gives one ``ecc_uncorr_o`` pulse, sets ``bad``
on the last beat and marks the slot bad. A line handed to an ahead request at its write carries the
code word that was written, and a line taken from the window never passes the RAM, so an error that reaches the
RAM later is found only by a later read of that line. The window, like the header path, is built from flops
without check bits.
Header store errors go to the requester. A pool event and a header store event at the same endpoint in the same
cycle give a single pulse.

Assertions
----------

Each module ends with its assertions: FIFO bounds in the common FIFOs, staging and bind queue overflow, every bind
and beat queued (also in the first cycle after reset), tag pairing, port down cutting only a stream that was still
open at the input, every writer commit finding its slot open, four-byte middle beats, bind slot ownership, bank
wait bound, one-hot grants, owner first, no ECC event of an early start before it is confirmed
(``lnh_buf_reader_ecc``), one forward per write, the writer's assembler never held by its line
queue, reader never ahead of the writer except by an ahead request, no ahead request waiting for a line whose write
was granted in an earlier cycle and no bank read of a line not yet written (``a_ahead_unwritten`` and
``a_read_written`` in ``lnh_buf``, against a record of the lines written since each bind), reader bounds and output
stability, header store latency and one-hot ready, no slot freed twice, none freed while live, open or read, and
releases only of live descriptors. The readers' assertions cover the window: a pool line landing only in an empty pool buffer and a
window line only in its own, the window never leaving a bound line before it is full, each beat taken from the
buffer of the line at the read position, no beat past the end and never a beat without ``last`` that completes
the DPP, the end taken from the window equal to the closed slot's, a pool read only of a line the slot state
counts as written (``a_behind_writer``, ``a_ahead_in_order``), no byte sent from a codeword that was not checked
(``a_sent_checked``), the checked codewords of a pool line being exactly those that hold bytes of the stream
(``a_pool_held_exact``, ``a_held_first``), and (``a_window_as_pool`` in ``lnh_buf``) a full window line of the
current read equal to the line its writer stores. For a read taken behind another they check that the request is
taken only with the previous read's end known and its lines all buffered (``a_follow_whole``), by an early start
only for a slot closed with data with no pick gone by and no ECC event owed (``a_follow_hint``), that an early
start given up behind a read fetches and keeps nothing (``a_dropped_behind``), that each beat comes from a buffer
of the read it belongs to (``a_out_own_read``, ``a_tail_lines_own``) and that the count of held buffers matches the
ring (``a_owned_held``). They also check that no buffer of a read holds a line at or past the end of its stream
(``a_lines_in_stream``). That ``last``
comes only after the end, that a bad end reaches
the last beat and that every byte is sent exactly once are checked by the unit testbench's model, which compares
every beat, its ``last`` and its ``bad`` with the stream it wrote, and not by an assertion, because inside the
reader they are the same expressions that drive the outputs. Cover points in the reader mark the window path (``c_window_line``, ``c_window_first``,
``c_window_end``, ``c_window_end_bad``, ``c_window_rejoin``), each kind of fallback (``c_fallback_late_start``,
``c_fallback_full``, ``c_fallback_slow_egress``, ``c_fallback_stall``, ``c_fallback_behind``), the start
threshold holding a first beat (``c_gate_hold``), a beat held because it could be the last
(``c_hold_not_last``), an empty last beat after a window end (``c_end_empty``), a stop while a line follows
the window (``c_stop_on_window``), a read taken behind another (``c_follow``, ``c_follow_same_cycle``), its first
beat right after the previous read's last (``c_follow_back_to_back``), a stop during that (``c_follow_stop``), an
early start taken behind a read (``c_follow_hint``), confirmed before that read's last beat
(``c_follow_hint_confirm``) or given up behind it (``c_drop_behind``) and
a corrected or uncorrectable error past the end of a stream that is not
counted (``c_unchecked_corr``, ``c_unchecked_uncorr``). A fallback counts as full when the reader's output was
moving, as slow egress when its output queue was full, and as a stall when ``rd_ready_i`` had been low for four
cycles or more.

Smoke test
----------

``make test-buf_smoke`` (``dv/buf_smoke``) runs the small build through four directed cases, with port 0 at
eight bytes a beat. A 100-byte DPP is
stored, read back and freed after its release, together with a header store write and read. A 300-byte
cut-through read follows a writer that delivers a beat every six cycles. A release arrives before the writer
closes. A single flipped bit in the pool must be corrected and counted once. It is a designer test and does not
replace the unit testbench.

Known limitations
-----------------

- The reader's buffer is sized against an egress that takes words at its link rate (Gen 2, and Gen 2x2 at port
  0). A PCS that took a word in every cycle for a whole DPP could drain it faster than a bank wait and end the
  DPP with EDB. Port 0's reader keeps up with eight bytes a cycle once it is streaming (a line every four
  cycles), so only its start is exposed.
- The line queue depths rest on the link budget above, which ``a_link_budget`` checks in simulation only. That
  the receive path never delivers a beat more than RX_SLIP cycles early is not proved. The pool testbench drives
  DPPs closer together than the budget allows, and the writer's own assertions hold there with the same depths.
- The line queue jobs of ``make formal`` are bounded to a depth of 30 cycles, and that this depth covers the
  worst case is not shown (``doc/formal.rst``, Pool writer line queue).
- In the small build a downstream reader that falls back to the pool with its buffer full gets the line with one
  cycle to spare at Gen 2 (``doc/architecture.rst``, Fallback to the pool).
- Beats that arrive while a port down drain is still writing lines wait in the staging FIFO. It could overflow
  (an assertion fires) only if port down were shorter than the drain, which is bounded by the bank wait of the
  few lines involved, and a new DPP followed at once. A link that went down needs far longer to train again.
- The large build is simulated by ``make test-buf_random_large`` and by the large half of
  ``make test-top_random``. The smoke test runs the small build only.
