Link framing
============

The receive deframer (``lnh_rx_deframer``) and the transmit framer
(``lnh_tx_framer``) sit between a port's symbol interface and its link layer.
Both move four symbols per cycle. They carry the framing, the header and
link command checks, and the DPP CRC-32 of one port.

Receive deframer
----------------

Pipeline
~~~~~~~~

The deframer has four stages.

1. SKP removal. SKP symbols are dropped from any lane and the remaining
   symbols are packed towards lane 0. Each symbol is then stored with a
   one-hot kind flag, so later stages compare flags instead of codes.
2. Realignment buffer. Seven symbol slots hold everything not yet parsed.
   Slot 0 always holds the next symbol of the stream. Packed symbols are
   appended behind the symbols that remain after the parser has consumed its
   share.
3. Parser. Each cycle the parser consumes between zero and seven symbols from
   the front of the buffer. A framing set is looked for at the four offsets 0
   to 3 at once, and a set is recognised when at least three of its four
   symbols are the expected kinds (three lead symbols and EPF). A set with two
   good symbols is data. Header words, the Length replica and the link command
   word are consumed four symbols at a time once slot 0 starts them, so they
   never need a lane mux.
4. DPP strip (``lnh_rx_dpp_strip``). DPP bytes are run through CRC-32 one
   doubleword per cycle, the last four bytes are held back until the framing
   shows whether they are the CRC, and the remaining bytes leave as four-byte
   beats.

Header records and link commands are registered at the output of the parser.
The DPP beats are registered at the output of the strip stage.

The latencies below follow from the register stages. No test measures them.

.. list-table:: Deframer latency
   :header-rows: 1

   * - Path
     - Cycles
   * - last header symbol on ``sym_i`` to ``hdr_valid_o`` (HPSTART)
     - 3
   * - last replica symbol on ``sym_i`` to ``hdr_valid_o`` (DPHSTART)
     - 3
   * - last link command symbol on ``sym_i`` to ``lc_valid_o``
     - 3
   * - DPPEND on ``sym_i`` to the last DPP beat
     - 4, or 5 when the held bytes need a second beat

The parser checks CRC-16 over the three registered header doublewords and
CRC-5 of the Link Control Word in the same cycle as it consumes the fourth
doubleword. The results are known before the SDPSTART that follows can reach
slot 0, so the replica skip needs no extra stage.

Consumption rule
~~~~~~~~~~~~~~~~

Between packets, inside a DPP and while a dropped DPP is discarded, the parser
hunts for framing. When a set is found at offset ``q``, the ``q`` symbols in
front of it are data (or discarded) and ``q + 4`` symbols are consumed. When
no set is found, only ``min(4, count - 3)`` symbols are consumed, because a set
could still start in the last three symbols. This rule keeps the buffer at or
below seven symbols for any input, and a consumption of fewer than four
symbols never happens with a full buffer. The buffer bound is asserted.

Records and streams
~~~~~~~~~~~~~~~~~~~

A header record carries ``dph = dph_start || (Type == DPH && DF == 0)``.
Every record with ``dph = 1`` owes exactly one DPP stream. The stream starts at
the next SDPSTART. If the next framing set is anything else, the owed stream
is issued at once as one empty beat with ``bad = 1``, and the set is then
handled as usual. A DPP whose SDPSTART arrives with nothing owed is discarded
up to its DPPEND or DPPABORT and counted on ``dpp_bad_o``.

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
   * - header bad (CRC-16, CRC-5 or K) with a valid replica
     - one empty beat, ``bad = 1``
     - yes
   * - ``u0_entry_i`` while a stream is owed or open
     - ``bad = 1``
     - yes
   * - ``link_reset_i`` while a stream is owed or open
     - ``bad = 1``
     - no

With a bad header and a valid replica, the parser skips exactly
``replica_len + 4`` bytes after SDPSTART without looking at their kinds, then
resumes the hunt. The DPPEND that follows is consumed as a stray end set.

Entry to U0
~~~~~~~~~~~

No symbols arrive while the link is out of U0, so a header, replica, link
command or DPP cut off by the exit from U0 is still held when the link comes
back. On ``u0_entry_i`` the parser drops the buffer and returns to the hunt,
as it does at ``link_reset_i``, and the first framing set of the new U0 period
is found normally. A stream that is owed or open is closed with one bad last
beat, so the pool writer still sees one stream per ``dph`` record. Unlike a
link reset, the entry keeps the record tag running.

Link commands
~~~~~~~~~~~~~

A copy is valid when its two bytes are DATA symbols and its CRC-5 checks.
The command word and its copy are taken in little-endian byte order, as the
header doublewords are.

.. list-table:: Link command copies
   :header-rows: 1

   * - Copy A
     - Copy B
     - Result
   * - valid
     - valid, equal
     - A is passed on
   * - valid
     - valid, different
     - ignored, ``lcmd_drop_o``
   * - valid
     - invalid
     - A is passed on
   * - invalid
     - valid
     - B is passed on
   * - invalid
     - invalid
     - ignored, ``lcmd_drop_o``

