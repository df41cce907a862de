Link unit testbenches
=====================

``lnh_rx_ack`` and ``lnh_tx_replay`` each have a testbench of their own (``dv/rx_ack`` and ``dv/tx_replay``). Each
drives the unit alone, with behavioural models of its neighbours and of the link partner, and checks every output
against a reference model written in the testbench from the Link layer section of the interface specification and
the unit pages. No expected value is taken from the design. Pipeline depths are left to the design, so the models
check content and order, and bound a latency only where the specification gives a figure.

Both testbenches run one cycle engine. At each rising edge it first checks the outputs and the handshakes of that
edge against the model, then applies the inputs seen at that edge to the model, and finally drives the next inputs.
Directed cases run as tasks on the falling edge and steer the neighbour models through a few controls (hold a
ready, lose or corrupt the next command or header, mute the partner). A cycle watchdog ends a hung run as a
failure, and every test prints one ``PASS`` or ``FAIL`` line.

Receive testbench
-----------------

The testbench instantiates ``lnh_rx_ack`` with ``PORT`` 2, so its slots are 6 to 8. Header records are delivered as
the deframer would, with CRC flags, replica and tag, and the CRC-16 and CRC-5 fields are filled from the testbench's
own CRC functions.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Model
     - Behaviour
   * - reference model
     - expected number, ignore state, failure count, held slots, advertised count and next letter per class. It
       decides each header when it enters and queues the expected bind, Rx buffer entry, LGOOD_n or LBAD and the
       passed-on link commands.
   * - link partner
     - sends headers only with a credit it holds, answers LBAD with LRTY and resends every unacknowledged header
       with DL set, and after entry to U0 drops what the first LGOOD_n names and resends the rest with new credits.
       It corrupts headers (CRC-16, CRC-5, K symbol, bad replica), loses headers on the wire, mixes in every
       other link command and unassigned codes, and now and then sends a header without a credit.
   * - framer
     - takes acknowledgments ahead of credits, with random busy periods in which it takes nothing
   * - router and pool
     - take ``pkt_o`` with a random ready and free each slot some cycles after its header has left
   * - LTSSM
     - link reset, U0 entry with either speed and a random periodic mask, Recovery and entry after ``recovery_o``

The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Check
   * - ``ack_lc_o``
     - every LGOOD_n and LBAD in order, the entry LGOOD_n (modulus minus one after Polling), nothing in the
       ``u0_entry_i`` cycle or while the link is down, held until taken. Each is taken within 675 cycles (Gen 2)
       or 1,350 cycles (Gen 1) of its header, 1.5 µs and 3.0 µs at 450 MHz, not counting cycles the framer holds
       ``ack_ready_i`` low.
   * - ``crd_lc_o``
     - letters in order per class from A after every entry, the Gen 1 encoding, only for a slot that is owed,
       held until taken, and every free slot advertised once the link is quiet
   * - ``bind_o``
     - one per DPH record and one per accepted header, tag, accept flag, reject slot 3·PORT, a slot of the right
       class that is not held, and the lowest advertised slot whenever the advertised set is known
   * - ``pkt_o``
     - every field of the entry, in order, with the bound slot, never before its bind, held until taken
   * - ``rx_lc_o``
     - every accepted known command except LRTY, in order, also while headers are ignored
   * - event pulses
     - ``hdr_err_o``, ``seq_err_o``, ``no_credit_o`` and ``recovery_o`` counted exactly at each quiet point,
       ``lbad_sent_o`` between the LBADs taken and the LBADs decided

Transmit testbench
------------------

The testbench instantiates ``lnh_tx_replay`` with 50 descriptors in use. A transmitted header travels over a wire
model with a random delay to the link partner, which runs the receive rules and answers over a second delay.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Model
     - Behaviour
   * - reference model
     - the buffered headers with their sequence numbers, which of them have been sent, started and must carry DL,
       the credit count and next letter per class, the advertisement state and the LRTY owed
   * - scheduler
     - offers a header only when ``credit_o`` of its class, less a header taken in the same cycle, is above zero,
       holds it until taken, raises ``wait_credit_i`` for a head without credit, and reuses a descriptor only after
       its release
   * - framer
     - takes LRTY ahead of a header, pulses ``hdr_start_i`` one cycle after each header it takes, stays busy for
       the length of the packet, and pulses ``hdr_sent_i`` for each started header in order, 1 to 8 cycles after
       its start unless a case sets a longer delay. A header not yet started or sent is dropped when the link
       leaves U0.
   * - link partner
     - checks the sequence number, the credit of each header it accepts, and delivery of every header exactly
       once in the order taken. It answers with LGOOD_n, LBAD (three strikes, ignore until LRTY) and LCRD_x from
       four buffers per class, and advertises again after entry to U0. It can corrupt headers and lose LGOOD_n,
       LBAD or LRTY.

