Packet buffer unit testbench
============================

The testbench in ``dv/buf`` drives every port of ``lnh_buf`` and checks it against a behavioural model of the
pool that is written from the unit contract and from ``doc/interface.rst``, without reference to the RTL. One
file (``lnh_buf_tb.sv``) holds the drivers, the model and the checks. The same file builds the small build and,
with ``LNH_BUF_TB_LARGE`` defined, the large build.

Model
-----

Every clock edge the testbench first checks the outputs against the model state built from earlier edges, then
applies the inputs sampled at that edge to the model, then drives the next inputs. The model keeps, per slot, the
bytes written, the bytes delivered at ``dpp_i``, whether the stream has ended (or was cut by port down), the
live bit of both descriptors, the active read and the ECC errors injected. The header store model keeps the last
entry written per slot. Each slot follows a plan: a bind and its DPP, then a header store write (with or without
``copy``) or a router release, then zero to two reads on chosen egresses, then the releases of its descriptors
from randomly chosen release sources.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Rule checked
   * - read data
     - every byte equals the byte written, the read returns the slot length, middle beats carry eight bytes at
       endpoint 0 and four at every other endpoint
   * - writer ordering
     - a byte is never returned before its beat has been delivered
   * - read end
     - ``last`` on the final byte, ``bad`` set exactly when the stream ended bad, was cut by a port down, overran
       1,024 bytes or read an uncorrectable line
   * - slot status
     - closed only after the stream ended and within 8 + 4·(W+1) cycles of it, exact length and bad flag at
       close, length a multiple of the writer's beat and never ahead of the data delivered while open, cut_ready only after
       32·``cut_lines_i`` bytes or close and within the same bound
   * - freeing
     - exactly one ``slot_free_o`` per hold, never before both descriptors are released and the stream is closed,
       and at most 8 cycles after the last of these and the end of the last read
   * - active reader
     - a free while a read is active is accepted only when the slot is closed and at most two lines and two
       beats remain, or, once the reader has taken the next request or its endpoint has read a primary descriptor
       during the read, at most a full line buffer of the endpoint and two beats. The read is then checked
       against a copy of the slot.
   * - header store
     - response exactly LNH_HS_LATENCY cycles after the handshake, in order, with the entry as it was before a
       write in the same cycle
   * - ECC
     - a single flipped bit in a codeword that holds bytes of the stream is corrected and counted once per read
       of the line at the reading egress, and two flipped bits in such a codeword end the read bad, set the slot
       bad and pulse ``ecc_uncorr_o``. One or two flipped bits in a codeword of the last line past the end of the
       stream leave every byte as written, give no event and leave the read and the slot good. The same holds
       for the header store at the requester. A flip lies in codeword ⌊b/72⌋ of its line for RAM bit b.
   * - handshakes
     - ``rd_o`` held while stalled, no ``rd_valid_o`` without a read, nothing valid or ready during reset
   * - contention
     - no reader drained at 2.7 bytes per cycle from an eight-byte buffer runs dry, and the first beat of a
       stored slot is no later than the idle latency plus the bank wait bound W of the other requesters
   * - read start
     - the first read on an idle pool gives its first beat exactly 10 cycles after the handshake, and no read
       gives it earlier than 2 cycles after
   * - early start
     - an endpoint whose reader has been idle for 10 + W cycles reads the primary descriptor of a live
       slot that is closed with data. A request for that slot from 7 + W + K to 123 cycles later gives
       its first beat exactly 2 cycles after the handshake.
   * - window wait
     - a reader that has handed out every whole beat of its own width delivered so far, with its output empty,
       gives the next beat at most 6 cycles after the writer's beat that completes it is on ``dpp_i`` (a final
       beat without ``last`` is left out, because it waits for the end)
   * - start threshold
     - no first beat before the slot's stream has delivered 8 bytes or ended, and a read that started before
       that gives its first beat at most 6 cycles after the beat that brought the stream to 8 bytes, unless the
       stream ended in its first beat or the read was taken behind a read still sending
   * - line 1 bound
     - the first beat of a read started at edge s leaves by max(c1, s + K) + 9 + W, with c1 the edge of the last
       beat of line 1 on ``dpp_i`` (or of the stream's end) and W and K those of the reading endpoint, for every
       read whose egress takes every beat and whose stream was neither cut nor overrun. For a read taken behind
       a read still sending, s is the later of its handshake and the previous read's last beat. Every test
       checks it, and ``buf_x2`` and ``buf_x2_large`` fail with fewer than 50 such reads.
   * - next read
     - in the x2 and random tests endpoint 0 asks for its next read while a read streams, as port 0's framer
       does, and holds the request until it is taken. In three of ten such reads it first reads the slot's
       primary descriptor, as the scheduler's pick does, and asks 0 to 24 cycles later. Each beat is checked
       against the read it belongs to, so the next read's bytes come only after the last beat of the read
       before. A stop ends both reads. The test fails when fewer than 20 reads were taken behind a read still
       sending or fewer than 5 of them were picked first.
   * - port 0 stream
     - a closed 1,024-byte DPP of port 0 read by egress 0 while every writer and every other reader runs at its
       full rate goes from its first beat to its last in at most 1,024/8 + 4·banks + 8 cycles
   * - bank owner
     - a requester that asks a bank in a cycle it owns (Bank arbitration in ``doc/units/buf.rst``, with t
       counted from the first cycle out of reset) is granted in that cycle. This check reads the requests and
       grants of each bank's arbiter by hierarchical reference and is sampled on the falling edge.

The timing figures are those of the table in ``doc/units/buf.rst`` (Reader and writer timing), with W and K from
Bank arbitration (the testbench uses the values of the other requesters, the larger, except for the line 1
bound). The line wait is checked under a condition the ports show. A reader that has handed out every byte
ahead of the line has room and asked for the line before its write, as the table requires. An early start is
checked only in the case above. A stall stops ``rd_ready_i`` for a set number of cycles once a read has reached
a set byte, as a link whose ``tx_ready_i`` is low. A read of a live primary descriptor on an open slot, within 10 + 2·NE-1 cycles
of the end of a read or port down, or while a read is still streaming leaves the reader unchecked until its next
request, because the unit's reader may already count as idle once it has fetched its last line.

Staging overflow and the other internal limits are checked by the assertions of the unit, which run in every
test. A failed assertion stops the simulation, and the make target reports it as a failure.

Stimulus
--------

Endpoint 0 writes and reads beats of eight bytes in every test, and every other endpoint beats of four. Streams
are 0 to 1,024 bytes, with random gaps or at Gen 1, Gen 2, full and one-beat-in-six pace, some ending bad
and some with an empty final beat. Binds come up to six cycles after the record, so the first beats can precede
their bind. Rejected binds with and without a DPP are mixed in, some naming a slot that is in use. Reads start at
cut_ready (cut-through) or at close, with random ``rd_ready_i`` and random ``rd_abort_i``. Ports go down at random
in mid-DPP, on both the write and the read side, sometimes with a trailing bad beat and with stray beats after the
port comes back. The model takes port down one cycle after ``port_down_i``, as the pool does, so a trailing bad beat
sent with ``port_down_i`` reaches the pool and ends its stream as cut off, and it carries the stream's own bytes.
A port sends nothing in the cycle after ``port_down_i`` falls. The random test resets the unit in mid-traffic and continues. Both RAMs are filled by
``fill_random`` and the simulation runs with ``+verilator+rand+reset+2``.

In three reads out of ten the egress reads the slot's primary descriptor from the header store first, as the
scheduler's pick does, and requests the slot 0 to 70 cycles later (110 to 160 cycles in one pick out of ten, past
the give-up time). A random header store read is held back at an endpoint whose pick is waiting for its request. A
slot whose primary descriptor was read within the give-up time plus two bank waits gets no pool error injected,
because an early start may already hold its lines.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Target
     - Build
     - Content
   * - ``make test-buf_directed``
     - small
     - every length class on every ingress, rejects, a reject naming a held slot of three lines before it is
       read, cut-through at ``cut_lines_i`` 1, 2 and 7 behind a slow
       writer, release before close, a cut-through read aborted after its release, egress port down in mid-DPP
       followed by two rounds over the whole pool, ingress port down in mid-DPP, before the first beat and just
       after the last beat, ``rd_abort_i``, early starts on every egress (six rounds: without a copy, with a
       copy, with the copy released before the pick, on an open slot behind a slow writer, with the request 3
       or 147 cycles after the pick, and with a corrected error), the window path with ``cut_lines_i`` at 0
       (lengths 1 to 1,024 at three paces on every egress, bad and empty final beats, early starts), a stall of
       the egress at every line position of a 1,024-byte DPP, a 1,024-byte DPP with an empty final beat whose
       egress stall ends at every cycle from 20 to 199 after byte 900, an egress slower than its ingress, reads that
       start after the writer has passed line 0 to 7 drained at 2.7 bytes per cycle, an abort while a read
       follows the window with a second whole read, an ingress that goes down while a reader follows its
       window, ECC in pool and header store, one and two flipped bits in the codeword with the last byte and in
       every codeword past the end of a DPP of each length modulo 32 (160 DPPs), a header store
       read meeting a write, every requester at once, a 1,064-byte stream into the next slot and past the last
       slot, Gen 2 contention, then reset in mid-traffic and a bind in the first cycle after reset
   * - ``make test-buf_random``
     - small
     - seed 1, 200,000 cycles in four phases with a random ``cut_lines_i`` each, a reset in mid-traffic, then
       50,000 cycles of contention
   * - ``make test-buf_random_large``
     - large
     - seed 1, 100,000 cycles as above, then 25,000 cycles of contention
   * - ``make test-buf_x2``
     - small
     - seed 3: every length class on every ingress, port 0's receive buffers all in use at once three times
       over with long and short DPPs, 96 pairs of DPPs of port 0 read by egress 0, each a short DPP and then a DPP of
       one to six whole lines with an empty final beat read from the window at ``cut_lines_i`` 1, with the short
       DPP's read queued 8 to 38 cycles after its close so that it is asked for behind the long one (the test
       fails with fewer than 20 reads taken behind), single and double pool errors in port 0's slots read by egress 0 and a
       downstream egress and in a downstream slot read by egress 0, a closed 1,024-byte DPP of port 0 read by
       egress 0 under full load, 6,000 cycles with every writer and every reader at its full rate (DPPs of 900
       to 1,024 bytes, port 0 at eight bytes a beat), then 6,000 cycles of DPPs of 0 to 40 bytes in a row on
       every writer at its full rate
   * - ``make test-buf_x2_large``
     - large
     - the same with port 0's five receive buffers
   * - ``make test-buf_line_queue``
     - large
     - port 0's writer alone (``lnh_buf_writer_tb.sv``), see Writer line queue
   * - ``make test-buf_line_queue_over``
     - large
     - the same with one queued entry more

