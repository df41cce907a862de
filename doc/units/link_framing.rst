Link framing
============

The receive deframer (``lnh_rx_deframer``) and the transmit framer (``lnh_tx_framer``) sit between a port's
symbol interface and its link layer. Both move four symbols per cycle. They carry the framing, the header and link
command checks, and the DPP CRC-32 of one port. The symbol and framing rules are those of the Symbol interface
section of the interface specification.

Receive deframer
----------------

Datapath
~~~~~~~~

The deframer is one design for both widths. ``LANES`` gives the symbols per word (4 on the downstream ports, 8 on
port 0) and the type parameter ``sym_t`` the received word (``lnh_rx_sym_t`` or ``lnh_up_rx_sym_t``).

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Function
   * - ``lnh_rx_align``
     - SKP removal from any lane, an input register, and a realignment buffer of ``LANES + 3`` slots whose slot 0
       always holds the next unparsed symbol
   * - ``lnh_rx_scan``
     - framing sets at the first ``LANES`` offsets and the positions of the cycle's parse
   * - ``lnh_rx_deframer``
     - parser state, header and link command checks, records and stream events
   * - ``lnh_rx_dpp_strip``
     - CRC-32 of the DPP, removal of the CRC field, and beats to the pool writer

The parser looks for a framing set at the first ``LANES`` offsets of the buffer at once and recognizes a set when at
least three of its four symbols are the expected kinds. In each cycle it first finishes the item in progress (a
header, its Length replica, a link command or the bytes skipped after a bad header) with every byte of the item
that is in the buffer. It then hunts from where the item ended. Up to two framing sets are handled in a cycle, the
second only when the first is one that nothing follows (SDPSTART, DPPEND or DPPABORT). A set that starts a header
or link command is followed in the same cycle by as many of its bytes as the buffer holds. Header, replica and
link command bytes are written into their registers from any buffer position, so an item may straddle words and
start in any lane. CRC-16 and the LCW CRC-5 are checked in the cycle in which the last header byte is taken.

When no set is found, at most ``count - 3`` symbols (and never more than ``LANES``) are consumed in the hunt,
because a set could still start in the last three symbols. Every other step takes all it can, and a second set
cannot end before offset ``LANES`` because the first one starts at offset 0 or later. The buffer therefore never
holds more than three symbols over a word, and every word is taken in the cycle after it arrives, for any input
(the bound is asserted). Since a header that completes has taken every byte in front of it, at most one word is
buffered then, and at most one header record or link command completes in a cycle. Back-to-back headers (20
symbols each) complete two and three cycles apart in turn at eight lanes.

The buffer shift closes a loop through the consumption of each cycle, so ``lnh_rx_scan`` finds the positions of
the two sets and the end of the parse in parallel from the parser registers and the set flags. For the same reason, an
SDPSTART found in the cycle of a record ends that cycle's parse, because whether the stream is owed or skipped is
known only after the record checks. Its data, or its skip, starts in the next cycle.

DPP bytes pass to ``lnh_rx_dpp_strip``, which runs them through CRC-32 (``lnh_crc32_step_wide`` at eight lanes,
``lnh_crc32_step`` at four) and holds the last four bytes back until the framing shows whether they are the CRC.
The remaining bytes leave as beats of ``LANES`` bytes in bytes 0 to ``LANES - 1`` of ``lnh_dpp_beat_t``, and only the
last beat of a stream may carry fewer.

Records and streams
~~~~~~~~~~~~~~~~~~~

A header record carries ``dph = dph_start || (Type == DPH && DF == 0)``. Every record with ``dph = 1`` owes one
DPP stream to the pool writer. The stream starts at the next SDPSTART. If the next framing set is anything else,
the owed stream is issued at once as one empty beat with ``bad = 1``, and the set is then handled as usual. A DPP
whose SDPSTART arrives with nothing owed is discarded up to its DPPEND or DPPABORT and counted on ``dpp_bad_o``.

.. list-table:: DPP stream endings
   :header-rows: 1

   * - Condition
     - Last beat
     - ``dpp_bad_o``
   * - DPPEND, CRC-32 good, no K symbol in the data
     - ``bad = 0``
     - no
   * - DPPEND with a CRC-32 error or a K symbol in the data
     - ``bad = 1``
     - yes
   * - DPPABORT
     - ``bad = 1``
     - yes
   * - another framing set inside the DPP
     - ``bad = 1``
     - yes
   * - more than 1,028 bytes of data and CRC
     - ``bad = 1``, the rest of the DPP is discarded
     - yes
   * - no SDPSTART before the next framing set
     - one empty beat, ``bad = 1``
     - yes
   * - header bad (CRC-16, CRC-5 or K) with a valid replica
     - one empty beat, ``bad = 1``
     - no
   * - ``u0_entry_i`` while a stream is owed or open
     - ``bad = 1``
     - yes, if its header was accepted
   * - ``link_reset_i`` while a stream is owed or open
     - ``bad = 1``
     - no