Each random draw is made in a statement of its own, never in an operand of ``&&`` or ``||`` or a branch of
``?:``. Verilator evaluates such a call in a build without coverage even when the operand is not needed, but not in
a ``--coverage-line`` build, so the mutant builds (without coverage) and the ``make test`` builds (with it) would
draw different random streams.

Every header handed to the framer must be the next one in the model's order: the oldest unacknowledged after each
LRTY and after each entry to U0, otherwise the one after the last sent. The model checks the header words, sequence
number, DL and ``resend`` (set for every resend and for every header still buffered at entry to U0), DF, Hub Depth,
``has_dpp``, ``dph_start``, the replica length and the slot. It also checks that at most three more headers leave
after an LBAD before its LRTY, that an LRTY follows only an LBAD that was not already being answered, that a resend
after entry to U0 has a credit, and that a header is accepted only with a credit and room (eight entries on Gen 2,
seven on Gen 1). Each release must be the descriptor that the model expects next, from LGOOD_n, the advertisement
or the drain on link reset, and no descriptor is released twice. ``credit_o`` never exceeds the credits received
(a consumed credit shows one cycle after the take) and equals them when the link is quiet. ``recovery_o`` must
follow each LGOOD_n that is not for the oldest header, each LCRD_x out of order or above four, and each timer
expiry, and must not appear otherwise unless the partner lost a command. ``replay_o`` counts the LRTYs taken.
``idle_o`` is checked against the model, and neither a header nor LRTY is offered outside U0.