Decisions
~~~~~~~~~

The contract leaves the following open, and the deframer resolves them as
listed.

* A DPHSTART is always followed by the four replica bytes, also on a Gen 1
  link. ``replica_ok`` is reported only on a Gen 2 link.
* A replica length above 1,024 is still a valid replica. The skip counter
  covers the full 11-bit length.
* A DPPEND or DPPABORT with no DPP open is consumed silently and not counted.
* ``dpp_bad_o`` pulses once per bad stream ending, except for a stream closed
  by ``link_reset_i``, and once per dropped DPP. When a bad ending and a drop
  fall in the same cycle, one pulse is given.
* Data bytes in front of a lost DPP framing set are delivered with the bad
  last beat.

Transmit framer
---------------

Pipeline
~~~~~~~~

Link commands (one holding register per channel) and the header (one holding
register) are accepted with ``ready`` driven from flops. The pool reader
enters through a ``lnh_skid``. The framer then has three stages.

1. Generator. A state machine picks the next item at each packet boundary in
   the order ack, rty, crd, pm, header, then LUP or LDN. LRTY waits while a
   header is in the holding register, because the replay buffer already counts
   that header as started. Inside a packet it
   issues one item per cycle: a framing set, a header doubleword, the replica,
   a data beat, or one of the CRC-32 tail items.
2. Assembly. Data beats update the CRC-32 register. The last beat is merged
   with the CRC field and the DPPEND set so that every word inside a packet
   carries four symbols. CRC-16 and CRC-5 are computed from the header holding
   register one cycle after it is loaded, which is well before the fourth
   header doubleword is issued.
3. Lane packer and output register. Up to three symbols left from the
   previous word are joined with the new item. A short word is sent only when
   the generator has nothing in the following cycle, so a packet that follows
   at once starts in the middle of a word.

The whole pipeline advances when the output register is empty or
``sym_ready_i`` is high, so the generator never stalls inside a packet for any
other reason.

These figures also follow from the register stages and are not measured.

.. list-table:: Framer latency
   :header-rows: 1

   * - Path
     - Cycles
   * - ``hdr_valid_i && hdr_ready_o`` to the first HPSTART symbol on ``sym_o``
     - 3
   * - ``hdr_valid_i && hdr_ready_o`` to ``hdr_start_o``
     - 1
   * - first beat at the framer to the first DPHSTART symbol (header with a DPP)
     - 3

Pool reader interface
~~~~~~~~~~~~~~~~~~~~~

The read request is issued as soon as a header with a DPP is in the holding
register, and the header itself starts only once the first beat has reached
the framer. The DPP can therefore follow its header without a pause whatever
the reader's start-up latency. Each beat must carry four bytes except the one
with ``last``, which carries the rest (zero for a zero-length DPP). The byte
count is compared with ``len`` only when the header was sent with a Length
replica. Otherwise the reader's last beat ends the DPP.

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
     - when the beat is not the last
   * - byte count differs from ``len`` (replica sent), or a short beat before
       the last
     - DPPABORT
     - when the beat is not the last

``tx_edb_o`` pulses for each DPPABORT. After ``rd_abort_o`` the framer throws
away every beat that reaches it for three cycles and until its skid buffer is
empty, and it requests no new read before then.

Link state
~~~~~~~~~~

Outside U0 the framer drops the holding registers, the packet in progress and
the packer contents, and it ends an open read with ``rd_abort_o``. An accepted
header or link command lost this way is treated like one lost on the wire,
which the replay buffer and the U0 entry advertisement recover. ``hdr_ready_o``
and the link command ready signals are low outside U0. LUP (upstream-facing
port) or LDN is sent after ``idle_us_i + 1`` ticks with nothing sent.

Verification
------------

Both tests use one testbench (``dv/link/lnh_link_tb.sv``) with Verilator
``--timing --assert``, fixed seeds and a cycle watchdog.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Content
   * - ``deframer_directed``
     - symbol streams built by an encoder in the testbench, random SKP at any
       lane and random gaps. Directed cases: every combination of link command
       copies, a Gen 2 DPH with a hit Length field and an intact replica
       followed by a DPP that contains a false HPSTART, a bad replica with a
       bad header, a hit replica with a good header, CRC-32 error, K symbol
       in a DPP, DPPABORT, 1,025 and 1,030 data bytes, every framing set with
       each one of its four symbols hit, K symbol inside a header, SDPSTART
       without a DPH, DPH without SDPSTART, ``link_reset_i`` in mid-DPP, and a
       Gen 1 section. Then 400 (Gen 2) and 200 (Gen 1) random packets with
       corruptions whose outcome the encoder predicts. Run with
       ``make test-deframer_directed``.
   * - ``link_loopback``
     - framer to a lane packer with random ``sym_ready_i`` to the deframer,
       600 random headers, DPPs of 0 to 1,024 bytes and link commands on all
       four channels, stalled pool reads that must end in DPPABORT, link
       command priority behind a 1,024-byte DPP, and LDN after the idle
       interval. Run with ``make test-link_loopback``.
