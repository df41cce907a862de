Receive acknowledgment
======================

``lnh_rx_ack`` is the receive half of one port's link layer. It takes the header records and link commands that
``lnh_rx_deframer`` delivers, checks every header against the expected sequence number and the credits the port
has handed out, answers with LGOOD_n or LBAD, and passes accepted headers to the router through the Rx header
buffer. It also owns the port's receive slots and returns their credits with LCRD_x.

The parameters ``CFG`` (the build configuration) and ``PORT`` fix the slots. The unit owns
``lnh_port_slots(CFG, PORT)`` slots, numbered from ``lnh_slot_base(CFG, PORT)``. Every port of the small build and
every downstream port of the large build has three. Port 0 of the large build has five, one Type 1 and the
four Type 2 buffers of ``CFG.up_type2``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Port
     - Slots
     - Rx header buffer
     - Acknowledgment queue
   * - every port of the small build, ports 1 to 7 of the large build
     - 3
     - 3
     - 4
   * - port 0 of the large build
     - 5
     - 5
     - 6

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Use
   * - ``link_reset_i``
     - in
     - level, the link is down
   * - ``u0_entry_i``
     - in
     - one-cycle pulse on entry to U0
   * - ``speed_i``
     - in
     - Gen 1 or Gen 2, sampled only while the link is up
   * - ``x2_i``
     - in
     - the port runs Gen 2x2, constant while the link is up (port 0 only, tied low elsewhere)
   * - ``hdr_i``, ``hdr_valid_i``
     - in
     - header record from the deframer
   * - ``lc_i``, ``lc_valid_i``
     - in
     - accepted link command from the deframer
   * - ``slot_free_i[S-1:0]``
     - in
     - pulse from ``lnh_buf``, slot ``lnh_slot_base(CFG, PORT)`` + k is free again (S slots)
   * - ``periodic_tt_i[7:0]``
     - in
     - TT values that count as periodic
   * - ``bind_o``, ``bind_valid_o``
     - out
     - slot binding to the pool writer
   * - ``pkt_o``, ``pkt_valid_o``, ``pkt_ready_i``
     - out
     - head of the Rx header buffer, to the router
   * - ``ack_lc_o``, ``ack_valid_o``, ``ack_ready_i``
     - out
     - LGOOD_n and LBAD to the framer
   * - ``crd_lc_o``, ``crd_valid_o``, ``crd_ready_i``
     - out
     - LCRD_x to the framer
   * - ``rx_lc_o``, ``rx_lc_valid_o``
     - out
     - received link commands for the transmit side
   * - ``recovery_o``, ``hdr_err_o``, ``seq_err_o``, ``lbad_sent_o``, ``no_credit_o``
     - out
     - one-cycle event pulses

Pipeline
--------

Header records and link commands pass a short registered pipeline in arrival order. Every output is registered
except that ``ack_valid_o`` and ``crd_valid_o`` are gated by ``u0_entry_i`` (see Entry to U0). A header is
decided in one pipeline stage, where the sequence and credit checks, the slot choice, the Rx header buffer, the
acknowledgment queue and the slot state meet. The bind, the event pulses, ``ack_valid_o`` and ``pkt_valid_o`` of
that header follow in the next cycle, so the bind of a header is valid in the first cycle in which its entry can
appear on ``pkt_o``. An LRTY travels through the same stages as the headers and acts after a header decided in the
same cycle, so it ends the ignore state between the headers that arrived before it and those that arrived after
it.

The unit can decide a header in every cycle, and the decision of one header updates the state that the next one
meets in the following cycle. At Gen 2x2 headers sent back to back complete two and three cycles
apart in turn, and each of them is checked, stored and acknowledged with nothing lost, so that its LGOOD_n
leaves in order. The owed slots are found from the held and advertised slots without the decision of the same
cycle, because an accepted header only moves its slot from advertised to held. This keeps the header checks out
of the path to the next LCRD_x.

State
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Content
   * - ``expected_q``
     - next expected sequence number, modulo 8 on Gen 1 and 16 on Gen 2
   * - ``ignore_q``
     - headers are ignored until LRTY
   * - ``fail_q``
     - consecutive failures, 0 to 2
   * - ``held_q``
     - per slot, the slot holds an accepted packet
   * - ``advertised_q``
     - per slot, the framer has taken its LCRD_x and the partner holds the credit
   * - ``letter_q``
     - next letter per class, A to D (0 to 3) at x1 and A to G (0 to 6) at x2
   * - ``active_q``
     - the link has entered U0 since it last went down

A slot that is neither held nor advertised is owed to the partner while ``active_q`` is set. On a Gen 2 link the
first slot of the port is Type 1 and every other slot is Type 2, at x1 and at x2. On a Gen 1 link the first three
slots form one class, which sends LCRD_x with the Type 1 encoding. The fourth and fifth slots of port 0 in the
large build are then never advertised. If one of them is still held from an earlier Gen 2 link, it is freed as
usual and stays unused.