Directed cases
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Case
     - Unit
     - Stimulus and expected outcome
   * - advertisement after Polling
     - both
     - LGOOD_15 or LGOOD_7, then LCRD1_A, LCRD2_A, LCRD2_B on Gen 2 and LCRD_A to LCRD_C on Gen 1
   * - bad CRC-16, CRC-5 and K symbol
     - rx_ack
     - LBAD, headers ignored until LRTY (a DPH gets a reject bind), accepted afterwards
   * - sequence mismatch (R8)
     - rx_ack
     - a good header with the wrong number draws LBAD and ``seq_err_o``, not Recovery
   * - three strikes
     - rx_ack
     - two LBADs, Recovery on the third failure without a third LBAD, still ignoring until entry to U0
   * - lost LBAD (R7)
     - rx_ack
     - Gen 1, LGOOD_7, a hit header 0 whose LBAD is lost. After Recovery the entry sends LGOOD_7 and the resend of
       0 is accepted without LRTY. Also with Recovery arriving before the LRTY.
   * - lost LGOOD at the 15 to 0 wrap
     - rx_ack
     - 14 and 15 accepted, LGOOD_15 lost, 0 hit. The resends of 15 draw LBAD once and then Recovery, the entry sends
       LGOOD_15 and the resend of 0 is accepted.
   * - lost LGOOD at the 15 to 0 wrap
     - tx_replay
     - LGOOD_0 arriving while 15 is oldest requests Recovery. With the partner holding both, the advertisement
       releases 15 and 0. With the partner holding 15 only, LGOOD_15 releases one descriptor and 0 is resent with
       DL on a new credit.
   * - lost LGOOD at the 7 to 0 wrap
     - tx_replay
     - At Gen 1, LGOOD_0 arriving while 7 is oldest requests Recovery, and with the partner holding both the
       advertisement releases 7 and 0.
   * - Gen 2 DPH with a bad CRC-16
     - rx_ack
     - a valid replica draws LBAD and no Recovery, an invalid replica requests Recovery and draws no LBAD
   * - header without a credit
     - rx_ack
     - dropped, ``no_credit_o`` and Recovery
   * - acknowledgment queue full
     - rx_ack
     - with the framer inside a packet and two unprompted LRTYs, the header that needs a fifth entry is dropped and
       Recovery requested
   * - link commands
     - rx_ack
     - every known command except LRTY passed on in order, unassigned codes dropped, also while ignoring
   * - Recovery with a held slot
     - rx_ack
     - the entry advertises only the two free slots, letters from A
   * - Recovery with a freed slot not yet advertised
     - rx_ack
     - at Gen 2 a Type 2 slot is freed while the framer takes no LCRD_x, so it is still owed at the entry. The
       entry must send LCRD1_A for slot 0 first and then LCRD2_A onwards, one per Type 2 slot
   * - LBAD with one and with nothing outstanding
     - tx_replay
     - one LRTY and the resend with DL, or one LRTY and no header
   * - LBAD during a replay
     - tx_replay
     - four headers are out when the first LBAD is sent, and the second resend is hit as well. The framer is
       held after that resend until its LBAD has arrived, so two resends are still owed. A second LRTY follows and
       the replay restarts from the oldest unacknowledged header.
   * - LGOOD out of order and duplicated
     - tx_replay
     - Recovery, then the advertisement releases each descriptor once
   * - LCRD out of order and a fifth LCRD
     - tx_replay
     - Recovery for each
   * - entry to U0 ends a replay (R7)
     - tx_replay
     - an LRTY held by the framer at Recovery is never sent after the entry, and the resends wait for the new
       advertisement
   * - LBAD on the first resend after Recovery
     - tx_replay
     - Gen 1 with three headers (7, 0, 1) buffered at Recovery, the buffer index past the wrap after a link reset.
       One LRTY, every header resent in order with DL, no credit consumed twice. Repeated with four LBAD timings,
       and with only one new credit, where the later resends must wait for credits.
   * - LGOOD in the cycle of the LRTY handshake
     - tx_replay
     - the oldest is released and only the second header is resent, no Recovery, at three relative timings
   * - PENDING_HP_TIMER
     - tx_replay
     - expiry on the 11th tick after the first header leaves (tick of 32 and of 450 cycles), after the
       entry with no advertisement, after the last LGOOD_n that leaves a header outstanding, and after the first
       resend leaves when held from LBAD through a 20-tick LRTY stall, during which it must not expire. A header
       that leaves two to four ticks after its start, and an LGOOD_n that leaves outstanding only a header that
       leaves three to six ticks later, give expiry on the 11th tick after that header leaves.
   * - CREDIT_HP_TIMER
     - tx_replay
     - expiry on the 5,001st tick after ``wait_credit_i`` rises with no credit of the class (tick of 8 cycles), on
       Gen 2 and on Gen 1 with a Type 2 head raising bit 1
   * - CREDIT_HP_TIMER across an LBAD
     - tx_replay
     - port 0 build at Gen 2x2 (``make test-tx_replay_x2_credit_lbad``). After Recovery the partner gives one
       Type 1 credit for two buffered headers, the first resend draws LBAD and the LRTY is held for 100 cycles.
       The second resend waits for its credit throughout, so the expiry must come within 5,001 ticks and 4
       cycles of the first cycle of that wait.
   * - LBAD before the advertisement
     - tx_replay
     - an LBAD after entry to U0 and before the partner's LGOOD_n draws no LRTY
   * - buffer capacity
     - tx_replay
     - eight headers on Gen 2 and seven on Gen 1 without LGOOD_n, then released in order
   * - DPH class on Gen 1
     - rx_ack
     - with TT 0 and TT 5 periodic, DPHs with TT 5 and TT 0 leave with Type 1 entries and one with TT 3 with a
       Type 2 entry
   * - speed change as the link goes down
     - both
     - the link goes down from Gen 2 (Gen 2x2 on port 0) with Gen 1 reported in the same cycle, with every slot
       advertised, or with Type 2 credits held and headers offered. No assertion may fail, and traffic resumes
       at Gen 1.
   * - link reset and core reset in mid-traffic
     - both
     - held acknowledgments and credits discarded, the Rx buffer drains, a DPH at the reset edge gets its reject
       bind, the Tx buffer releases every descriptor, then traffic resumes
   * - local headers
     - tx_replay
     - on Gen 2 and Gen 1, four LMPs draw four ``local_ack_o`` pulses and no release, and four ITP copies draw
       neither. ITP copies whose first start is written back through ``corr_wr_i`` are then hit by an LBAD at
       three positions, and each resend must carry the written-back Correction in DW1 with ``corr_fixed`` set.
       A run of 40 mixed headers with 10 % corrupted follows.

