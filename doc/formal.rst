=================
Formal properties
=================

``lnh_rx_ack`` and ``lnh_tx_replay`` are checked with SymbiYosys at PORT 1, and ``lnh_rx_ack`` also at port 0 of
both builds. Each unit is wrapped in a harness
(``formal/lnh_rx_ack_fv.sv``, ``formal/lnh_tx_replay_fv.sv``) that drives every input as the deframer, the framer,
the pool, the scheduler, the LTSSM and the link partner would. A checker module (``formal/lnh_rx_ack_sva.sv``,
``formal/lnh_tx_replay_sva.sv``) rebuilds the expected state from the unit's ports alone, as the unit pages and
the Link layer section of the interface specification describe it, and states the properties. No checker property reads
a signal inside the unit. The strengthening invariants of both proofs and the read-error properties of the
transmit harness do (see Invariants and Read errors).

Every property exists in two forms. With ``LNH_FORMAL`` defined it is a clocked ``assert property`` of one
boolean expression, which Yosys reads through ``read_slang``, and any history it needs is held in registers of
the checker. Without the define the checker holds the same property as concurrent SVA, and it is bound to the
unit in the Verilator tests ``rx_ack_sva``, ``tx_replay_sva``, ``tx_replay_x2_sva`` and ``tx_replay_ecc_sva``
(``dv/formal_sva``). These tests run the same harness with random choices for 200,000 cycles from seed 1.
``rx_ack_sva`` runs two receive harnesses side by side, port 1 of the small build at x1 and port 0 of the large
build with its speed and lane count chosen at each link-up. A run fails if the random partner leads to fewer than
1,000 accepted headers in either receive harness, or to fewer than 2,000 releases, 20 replays, 200 LMP
acknowledgments, 20 resends with a written-back Correction, 20 write-backs that reach a resend already in the read
stage or the output register of ``lnh_tx_replay``, 20 held headers withdrawn by LRTY and 20 headers withdrawn from
the output register or the read stage by LBAD (transmit). ``tx_replay_x2_sva`` runs the harness with ``X2`` at 1
and further fails with fewer than 1,000 cycles in which a class holds seven credits. The receive and transmit tests
also check every invariant of their proof in every cycle. ``tx_replay_ecc_sva`` runs the harness of the read-error jobs (see Read errors) with
the same thresholds. In about one read in five it flips one bit of the word read, in about one in five one bit
of the Correction, and about one flip in 33 is of two bits. After every ``ecc_uncorr_o`` the link goes down, as the port's
RETRAIN request would take it. The run fails with fewer than 200 reads with a corrected word, 20 with a
corrected Correction or 20 uncorrectable reads.

Method
======

The harnesses stamp each header with an identity, so order and duplication are checked on counters instead of
stored headers. The receive harness writes a running record number into DW2 bits 3:0 and uses its low two bits
as the tag. The transmit harness numbers every header it offers, local or not, 0, 1, 2 and so on, and uses the
number as the descriptor. DW2 bits 11:0 carry the number and the choices the header was made from (bits 5:0 the
number, 6 Type 2, 7 DL, 8 local, 9 ITP, 10 DPH, 11 DF). DW0, DW1 with its Correction field and the ITP time stamp
are fixed functions of the number (``formal/lnh_tx_replay_fv_pkg.sv``), so the checker can rebuild the whole
header from DW2. Neither unit interprets these bits, so the stamp does not change what it does.

The receive checker contains a model of the header decision of ``lnh_rx_ack``. It delays each record by two
cycles, so it decides in the same cycle as the unit, and it keeps the expected sequence number, the ignore state,
the failure count, the credits handed out per class, the held slots, the letters, the acknowledgment queue and
the Rx header buffer. Its outputs are compared with the unit's outputs in every cycle. It takes the slot count S
of the port from ``lnh_port_slots``, so its Rx header buffer holds S entries and its acknowledgment queue S + 1,
and its letters wrap after D, or after G while ``x2_i`` is high.

The transmit checker contains a model of the acknowledgment path (``formal/lnh_tx_replay_ref.sv``), written from
the Acknowledgment, Entry to U0 and Local headers sections of the unit page. From the unit's ports it keeps the
number of headers accepted and acknowledged, the sequence number of the oldest, the drain after a link reset, the
wait for the advertisement and the release of the entries it acknowledges, and the headers started since the last
restart of the cursor. It predicts in every cycle whether the oldest entry is acknowledged and so what
``release_o``, ``release_valid_o`` and ``local_ack_o`` must show one cycle later. It also marks each buffered ITP
copy that a write-back has reached. The harness holds a second copy of the model, from which its partner takes
the window for LGOOD_n and its patch stage the sequence numbers.

The checker further keeps how many of the oldest buffered entries have ever been started or taken by the framer,
how many have been taken since the last entry to U0, how many were buffered at the last entry to U0, and how many
have been offered since the last LRTY or entry to U0, counting offers that an LBAD withdrew. It counts the valid
LCRD_x per class (expected letter and a count below the maximum) less the headers sent for the first time in the
current U0 period, which is the credit the partner has actually granted. It takes the maximum from ``x2_i`` at each
entry to U0, four letters (A to D) and four credits at x1 and seven of each (A to G) at x2.

Environment
===========

The receive harness assumes the following.

* Reset is asserted in the first cycle only.
* A link that goes down stays down for at least three cycles. It spends at least four cycles out of U0 before
  each entry to U0, and ``speed_i`` and ``x2_i`` change only while the link is down. ``x2_i`` is high only on
  Gen 2.
* Header records and link commands arrive only while the link is in U0, at most one of them per cycle. Their
  fields are otherwise free: CRC results, K errors, sequence number, type, TT, DL, DF, depth and the replica.
  On Gen 1 the sequence number is below 8 and ``dph_start`` is 0. ``dph_start`` with a good header is only set
  for a DPH with DF clear. Header records can come in consecutive cycles, which covers the headers two and
  three cycles apart of Gen 2x2. With four cycles out of U0 before each entry, no record or link command is in
  the unit at an entry, so the discard of those that are is checked only in simulation (``top_short_recovery``).
* LRTY arrives only after the framer has taken an LBAD since the last LRTY. Every other link command code,
  known or not, can arrive at any time.
* The framer takes link commands only between packets and takes LGOOD_n and LBAD before LCRD_x, so it takes no
  LCRD_x while an acknowledgment is offered. It takes no LCRD_x in the cycle in which a header is decided,
  because a conforming partner cannot use a credit it has not yet received.
* ``slot_free_i`` frees only a slot whose header the router has taken. ``pkt_ready_i`` is free.
* ``periodic_tt_i`` is constant after reset.

The transmit harness assumes the following.

* Reset is asserted in the first cycle only.
* The link moves freely between DOWN, Recovery and U0, with at least one cycle outside U0 before each entry.
  The link stays in U0 in the cycle after a link command arrives, so every command acts in U0. ``speed_i``
  changes only while the link is down.
* The scheduler offers a header in any cycle, of either class, with free DL, DF and DPP flags, or a local header
  (an LMP or an ITP copy, Type 1 without DPP, with free DL).
* The patch stage writes back the Correction of an ITP copy, with the copy's sequence number, two cycles after
  the first symbol of its start set leaves, when its header was taken with ``corr_fixed`` clear. In any other
  cycle it can write back for the sequence number just before the oldest entry, which names a header already
  acknowledged.
* Link commands arrive only in U0 and never in the cycle of ``u0_entry_i``. LBAD, LCRD_x with any letter and
  class, and unrelated codes arrive at any time. LGOOD_n names the sequence number of an entry whose start set has
  begun to leave or the number just before the oldest entry, because a partner can only acknowledge what it has
  received. During the drain after a link reset it names only the number before the oldest entry, because the
  partner has lost its window with the link. On Gen 1 LCRD_x carries the Type 1 encoding.
* The framer holds at most one header. It takes a header only when it holds none and starts it
  (``hdr_start_i``) in a later cycle. The first symbol of the start set leaves in the cycle of the start or in
  any later one, and the framer takes its next header no earlier than three cycles after that symbol. LRTY is
  taken at any time in U0, so a resend can be read out and wait in the unit while the first transmission of the
  same copy has not yet begun to leave. Taking LRTY withdraws the held header unless it starts in that cycle.
  The framer reports a start one cycle after its start set begins, so a start in the cycle of the LRTY handshake
  is one that began before it. The framer drops what it holds when the link leaves U0, and a start set
  whose first symbol has not left by then draws no write-back. ``rty_ready_i``, ``tick_i`` and
  ``wait_credit_i`` are free.

