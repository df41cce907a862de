Transmit replay
===============

``lnh_tx_replay`` is the transmit half of one port's link layer. It takes headers from ``lnh_sched``, gives each
a sequence number, keeps it in the Tx header buffer until the partner acknowledges it, and hands headers to
``lnh_tx_framer``. It counts the partner's credits per class, resends unacknowledged headers after LBAD and after
Recovery, runs PENDING_HP_TIMER and CREDIT_HP_TIMER, and releases each descriptor to ``lnh_buf`` once its header
is acknowledged. The remote credit counts, their letter checks, the per-class acceptance flags and the
CREDIT_HP_TIMER instances are placed in the submodule ``lnh_tx_credit`` (see Remote credits). The buffer words
with their check bits, the per-entry flops, the Correction write-back, the read stage, the output register and
the read-error stop are placed in the submodule ``lnh_tx_hdr_buf`` (``u_hdr_buf``). The pointers, the state and
every decision to accept, read, release or resend stay in ``lnh_tx_replay``, which drives the buffer by write
and read strobes with their indices.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Parameter
     - Default
     - Use
   * - ``PORT``
     - 0
     - port number, used only in assertion messages
   * - ``HDRS``
     - ``LNH_TX_HDRS`` (8)
     - Tx header buffer entries. ``lnh_port`` sets ``LNH_UP_TX_HDRS`` (16) on port 0.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``link_reset_i``
     - in
     - level, the link is down. The buffer is emptied and every other state is held cleared.
   * - ``u0_entry_i``
     - in
     - one-cycle pulse when the link enters U0
   * - ``speed_i``, ``link_state_i``, ``tick_i``
     - in
     - link speed, link state and the microsecond tick
   * - ``x2_i``
     - in
     - the link runs x2. ``lnh_port`` connects the lane count it takes at each U0 entry and holds while the link
       is up, which shows the new value from the cycle after ``u0_entry_i``.
   * - ``pkt_i``, ``pkt_valid_i``, ``pkt_ready_o``
     - in, in, out
     - new header and its descriptor from ``lnh_sched`` (``lnh_tx_pkt_t``)
   * - ``rx_lc_i``, ``rx_lc_valid_i``
     - in
     - link commands received on the port. LGOOD_n, LBAD and LCRD_x are used, every other code is ignored.
   * - ``wait_credit_i[1:0]``
     - in
     - a header of that class waits in ``lnh_sched`` for a credit
   * - ``hdr_start_i``
     - in
     - pulse, the framer has begun the start set of a header it has taken
   * - ``hdr_sent_i``
     - in
     - pulse, the PCS has taken the last symbol of a header, in the order of ``hdr_start_i``
   * - ``credit_o[1:0]``
     - out
     - remote credits per class, 0 to 4 (0 to 7 at x2). On Gen 1 both report the one class.
   * - ``hdr_o``, ``hdr_valid_o``, ``hdr_ready_i``
     - out, out, in
     - header to the framer (``lnh_tx_hdr_t``)
   * - ``rty_lc_o``, ``rty_valid_o``, ``rty_ready_i``
     - out, out, in
     - LRTY to the framer
   * - ``release_o``, ``release_valid_o``
     - out
     - descriptor released to ``lnh_buf``, at most one per cycle
   * - ``recovery_o``, ``replay_o``
     - out
     - event pulses. ``recovery_o`` requests Recovery, ``replay_o`` marks each LRTY sent.
   * - ``idle_o``
     - out
     - nothing buffered, nothing read out and no LRTY pending
   * - ``handed_over_o``
     - out
     - every buffered header has been handed to the framer and no replay or resend is due
   * - ``local_ack_o``
     - out
     - pulse, an LMP made by ``lnh_lmp`` has been acknowledged
   * - ``corr_wr_i``, ``corr_wr_valid_i``
     - in
     - Correction of an ITP copy at its first start, with the copy's sequence number (``lnh_corr_wr_t``), from
       ``lnh_tx_itp_patch``
   * - ``ecc_corr_o``
     - out
     - pulse, a single-bit error was corrected in a buffer word or Correction read for sending
   * - ``ecc_uncorr_o``
     - out
     - pulse, an uncorrectable error was found in a buffer word or Correction read for sending