Timer expiries count ticks between the start event and ``recovery_o``, which must be exactly T+1 with the pulse at
most six cycles after the last tick. The start events are placed away from a tick.

Random runs
-----------

``rx_ack_random`` runs 12 phases of 3,000 to 6,000 cycles and ``tx_replay_random`` runs 30 phases of 4,000 to
8,000 cycles. Each phase picks a speed, error rates, ready and busy rates and a share of local headers (LMPs and
ITP copies) up to 30 %, and ends with a link reset, a core reset or a drain with the quiet-point checks. The
framer model writes back a random Correction one or two cycles after it starts each ITP copy whose
``corr_fixed`` is clear, and the reference expects that value on every later read of the entry. The transmit partner loses at most three commands per phase. Both runs use
seeds 11, 23 and 37, and every run starts from random values in unreset storage (``+verilator+rand+reset+2`` with
a fixed ``+verilator+seed``). Assertions are compiled in (``--assert``).

Replay buffer errors
--------------------

``make test-tx_replay_ecc`` injects errors into the Tx header buffer, whose words carry SECDED check bits
(``doc/units/tx_replay.rst``). The testbench binds a small module into every ``lnh_ram_1r1w``, which flips bits of
the RAM model through its ``flip_bit`` task. The buffer is the RAM whose instance is ``u_buffer``, and the test
fails if there is none. The width of the word and the place of the check bits are not assumed, except that bits 2
and 4 lie in the data of one codeword. Because the ports do not show which word holds which entry, every round
flips the same bits in all eight words.

Each round lets the unit take four headers and flips the words in one of two ways. In the first, the framer is
held so that the oldest header waits in the output register, and the other three are read from flipped words on
their first transmission. In the second, all four are sent and left unacknowledged, the partner having refused
the first one without answering, and an LBAD sent after the flip makes the unit read all four again. Every round
ends with a link reset, which must release each buffered descriptor exactly once, and then 20 clean headers. The
unit's assertions are off from each flip to that link reset.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Round
     - Expected outcome
   * - single-bit, first transmission
     - bit 2 and every 24th bit after it, and the last bit of the word. Every header leaves as it was taken and
       is acknowledged within 3,000 cycles, and ``ecc_corr_o`` pulses once for each header read after the flip
       (three).
   * - single-bit, resend
     - bit 4. The four resends leave as they were taken, with four ``ecc_corr_o`` pulses.
   * - double-bit, first transmission
     - bits 2 and 4. Only the header read before the flip leaves, ``ecc_uncorr_o`` pulses once and
       ``ecc_corr_o`` never. The other three stay buffered until the link reset.
   * - double-bit, resend
     - bits 2 and 4. The LRTY may leave, but no header does, and ``ecc_uncorr_o`` pulses once.

In every test of this testbench ``ecc_corr_o`` and ``ecc_uncorr_o`` must stay low outside the window from a flip
to the link reset that ends its round, and during reset. With ``+ecc_dry`` the same rounds run without a flip and
must show no pulse and every header sent, which shows that every reported error comes from a flip. No error is
injected into the stored ITP Correction, whose check bits are therefore not exercised by this test, and no round
makes a syndrome of more than two flipped bits.

Results
-------

.. list-table::
   :header-rows: 1

   * - Make target
     - Result on the present RTL (``make ci``)
   * - ``make test-rx_ack_directed``
     - pass
   * - ``make test-rx_ack_random``
     - pass, seeds 11, 23, 37
   * - ``make test-tx_replay_directed``
     - pass
   * - ``make test-tx_replay_random``
     - pass, seeds 11, 23, 37
   * - ``make test-tx_replay_ecc``
     - pass
   * - ``make test-tx_replay_ecc`` with ``+ecc_dry``, seed 1
     - pass

The bound module reports a buffer word of 157 bits. The single-bit rounds flip bits 2, 26, 50, 74, 98, 122, 146
and 156 on first transmission and bit 4 on resend, and the double-bit rounds bits 2 and 4. Every round gave the
expected ``ecc_corr_o`` and ``ecc_uncorr_o`` counts with no error. Seeds 2 to 5 of ``tx_replay_ecc`` were also run
once and passed. Run against the RTL before the check bits (a word of 148 bits, the new ports left open), every
round failed, with headers leaving changed after a single flip and all four headers sent after a double flip.
The test runs in a few seconds.