Read errors
-----------

The jobs ``tx_replay_ecc_single`` and ``tx_replay_ecc_double`` run the transmit harness with its ``ERRORS``
parameter at 1 and 2. In these builds ``formal/lnh_secded_dec_flip.sv`` takes the place of ``lnh_secded_dec``
and applies a free input of the harness to the code word it is given. ``word_flip_i`` (157 bits) reaches the
decoder of the buffer word and ``corr_flip_i`` (19 bits) that of the stored Correction. Both decoders sit
directly after the read register of the buffer and that of the Correction, so a flip is an error in the word as
read, new in every read. The harness assumes at most one set bit in each input in every cycle for the
single-error job and at most two for the double-error job, so the double-error job also contains single errors,
and errors in the word and the Correction of one read.

The two jobs do not solve the code in the induction. The stand-in gives the decoder's outcome instead: the data
bits of the word as stored and ``single_o`` for one flipped bit, and the flipped data bits and ``double_o`` for
two. The job ``tx_replay_ecc_decode`` proves that the project's decoder gives exactly this outcome at both
widths (148 and 13 data bits) for the code words of ``lnh_secded_enc`` and every flip of at most two bits, the
148-bit word in two parts (see Not proved). The build copies ``rtl/common/lnh_secded_dec.sv`` under the name ``lnh_secded_dec_core`` for it, with
only the module name changed. ``tx_replay_ecc_sva`` runs the copied decoder itself behind the flips.

The harness takes every word and Correction as stored to be a code word (the read stage holds the encoder's
output for its data bits), as the error-free jobs leave the check bits out, so the flips are the only errors.
From the flips and the model it derives the event each read must raise. A read is not visible at the ports, so
these properties read the read stage of the unit (``rd_pending_q`` and the index of the entry read), and they
take every other input from the model. A read counts when the read stage is full and ``link_reset_i`` is low.
Its stored Correction is decoded when the model has marked the entry as written back and no write-back names the
entry in the cycle of the decode. A read is uncorrectable when either code word
has two flipped bits, and corrected when it is not uncorrectable and either has one.

The unit pages leave three cases open, and the harness expects the following for them.

* A read that an LBAD or the link leaving U0 discards while it is decoded still reports its error, and an
  uncorrectable one still stops the unit. Only ``link_reset_i`` suppresses the report.
* After the stop the link can return to U0 without going down. The unit stays stopped, and LGOOD_n, LCRD_x,
  LBAD and LRTY still act.
* Three or more flipped bits in one code word are not injected. The decoder can take such a word for a
  single-bit error and correct it wrongly.

Properties
==========

.. list-table:: ``lnh_rx_ack``
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Checks
   * - ``p_ack_valid``, ``p_ack_order``
     - ``ack_valid_o`` and ``ack_lc_o`` equal the head of the model's acknowledgment queue in every cycle
       outside link reset. LGOOD_n and LBAD therefore leave in the order of the headers, each once, and an
       acknowledgment is offered in the cycle after its header is decided. After each entry to U0 the first
       command is LGOOD_n for the expected number minus one, modulo 8 or 16.
   * - ``p_ack_room``
     - a header never meets a full acknowledgment queue (the bound of S LGOOD_n and one LBAD per packet)
   * - ``p_events``
     - ``recovery_o``, ``hdr_err_o``, ``seq_err_o``, ``lbad_sent_o`` and ``no_credit_o`` equal the model's
       decision, including the third failure, the missing credit and the Gen 2 DPHSTART without a replica
   * - ``p_bind``
     - one bind per DPH record and per accepted header without DPP, with the model's accept, ``has_dpp`` and tag
   * - ``p_bind_slot``
     - an accepted header is bound to a slot of its class (on Gen 2) that is not held
   * - ``p_pkt_valid``, ``p_pkt_order``
     - ``pkt_o`` presents exactly the accepted headers, each once and in arrival order, with the class, DPP
       flag, DL, DF, depth, source port and the slot of its bind
   * - ``p_crd_bound``
     - every LCRD_x offered carries the next letter of its class (A to D, or A to G at x2) and the Type 1
       encoding on Gen 1, and its class has an owed slot
   * - ``p_credit_sum``
     - credits handed out plus held slots never exceed the slots of a class (one Type 1 and S − 1 Type 2 on
       Gen 2, three on Gen 1)
   * - ``p_crd_link``
     - LCRD_x is offered only after an entry to U0 since the link came up, and never in the cycle of
       ``u0_entry_i``
   * - ``p_crd_progress``
     - an owed credit is offered within three cycles
   * - ``p_rx_lc``
     - every known link command except LRTY appears on ``rx_lc_o`` one cycle after it arrives, and nothing else

.. list-table:: ``lnh_tx_replay``
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Checks
   * - ``p_release``
     - ``release_valid_o`` and ``release_o`` equal the model in every cycle, so every descriptor is released once,
       in the order accepted, one cycle after its header is acknowledged by LGOOD_n or an advertisement or is
       discarded by the drain, and a local header releases nothing
   * - ``p_local_ack``
     - ``local_ack_o`` equals the model in every cycle. It pulses one cycle after an LMP is acknowledged, never
       for an ITP copy and never for a header discarded by the drain.
   * - ``p_release_sent``
     - outside link reset and its drain, a header is acknowledged only after it was started
   * - ``p_idle``
     - ``idle_o`` only when every accepted header has been acknowledged
   * - ``p_capacity``
     - at most min(``HDRS``, 15) headers are buffered, and a header is accepted only below that count on Gen 2
       and below min(``HDRS``, 7) on Gen 1. The harness has eight entries, and sixteen in
       ``tx_replay_x2_sixteen`` and ``tx_replay_switch_sixteen`` (see Sequence window of port 0).
   * - ``p_hdr_order``
     - every header taken by the framer is buffered and follows the previous one, and after each LRTY or entry
       to U0 the first header is the oldest entry
   * - ``p_hdr_seq``
     - the sequence number in the LCW is the one given at acceptance, counting from 0 after each link reset
   * - ``p_first_in_order``
     - a header offered without the resend flag is the next entry never offered before
   * - ``p_resend_dl``
     - when a header is first offered, the resend flag is set exactly on an entry offered before, withdrawn
       offers included, or buffered at the last entry to U0. DL equals the entry's DL or the resend flag, and
       the slot is the descriptor divided by two.
   * - ``p_hdr_body``
     - DW0 to DW2 of every header taken are those accepted, except that the Correction field of an ITP copy holds
       the written-back value once a write-back has named the copy while it was buffered. ``corr_fixed``, ``itp``,
       the time stamp, ``has_dpp`` and ``dph_start`` follow the entry. A write-back that names an acknowledged
       header or arrives during the drain changes nothing.
   * - ``p_corr_resend``
     - a header offered with ``corr_fixed`` set carries the resend flag
   * - ``p_credit``
     - each credit count stays at or below the maximum (four, seven at x2) and at or below the credit granted
       since the last entry to U0,
       the granted credit never goes below zero (no header is sent without a credit), and on Gen 1 both counts
       are equal
   * - ``p_accept_credit``
     - a header is accepted only when its class has a credit
   * - ``p_u0_only``
     - a header or LRTY is offered only if the link was in U0 in the previous cycle and is not entering U0
   * - ``p_hdr_held``, ``p_rty_held``
     - an offered header or LRTY stays unchanged until taken while the link stays in U0. An offered header is
       withdrawn in the cycle after an LBAD acts.
   * - ``p_rty_after_lbad``
     - LRTY is offered only after an LBAD acted in U0 outside the advertisement wait and drop since the last
       LRTY or entry to U0
   * - ``p_withdraw``
     - from the cycle after such an LBAD acts until its LRTY is taken, no header is offered
   * - ``p_rty_prompt``
     - over the same cycles LRTY is offered while the link stays in U0
   * - ``p_offer_oldest``
     - the first header offered after each LRTY or entry to U0 is the oldest unacknowledged one, so a header
       offered after a withdraw is the oldest
   * - ``p_offer_once``
     - no header is offered twice between two LRTYs or entries to U0, counting offers that were withdrawn
   * - ``p_hdr_progress``
     - a header accepted when every older entry has been offered and no replay is pending is taken within
       three cycles in which the framer is ready, unless an LBAD acts, the link leaves U0 or ``ecc_uncorr_o``
       pulses