Header decision
---------------

Each header record is decided by the first row that applies. A good header is one with
``crc16_ok``, ``crc5_ok`` and no ``k_err``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome
   * - link down, ignore state set, or record taken in or before the cycle of ``u0_entry_i``
     - discarded
   * - not good, Gen 2 DPHSTART, replica not valid
     - ``hdr_err_o``, Recovery
   * - not good, or sequence number not the expected one
     - ``hdr_err_o`` or ``seq_err_o``. LBAD, ignore state set, failure count raised. The third failure in a row,
       or a failure that meets a full acknowledgment queue, requests Recovery instead of LBAD.
   * - no advertised slot of its class
     - dropped, ``no_credit_o``, Recovery
   * - acknowledgment queue full
     - dropped, Recovery
   * - otherwise
     - accepted. LGOOD_n, slot held, entry into the Rx header buffer, expected number and failure count updated.

Every record with ``dph`` set receives one bind, with ``accept`` set only when the header is accepted. An
accepted header without a DPP receives a bind with ``has_dpp`` clear. A rejected bind carries the first slot of
the port, which the pool writer does not use.

Class and buffer entry
----------------------

A DPH whose TT (DW1 bits 14:12) is not set in ``periodic_tt_i`` is Type 2, and every other header is Type 1. The
class follows the header type, so a deferred DPH, which has no DPP, is classed like any other DPH. The entry class
is given by the same rule on Gen 1, because it is used at the egress, which may be a Gen 2 link. The credit check
on Gen 1 uses the one class. The accepted header takes the lowest-numbered advertised slot of its class.

The entry carries DW0 to DW2, DL, DF and Hub Depth from the LCW, ``has_dpp`` from the record's ``dph``, and
``len_ok`` and ``len`` from the replica (``len`` is zero when the replica is not valid).

Buffers
-------

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Buffer
     - Entries
     - Bound
   * - Rx header buffer
     - S
     - every entry holds a slot
   * - acknowledgment queue
     - S + 1
     - S LGOOD_n and one LBAD per framer packet
   * - credit output
     - 1
     - the owed slots form the queue

The acknowledgment queue only fills while the framer is inside a packet. The framer takes an LCRD_x only when no
acknowledgment is waiting, so the LGOOD_n in the queue and the credits the partner holds never exceed the S
slots. During a packet the partner can therefore add at most S LGOOD_n, and after an LBAD every header is ignored
until the LRTY that the LBAD has not yet drawn. A partner that sends LRTY unprompted can exceed this, so a header that needs an entry in a full
queue is dropped and the port requests Recovery. The header was not acknowledged, so the partner resends it.

Link commands
-------------

Every accepted link command except LRTY is passed on ``rx_lc_o`` one cycle after it arrives. LRTY clears the
ignore state. Commands with unknown codes are dropped, and so is every command that arrives in the cycle of
``u0_entry_i``. Link commands are still processed while headers are ignored.

Credit return
-------------

While the link is up and has entered U0, the lowest-numbered owed slot is offered on ``crd_lc_o`` with the next
letter of its class. The slot becomes advertised when the framer takes the command, and the letter advances. The
letters run A, B, C, D and then A again, and at x2 A to G and then A again (``lnh_lc_lcrd`` takes the letter in
three bits). The offered command stays unchanged until it is taken. A new LCRD_x can be offered in the cycle
after one is taken. A slot freed by ``slot_free_i`` becomes owed and is offered in
turn, so its LCRD_x follows in letter order.

Entry to U0
-----------

On ``u0_entry_i`` the ignore state and the failure count are cleared. The acknowledgment queue is emptied and
loaded with LGOOD_n for n one below the expected number (modulus minus one after Polling). Every slot that is not
held becomes owed, and the letters of both classes restart at A. Commands queued before the entry are discarded,
because a late LGOOD_n or LCRD_x would be taken as part of the new advertisement.

Nothing arrives during Recovery, so a header record or link command that reaches the unit in the cycle of
``u0_entry_i``, or is still in its two pipeline stages then, was received before the link left U0. Such a record
is discarded without an event, and a DPH among them receives its reject bind. The advertisement therefore names
the last header decided before the entry and returns the slot that the discarded header would have taken, and
the partner resends the header after the advertisement. A header decided before the entry, during Recovery
included, is acknowledged by the advertisement. Without the discard a header decided just after the entry would
meet the new credit state and either draw ``NO_CREDIT`` or take the slot that the advertisement had just
returned.

The framer may already see U0 in the cycle of ``u0_entry_i``. ``ack_valid_o`` and ``crd_valid_o`` are therefore
held low in that cycle by a direct gate, the only path from an input to an output of this unit. A register cannot
do this, because the entry is known only in its own cycle and the unit has no input that shows the link leaving
U0.