Outside these targets, seeds 101 to 130 of both random tests and 2 to 9 of both directed tests were also run once
and passed. Each testbench was also run with a deliberate error in a copy of its own model (the entry LGOOD_n, the
DL rule, the release rule), and each copy failed.

Limits
------

The slot that an accepted header takes is checked against the lowest advertised slot only when no slot of its
class is owed or waiting for its bind. ``lbad_sent_o`` is checked within a range, because the page does not say
whether it counts the LBAD decided or the LBAD taken. A ``replay_o`` pulse for an LRTY taken at most two cycles
before a link reset or core reset may be missing. The following are not exercised: a header decided in the cycle
of ``u0_entry_i``, a deferred DPH on receive, and an LCRD_x arriving at four in the cycle a credit is consumed.

Deframer at eight lanes
-----------------------

``dv/link/lnh_rx_wide_tb.sv`` runs ``lnh_rx_deframer`` with ``LANES`` = 8 and ``lnh_up_rx_sym_t``, as on port 0. The
deframer at four lanes keeps the tests of ``dv/link/lnh_link_tb.sv`` (``doc/units/link_framing.rst``). An encoder in
the testbench builds the symbol stream and the expected records, link commands and streams. CRC-16, CRC-5 and
CRC-32 are computed by bit-serial models in the testbench, not by the package functions. One binary serves both
tests, and each run takes under a second.

The testbench stands in for ``lnh_rx_ack``. For every record it drives a bind with the record's tag three cycles
after ``hdr_valid_o``, and ``bind_accept_i`` is set when the encoder sent the header with good CRC-16, CRC-5 and
symbols and its own receiver model is not waiting for LRTY. That model starts the wait at every header that the
encoder corrupted and ends it at every LRTY that the copy rule passes, at ``link_reset_i`` and at ``u0_entry_i``.
``ignore_set_i`` is low except in the sequence error case, where it pulses with the bind of the header. The
expected ``dpp_bad_o`` count follows the rule of ``doc/units/link_framing.rst`` from the same model, never from the
records. The testbench also keeps the count that the rule before the bind would give, and a case written to tell
the two apart fails when both counts are equal.

.. list-table:: Line model
   :header-rows: 1
   :widths: 24 76

   * - Mode
     - Behaviour
   * - full rate
     - A word with every lane in use in every cycle. Each symbol takes the lane given by its place in the queue
       after the line was empty, and SKP symbols queued by a case go out as they are, so a case places a set in a
       chosen lane and sends whole words of SKP.
   * - random
     - 10 % of cycles without ``valid`` and SKP in any lane with a chance of 20 %
   * - inserted runs
     - in the random test, a run of 1 to 20 SKP after 5 % of the symbols

.. list-table:: Checks
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Check
   * - ``hdr_o``
     - every field of every record in order. A header without a replica must be recorded exactly
       ``LNH_RX_RECORD_LAG`` cycles after the cycle in which the deframer samples its last symbol, which the line
       model notes as the symbol leaves.
   * - ``lc_o``, ``lcmd_drop_o``
     - the command that the copy rule picks, in order, and the count of dropped commands
   * - ``dpp_o``
     - one stream per ``dph`` record with the record's tag, its data and its ``bad`` flag. Every beat but the last
       carries eight bytes, and none carries more.
   * - ``dpp_bad_o``
     - the count of pulses in each section, one per bad ending of a stream whose header was accepted and one per
       DPP dropped outside the wait for LRTY, none for the skip after a bad header with a valid replica
   * - ``hdr_busy_o``
     - set in the cycle after every SHP or DPHP symbol on ``sym_i`` and in every cycle of a record