Every output is registered except ``pkt_ready_o``, which selects one of two registered per-class flags by the class
of ``pkt_i``, and ``credit_o[1]``, which ``speed_i`` switches to the one count on Gen 1.

Buffer and pointers
-------------------

The Tx header buffer holds up to ``HDRS`` headers in transmission order in an ``lnh_ram_1r1w`` of ``HDRS`` words
(``u_hdr_buf.u_buffer``). A word holds the ``lnh_hentry_t``, the sequence number and the ITP flag and stamp
(148 bits) in bits 147:0 and 9 check bits in bits 156:148 (see Check bits). Both sizes (1,256 and 2,512 bits)
are small enough to be built from flops.
The descriptor and the class of each entry are kept in flops,
because the release reads the oldest entry and the credit check reads the cursor entry in the same cycle as the
buffer read. Six pointers of log2(``HDRS``) index bits and a wrap bit divide the buffer. A seventh pointer
marks the end of the entries that an advertisement acknowledges (see Entry to U0).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Pointer
     - Meaning
   * - oldest (O)
     - oldest unacknowledged entry
   * - started (S)
     - entries from O up to S have begun in the framer (``hdr_start_i``)
   * - cursor (C)
     - next entry to read out. Entries from S up to C are read out and have not begun.
   * - paid (P)
     - entries from P up to W have not consumed a credit since the last entry to U0
   * - replay end (E)
     - entries from C up to E are resends and go out with DL set
   * - write (W)
     - next free entry

Measured from O, the pointers always satisfy S ≤ C ≤ P ≤ W and C ≤ E ≤ W.

Every buffered entry is unacknowledged, so W − O is the unacknowledged count. No header is accepted while it
equals the sequence window of the mode (15 on Gen 2, 7 on Gen 1) or ``HDRS``, whichever is smaller, whatever the
credits. Resends are not limited. The limit keeps the sequence number before the oldest entry outside the
buffered window, so the advertisement after Recovery is never ambiguous. Credits alone do not bound the count,
because a lost LGOOD_n can be followed by the LCRD_x of the same partner buffer. The limits are therefore:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - ``HDRS``
     - Gen 2 (x1 or x2)
     - Gen 1
   * - 8 (downstream ports)
     - 8
     - 7
   * - 16 (port 0)
     - 15
     - 7