The read-error jobs add the following properties, which the harness states (``formal/lnh_tx_replay_fv.sv``)
because they need its flips.

.. list-table:: ``lnh_tx_replay``, read errors
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Checks
   * - ``p_read_corrected``
     - ``ecc_corr_o`` pulses in the cycle after every corrected read and in no other cycle, so once per read
       with a single-bit error in the word, the Correction or both
   * - ``p_read_uncorrectable``
     - ``ecc_uncorr_o`` pulses in the cycle after every uncorrectable read and in no other cycle. It never pulses
       in the single-error job.
   * - ``p_read_offer``
     - every header offered, not only every header taken, has the body and sequence number that ``p_hdr_body``
       and ``p_hdr_seq`` require, so a corrected read leaves as if it had no error
   * - ``p_read_halt``
     - no header is offered from the cycle in which an uncorrectable read is decoded until ``link_reset_i``
   * - ``p_read_halt_accept``
     - ``pkt_ready_o`` stays low from the cycle after an uncorrectable read until ``link_reset_i``

All properties of the error-free jobs stay in both read-error jobs, so the release, acknowledgment, credit and
LRTY rules also hold while the unit is stopped.

Sequence window of port 0
=========================

The job ``tx_replay_x2`` runs the harness above with ``X2`` at 1 on Gen 2, so ``x2_i`` is high and the partner's
LCRD_x carry any of the eight letters, with the letters A to G in order. ``tx_replay_x2_sva`` is its simulation
twin. The harness keeps eight buffer entries, where the acceptance limit is the buffer and not the sequence
window.

The job ``tx_replay_x2_sixteen`` runs the same harness with ``HDRS`` at 16, the buffer of port 0, so every
property and invariant of ``tx_replay_x2`` is proved with up to fifteen unacknowledged headers and the
acceptance limit is the Gen 2 window. ``tx_replay_switch_sixteen`` does the same with the speed chosen while
the link is down, Gen 1 at x1 or Gen 2 at x2, so the Gen 1 limit of seven headers and the change of window
across a link reset are covered too. The harness, the checker and the model take ``HDRS`` as a parameter and
size the entry arrays, indices and offsets from it. Gen 2 at x1 with sixteen entries is proved for the window
and credit bounds alone (below). Both jobs take longer than a job of ``make ci`` may, so they run in
``make formal`` and alone with ``make formal-tx_replay_sixteen``, and their wall-time limit is 1,800 s.

The job ``tx_replay_x2_window`` checks the window with sixteen entries (``HDRS`` 16), the buffer of port 0.
Its harness ``formal/lnh_tx_replay_window_fv.sv`` leaves every input of the unit free in every cycle: headers of
either class, every link command code at any time, starts, ends, write-backs and ready inputs. Only the link is
modelled. It moves freely between DOWN, Recovery and U0 and chooses Gen 1 or Gen 2, x1 or x2 (x2 only on Gen 2),
while it is down. ``formal/lnh_tx_replay_window_dec.sv`` takes the place of the decoder, passes the data bits and
reports a corrected or an uncorrectable error on any read as two free inputs choose, so the proof does not depend
on what the buffer holds. The job states these properties on signals inside the unit.

.. list-table:: ``lnh_tx_replay`` with sixteen entries
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Checks
   * - ``p_window``
     - outside the drain of a link reset, W − O never exceeds the window of the speed (15 on Gen 2, 7 on
       Gen 1)
   * - ``p_accept_in_window``
     - a header is accepted only while W − O is below that window
   * - ``p_credit_t1``, ``p_credit_t2``
     - each credit count stays at or below the maximum taken at the last entry to U0 (four, seven at x2)
   * - ``p_letter``
     - each expected letter stays within the letters of that mode
   * - ``i_pointers``, ``i_state``, ``i_drop``
     - invariants: S ≤ C ≤ W from O and W − O ≤ 16, the state code is one in use, and in ADV_DROP the drop
       end lies after O and within the buffered entries
   * - ``i_ready``, ``i_ready_class``
     - invariants: a ready flag implies NORMAL, W − O below the limit and a credit of its class

Because nothing but the link is constrained, these properties hold for any partner, including one that loses
LGOOD_n and still returns LCRD_x. A copy of the harness with the Gen 2 window lowered to 14, run once outside
the project, fails ``i_ready`` in the base case at step 21, where the unit is ready to accept a fifteenth header,
so the limit of fifteen is reached in this environment and the properties are not vacuous.

Invariants
==========

The receive and the transmit properties are proved by k-induction, which needs every reachable relation between the unit, the
model and the checker that can persist for more than three cycles stated as an invariant. The invariants are in
``formal/lnh_rx_ack_fv.sv`` and ``formal/lnh_tx_replay_fv.sv``. Like the properties they are one-expression
assertions in the formal jobs and concurrent SVA in ``rx_ack_sva`` and ``tx_replay_sva``, so they are checked in
simulation too. They are the only assertions that read signals inside the unit (pointers, state, side arrays, the
buffer words and the read and output stages).

.. list-table:: ``lnh_rx_ack``
   :header-rows: 1
   :widths: 24 76

   * - Invariant
     - States
   * - ``i_ack``
     - the unit's acknowledgment queue has the checker's count, at most S + 1, its pointers lie within the ring
       and are the count apart, and the ring read from the read pointer holds the checker's queue
   * - ``i_rx``
     - the Rx header buffer holds the checker's entries and then the header accepted in the cycle before, with
       consistent pointers and flags, each entry in a slot of its own, and the held slots are exactly the slots of
       the buffer's entries and those the router holds
   * - ``i_state``
     - the expected number, the ignore state, the failure count, ``active_q`` and the letters of both classes equal
       the checker's
   * - ``i_slots``
     - the held slots are the checker's plus the one bound in this cycle, no slot is held and advertised, only
       slots of the mode are advertised, and the advertised slots per class match the checker's credit counts
   * - ``i_offer``
     - an offered LCRD_x names an owed slot of the mode, carries the letter of its class and follows an entry
       to U0
   * - ``i_pipe``
     - the two check stages hold the checker's records, with the same sequence number, checks, DPP flag, tag and
       stamp
   * - ``i_credit``
     - outside link reset, the LGOOD_n in the queue plus the credits out never exceed the slots of the mode
       (S on Gen 2, three on Gen 1), the queue holds only LGOOD_n and at most one LBAD, last, and from an LBAD
       to its LRTY the ignore state is set with no LRTY in the check stages

``i_credit`` carries the argument behind ``p_ack_room``. The harness's framer takes LCRD_x only with no
acknowledgment waiting, so every LGOOD_n queued since the queue was last empty used a credit that was out
then.