.. list-table:: Tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Content
   * - ``make test-deframer_wide_directed``
     - In full rate: a DPH with DPHSTART or HPSTART starting in each of the eight lanes, followed after 0 to 7 SKP
       by its DPP, so that SDPSTART and DPPEND fall in every lane. A TP, two link commands back to back, a link
       command with one copy hit, and headers and link commands with each one of their set symbols hit, all in
       every start lane. SKP runs of 1, 2, 3, 5, 7, 8, 9, 15, 16, 17 and 24 symbols at every third position of a
       header set, header and replica, at every sixth position of a DPP of 40 bytes with its CRC and DPPEND, at
       every position of a link command, and runs of 24 and 19 SKP between packets. Sixteen headers
       back to back from lane 0 and from lane 3, whose records must leave two and three cycles apart in turn,
       sixteen link commands back to back, which must leave one a cycle, and DPHs with short DPPs and link
       commands back to back. The link command copy cases, a hit Length field with an intact replica ahead of a
       DPP with a false HPSTART in every start lane, bad and hit replicas, a DPH and its SDPSTART in the same word
       in every lane with a good header, a CRC-16 error and a K symbol, replicas of 0 and 1,024, DPPs of 0 to 15
       bytes clean and with a CRC-32 error, a K symbol and DPPABORT, DPPs of 1,023, 1,024, 1,025 and 1,030 bytes, a
       DPH and DPP whose sets each have one symbol hit, start sets with two good symbols, a K symbol in a header, and
       stray SDPSTART, DPPEND and DPPABORT sets directly behind other sets, so that two sets share a word. An LRTY
       follows each group with a failed header, so the counts of these cases are those of the rule before the
       bind. Then ``link_reset_i`` in mid-DPP, the bind cases at Gen 2, packets cut off by ``u0_entry_i``, a Gen 1
       section and the bind cases at Gen 1.
   * - bind cases (in ``deframer_wide_directed`` and ``deframer_directed``, at each speed)
     - Each case is a section of its own, and every one but the two plain controls must count less than the rule
       before the bind would. A DPH sent with HPSTART whose Type bit 2 is hit (reads 0Ch, CRC-16 fails) or whose
       DF bit is hit (CRC-5 fails), its DPP of 0, 4 or 1,024 bytes or of 64 bytes with a bad CRC-32 right behind,
       then LRTY and the clean resend, no count. An ITP with Type bit 2 hit and an LMP with Type bit 3 hit, which
       read as a DPH with DF clear, another header next and no DPP, no count. A TP with a bit of DW2 hit, at once
       a good DPH whose DPP has a bad CRC-32 or ends with DPPABORT, then LRTY and the resend, no count. Controls:
       a bad DPP of an accepted header and a stray SDPSTART outside the wait count one each, and a stray
       SDPSTART with DPPEND just ahead of an LRTY is not counted while the one just behind it is (at eight lanes
       with the LRTY in every lane). A sequence error case: a DPH with a bad DPP bound as not accepted, with
       ``ignore_set_i`` pulsed, then a stray SDPSTART and a DPH with a bad DPP, no count, and after an LRTY the
       same two count one each.
   * - ``make test-deframer_wide_random``
     - Six phases of 150 random packets (link commands with hit copies, TPs, DPHs with or without DPHSTART, DPPs
       of 0 to 1,024 bytes, stray DPPs and the corruptions of the directed test), two in full rate, two in full
       rate with inserted SKP runs and two in the random mode. The last phase runs at Gen 1. Each phase ends with
       a comparison and a link reset. While the receiver model waits for LRTY, an LRTY follows each packet with a
       chance of 3 in 4, so most waits end at the next packet and some span several packets, whose bad DPPs and
       stray SDPSTARTs are expected uncounted.

The deframer's own assertions are compiled in, among them the buffer bound and ``a_record_lag``.

.. list-table:: Results
   :header-rows: 1

   * - Make target
     - Result on the present RTL
   * - ``make test-deframer_wide_directed``
     - pass, seed 11. 791 records, 427 of them with the lag checked, 296 link commands and 561 streams.
   * - ``make test-deframer_wide_random``
     - pass, seed 37. 670 records, 462 with the lag checked.
   * - ``make test-deframer_directed`` (four lanes)
     - pass, seed 11
   * - ``make test-link_loopback`` (four lanes)
     - pass, seed 23

Seeds 1 to 8 of these four tests were also run once and passed. Run against the deframer and strip of the RTL
before the bind rule, with the new inputs added to a copy and left unused, every bind case that must count less
failed at both widths and speeds (28 sections in each directed test), and in every section the count observed
was the one that the testbench gives for the rule before the bind. ``deframer_wide_random`` failed in five of its
six phases and ``deframer_directed`` in both random sections. ``link_loopback`` passed, because it sends no
failed header. Two deliberate errors in a copy of the eight-lane testbench were also caught: ``bind_accept_i``
tied high failed both tests, and ``ignore_set_i`` tied low failed the sequence error case.
Each of the following deliberate faults, applied to a copy of the RTL, made the eight-lane tests fail. These are
test bugs, not switches in the design.