With a bad header and a valid replica, the parser skips ``replica_len + 4`` bytes after SDPSTART without looking at
their kinds, then resumes the hunt. The DPPEND that follows is consumed as a stray end set. Data bytes in front of
a framing set that cuts a DPP short are delivered with the bad last beat.

``dpp_bad_o`` pulses once for each bad stream ending whose header ``lnh_rx_ack`` accepted, except for a stream
closed by ``link_reset_i`` and the skipped DPP of a bad header with a valid replica, and once for each dropped DPP
that arrives while the receiver is not waiting for LRTY. When a bad ending and a drop come from the same framing
set, one pulse is given, and only if the stream counts. The "yes" entries of the table above are subject to
these two conditions.

A bad stream waits four cycles after its ending for the verdict, because ``lnh_rx_ack`` binds a record three
cycles after ``hdr_valid_o``, and a stream can end as early as the cycle in which its record is issued, a cycle
before ``hdr_valid_o``. The strip keeps the ``accept`` bit of the last bind of each tag (``bind_valid_i``,
``bind_tag_i``, ``bind_accept_i``) and counts the stream only if it is set. The DPP of a header that failed a
check, arrived while the receiver ignored headers, or was discarded at U0 entry is therefore not counted.

A dropped DPP has no header to ask, so the deframer keeps the wait for LRTY itself. It starts the wait in the
cycle in which it issues a record that fails CRC-16, CRC-5 or the K check, and on ``ignore_set_i``, which
``lnh_port`` drives from the LBAD and Recovery requests of ``lnh_rx_ack`` for a sequence error and the other
causes that only ``lnh_rx_ack`` sees. It ends the wait when it issues an LRTY, and at ``link_reset_i`` and
``u0_entry_i``. A drop in the cycle of the LRTY, after it, is counted. ``ignore_set_i`` arrives with the bind of
the record that caused it, so a DPP dropped within the four cycles after a header with a wrong sequence number is
still counted.

At eight lanes the two sets of one cycle can each owe a pulse (a bad DPPEND followed by a stray SDPSTART, or two
stray SDPSTARTs), and the second pulse is given in a later cycle. Up to three such pulses wait, and a longer run
of stray sets, two in every cycle, loses the pulses beyond that. A DPPEND or DPPABORT with no DPP open is
consumed and not counted.

Link commands
~~~~~~~~~~~~~

A copy counts as valid when its two bytes are DATA symbols and its CRC-5 checks. The two copies are combined by
the rule of the Link commands section of the interface specification, and a command that the rule ignores pulses
``lcmd_drop_o``. When both copies are valid and equal, the first is passed on.

Entry to U0 and link reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

No symbols arrive while the link is out of U0, so a header, replica, link command or DPP cut off by the exit from
U0 is still held when the link comes back. On ``u0_entry_i`` the parser drops the buffer and returns to the hunt,
as it does on ``link_reset_i``, and the first framing set of the new U0 period is found normally. A stream that is
owed or open is closed with one bad last beat, so the pool writer still sees one stream per ``dph`` record. The
record tag keeps counting across an entry to U0 and restarts at zero on a link reset.

A record that needs no replica is issued ``LNH_RX_RECORD_LAG`` (3) cycles after the last symbol of its header was
on ``sym_i``, at both widths and whatever the SKP and gaps before it, and port 0 takes its ITP stamps from that
lag. The lag holds because a set is found in the cycle its last symbol reaches the buffer and header bytes are
taken as they arrive. The assertion ``a_record_lag`` checks it in every simulation by carrying, for each buffered
symbol, the cycle in which it arrived.

``hdr_busy_o`` tells the framer of the same port that a header is on its way in. It is a register set in the cycle
after an SHP or DPHP symbol is on ``sym_i`` and held while such a symbol is in the input register or the
realignment buffer, while the parser collects the header or its replica, and in the cycle of the record. It does
not wait for the parser to find the set, which would come two cycles later. A stray start symbol inside a DPP
raises it for a few cycles only. ``lnh_rx_ack`` continues it with ``check_busy_o``, which is set while a record is
in its two check stages and while its acknowledgment queue is not empty.

Decided cases
~~~~~~~~~~~~~