The transmit invariants are the following.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Invariant
     - States
   * - ``i_model_copy``
     - the harness's copy of the model and its partner and framer counters equal the checker's
   * - ``i_window``
     - O and W are the low bits of the model's acknowledged and accepted counts, at most min(``HDRS``, 15)
       entries are buffered (min(``HDRS``, 7) on Gen 1 outside the drain), the sequence numbers, the captured
       LGOOD_n and the registered release and ``local_ack_o`` equal the model's
   * - ``i_mode``
     - the state code is one of the seven in use, DRAIN, ADV_WAIT and ADV_DROP and the held U0 entry equal the
       model's state, S is the model's count of starts since the restart, the drop end lies within the started
       entries, an awaited advertisement names a started entry or the one before the oldest, OFF never follows a
       cycle in U0, no LBAD waits to act in DRAIN, and no LGOOD_n or LCRD_x waits there before the U0 entry that
       the drain holds, and the kept advertisement of the drain equals the model's
   * - ``i_pointers``
     - S ≤ C ≤ P ≤ W and E ≤ W from O, at most one header in the read stage and the output register together,
       LRTY offered exactly in the LRTY state, an LBAD behind LRTY, and an LBAD waiting for its LRTY only in
       LRTY or OFF
   * - ``i_state_pointers``
     - the pointers each state allows (C and E at O in DRAIN, C and P at O and E at W while the advertisement is
       awaited or applied, P at W and E ≤ C in NORMAL, C ≤ E in REPLAY and LRTY, nothing in the read stage or
       the output register in LRTY, and P at W or E at W while sending)
   * - ``i_entries``
     - every buffered word, descriptor, class, local and ITP flag is the one accepted for its number, with the
       sequence number O's plus its offset outside the drain, the written-back Correction and flag match the
       model, and an ITP copy started before has its Correction or a write-back on its way. Only the data bits of
       a word and of a Correction are compared.
   * - ``i_flight``
     - a header in the read stage or the output register is the entry at C - 1, started after S, while sending
       and after a cycle in U0, and the output register holds exactly the header formatted from that entry
   * - ``i_sent``
     - the checker's counts of entries offered before and buffered at the last entry to U0 against C and E. In
       NORMAL every entry before C has been offered except the one in flight, in LRTY and REPLAY E is the larger
       of the two counts, and a header in flight has the resend flag exactly as ``p_resend_dl`` requires when it
       is offered
   * - ``i_credit``
     - the letters in ``lnh_tx_credit`` and, while the link is up after its entry, the lane count on ``x2_i``
       equal the checker's, and per class the credit granted less the headers taken in this U0
       period equals the count plus the entries that consumed a credit and have not yet been taken. In DRAIN
       the credit granted equals the count, and both are zero before the held U0 entry. A header held
       by the framer was taken in this U0 period. A ready flag implies a credit, NORMAL and room.
   * - ``i_framer``
     - a header held by the framer is the entry at S, C - S is the number held or in flight in NORMAL and REPLAY
       and at least the number held in LRTY, where C still counts the withdrawn headers, and a started header
       whose first symbol has not left is the last one started, or an acknowledged resend
   * - ``i_patch``
     - a write-back on its way names a buffered ITP copy whose first symbol has left, with its sequence number,
       and the framer takes no header before it arrives
   * - ``i_history``
     - the checker's registered offer and LRTY history matches the unit, nothing is in flight in the cycle after
       a withdraw, C follows the last header taken in NORMAL and REPLAY, and in LRTY the last header taken is the
       held one or the last one started
   * - ``i_offer``
     - the checker's count of entries offered since the last restart is C less the header in the read stage and
       a header not yet offered in an earlier cycle in NORMAL and REPLAY, zero in DRAIN, ADV_WAIT and ADV_DROP,
       and at most C in LRTY
   * - ``i_watch``
     - a watched header is at or after C in NORMAL, and its wait plus the ready cycles it still needs stays within
       three
   * - ``i_ecc``
     - in the error-free jobs the unit has not stopped on an uncorrectable error, and ``ecc_corr_o`` and
       ``ecc_uncorr_o`` stay low. In the single-error job the unit has not stopped and ``ecc_corr_o`` follows the
       harness. In the double-error job the unit is stopped exactly from the cycle after an uncorrectable read
       to the link reset, and while it is stopped nothing is in flight, both ready flags are low and no header is
       watched after the cycle of ``ecc_uncorr_o``.

The read dropped by an uncorrectable error stays counted in C until the next LRTY or entry to U0, so in the
double-error job ``i_sent``, ``i_credit``, ``i_framer``, ``i_history`` and ``i_offer`` count it with the header in
flight, and in LRTY and REPLAY E can be one more than ``i_sent`` allows otherwise. In ``tx_replay_ecc_sva`` the
assertion ``a_code`` further checks in every cycle that every buffered word and written-back Correction is a code
word of ``lnh_secded_enc``.

Results
=======

``make formal`` runs every job, two at a time, and fails on any failure, error, time-out or undecided proof. A
job that runs past its limit of wall time (600 s for the receive jobs, 900 s for the transmit jobs, 600 s
for the slot state jobs and 1,800 s for the line queue jobs) is stopped and counts as failed. The bank arbiter jobs have no limit. Jobs listed in ``formal/known_failing.txt`` are
reported as known failures and do not fail the target, and the list is empty. A
proof with ``abc pdr`` or with k-induction in ``smtbmc`` (bitwuzla) holds for every depth. ``formal/rules.mk``
reports a job run with ``mode bmc`` as bounded to its depth, as the seven jobs of the writer's line queue are
(see Pool writer line queue). Every other job is a proof. Every
property of a unit is in every job of that unit, and the read-error jobs of ``lnh_tx_replay`` add their own.

The times are those of one ``taskset -c 2-7 make formal`` run, two jobs in parallel, which took 1,062 s (17
minutes 42 seconds) in all, with the withdraw on LBAD in ``lnh_tx_replay`` and its proof. The machine was shared
with other jobs, and for the first 9 minutes with a ``make model`` run on the same cores, at a one-minute load
average between 21 and 38 on eight cores, so each job got less than its core. In an earlier run, with
``rx_ack_switch`` still bounded, ``rx_ack_gen1`` took 733 s, which is why the receive jobs have the longer limit.

On the RTL with the start hold for acknowledgments and the pick of a cut-through DPH after its first beat, a
``taskset -c 2-7 make -j2 formal`` run at a load average near 7 proved every job unbounded in 371 s.

With SECDED on the Tx header buffer, only the three transmit jobs were run again
(``taskset -c 0-4 make -j2 build/formal/tx_replay_gen1.line build/formal/tx_replay_gen2.line
build/formal/tx_replay_switch.line``, at a load average near 15 on eight cores). They proved unbounded
in 172 s (``tx_replay_gen1``), 294 s (``tx_replay_gen2``) and 196 s (``tx_replay_switch``) of wall time, 369 s in
all. The receive and arbiter jobs, whose sources did not change, were not run again.

With the read-error jobs, each job was run alone through its own target (``make
build/formal/tx_replay_ecc_decode.line`` and so on), one at a time, at a load average between 15 and 20 on eight
cores. The three read-error jobs proved unbounded in 26 s (``tx_replay_ecc_decode``), 151 s
(``tx_replay_ecc_single``) and 98 s (``tx_replay_ecc_double``) of wall time. A job of ``make ci`` may take
120 s, so ``tx_replay_ecc_decode`` and ``tx_replay_ecc_double`` are in ``FORMAL_JOBS`` and
``tx_replay_ecc_single`` is not. It runs alone with ``make formal-tx_replay_ecc_single``, and an earlier run of
it on a slightly different harness took 117 s. The error-free transmit jobs, whose harness and checker changed
with them, proved unbounded in 157 s (``tx_replay_switch``), 80 s (``tx_replay_gen1``) and 121 s
(``tx_replay_gen2``). The other jobs were not
run again, and no full ``make formal`` run was made.

With ``x2_i``, ``HDRS`` and ``lnh_tx_credit``, the transmit jobs were run one at a time (``make -j1
build/formal/tx_replay_x2_window.line build/formal/tx_replay_x2.line`` and so on), beside simulations on a second
core, at a load average between 10 and 12 on eight cores. The seven transmit jobs of ``FORMAL_JOBS`` proved unbounded in
63 s (``tx_replay_gen1``), 103 s (``tx_replay_gen2``), 104 s (``tx_replay_switch``), 198 s (``tx_replay_x2``),
2 s (``tx_replay_x2_window``), 13 s (``tx_replay_ecc_decode``) and 94 s (``tx_replay_ecc_double``) of wall time,
with 57, 98, 99, 103, 1, 13 and 94 s of process time, 9 minutes 44 seconds in all. An earlier run of
``tx_replay_x2`` alone, beside ``tx_replay_gen2``, took 74 s. ``make formal-tx_replay_ecc_single`` proved
unbounded in 211 s of wall time (105 s of process time). The receive, arbiter and slot jobs were not run again.

With the Tx header buffer in ``lnh_tx_hdr_buf`` and ``HDRS`` in the harness, the eight transmit jobs were run
again through their targets (``make -j2 build/formal/tx_replay_gen1.line`` and so on), two at a time, at a load
average near 26 on eight cores. They proved unbounded in 125 s (``tx_replay_gen1``), 212 s (``tx_replay_gen2``),
123 s (``tx_replay_switch``), 224 s (``tx_replay_x2``), 2 s (``tx_replay_x2_window``), 32 s
(``tx_replay_ecc_decode``), 222 s (``tx_replay_ecc_double``) and 171 s (``tx_replay_ecc_single``) of wall time,
with 52, 88, 69, 115, 1, 16, 109 and 95 s of process time. ``tx_replay_x2_sixteen`` and
``tx_replay_switch_sixteen`` were each run by themselves through ``sby``, beside simulations, and proved
unbounded in 694 s and 793 s of wall time (450 s and 443 s of process time). The receive, arbiter, slot and
line queue jobs were not run again.