.. list-table:: Faults on a copy
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Outcome
   * - the second bad event of a cycle not reported
     - ``deframer_wide_directed`` fails on the ``dpp_bad_o`` count
   * - one framing set a cycle
     - both tests stop on the buffer bound assertion
   * - the second round of the hunt after a set that a header follows instead of one that nothing follows
     - both tests fail on the record lag
   * - CRC-32 over four bytes a cycle at eight lanes
     - both tests fail on the ``bad`` flag of the streams

One further fault was not caught: taking the data or skip of an SDPSTART in the cycle of its record instead of the
next. It is equivalent, because a record cycle holds at most one word and nothing can follow that SDPSTART in it,
and the rule exists for timing only.

The testbench does not check the timing of ``dpp_bad_o`` pulses, only their count, and does not send more than two
stray framing sets a cycle for long enough to fill the three pulses that can wait. The sequence error case sends
its stray SDPSTART only after ``ignore_set_i``, so a DPP dropped in the cycles between a record and its
``ignore_set_i``, which is counted, is not exercised. The bind always comes three cycles after the record as in
the hub, and a stale ``accept`` of a tag that no bind has refreshed is never presented.

Transmit framer at eight lanes
------------------------------

The framer's eight-lane testbench (``dv/tx_link/lnh_tx_wide_tb.sv``) instantiates ``lnh_tx_framer`` with
``LANES`` 8 and a word type of its own, as the upstream-facing port. One binary serves two tests. The testbench
parses every word the PCS takes and computes CRC-16, CRC-5 and CRC-32 with bit-serial models of its own, one data
bit per step. No package function is used for an expected value. Each random draw is a statement of its own, so
builds with and without coverage run the same stimulus.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Model
     - Behaviour
   * - header source
     - TPs (30 %) and DPHs with and without a Length replica, DPP lengths of 0 to 24 bytes (half of them), up to
       200, up to 1,024 and of 1,016 to 1,024 bytes. A header is held until taken.
   * - pool reader
     - keeps two reads open, counts a first delay of 0 to 8 cycles from the request for each read (the second
       while the first still delivers) and then delivers beats of eight bytes back to back. A faulty read stalls
       after some beats, marks one beat ``bad`` or ends short of the replica length. ``rd_abort_o`` ends every
       read taken.
   * - link command sources
     - commands of every kind on the acknowledgment, credit and power management channels, and LRTY aimed at a
       header that waits in the holding register
   * - PCS
     - ``tx_ready_i`` high in 100 % or 25 to 75 % of cycles, changed every 300 packets, and low outside U0. Thirty
       times the link enters Recovery for 2 to 20 cycles, most often with two reads open.