Recovery and link reset
-----------------------

Every Recovery request sets the ignore state, so headers that arrive before the link leaves U0 draw no further
LBAD. The next entry to U0 clears it. Events count only headers that were checked, so headers ignored while
waiting for LRTY or for Recovery are not counted.

While ``link_reset_i`` is high the expected number, the ignore state, the failure count, the letters and the
advertised slots are cleared, the acknowledgment queue is emptied and nothing is offered. Records in the pipeline
are discarded, and a discarded DPH still receives its reject bind. Held slots stay held until ``slot_free_i``,
and the Rx header buffer keeps draining to the router, because its headers were acknowledged and their packets are
in the pool.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Property
   * - ``a_rx_buffer_room``
     - an accepted header always finds room in the Rx header buffer
   * - ``a_held_not_advertised``
     - no slot is held and advertised at once
   * - ``a_x2_on_gen2``
     - ``x2_i`` is high only on a Gen 2 link once the link has entered U0
   * - ``a_advertised_in_mode``
     - only slots of the mode are advertised (the first three on Gen 1)
   * - ``a_free_only_held``
     - ``slot_free_i`` names only held slots
   * - ``a_credit_type1``, ``a_credit_type2``
     - credits outstanding per class, counted from the handshakes, stay within the slots of the class and match
       the advertised slots
   * - ``a_letter_order``
     - every LCRD_x taken carries the next letter of its class, from A after each entry to U0
   * - ``a_lgood_only_good``
     - LGOOD_n is queued only for a good header with the expected number and a credit
   * - ``a_dph_bind_has_record``, ``a_dph_bind_tag``
     - one bind with ``has_dpp`` per DPH record, a fixed number of cycles after it, with its tag
   * - ``a_ack_stable``, ``a_crd_stable``
     - an offered command is held until taken

``a_x2_on_gen2``, ``a_advertised_in_mode``, ``a_credit_type1``, ``a_credit_type2`` and ``a_letter_order`` are not
checked while ``link_reset_i`` is high. The speed may change in the cycle in which the link goes down, and the
slot state and letters that these assertions compare with it are cleared one cycle later.

Verification
------------

``make test-rx_ack_smoke`` runs a short directed test (``dv/rx_ack_smoke``) on port 1 of the small build at x1,
with random ready patterns and the assertions on. Its expected values are written out from the rules above. It covers the advertisement after
Polling at both speeds, accepted TPs and DPHs of both classes, LBAD and the ignore state until LRTY, a reject bind
while ignoring, the link command pass-through, credit return in letter order, a header without credit, the
advertisement after Recovery with one slot held, three failures in a row and a bad DPHSTART without a replica.
The unit testbench (``make test-rx_ack_directed`` and ``make test-rx_ack_random``, port 2 of the small build) is
described in the verification document, and the formal properties of ``make formal`` in the formal document.

The same testbench (``dv/rx_ack``) runs on port 0 of the small and of the large build in
``make test-rx_ack_x2_directed`` and ``make test-rx_ack_x2_random``. Its model of the unit gives the expected
binds, Rx header buffer entries, LGOOD_n and LBAD in order, and the next LCRD_x letter of each class, modulo 4 at
x1 and 7 at x2. The directed run covers the following cases, and then runs every directed case of the four-lane
test with Gen 2 links at x2.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Checks
   * - advertisement
     - after Polling, LGOOD_7 and LCRD_A to LCRD_C on Gen 1, and LGOOD_15, LCRD1_A and LCRD2_A onwards, one per
       Type 2 slot (to LCRD2_D in the large build), on Gen 2x2
   * - back to back
     - one TP and one DPH per Type 2 slot, two and three cycles apart in turn, with the router and the pool
       stalled. Every header is accepted, LGOOD_n leave in order, every slot is held and the Rx header buffer
       holds every header.
   * - three TPs
     - three TPs two and three cycles apart. The port has one Type 1 slot, so the first is acknowledged, the
       second finds no credit and requests Recovery, and the third is ignored.
   * - letter wrap
     - enough TPs and DPHs for the letters of both classes to pass D (Gen 2x1 and Gen 1) or G (Gen 2x2) and
       start again at A, in the mode changes Gen 2x1, Gen 2x2, Gen 1 and Gen 2x2, each across link down
   * - rate
     - 6,000 cycles of a partner that sends whenever it holds a credit, headers two and three cycles apart in
       turn, once without and once with line errors. The run fails with fewer than 100 headers that end two
       cycles after the one before, without the letter wrap after G in both classes, or with a Recovery in the
       run without errors.

The random run takes twelve phases per seed (11, 23 and 37) on each build, each phase at Gen 1, Gen 2x1 or
Gen 2x2, half of the x2 phases at the two-cycle header rate, with line errors, link resets and core resets.