The receive jobs were run again with the invariants of ``lnh_rx_ack`` and the port 0 jobs, by themselves
(``make -j2 build/formal/rx_ack_gen1.line`` and the other six receive jobs, on two cores of a machine shared
with other jobs), after ``abc pdr`` on the x2 harness without the invariants had not finished in 23 minutes and was
stopped. Every receive job proved unbounded, the seven in 62 s of wall time together. The times of the receive
rows below are from that run. The other jobs were not run again.

The jobs of ``FORMAL_JOBS`` also run in the job pool of ``make ci``, which prints one line per job as
``make formal`` does and fails on the same results.

.. list-table::
   :header-rows: 1
   :widths: 22 28 14 24 12

   * - Job
     - Speed
     - Engine
     - Result
     - Time (s)
   * - ``rx_ack_gen1``
     - Gen 1, port 1 of the small build
     - smtbmc, k-induction of depth 4
     - proved
     - 10
   * - ``rx_ack_gen2``
     - Gen 2, port 1 of the small build
     - smtbmc, k-induction of depth 4
     - proved
     - 8
   * - ``rx_ack_switch``
     - either, chosen at each link-up, port 1 of the small build
     - smtbmc, k-induction of depth 4
     - proved
     - 8
   * - ``rx_ack_x2``
     - Gen 2x2, port 0 of the large build (five slots)
     - smtbmc, k-induction of depth 4
     - proved
     - 21
   * - ``rx_ack_x2_switch``
     - Gen 1x1, Gen 2x1 or Gen 2x2, chosen at each link-up, port 0 of the large build
     - smtbmc, k-induction of depth 4
     - proved
     - 19
   * - ``rx_ack_x2_small``
     - Gen 2x2, port 0 of the small build
     - smtbmc, k-induction of depth 4
     - proved
     - 9
   * - ``rx_ack_x2_seven``
     - Gen 2x2, port 0 with seven Type 2 slots (the small build with ``up_type2`` of 7, in no build), so that
       seven credits of a class can be out
     - smtbmc, k-induction of depth 4
     - proved
     - 22
   * - ``tx_replay_gen1``
     - Gen 1
     - smtbmc, k-induction of depth 3
     - proved
     - 169
   * - ``tx_replay_gen2``
     - Gen 2
     - smtbmc, k-induction of depth 3
     - proved
     - 228
   * - ``tx_replay_switch``
     - either, chosen while down
     - smtbmc, k-induction of depth 3
     - proved
     - 176
   * - ``tx_replay_x2``
     - Gen 2 at x2, seven credits
     - smtbmc, k-induction of depth 3
     - proved (run above)
     - 198
   * - ``tx_replay_x2_window``
     - either, x1 or x2, chosen while down (sixteen entries)
     - smtbmc, k-induction of depth 3
     - proved (run above)
     - 2
   * - ``tx_replay_x2_sixteen``
     - Gen 2 at x2, seven credits, sixteen entries
     - smtbmc, k-induction of depth 3
     - proved, in ``make formal`` only
     - 694
   * - ``tx_replay_switch_sixteen``
     - Gen 1 or Gen 2 at x2, chosen while down, sixteen entries
     - smtbmc, k-induction of depth 3
     - proved, in ``make formal`` only
     - 793
   * - ``tx_replay_ecc_decode``
     - none (decoder alone)
     - smtbmc, k-induction of depth 3
     - proved
     - 26
   * - ``tx_replay_ecc_single``
     - either, chosen while down
     - smtbmc, k-induction of depth 3
     - proved, outside ``make formal``
     - 151
   * - ``tx_replay_ecc_double``
     - either, chosen while down
     - smtbmc, k-induction of depth 3
     - proved
     - 98

The transmit jobs use k-induction of depth 3: the properties and invariants hold in the first three cycles from
reset, and any three consecutive cycles in which they all hold are followed by a cycle in which they hold. The
receive jobs do the same with four cycles.

Every receive job includes deferred DPHs (type DPH, DF set, framed by HPSTART), so the checker also covers their
credit class, which follows the header type and the TT rule.

Pool bank arbitration
=====================

``lnh_buf_arb`` is the arbiter of one pool bank. The harness ``formal/lnh_buf_arb_fv.sv`` lets every requester
raise a request in any cycle and hold it until it is granted, as the writers and readers of ``lnh_buf`` do. The
checker ``formal/lnh_buf_arb_sva.sv`` counts the cycles each request waits without a grant and states that no
request of port 0's writer (requester 0) or reader (requester NUM_REQ/2) waits more than 4·BANKS - 1 cycles and
no other request more than M + ⌈M/3⌉ - 1 cycles (M = NUM_REQ - 2), that at most one requester is granted, only a
requester that asks, that some requester is granted in every cycle with a request, and that ``grant_idx_o``
names the granted one. The properties exist in both forms, as for the link units. The Verilator test
``buf_arb_sva`` binds the concurrent form to the harness for bank 1 of the small build and bank 3 of the large
build and runs 200,000 cycles of random load from seed 1. It fails if fewer than 50,000 grants are seen or if no
request of either class waits at least half its bound. In the run of ``make test-buf_arb_sva`` every bound was
reached exactly (13 and 21 cycles for the others, 7 and 15 for port 0).

.. list-table::
   :header-rows: 1

   * - Job
     - Requesters, banks, bank
     - Engine
     - Result
   * - ``buf_arb_four_bank0``
     - 4, 2, 0
     - abc pdr
     - proved unbounded
   * - ``buf_arb_four_bank1``
     - 4, 2, 1
     - abc pdr
     - proved unbounded
   * - ``buf_arb_small``
     - 12, 2, 1 (the small build)
     - abc pdr
     - proved unbounded
   * - ``buf_arb_large``
     - 18, 4, 3 (the large build)
     - abc pdr after ``scleanup``, ``dc2`` and ``scorr``
     - proved unbounded

On the present RTL each job was run once through its own rule (``make build/formal/buf_arb_small.line`` and so
on), at a load average near 15 on eight cores. They took 0 s (``buf_arb_four_bank0``, ``buf_arb_four_bank1``),
19 s (``buf_arb_small``) and 338 s (``buf_arb_large``) of wall time. ``buf_arb_large`` now reduces the model
first, merging only signals proved equal from reset, so the proof holds for the model as written. Side by side
on one tree the reduced job took 143 CPU s against 542 (``doc/verification.rst``, Formal engines and shared
binaries).

The wait bounds say how long one request waits. The pace of a requester that is behind, a line every four cycles
for port 0, follows from the order of the owned cycles over the banks (``doc/units/buf.rst``, Bank arbitration),
which the arbiter proof does not state. It is covered by the writer jobs below that use the arbiters themselves
(``small_arbiters``, ``large_arbiters``), and for the readers by the unit testbench, which checks the owned cycle
of every bank in every cycle and times a 1,024-byte read by port 0 under full load (``buf_x2``).

Pool slot state
===============

``lnh_buf_slots`` holds the slot state of the pool: which slots are held, which descriptors are live, whether
the writer of a slot is still open, and the status that the readers follow. It decides when a slot is free again
(``slot_free_o``), which is when the credit of its buffer goes back to the ingress. The harness
``formal/lnh_buf_slots_fv.sv`` plays every neighbour of the unit inside ``lnh_buf``. The checker
``formal/lnh_buf_slots_sva.sv`` rebuilds the expected state of every slot from the unit's ports alone, following
the Slot state and release section of the packet buffer page and the Packet release section of the interface
specification, and states the properties. No property reads a signal inside the unit. The properties exist in
both forms, as for the link units.

For each slot the checker keeps whether a packet is bound to it, the two descriptors, whether its writer is open,
and the bad flag, length and line count that the page gives. A packet has ended in the cycle in which both
descriptors are released, the writer has closed and no reader is on the slot, a read starting in that cycle
included. The packet then leaves the slot, and the slot must pulse ``slot_free_o`` in the next cycle.