The parser checks framing sets, header words, LCW, CRC-16 and CRC-5, DPHSTART exactly for a header with
``dph_start``, both copies, the length and the CRC-5 of the replica, both copies and the CRC-5 of each link
command and their order per channel, and the data and CRC-32 of every DPP. Every faulty read must end its DPP with
DPPABORT and every other DPP with DPPEND. ``hdr_sent_o`` and ``pm_sent_o`` must pulse exactly in the cycles in
which the word with the last symbol of a header or power management command is taken, with that command on
``pm_sent_lc_o``. A header withdrawn by LRTY is removed from the expected order, and what the framer held when the
link left U0 is dropped. ``tx_edb_o`` and ``hdr_start_o`` are counted against the wire, with one allowance per
exit from U0.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Content
   * - ``make test-tx_wide``
     - 1,500 packets with the models above. Then six directed rounds, in each of which a DPH is withdrawn
       while the 1,024-byte DPP ahead of it still leaves and its own read has delivered a beat into the framer.
       The link is stopped until the next DPH has its read requested, that read is given a first delay of 40
       cycles, and the link then runs at full rate, so a header that started on a beat of the ended read would
       end in DPPABORT. Last, 400 idle cycles with ``idle_us_i`` of 3 and a tick every 10 cycles, in which LUP
       must be sent. The test fails unless every word count from 1 to 8 was taken, a header,
       a link command, SDPSTART and a DPPEND or DPPABORT each started in every one of the eight lanes, a header
       was withdrawn, a word was held by ``tx_ready_i``, an exit from U0 came with two reads open, and stalled
       and bad reads were drawn.
   * - ``make test-tx_wide_gap``
     - 24 DPHs with replica and 1,024-byte DPPs offered back to back, the reader's first delay fixed at 12
       cycles, and an LGOOD_n and an LCRD_x offered at the start of each DP. First with ``tx_ready_i`` always
       high, then high in 1,210 of every 1,800 cycles. The unused symbol slots of every cycle with ``tx_ready_i``
       high between the word with the last DPPEND symbol and the word with the next DPHSTART must not exceed 16
       (two cycles). The DPP data rate at the Gen 2x2 rate must be at least 2.20 GB/s at 450 MHz.
   * - ``make test-tx_itp_patch_wide``
     - the ITP patch testbench (``dv/tx_itp_patch``) with ``LANES`` 8, words of 1 to 8 symbols and seed 93
   * - ``make test-tx_wide4``
     - ``tx_wide`` built with ``LANES`` 4, where the reader never has two reads open and that coverage point is
       not required
   * - ``make test-tx_idle``
     - The framer of an upstream-facing port at eight lanes on an idle link (``dv/tx_link/lnh_tx_idle_tb.sv``),
       with ``idle_us_i`` of 2 and a tick every 100 cycles. Every LUP must be offered 201 to 304 cycles after the
       word taken before it, counted from the first cycle its word is offered. Four phases of 60,000 cycles
       have ``tx_ready_i`` always high, high in one cycle of three, high in one cycle of seven, and high in one
       cycle of three with an LGOOD_n offered now and then. Two phases of 120 rounds then hold ``tx_ready_i``
       low for 364 cycles from 10, 76 or 142 cycles after a LUP was taken, so that the next LUP falls due inside
       the hold and must be offered there. The test fails if a phase times fewer than 40 LUP.
   * - ``make test-tx_idle4``
     - ``tx_idle`` built with ``LANES`` 4, where the command word follows its framing set in the next word

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Make target
     - Result
   * - ``make test-tx_wide``
     - pass, seed 5. 1,361 headers, 1,029 link commands, 791 DPPEND, 154 DPPABORT, 141 headers withdrawn, 30
       exits from U0 (14 with two reads open)
   * - ``make test-tx_wide_gap``
     - pass. No unused symbol slot between DPs at either ready pattern, and 2.301 GB/s of DPP data at the
       Gen 2x2 rate
   * - ``make test-tx_itp_patch_wide``
     - pass, headers started in all eight lanes
   * - ``make test-tx_wide4``
     - pass, seed 5. 1,318 headers, 778 DPPEND, 141 DPPABORT, 198 headers withdrawn
   * - ``make test-tx_idle``
     - pass, seed 11. 994 LUP timed at 205 to 304 cycles, 238 of them in the two phases with ``tx_ready_i`` held
   * - ``make test-tx_idle4``
     - pass, seed 11. 992 LUP timed at 205 to 304 cycles
   * - ``make test-tx_link_lbad``, ``make test-tx_itp_patch``
     - pass at four lanes

Seeds 1 to 4, 6, 8 and 11 of ``tx_wide`` were also run once and passed. Deliberate test bugs were placed in
copies of the RTL and run with both tests.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Test bug
     - Outcome
   * - the four bytes carried over in a split DPP taken from the wrong beat
     - both tests fail
   * - CRC-32 field of the last item taken from the register of the DPP before
     - both tests fail
   * - end mark of a header placed at the last lane of its item
     - both tests fail
   * - withdrawn read ended while the read ahead of it still arrives
     - ``tx_wide`` fails
   * - one open read at eight lanes
     - both fail, with gaps of up to 68 slots between DPs
   * - read number of a held header's first beat ignored
     - ``tx_wide`` fails in the directed rounds
   * - read number of the packet's own beats ignored
     - both pass

The last copy passes because a beat of an ended read never reaches the head of the buffer while the beats of a
packet in progress are still due, so that check is a guard only. A copy of the ITP patch that formed the
Correction one cycle later failed ``tx_itp_patch_wide`` and passed ``tx_itp_patch``.

The eight-lane testbench holds ``rx_busy_i`` low, so the start hold is exercised only at four lanes
(``make test-link_loopback``). It does not drive ``link_reset_i``.