* On a Gen 1 link a DPHSTART opens the header as HPSTART does. No replica is read, and ``dph_start`` stays clear.
* A replica length above 1,024 is still a valid replica, and the skip covers the full 11-bit length.

Transmit framer
---------------

Datapath
~~~~~~~~

The framer moves ``LANES`` symbols per cycle, four on a downstream port and eight on port 0. ``LANES`` and the
word type (``sym_t``) are parameters of ``lnh_tx_framer``, and one design serves both widths. It is split into
five modules.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``lnh_tx_framer``
     - header holding register, start hold, idle timer for LUP and LDN, packet generator
   * - ``lnh_tx_fr_lcmd``
     - the four link command holding registers and their priority
   * - ``lnh_tx_fr_read``
     - read requests, the beat buffer, read numbers and aborts
   * - ``lnh_tx_fr_tail``
     - CRC-32 over up to eight bytes a cycle, and the merge of the last data bytes with the CRC-32 field and DPPEND
   * - ``lnh_tx_pack``
     - lane packer, output register and the end marks of headers and power management commands

Each of the four link command channels (acknowledgment, LRTY, credit and power management) and the header have
one holding register, and their ``ready`` signals are driven from flops. A generator picks the next item at each
packet boundary in the order acknowledgment, LRTY, credit, power management, header, then LUP or LDN. Inside a
packet it issues one item of up to ``LANES`` symbols per cycle. An item is built from units of four symbols: a
framing set, a header doubleword, the Length replica or a link command word with its copy. At four lanes an item
is one unit, so a header takes five items. At eight lanes an item is two units, and the items of a header are the
start set with DW0, DW1 with DW2, and DW3 with the replica or SDPSTART when either follows. A link command is one
item. CRC-16 and CRC-5 are computed from the header holding register.

Data beats become items of ``LANES`` bytes. The CRC-32 field and DPPEND fill the item of the last data bytes, and
what does not fit follows in one or two more items. At eight lanes a DPH with a Length replica puts seven
units ahead of its data, so SDPSTART fills the first half of an item and the first four data bytes the second
half. Every later item of that DPP then carries the last four bytes of one beat and the first four of the next,
and the framer keeps four bytes over between cycles. Every item inside a packet carries ``LANES`` symbols except
the last one. Two items at eight lanes are exceptions: DW3 alone ends a header without replica or DPP, and
SDPSTART with the whole data of a split DPP of one to three bytes is a short item ahead of the tail. In the second
case the word that follows can be one cycle late.

The header is not started while ``rx_busy_i`` is set (``hdr_busy_o`` of the deframer or ``check_busy_o`` of
``lnh_rx_ack``), so the LGOOD_n or LBAD of a header that is arriving leaves ahead of it. A header that arrives with
no packet in progress would otherwise wait behind a DPH started a few cycles earlier, and behind its whole DPP,
because link commands never go inside a packet. The hold takes effect in the cycle after the first start symbol
is on ``rx_sym_i``, and a start taken in that cycle or later is offered no earlier than two cycles on, which is
still ahead of the header's last symbol at the highest symbol rate (20 symbols, eight a cycle on port 0). The
cycles in which a header that could start is held are counted, and the hold is dropped for that header after
``HoldLimit`` (48) of them. The count clears only when the header leaves the holding register, so the hold
delays every header by at most 48 cycles, whatever the partner sends. One header keeps the hold from the cycle
after its first start symbol to 6 cycles after its last symbol, when its acknowledgment is taken into the
holding register. At the link rates of the Rates section that is about 13 cycles on Gen 2 and 24 on Gen 1,
so the limit covers one header on either speed with room for a second one close behind.

``hdr_start_o`` pulses in the cycle after the generator takes the start set of the header in the holding
register, which is when the header begins. The header stays in the register until its DW3 is issued, so the
register takes the next header while the DPP of the one before is still leaving.