Environment
-----------

The harness assumes the following.

* Reset is asserted in the first cycle only.
* Each ingress binds only its own slots (``PORT0_SLOTS`` on port 0, three on every other port, one for the
  controller). It accepts a bind only for a
  slot whose ``slot_free_o`` it has seen since its last accepted bind of that slot, counting a pulse in the same
  cycle, which is more than ``lnh_rx_ack`` allows. A rejected bind names any slot.
* Each writer commits and reports its bytes only for a slot that it holds open, which is a slot bound with
  ``has_dpp`` while its port was up, until the commit with ``last``. Lines are committed in order, at most 32,
  and every commit writes a line, closes the slot or both. Byte counts, lengths and the bad flag are free. The
  open slots of one writer may close in any order, which is more than the writer does.
* The router writes the header store once per bound packet, at most once per cycle, in a cycle after the bind
  and while the primary descriptor is still live. ``copy`` is free.
* A release names a live descriptor that is not being set in the same cycle, and two sources never release the
  same descriptor in one cycle, as the assertions of the unit require.
* A reader starts when it is idle or in the cycle its read ends, on any slot whose ingress has not yet seen it
  freed. This covers a start on a live descriptor and also a start after the last release, which the rule that
  counts a read starting in the cycle is there for. ``read_uncorr_i`` is raised only while the reader is busy.
* ``port_down_i`` and ``cut_lines_i`` change freely.

Properties
----------

.. list-table:: ``lnh_buf_slots``
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Checks
   * - ``p_bind_exclusive``
     - a slot is bound only after the packet bound to it before has ended. The ingress binds on
       ``slot_free_o``, so a slot freed while in use is bound to a second packet, and this property fails.
   * - ``p_free_once``
     - ``slot_free_o`` pulses only in the cycle after the packet has ended, so at most once per bind, and never
       while a descriptor is live, the writer is open or a reader is on the slot
   * - ``p_free_progress``
     - ``slot_free_o`` pulses in the cycle after the packet has ended. With ``p_free_once`` the credit of every
       bind comes back exactly once, two cycles after the last release, the closing commit or the last cycle
       with a reader on the slot, whichever comes last.
   * - ``p_live``
     - ``slot_live_o`` shows in every cycle whether either descriptor of the slot is live, so a released slot is
       shown dead until it is bound again and an early start of a reader gives it up
   * - ``p_closed``
     - while a packet is bound, ``closed`` is set exactly when its writer has closed, or from the bind on when the
       bind had no DPP or came while the port was down. A slot never closes ahead of its writer.
   * - ``p_bad``
     - while a packet is bound, ``bad`` is set by a bind with DPP during port down, a closing commit with ``bad``
       or an uncorrectable line read from the slot, and by nothing else since the bind
   * - ``p_len``
     - while a packet is bound, ``len`` is 0 from the bind, then the writer's byte count, and the closing
       commit's length once closed
   * - ``p_lines``
     - while a packet is bound, ``lines_o`` counts the lines committed since the bind
   * - ``p_cut_ready``
     - while a packet is bound, ``cut_ready`` is set exactly when the slot is closed or ``len`` is at least 32
       times ``cut_lines_i`` of the previous cycle
   * - ``p_begun``
     - while a packet is bound, ``begun`` is set exactly when the writer reports bytes for the slot in this cycle
       or ``len`` is not zero

Every property is stated for every slot, and every property is in every job.

Results
-------

.. list-table::
   :header-rows: 1

   * - Job
     - Ports, slots, release sources
     - Engine
     - Result
     - Time (s)
   * - ``buf_slots_one_port``
     - 1, 4, 4 (the smallest size)
     - abc pdr
     - proved unbounded
     - 6 (3)
   * - ``buf_slots_port0_five``
     - 1, 6, 4 (port 0 with the five slots of the large build)
     - abc pdr
     - proved unbounded
     - 26 (6)
   * - ``buf_slots_small``
     - 5, 16, 12 (the small build)
     - abc pdr
     - proved unbounded
     - 93 (56)
   * - ``buf_slots_large``
     - 8, 27, 18 (the large build, five slots on port 0)
     - abc pdr
     - proved unbounded, outside ``make formal``
     - 826 (195)

The times are wall time and, in parentheses, processor time as SymbiYosys reports it. ``buf_slots_one_port`` and
``buf_slots_small`` come from one ``taskset -c 0-4 make formal`` run of all twelve jobs of ``FORMAL_JOBS``, two at a
time, on a machine shared with other jobs at a load average near 16. Every job passed and the run took 1,126 s.
With the slot owners taken from ``PORT0_SLOTS``, the same two jobs were run again through their rules and proved
unbounded in 11 s and 143 s of wall time at a load average near 15. The slot state jobs have a limit of 600 s,
several times their run time, so that a loaded machine does not stop them.

The harness picks a slot with three bits per ingress and takes the slot owners from ``PORT0_SLOTS``, as
``lnh_buf_slots`` does. ``buf_slots_port0_five`` gives port 0 the five slots of the large build next to the
controller's slot and is part of ``FORMAL_JOBS``. ``buf_slots_large`` has the whole layout of the large build, 27
slots with five on port 0. It is not in ``FORMAL_JOBS``, because on a loaded machine it takes longer than the
limit of the other jobs. It runs alone with ``make formal-buf_slots_large``, with a limit of 1,800 s. The times
of both jobs come from one run each through their rules (``make build/formal/buf_slots_port0_five.line`` and
``make formal-buf_slots_large``) at a load average between 15 and 28 on eight cores. The large job then had a limit
of 900 s and came within 74 s of it, which is why the limit was doubled.

The Verilator test ``buf_slots_sva`` binds the concurrent form to the harness at one port and at the small build
and runs 200,000 cycles of random choices from seed 1. The rates of binds, releases, reads and port down change
every 1,000 cycles. The test fails if either size sees fewer than 5,000 free pulses, or fewer than 50 cycles in
which only a reader holds back a free, binds during port down, header store writes with ``copy`` or
uncorrectable lines marked on a bound slot. The assertions of the unit itself are on in this test.

Deliberate test faults
----------------------

The faults below were planted one at a time in a copy of ``lnh_buf_slots.sv`` outside the project and run once
in the job ``buf_slots_one_port``, and again in a bounded ``smtbmc`` run of 16 cycles to list every property that
fails in the first failing cycle. They are deliberate test bugs and are not part of the project. Two of the
copies were also run in ``buf_slots_sva``. With a reader not counted the test stopped after about 16,500 cycles
on the unit's own assertion ``a_no_free_while_read``, and with ``begun`` only from the length it stopped after
about 4,500 cycles on ``a_begun`` of the checker.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Fault in the copy
     - Job ``buf_slots_one_port``, failing at the end of its trace
     - Bounded run, first failing cycle from reset and properties
   * - ``held_q`` not cleared by the free, so the credit comes back again in every later cycle
     - ``p_bind_exclusive``, ``p_free_once``
     - 6: ``p_free_once``
   * - a reader on the slot not counted
     - ``p_free_progress``
     - 5: ``p_free_once``
   * - a read starting in the cycle not counted
     - ``p_bind_exclusive``, ``p_free_once``
     - 5: ``p_free_once``
   * - ``live[2s+1]`` left out of the free condition
     - ``p_free_progress``
     - 6: ``p_free_once``
   * - a bad slot never freed, so its credit is lost
     - ``p_free_progress``
     - 5: ``p_free_progress``
   * - a bind with DPP during port down leaves the writer open
     - ``p_free_progress``
     - 5: ``p_free_progress``
   * - a bind with DPP during port down leaves the slot not closed
     - ``p_closed``
     - 3: ``p_closed``
   * - a closing commit that also writes a line does not close
     - ``p_bad``
     - 4: ``p_bad``
   * - ``bad`` kept from the previous packet at a bind
     - ``p_bad``
     - 6: ``p_bad``
   * - an uncorrectable line read does not set ``bad``
     - ``p_bad``
     - 5: ``p_bad``
   * - the closing commit's length ignored
     - ``p_begun``, ``p_len``
     - 4: ``p_begun``, ``p_len``
   * - the line count kept at a bind
     - ``p_lines``
     - 6: ``p_lines``
   * - ``cut_ready`` only above the threshold
     - ``p_cut_ready``
     - 3: ``p_cut_ready``
   * - ``begun`` only from the length
     - ``p_begun``
     - 3: ``p_begun``
   * - a header store write with ``copy`` sets ``live[2s]`` instead of ``live[2s+1]``
     - ``p_free_progress``
     - 5: ``p_live``
   * - releases of the last source ignored
     - ``p_free_progress``, ``p_live``
     - 4: ``p_live``