Writer line queue
-----------------

In the pool testbench each other requester asks for one bank at a time, and its traffic does not keep a bank from
port 0's writer for as long as a line can wait (mutant M164, a queue one line shorter, passes ``buf_x2_large``).
``lnh_buf_writer_tb.sv`` therefore drives port 0's writer of the large build through the harness of the line
queue jobs (``formal/lnh_buf_writer_fv.sv``, ``doc/formal.rst``, Pool writer line queue). The harness keeps the link budget and the limit of open streams, and its grants come from the bank arbiters of
``lnh_buf`` with every other requester asking for every bank in every cycle, so the writer is granted only in
its own cycles. The queue depth is taken from ``lnh_writer_lines``.

Each case is a fixed beat pattern from reset. A gap inside a long DPP makes one of its lines ask for its bank just
after the writer's cycle on that bank, which comes again 16 cycles later, so the line waits 14 cycles
(``buf_line_queue``) or 15 (``buf_line_queue_over``). Meanwhile the end of that DPP (an empty last beat), a DPP
without data, a DPP of one line with an empty last beat and two more without data queue behind it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Check
   * - both
     - every beat is taken in the cycle it is offered, the assembler never waits for the line queue, every line
       and closing entry is committed in order with its line number, ``last`` and the stream length, and the
       queue holds seven entries at its peak
   * - ``buf_line_queue``
     - the queue fills to seven entries, and a queue of six makes the assembler wait in cycle 50
   * - ``buf_line_queue_over``
     - a long DPP of 224 bytes, whose empty last beat queues a closing entry of its own, so that seven entries
       are queued when the next one arrives. It needs the eighth line of port 0's queue, and with seven lines the
       assembler waits in cycle 68