The state codes are fixed (3'd5 is unused), because the formal harnesses name them. Further state is the sequence
number of the oldest entry, the next sequence number, the state below, and in ``lnh_tx_credit`` a credit count and
an expected letter per class. Gen 1 uses class 0 for every header and every LCRD_x.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - OFF
     - link not in U0 (reset state). No header is read out.
   * - DRAIN
     - link reset. One descriptor is released per cycle until the buffer is empty. After a U0 entry in this
       state, LCRD_x and the advertisement are taken (see Entry to U0).
   * - ADV_WAIT
     - entered at U0 entry, waiting for the partner's LGOOD_n
   * - ADV_DROP
     - releasing the entries the advertisement acknowledged, one per cycle
   * - NORMAL
     - new headers are accepted and sent
   * - LRTY
     - after LBAD, LRTY offered to the framer
   * - REPLAY
     - resending from O, no new header accepted

Transmission
------------

A new header is accepted when ``pkt_valid_i`` and ``pkt_ready_o`` are high. ``pkt_ready_o`` is high only in NORMAL,
in U0, below the limit of the previous section and with a credit of the header's class, and never after an
uncorrectable error. The header is written at W with the next
sequence number, and one credit of its class is consumed in the same cycle.

The read-out issues one buffer read at C when the state is NORMAL or REPLAY, C is not W, no read is in flight, the
output register is empty, no LBAD arrives or acts (see Replay) and, for an entry that has not yet consumed a credit since the last entry to U0, its class
has a credit. The header read is formatted into the output register. The link control word carries the sequence
number, DF and depth from the entry, and DL from the entry or set when the read was a resend. ``dph_start`` is set
for a DPH that is not deferred on a Gen 2 link, and the slot is the descriptor divided by two. Every header read out
is counted in C, and every ``hdr_start_i`` advances S.

``handed_over_o`` is high when C equals W, no read is in flight, the output register is empty, no captured LBAD
waits and no uncorrectable error has stopped the reads, in NORMAL or with an empty buffer in any state except LRTY.
In REPLAY, LRTY and the states after U0 entry a non-empty buffer still holds headers that will be sent again, and
in NORMAL C equals P, so no resend waits for a credit. The output is decoded from registers only.

While the link is out of U0, at U0 entry and during link reset, ``hdr_valid_o`` and ``rty_valid_o`` are withdrawn
and the read in flight is discarded. In U0 an offered header is held until the framer takes it or an LBAD
withdraws it (see Replay).

Local headers
-------------

A header with ``local_hdr`` set was made inside the core by ``lnh_lmp`` or ``lnh_itp``. It holds no buffer, so its
acknowledgment, by LGOOD_n or by an advertisement, releases no descriptor. When the acknowledged entry is an LMP
(``itp`` clear), ``local_ack_o`` pulses one cycle later, in the cycle in which ``release_valid_o`` would have
pulsed. A local header discarded by a link reset is not reported. The ``itp`` flag and the stamp of every entry
are kept in the buffer word and passed on in ``hdr_o``.

Each entry also has a Correction and a ``corr_fixed`` flag in flops. Accepting a header clears the flag. A
write-back on ``corr_wr_i`` finds its entry from the sequence number, as the offset from the sequence number of O,
and is ignored when that offset is outside the buffered entries or the buffer is draining. It is taken in every
other state, including Recovery and the cycles of U0 entry. It sets the flag and
stores the Correction. Every later read of the entry replaces DW1 bits 20:8 by the stored Correction and sets
``corr_fixed`` in ``hdr_o``, so the framer computes the CRC-16 over the final value and the patch stage leaves the
header alone. A resend can be read out before the first transmission of the same copy has left the framer, because
LRTY is accepted into the framer while that copy is still being sent. A write-back therefore also updates the
entry in the read stage and in the output register. It arrives two cycles after the start set's first symbol is
taken, and the framer takes its next header no earlier than three cycles after that symbol, so a resend always
leaves with the written-back value. A copy withdrawn by an LBAD before it began has no write-back, and it takes
its Correction when it first begins after the LRTY, with DL set.

Check bits
----------

Every buffer word is one (157,148) Hsiao code, and every stored Correction is a (19,13) code of the same family,
both from ``lnh_secded_enc`` and ``lnh_secded_dec`` with a data width parameter. The columns of the check matrix
are every weight-3 pattern in ascending order, then as many as the data needs of the weight-5 rotation classes,
each started at its smallest member and rotated left, so the check rows stay balanced. The word uses all 84
weight-3 columns and 64 of weight 5, and the Correction 13 weight-3 columns. With 8 check bits and 64 data bits the
same rule gives the pool's (72,64) code bit for bit.
The word is encoded on its write at W, and the Correction on its write-back. The decoder sits between the buffer's
read register and the output register, so the read-out keeps its two cycles.

The stored Correction is checked only when the read replaces DW1 bits 20:8 with it, because the slot is not written
until the ITP copy's first start. A write-back in the cycle of the read supplies the value directly, and the stored
one is not checked. A single-bit error in the word, in the Correction or in both pulses ``ecc_corr_o`` once, one
cycle after the read data is decoded, and the header leaves corrected. An uncorrectable error in either pulses
``ecc_uncorr_o`` instead. The header is then not offered, no further read starts and ``pkt_ready_o`` stays low until
``link_reset_i``, while LGOOD_n, LCRD_x, LBAD, LRTY and the timers go on as before. A read in flight when
``link_reset_i`` rises reports nothing. ``lnh_port`` counts both pulses and requests RETRAIN after
``ecc_uncorr_o``.

Acknowledgment and credits
--------------------------

Received link commands are registered before they act.

An LGOOD_n is valid when a started header is unacknowledged (S is not O) and n is the sequence number of O. The
descriptor of O is released and O advances. Any other LGOOD_n pulses ``recovery_o`` and changes nothing. Because
an LGOOD can only acknowledge a started entry and C is never behind S, the entry at the cursor is never released.

LCRD_x is checked in ``lnh_tx_credit`` (see Remote credits).

LGOOD_n and LCRD_x are also processed while the link is out of U0, so a command received just before Recovery is
not lost.

Remote credits
--------------

``lnh_tx_credit`` keeps a count and an expected letter per class. ``x2_i`` sets the maximum count and the number
of letters. The unit keeps no copy of the lane count, because ``lnh_port`` holds it from each U0 entry until the
link goes down, and the counts are cleared in the cycle of the entry, where the earlier value still shows.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Mode at U0 entry
     - Maximum
     - Letters
   * - x1 (Gen 1, Gen 2x1)
     - 4
     - A to D
   * - x2 (Gen 2x2)
     - 7
     - A to G

An LCRD_x is valid when x is the expected letter of its class and the count is below the maximum. The count and
the letter then advance, and the letter returns to A after the last one. Every other LCRD_x, including a letter
past the last of the mode (E to H at x1, H at x2), pulses ``recovery_o`` and changes nothing. The check uses the
count at the start of the cycle, so an LCRD_x that arrives at the maximum is an error even when a credit is
consumed in the same cycle. A credit received and one consumed in the same cycle leave the count unchanged. At U0
entry and while the link is down the counts return to zero and the letters to A. The partner's advertisement of k
buffers therefore leaves the next letter of the class at k modulo the number of letters.

The module also registers the acceptance flag of each class, set when ``lnh_tx_replay`` opens acceptance for the
next cycle and the count after this cycle is not zero, and holds the two CREDIT_HP_TIMER instances (see Timers).

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Use
   * - ``clear_i``
     - in
     - link reset or U0 entry, counts and letters return to zero
   * - ``x2_i``
     - in
     - the link runs x2, held by ``lnh_port`` while the link is up
   * - ``gen2_i``
     - in
     - Gen 2 link. On Gen 1 every LCRD_x is of class 0.
   * - ``lcrd_i``, ``lcrd_code_i[3:0]``
     - in
     - an LCRD_x acts, with its class bit (3) and letter (2:0)
   * - ``take_i``, ``take_class_i``
     - in
     - a new header is accepted, and its class, which consumes a credit
   * - ``pay_i``, ``pay_class_i``
     - in
     - an entry buffered at the last U0 entry is read for the first time since, and the class of the cursor
       entry, which consumes a credit
   * - ``open_i``
     - in
     - acceptance is open in the next cycle (NORMAL, in U0, below the limit, no uncorrectable error)
   * - ``watch_i``, ``pay_wait_i``, ``wait_class_i``, ``wait_credit_i[1:0]``, ``tick_i``
     - in
     - CREDIT_HP_TIMER conditions: in U0 and not OFF or DRAIN, the resend at P waits for a credit, the class
       of that resend, ``wait_credit_i`` of the unit, and the microsecond tick
   * - ``ready_o[1:0]``
     - out
     - registered acceptance flag per class. On Gen 1 both follow the one count.
   * - ``credit_o[1:0]``, ``count_o[1:0]``
     - out
     - ``credit_o`` as on the unit's port, ``count_o`` the counts of both classes as held
   * - ``lcrd_bad_o``
     - out
     - the LCRD_x that acts is not valid
   * - ``expired_o[1:0]``
     - out
     - CREDIT_HP_TIMER of the class expired

Replay
------

An LBAD in NORMAL or REPLAY moves the state to LRTY and offers LRTY in the next cycle. No read starts in the
cycle in which the LBAD arrives on ``rx_lc_i`` nor in the one in which it acts, so every header counted as read
out by then has been offered on ``hdr_o``. The header in the output register has not begun, so it is withdrawn in
the cycle in which the LBAD acts. The framer withdraws the header it holds when it takes the LRTY, if that header
has not begun, and begins no header in that cycle (see Link framing). Every ``hdr_start_i`` up to that cycle
therefore belongs to a header that goes out ahead of the LRTY, and none after it belongs to a header from before
it. When the framer takes LRTY, C and S return to O and ``replay_o`` pulses. The entries from O to E are resent
with DL set and without consuming credits. Entries behind E, including a header accepted in the cycle of the
LBAD, follow as first transmissions after the replay, and new headers are accepted again once C reaches E. A
withdrawn entry has already consumed its credit, so its second read consumes none.

In NORMAL, E follows C, so E marks every header that has been read out, withdrawn or begun, and every one of
them goes out again with DL. An LBAD during REPLAY keeps E, so the new replay again covers every header sent
before. An LBAD in LRTY is ignored, because the coming LRTY already restarts
the replay from O. An LBAD with nothing unacknowledged draws one LRTY and no resend.

Entry to U0
-----------

At U0 entry the credit counts return to zero and the letters to A, any replay ends, C, S and P return to O and E
is set to W. The state becomes ADV_WAIT, where nothing is sent. The partner's LGOOD_n is then taken as its
advertisement. Its distance d from the sequence number of O is taken modulo 8 or 16. When d is below the number of
buffered entries, the d+1 oldest entries are released in ADV_DROP, one per cycle. A number outside the window
acknowledges nothing. The remaining entries are resent in REPLAY with DL set, and each consumes a credit of its
class from the new advertisement in order, so a resend that waits for a credit holds back the entries behind it.
An LBAD while the advertisement is awaited or applied is ignored, because nothing has been sent in this U0 period.

If the link goes down while entries are buffered, ``link_reset_i`` releases them one per cycle from O. Sequence
numbers restart at 0. A U0 entry that arrives before the release is complete is held until it is. The partner
sends its advertisement only once, so during the rest of the drain each LCRD_x is checked and counted as in
ADV_WAIT, and the first LGOOD_n is kept as the advertisement. The buffer is empty when the drain ends, so that
advertisement acknowledges nothing and the state goes to NORMAL. Without it the state goes to ADV_WAIT. A
second LGOOD_n during the drain pulses ``recovery_o``, and an LBAD there is ignored.

Timers
------

Both timers count ``tick_i`` in ``lnh_tick_timer`` instances and fire on the T+1-th tick after they start.

PENDING_HP_TIMER (10 µs) starts at U0 entry, also when the entry comes during the drain, and stops when the
advertisement arrives. In NORMAL and REPLAY it
starts with the first ``hdr_sent_i`` while it is stopped. The framer holds one header and can still be sending
the end of the one before, so a two-bit count keeps the started headers that have not yet left, and a second
count marks those still there when LRTY is passed on as left before the LBAD, so their ``hdr_sent_i`` starts
nothing. A valid LGOOD_n restarts the timer when a header that has left remains unacknowledged and stops it
otherwise, and the next ``hdr_sent_i`` then starts it. An LBAD stops it, and it stays stopped through LRTY until the first
resend has left. It is stopped whenever the link is not in U0.

CREDIT_HP_TIMER (5,000 µs) runs per class while the class has no credit and either ``wait_credit_i`` is set for it
or a resend after U0 entry waits for a credit of that class. It starts when this condition rises and stops when it
falls. On Gen 1 either bit of ``wait_credit_i`` counts for the one class. The resend at P waits from the first
cycle in which the read-out stops at it in REPLAY until it is paid. An LBAD in that time sends C back to O, and
the entries before P are resent without a credit, but the entry at P still waits, so the timer runs on through
LRTY and the new replay and expires T + 1 ticks after the wait began.

Expiry of either timer pulses ``recovery_o``.

Cycle interactions
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events in one cycle
     - Outcome
   * - LBAD and a new header
     - the header is buffered behind E and sent after the replay without DL
   * - LBAD and a buffer read
     - no read starts while an LBAD arrives or acts
   * - LBAD and the header offered
     - withdrawn. If the framer takes it in that cycle, the framer withdraws it when it takes the LRTY.
   * - LGOOD_n and the LRTY handshake
     - C and S restart at O after the release
   * - LGOOD_n and ``hdr_sent_i``
     - the restart decision counts the header that has just left
   * - LBAD and ``hdr_start_i``
     - PENDING_HP_TIMER stops
   * - LCRD_x and a consumed credit
     - count unchanged, the check against the maximum on the old count
   * - U0 entry and a received link command
     - the command acting in that cycle and the one arriving are discarded
   * - link reset and a new header
     - the header is buffered and released by the drain

Only one link command arrives per cycle, so LGOOD and LBAD never act together. The three release sources (LGOOD,
ADV_DROP and link reset) belong to different states.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Checks
   * - ``a_buffer_bound``
     - at most ``HDRS`` entries
   * - ``a_window``
     - outside the drain, the unacknowledged count never exceeds the sequence window of the speed
   * - ``a_pointer_order``, ``a_replay_end_order``
     - pointer order from O
   * - ``a_credit_bound_t1``, ``a_credit_bound_t2`` (``lnh_tx_credit``)
     - credit counts stay at or below the maximum of the mode
   * - ``a_letter_counts`` (``lnh_tx_credit``)
     - the expected letter of each class is its count plus the credits consumed since the last clear, modulo the
       letters of the mode
   * - ``a_consume_with_credit_t1``, ``a_consume_with_credit_t2`` (``lnh_tx_credit``)
     - a credit is only consumed when the count is above zero
   * - ``a_gen1_one_class`` (``lnh_tx_credit``)
     - class 1 stays at zero on Gen 1
   * - ``a_one_consume`` (``lnh_tx_credit``)
     - a new header and a paid resend never consume from the same class in one cycle
   * - ``a_sequence_order``
     - headers leave in sequence order, starting at the oldest entry after each restart
   * - ``a_buffered_once``, ``a_release_live``, ``a_empty_none_live``
     - each buffered descriptor is released exactly once
   * - ``a_hdr_held`` (``lnh_tx_hdr_buf``), ``a_rty_held``
     - an offered header or LRTY is held until taken while in U0, except a header withdrawn by LBAD
   * - ``a_cursor_after_oldest``, ``a_one_release_source``, ``a_started_has_header``
     - the cursor entry is never released, one release source per cycle, ``hdr_start_i`` only for a header read out
   * - ``a_local_is_type1``, ``a_itp_is_local``
     - a local header is Type 1 without a DPP, and every ITP copy is a local header
   * - ``a_corr_for_itp``, ``a_fixed_only_resend`` (``lnh_tx_hdr_buf``)
     - a write-back lands only on an ITP entry, and a fixed Correction goes out only on a resend
   * - ``a_ecc_flags_exclusive``, ``a_ecc_uncorr_stops`` (``lnh_tx_hdr_buf``)
     - ``ecc_corr_o`` and ``ecc_uncorr_o`` never pulse together, and ``ecc_uncorr_o`` comes with the stop
   * - ``a_ecc_stop_quiet``, ``a_ecc_stop_until_reset`` (``lnh_tx_hdr_buf``), ``a_ecc_stop_no_accept``
     - after an uncorrectable error no read starts, nothing is offered and nothing is accepted until ``link_reset_i``
   * - ``a_handed_over_offsets``, ``a_handed_over_stays_out``
     - with ``handed_over_o`` high, C and P sit at W counted from O, no resend is due, no LRTY is offered and a
       non-empty buffer is in NORMAL, and nothing is offered or read in the next cycle

``a_gen1_one_class`` is not checked while the credit counts are cleared, because the speed may change in the cycle
in which the link goes down and the counts clear one cycle later. The limit of accepted headers is checked by
``a_window`` and by the checker of ``make test-tx_replay_sva`` (``a_capacity_accept``), which counts the headers
accepted and acknowledged on the unit's ports.

Verification
------------

``make test-tx_replay_smoke`` runs a directed test (``dv/tx_replay_smoke``) with the assertions on, followed by
30,000 cycles of random traffic against a partner model at each speed. The directed part checks the advertisement
after Polling, sequence numbers and slots of first transmissions, refusal without credit, in-order and out-of-order
LGOOD_n, LBAD with one and with no header outstanding, an LBAD during a replay, LCRD_x letter order and the
four-credit limit, the Type 2 class, the advertisement after Recovery across the 15 to 0 wrap, resends held for
credit, both timers at full length, the PENDING_HP_TIMER restart, link reset, a one-cycle link reset followed at
once by U0 entry, and the Gen 1 sequence wrap. The partner model corrupts 4 % of headers, loses 2 % of link
commands and takes the link down now and then. It follows the LBAD, LRTY, three-failure and U0-entry rules, and
checks that every descriptor arrives once, in the order accepted, and is released only after it arrived or by a
link reset. Its expected values come from these rules, not from the design. An LGOOD_n in the same cycle as the
LRTY handshake and an LBAD while the advertisement is awaited only happen with a partner that breaks the rules, and
this test exercises neither. The unit testbench (``make test-tx_replay_directed`` and
``make test-tx_replay_random``), the Rumur model of this pipeline (``make model``) and the formal jobs
(``make formal``) are described in their own documents. The framer model of these testbenches begins every header
it takes before it takes LRTY, so it never withdraws one.

The unit testbench also runs in a build with ``HDRS`` at 16 (``-GHDRS=16``), the buffer of port 0. Its model takes
the credit maximum and the letters from the mode at each link-up and the acceptance limit from the table in
Buffer and pointers. ``make test-tx_replay_x2`` runs these directed cases at x2 on Gen 2:

* seven credits per class after the advertisement, and 40 headers in both classes in turn, which fails unless a
  valid LCRD_G is followed by a valid LCRD_A in each class
* an LCRD2_x out of letter order with five credits held, an eighth LCRD1_x in letter order, and LCRD2_H, each
  expected to pulse ``recovery_o`` once
* fourteen headers outstanding from sequence number 10 across the wrap from 15 to 0, the partner's LGOOD_n sent by
  hand without LGOOD_15, so that LGOOD_0 requests Recovery and the advertisement releases the fourteen once each
  with nothing resent
* the partner keeps every LGOOD_n and still frees its buffers, so LCRD_x keep arriving. The case fails unless
  exactly fifteen headers are outstanding at most and a header with a credit of its class is held back for more
  than 100 cycles at fifteen. PENDING_HP_TIMER then requests Recovery. In one run the partner has received all
  fifteen, and its LGOOD_14 releases them with nothing resent. In the other it has received none, and its
  LGOOD_15 from an oldest entry of 0 must acknowledge nothing, so all fifteen are resent and released once. Both
  runs are repeated on Gen 1 with sixteen entries, where the limit is seven and the advertisement LGOOD_7.
* fourteen headers outstanding and refused from the first, an LBAD sent by hand, and a second LBAD from the partner
  on the sixth resend, so the replay of fourteen is cut short and restarted
* a mode change from x2 to x1 and back through link down, with headers in the buffer at the change. At x1 the
  counts start at four, the letters wrap after D, the LCRD_x checks of the directed test pass at x1 and Gen 1
  accepts seven. Back at x2 the counts start at seven again.
* the acceptance limit (15 at x2), a link reset in mid-traffic and the local header cases.

``make test-tx_replay_x2_random`` runs the random test of the eight-entry build in this build for seeds 11, 23 and
37, where 70 % of the Gen 2 phases come up at x2 and the partner then advertises seven buffers per class.
``make test-tx_replay_x2_ecc`` runs the read-error rounds of ``make test-tx_replay_ecc`` on the sixteen-word buffer.
``make test-tx_replay_x2_sva`` runs the formal harness at seven credits (see the formal document).

``make test-tx_link_lbad`` (``dv/tx_link``) connects this unit to ``lnh_tx_framer``, a pool reader model that
delays a first beat by up to eight cycles, and a parser of ``sym_o``. Each case acknowledges one TP, then queues a
DPH with a 160-byte DPP (the packet in progress) and zero to three headers behind it, and sends LBAD at every
second cycle across that packet's header, data and end, with ``sym_ready_i`` always high and at 70 %. A further
24 cases send a second LBAD after the first resend has begun, while later resends are held. The last 48 cases send
LBAD across the end of that packet while the model accepts a read request only after a stall of 8 to 40 cycles,
so that LRTY withdraws a header whose read request is still waiting. The parsed wire is
checked against the rule of the interface specification, from the stimulus alone: every header ahead of an LRTY
began no later than two cycles after its LBAD reached ``rx_lc_i`` (by ``hdr_start_o``), each LRTY restarts the
order at the oldest unacknowledged header, DL is set after an LRTY exactly on headers that the replay buffer had
offered to the framer by the cycle in which the LBAD acted, every DPH carries its whole DPP ending in DPPEND, and
every accepted header follows the last LRTY in order. The test counts, from
the units' internal state at the LBAD, the headers read out and not yet begun and the framer's phase, and fails
unless every count from zero to two meets every phase (idle, header words, DPP data, DPP end), except two held
during header words, which cannot occur because the packet in progress fills the framer's holding register until
its last header word. Three held cannot occur at all, because the framer holds one header and the replay buffer
one more (output register or read stage), so the cases with three headers queued leave the third unread. The test
also fails unless the framer has withdrawn at least one read before its request was accepted (its read phase
``RdAbortWait``).