Cases
-----

The page and the unit disagree or the page is silent in these cases. The properties follow the page where it
speaks.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Stimulus
     - Expected from the page
     - Observed, proved
   * - last release and closing commit in cycle t, a reader busy on the slot until cycle t+10
     - Reader and writer timing: a pulse a short fixed delay after the later of the two, so near t+2.
       Slot state and release: no pulse while a reader is on the slot.
     - pulse in cycle t+12, as the Slot state section says. The sentence in Reader and writer timing leaves
       out the reader.
   * - last release in cycle t, nothing else holding the slot
     - a pulse a short fixed delay later, with no number given
     - pulse in cycle t+2
   * - ``cut_lines_i`` lowered in cycle t, ``len`` already above the new threshold
     - ``cut_ready`` set when the writer has taken in 32 times ``cut_lines_i`` bytes, with no timing given
     - ``cut_ready`` rises in cycle t+1
   * - bind with ``accept`` and ``has_dpp`` clear on a slot whose last packet closed bad
     - slot held and closed with length 0. The table does not say whether ``bad`` is cleared.
     - ``bad`` cleared. ``p_bad`` expects this, because the bind starts a new packet.

Pool writer line queue
======================

Each writer of the pool queues its assembled lines until their bank grants the write (``doc/units/buf.rst``,
Bank arbitration, gives the depths). The assertion ``a_line_queue_room`` checks in every simulation that the
assembler never waits for the queue. The harness ``formal/lnh_buf_writer_fv.sv`` drives one writer and states that
assertion as ``p_line_queue_room`` and the room of the staging FIFO as ``p_stage_room``. Both read signals inside
the writer, and their concurrent form is the writer's own assertions. The data bytes are left free and leave no
logic in the properties.

The harness assumes the following.

* Reset is asserted in the first cycle only, and the port stays up.
* Every stream follows its bind, and at most two binds wait for their streams.
* An accepted bind waits while SLOTS accepted streams are open (3, and 5 for port 0 of the large build). A stream
  is open from its bind until the cycle after the writer's commit of its last entry, because a slot is freed only
  once its writer has closed it (``doc/units/buf.rst``, Slot state and release). The harness binds the freed
  slot again as early as the cycle after that commit, earlier than the credit can reach the partner and come
  back with a DPH, so nothing is assumed about how soon the partner sends it.
* At most one beat arrives per cycle. Middle beats carry eight bytes at port 0 and four elsewhere, and a last
  beat 0 to that many. A stream may start in the cycle after the last beat of the one before.
* The beats keep the link budget (``doc/units/buf.rst``, Bank arbitration). The harness keeps its own copy of the
  budget with the package functions ``lnh_writer_beat_cost`` and ``lnh_writer_budget_next`` and offers no beat
  that the budget does not cover. This is the rule that ``a_link_budget`` of ``lnh_port`` checks on the beats to
  the writer in every simulation, with the same RX_SLIP (parameter ``RX_SLIP`` of the harness,
  ``LNH_WRITER_RX_SLIP`` by default).

Port 0 is served a line every four cycles and takes in a line every four cycles inside a DPP, so the budget is
the only slack of its queue. Without it a run of DPPs of 33 bytes (two lines in five beats) back to back would add
to the queue with every DPP, and a long DPP in between would keep what was added, because it neither adds to the
queue nor lets it drain. The open streams would then bound the queue only at about the lines of a whole DPP.
An earlier form of the harness assumed instead a gap of four cycles at port 0 and eight elsewhere before the first
beat of a DPP. The receive path does not keep that gap, and an assertion of it in ``lnh_port`` failed on a
downstream port in ``top_cut_stress``, ``top_cut_replay`` and ``top_cut_idle``.

The grants of the writer's bank requests are modelled in two ways.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Tasks
     - Grants
   * - ``small``, ``large`` (a downstream writer, four-byte beats), ``small_owner``, ``large_owner`` (port 0)
     - in any cycle with a request, and always in a cycle that the writer owns on the requested bank, as Bank
       arbitration gives the owned cycles from reset
   * - ``small_arbiters``, ``large_arbiters`` (port 0)
     - from the arbiters of ``lnh_buf`` themselves, one per bank, with every other requester raising a request on
       any bank at will and holding it until granted

Every task also proves lemmas over the writer's state, as properties of the same job.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Lemma
     - Statement
   * - ``l_open_streams``
     - the open streams that the harness counts are exactly the accepted binds in the writer's input register and
       bind queue, the accepted stream being assembled, the closing entries in the line queue and a closing commit
   * - ``l_stage_count``
     - the staging FIFO holds at most one beat
   * - ``l_bind_count``
     - at most three binds wait in the input register and the bind queue
   * - ``l_stage_fifo``, ``l_bind_fifo``, ``l_line_fifo``
     - the write pointer of each queue is its read pointer plus its count, and its valid flag follows the count

The task ``small_owner_cover`` runs the cover ``c_line_queue_full`` of the harness for port 0 of the small build
with a queue of five lines, one less than the RTL. It asks for a full queue and so shows that a queue of five
lines can fill.

No task is proved unbounded. Every task runs ``abc bmc3`` to a depth of 30 cycles and states what happens within
30 cycles of reset only. The depth is not shown to cover every case. Under the budget a queue fills within a
burst that the budget allows from reset, but a fill that needs the budget to be drained and refilled more than
once, or a long DPP in between, would not be found. At the budget each step past about 25 took one to three
minutes of wall time at a load average near 26, which is why the depth is lower than the 40 cycles of the earlier
harness with its fixed gap.

The depths of the small build are one line more than the queue that was found too small or full within 30
cycles. Port 0 of the large build has eight lines, because of a case found in simulation (below).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Writer, queue
     - Finding (runs outside the make rules, same harness and budget)
   * - downstream, small build, 4 lines
     - ``p_line_queue_room`` fails in cycle 28. The first line of the run waits 11 cycles for its bank while
       three more entries follow.
   * - downstream, small build, 5 lines
     - passes 30 cycles
   * - port 0, small build, 5 lines
     - full in cycle 18 (cover), and passes 30 cycles
   * - port 0, small build, 6 lines
     - passes 30 cycles

The harness also runs in simulation, with the grants of the ``large_arbiters`` task and every other requester
asking for every bank in every cycle, as the tests ``buf_line_queue`` and ``buf_line_queue_over``
(``doc/units/buf_unit_tests.rst``, Writer line queue). In both, a gap inside a long DPP at port 0 of the large
build makes a line wait 14 or 15 cycles for the writer's next cycle on its bank while short streams queue behind
it. ``buf_line_queue`` fills the queue of seven lines and passes, and with a queue of six the assembler waits in
cycle 50. In ``buf_line_queue_over`` a queue of seven is full and the assembler waits in cycle 68, and the eight
lines of the RTL hold the case. Both waits come later than the 30 cycles of the jobs, and no depth is shown to
cover every case.

``make formal-buf_writer`` runs all seven tasks and fails while any of them does not pass, and none is listed in
``formal/known_failing.txt``. Each task was run once through its own rule (``make
build/formal/buf_writer_small.line`` and so on), one or two at a time, at a load average near 26 on eight cores.
The times are wall time and, in parentheses, processor time.

.. list-table::
   :header-rows: 1
   :widths: 22 18 30 30

   * - Task
     - Line queue
     - Result
     - Time (s)
   * - ``small``
     - 5
     - bounded to depth 30
     - 456 (150)
   * - ``large``
     - 6
     - bounded to depth 30
     - 560 (174)
   * - ``small_owner``
     - 6
     - bounded to depth 30
     - 324 (95)
   * - ``large_owner``
     - 7
     - bounded to depth 30
     - 1,426 (477)
   * - ``small_arbiters``
     - 6
     - bounded to depth 30
     - 314 (125)
   * - ``large_arbiters``
     - 7
     - bounded to depth 30
     - 712 (340)
   * - ``small_owner_cover``
     - 5
     - every cover reached within depth 30 (step 18)
     - 48 (51)