Results
-------

Measured with the targets above, one run each on the present RTL, every one a pass. The small build's figures are
from ``buf_random`` and the large build's from ``buf_random_large``, the line 1 and port 0 figures from
``buf_x2`` and ``buf_x2_large``.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - small
     - large
   * - ``rd_req_i`` handshake to first beat, idle pool
     - 10 cycles
     - 10 cycles
   * - same under Gen 2 contention, worst seen
     - 15 cycles
     - 15 cycles
   * - bank wait seen by a reader, worst (bound W)
     - 5 cycles (13)
     - 5 cycles (21)
   * - last beat to slot closed under contention, worst
     - 11 cycles
     - 9 cycles
   * - readers run dry at Gen 2 pace
     - 0
     - 0
   * - early starts checked, first beat after the request
     - 25, 2 cycles
     - 24, 2 cycles
   * - window waits checked, worst beat on ``dpp_i`` to ``rd_valid_o`` (bound 6)
     - 3,124, 6 cycles
     - 2,469, 6 cycles
   * - first beats checked against the line 1 bound, least margin (``buf_x2``, ``buf_x2_large``)
     - 2,705, 3 cycles
     - 3,970, 15 cycles
   * - reads taken behind a read still sending, of them picked first (``buf_random``, ``buf_random_large``)
     - 245, 69
     - 81, 24
   * - closed 1,024-byte DPP of port 0 read by egress 0 under full load, first beat to last
     - 128 cycles
     - 128 cycles
   * - reads taken behind a read of whole lines that ended with an empty beat (``buf_x2``, ``buf_x2_large``)
     - 53 of 96
     - 54 of 96
   * - streams in ``buf_x2``, ``buf_x2_large`` (full rate and short DPPs in a row, no assertion fired)
     - 2,750
     - 4,039

``buf_directed`` checks 24 early starts, every one at 2 cycles, 792 window waits, worst 6 cycles, 435 first beats
against the line 1 bound, least margin 6 cycles, and 201 first beats against the start threshold, worst 6 cycles
after the threshold's beat. On the reader as it was before it left out the codewords past the end, which checked
all four codewords of the last line, ``buf_directed`` fails in the case past the end of a DPP, with the last beat
and the slot bad after a double flip there. The bank wait is inferred from the ports as the first-beat latency
under contention minus the idle latency, because the testbench does not look inside the unit. With mutant M031
of ``dv/mutants/mutants.tsv`` applied (a slot counts as live for the early start only while both of its
descriptors are live), ``buf_directed`` fails, because a slot without a copy then gives its first beat 10 cycles
after the request. In the cover point counts of ``buf_random`` and ``buf_x2`` the reader of endpoint 0 took 17
early starts behind a read still sending in each, one of them confirmed before the last beat ahead (``buf_x2``),
and gave one up behind a read (``buf_random``). Mutant rows of the bank arbiter and of the reader's beat width
have not been run against the present RTL.

The simulation times on a shared machine were 9 s (``buf_x2``) and 10 s (``buf_x2_large``) after a build of
two to three minutes per build.