The cycle in which the framer takes an LRTY is the boundary between the packet in progress and the replay. A
header in the holding register that has not begun is withdrawn in that cycle, and no header begins in it, so
``lnh_tx_replay`` counts exactly the headers that go out ahead of the LRTY. A header taken in the same cycle is
kept, because it was offered after the LRTY. A read already requested for the withdrawn header is ended with
``rd_abort_o`` without DPPABORT, whether the reader has accepted the request yet or not, and the resend asks for
it again. A speculative start of the pool reader on that slot (the scheduler's hint) needs nothing from the
framer, because the reader gives it up at the next request for another slot or after its time-out
(``doc/units/buf.rst``). Because a withdrawn header never waits ahead of it, LRTY goes out at the first packet
boundary, behind the acknowledgment channel only.

The lane packer joins up to ``LANES`` - 1 symbols left from the previous word with the next item. A short word is
sent only when the generator has nothing to follow, so a packet that follows at once starts in the middle of a
word. The whole datapath advances when the output register is empty or ``sym_ready_i`` is high, so the generator
never stalls inside a packet for any other reason.

The item that holds the last symbol of a header or of a power management command carries a mark with the lane of
that symbol through the packer, into the output word or into the symbols left over. ``hdr_sent_o`` and
``pm_sent_o`` pulse in the cycle in which the PCS takes the word with the marked symbol, and ``pm_sent_lc_o``
names the command. PENDING_HP_TIMER, PM_LC_TIMER and PM_ENTRY_TIMER start on these reports, so a header or
command held behind a DP starts its timer only when it has left.

Pool reader interface
~~~~~~~~~~~~~~~~~~~~~

The read request is issued as soon as a header with a DPP is in the holding register and the reads already
open leave room, and the header itself starts only once the first beat of its read has reached the framer. The
DPP therefore follows its header without a pause whatever the reader's start-up latency. Each beat must carry
``LANES`` bytes (bytes 0 to ``LANES`` - 1 of ``rd_i``) except the one with ``last``, which carries the rest (zero
for a zero-length DPP). The byte count is compared with ``len`` only when the header was sent with a Length
replica. Otherwise the reader's last beat ends the DPP.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``LANES``
     - Reads open at the reader
   * - 4
     - one. The next request is issued once the last beat of the read before has entered the beat buffer.
   * - 8
     - two. The request for the held header is issued while the DPP in progress still arrives. The reader must
       take it, deliver the first beat of the second read right after the last beat of the first, and end both
       reads on ``rd_abort_o``.

A read is open from the cycle its request is taken until its last beat enters the beat buffer, which holds two
beats. The framer numbers its reads in request order and tags every beat with its read as it enters. A beat
whose read is neither that of the packet in progress nor that of the held header is left over from an ended read
and is discarded when it reaches the head of the buffer.

.. list-table:: DPP aborts
   :header-rows: 1

   * - Condition
     - Sent
     - ``rd_abort_o``
   * - no beat when one is due
     - DPPABORT
     - yes
   * - beat with ``bad = 1``
     - DPPABORT
     - while the read is open
   * - byte count differs from ``len`` (replica sent), or a short beat before the last
     - DPPABORT
     - while the read is open

``rd_abort_o`` ends every read that the reader has taken, so the read of a held header that is open is ended
with the read of the packet in progress, and the held header asks for it again. A request that is still waiting
for the reader is ended with a second pulse once it is taken. A read ended because its header was withdrawn
also pulses ``rd_abort_o``, and sends nothing. It waits until its request is taken and every read ahead of it
has delivered its last beat, so that the read of the packet in progress keeps running. A withdrawn read that has
already delivered its last beat is given its pulse as well, which then ends no read at the reader. ``tx_edb_o``
pulses for each DPPABORT. After ``rd_abort_o`` the framer drops every beat that reaches it for three cycles, and
it requests no new read before then.

Back-to-back DPs
~~~~~~~~~~~~~~~~

At eight lanes the holding register takes the next DPH once DW3 of the one before has left, and its read is
requested at once, while the DPP in progress still arrives. When the reader has the first beat of that read in
the beat buffer as the last beat of the DPP in progress is taken, the start set of the next DPH is the item right
after the last item of DPPEND. The link commands that fall due at that boundary go ahead of it, and no symbol slot
is left unused between the packets. This needs the following of the neighbouring units.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Needed for a DPH to follow the DPP before it
   * - ``lnh_tx_replay``
     - offers the next header within the DPP in progress, no later than its last data beat, because the holding
       register is free from a few cycles after DW3 of the header before
   * - ``lnh_sched``
     - has picked the next DPH for port 0 early enough for ``lnh_tx_replay`` to offer it so
   * - pool reader
     - takes a second request while the first read still delivers, prefetches the second read, gives its first
       beat in the cycle after the last beat of the first read is taken, delivers eight bytes a cycle, and ends
       every taken read on ``rd_abort_o``

``make test-tx_wide_gap`` measures the unused symbol slots between back-to-back 1,024-byte DPs with a reader that
meets these conditions (``doc/units/link_unit_tests.rst``).

Link state
~~~~~~~~~~

Outside U0 the framer drops the holding registers, the packet in progress and the packer contents. Every open
read is ended with ``rd_abort_o`` when the link leaves U0 and stays up. When the link goes down, the pool reader
is stopped by the port's own link-down signal instead. An accepted header or link command lost this way is
treated like one lost on the wire, which the replay buffer and the advertisement on entry to U0 recover.
``hdr_ready_o`` and the link command ready signals are low outside U0. LUP (upstream-facing port) or LDN
(downstream-facing port) is sent on the ``idle_us_i`` + 1-th tick with nothing sent. The interval restarts with
every word taken by the PCS and with every item the generator takes. An expiry is held as due until the generator
takes LUP or LDN, and it is dropped when the generator takes any other item first or when the PCS takes a word.
The restart on an item taken cannot be seen at the ports, because the item's first word restarts the interval and
drops a due expiry before LUP or LDN could follow it. The generator takes LUP or LDN only in a cycle in which no
word leaves. Without that rule, a word held by ``tx_ready_i`` across the expiry would leave and LUP or LDN would
follow it in the next word.

Verification
------------

The first two tests use one testbench (``dv/link/lnh_link_tb.sv``) built with Verilator ``--timing --assert``, with fixed
seeds and a cycle watchdog. In both, ``hdr_busy_o`` must be set in the cycle after every SHP or DPHP symbol on
``sym_i`` and in every cycle of a record. They run the deframer and the framer at four lanes. The testbench binds
every record three cycles after ``hdr_valid_o`` as ``lnh_rx_ack`` does, accepting it when the header was sent
intact and its receiver model is not waiting for LRTY, and it expects ``dpp_bad_o`` by the rule above from that
model. The deframer at eight lanes has a testbench of its own (``dv/link/lnh_rx_wide_tb.sv``), built the same way and
described in ``doc/units/link_unit_tests.rst`` together with the bind cases that both run.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Content
   * - ``make test-deframer_directed``
     - Symbol streams built by an encoder in the testbench, with random SKP in any lane and random gaps.
       Directed cases: every combination of link command copies, a Gen 2 DPH with a hit Length field and an
       intact replica followed by a DPP that contains a false HPSTART, a bad replica with a bad header, a hit
       replica with a good header, a CRC-32 error, a K symbol in a DPP, DPPABORT, 1,025 and 1,030 data bytes,
       framing sets with each one of their four symbols hit, SHP and DPHP start sets with only two good
       symbols, a K symbol inside a header, SDPSTART without a DPH,
       a DPH without SDPSTART, ``link_reset_i`` in mid-DPP, and a Gen 1 section, with an LRTY after each group
       with a failed header. The bind cases at Gen 2 and at Gen 1: DPHs whose Type or DF is hit ahead of their
       DPPs, headers hit so that they read as a DPH, a TP hit ahead of a DPH with a bad DPP, stray SDPSTARTs in
       the wait and after LRTY, a sequence error with ``ignore_set_i``, and two controls that count. Then 400
       (Gen 2) and 200 (Gen 1) random packets with corruptions whose outcome the encoder predicts, where an LRTY
       follows a packet with a chance of 3 in 4 while the receiver waits for one.
   * - ``make test-deframer_wide_directed``
     - The deframer at eight lanes: every start lane for headers, link commands and DPP sets, SKP runs inside
       every kind of item, back-to-back headers and link commands at the full word rate, replica and DPP ending
       cases, and two framing sets in one word.
   * - ``make test-deframer_wide_random``
     - The deframer at eight lanes: six phases of 150 random packets with corruptions, at the full word rate
       and with random SKP and gaps, on Gen 2 and Gen 1.
   * - ``make test-link_loopback``
     - The framer feeds a lane packer with random ``sym_ready_i``, which feeds the deframer. 600 random headers,
       DPPs of 0 to 1,024 bytes and link commands on all four channels, stalled pool reads that must end in
       DPPABORT, link command priority behind a 1,024-byte DPP, LDN after the idle interval, a link command held
       by ``sym_ready_i`` across the expiry of the interval in three rounds, and a header held by ``rx_busy_i``,
       once until the flag drops and once up to the hold limit of 48 cycles. An LRTY taken while a header waits
       in the holding register withdraws it, and the testbench offers it again with its DPP, so every header must
       still arrive once and in order. The test fails unless some headers and some reads were withdrawn. The
       symbols taken are parsed, and ``hdr_sent_o`` and ``pm_sent_o`` must pulse exactly in the cycles that carry the last symbol
       of a header and of a power management command, with that command on ``pm_sent_lc_o``. A link command
       offered at every third cycle across the expiry of the idle interval, and every LDN must start a word of
       its own at least ``idle_us_i`` ticks after the word before it.
   * - ``make test-tx_link_lbad``
     - The framer with ``lnh_tx_replay``, for LBAD with headers held at every phase of the packet in progress
       (``doc/units/tx_replay.rst``, Verification).