``large_owner`` takes about eight minutes of processor time, more than the other jobs, because port 0 of the
large build has five open streams and a queue of eight lines to search. It stays in ``make formal`` because the
large build's port 0 is the writer with the least slack.

An unbounded proof was tried once more on this harness. ``abc pdr`` on ``small_owner`` with a queue of five lines
was stopped after about 15 minutes while it redid frames 11 to 20. Earlier attempts on the harness with the
fixed gap (``abc pdr`` for 600 s and 720 s, k-induction to depth 24) did not close either. The induction would
need invariants that tie the queued lines to the budget, the owned cycles and the stream in progress, which the
harness does not state.

Not proved
==========

* A write-back for a copy arrives no later than the cycle in which the acknowledgment of the copy acts, so the
  rule that a write-back after the acknowledgment changes nothing is exercised only by the write-backs that
  name the number before the oldest entry.
* Same-cycle cases that the environment excludes are not checked: an LCRD_x taken in the cycle a header is decided,
  a header in the cycle of ``u0_entry_i``, a link command that acts outside U0, an LRTY that no LBAD has drawn, and
  an LGOOD_n for a header whose start set never began to leave.
* The acknowledgment output of ``lnh_rx_ack`` is not compared while ``link_reset_i`` is high. Other offers are
  only checked to be withdrawn one cycle after the link leaves U0 or goes down, because every output is
  registered. In that cycle ``crd_valid_o``, ``hdr_valid_o`` and ``rty_valid_o`` can still be high, and only the
  framer's own check of the link state keeps them from being sent.
* The timers are free to expire in the transmit jobs, but their lengths are not checked, and neither is the
  effect of ``wait_credit_i``. Recovery requests of ``lnh_tx_replay`` are not checked. No property names the start
  of PENDING_HP_TIMER, so moving it does not change the proofs.
* Header and DPP contents beyond the stamped bits in the receive jobs, the replica length, ``bind_o.slot`` of
  rejected binds and ``len`` of transmitted headers are not checked.
* The error-free transmit jobs assume that every read of the Tx header buffer and of a stored Correction
  decodes without an error (``read_single`` and ``read_double`` of ``lnh_tx_hdr_buf`` stay low), and in
  ``tx_replay_sva`` the assumption is an assertion. The read-error jobs assume instead that the word and the
  Correction in the read stage are code words before the harness flips bits in them. Neither proves that the
  check bits are stored and read back unchanged, because an invariant that carried the code of every buffered
  word left the induction step undecided after more than six minutes in an earlier attempt, and a first
  read-error job with the project's decoder inside the induction did not finish its induction step in eight
  minutes and was stopped. That every buffered word and written-back Correction is a code word is checked in
  simulation only (``a_code`` in ``tx_replay_ecc_sva``). The ECC assertions inside the unit (``a_ecc_*``) are
  left out of every formal job by ``LNH_NO_SVA`` and are checked in ``tx_replay_ecc_sva`` and
  ``make test-tx_replay_ecc``.
* Three deliberately broken copies of ``lnh_tx_replay`` were run once, outside the project, in
  ``tx_replay_ecc_sva`` and in a read-error job. They are test faults and not in the product. A corrected
  Correction that does not raise ``ecc_corr_o`` failed ``a_ecc`` in simulation and ``p_read_corrected`` and
  ``i_ecc`` in ``tx_replay_ecc_single``. A header offered after an uncorrectable read failed the unit's own
  ``a_ecc_stop_quiet`` in simulation and ``p_read_halt``, ``i_ecc`` and ``i_offer`` in ``tx_replay_ecc_double``.
  A stop that lasts one cycle failed ``a_ecc`` in simulation and ``i_ecc`` in ``tx_replay_ecc_double``. Every
  formal failure was in the induction step, so ``make formal`` fails on them without a trace from reset.
* ``tx_replay_ecc_decode`` checks the 148-bit word in two parts, every code word decoding clean and every flip
  of the zero code word decoding as the stand-in says. They join because the syndrome is the XOR of fixed
  subsets of the code bits, which holds by the decoder's construction and is not itself proved. The 13-bit
  Correction is checked whole.
* The read-error jobs inject at most two flipped bits per code word and read. What the unit does with three or
  more is checked nowhere, and the decoder can correct such a word wrongly. A read that an LBAD or the link
  leaving U0 discards is expected to report its error, a rule the unit pages do not state (see Read errors).
* That ``lnh_port`` counts the events, raises the ECC_UNCORR interrupt and requests RETRAIN after
  ``ecc_uncorr_o`` is outside the proof. ``tx_replay_ecc_sva`` only takes the link down after every
  ``ecc_uncorr_o``, so the stopped unit returning to U0 without a link reset is reached in the formal jobs
  alone.
* Five deliberately broken copies of ``lnh_tx_replay`` were run once, outside the project, in ``tx_replay_gen2``.
  In bounded runs of 16 cycles an LMP acknowledgment also reported for ITP copies failed ``p_local_ack``, a
  release also for local headers failed ``p_release``, and a write-back stored one entry too far failed
  ``i_entries`` before any property. A ``corr_fixed`` flag not cleared on acceptance and a write-back that skips
  the output register passed the bounded run and left the induction step undecided at ``i_entries`` and
  ``i_flight``, so ``make formal`` fails on them without a trace from reset.
* Two deliberately broken copies of ``lnh_rx_ack`` were run once, outside the project, in ``rx_ack_x2``. Letters
  that wrap after D at x2 failed ``i_state`` in the induction step and, in a bounded run of 30 cycles from reset,
  at step 17. An acknowledgment queue of four entries on the five-slot port failed ``i_ack``, ``i_state`` and
  ``p_events`` in the induction step. In simulation the first failed ``rx_ack_sva`` and ``rx_ack_x2_directed``,
  and the second ``rx_ack_x2_directed``.
* The receive jobs show that the properties hold, not that every case is reached. A bounded run of
  ``rx_ack_x2_seven`` outside the project reached seven Type 2 credits out at once within 40 cycles. The letter
  wrap from G to A is reached in ``rx_ack_x2_directed`` and ``rx_ack_x2_random`` only, because a bounded run to
  70 cycles was stopped after ten minutes at cycle 33.
* The checkers and the model of the acknowledgment path rebuild the expected state from the unit pages, so a
  rule that both the page and the unit get wrong in the same way is not found.
* The framer's side of the withdraw on LBAD is assumed by the harness and not proved: a held header that has
  not begun is withdrawn when the framer takes the LRTY, no header begins in that cycle, and the pool read of
  the withdrawn header ends. ``lnh_tx_framer`` is in no proof. The bound on what leaves ahead of the LRTY on the
  wire is checked in the pipeline model (``doc/protocol_model.rst``), and the proof covers the unit's part of
  it with ``p_withdraw`` and ``p_rty_prompt``.
* Two copies of ``lnh_tx_replay`` were run once, outside the project, in bounded Gen 2 runs without the
  invariants. The unit before the withdraw, which offered LRTY only after FINISH, fails ``p_rty_prompt`` 7
  cycles from reset. The unit of the first withdraw change, in which E followed the started headers, failed
  ``p_resend_dl`` 14 cycles from reset (design review M1).
* In the slot state jobs, that a packet ends at all rests on its neighbours: the writer closing every stream it
  opened, every reader ending and every descriptor being released. The harness lets each of them wait for ever,
  and the proof shows only that the pulse follows once all three have happened.
* The slot state proof ends at ``slot_free_o``. That the pulse of slot s reaches ``lnh_rx_ack`` of the port that
  owns it is wiring in ``lnh_buf`` and the core and is not proved. The credit that ``lnh_rx_ack`` then returns is
  proved in the receive jobs.
* The slot state harness never writes the header store in the cycle of the bind, which ``a_hs_write_held``
  allows, and never binds from an endpoint that does not own the slot. The unit sets ``live[2s]`` for an accepted bind from
  any endpoint, and only the writer's assertion ``a_bind_own_slot`` keeps that from happening.
* That a reader raises ``read_uncorr_i`` only while it is still busy on the slot rests on the timing of the
  reader's registered flag, and is not proved.
