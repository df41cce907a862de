ITP multicast
=============

Three pieces carry an ITP through the hub. The upstream port stamps each header with the time of its last symbol
in, ``lnh_itp`` holds the ITP and offers a copy to every eligible downstream port, and ``lnh_tx_itp_patch`` on each
port writes the Correction into the copy as it leaves. The copy travels through the port's scheduler,
``lnh_tx_replay`` and ``lnh_tx_framer`` as an ordinary Type 1 header that holds no buffer.

Time base
---------

``lnh_itp`` holds a 40-bit counter with 16 fraction bits that adds ``cfg_i.itp_unit`` (ITP_UNIT) every cycle.
``time_o`` is its integer part (24 bits). Every ``lnh_port`` registers ``time_o`` once (``itp_time_q``), and both
the stamp and the patch read that copy, so the register cancels out of every residence time. The 40-bit add is the
longest path of the unit and sits alone between two registers.

Stamping on the upstream port
-----------------------------

The deframer issues a header record ``LNH_RX_RECORD_LAG`` (three) cycles after the last symbol of the header is on
``rx_sym_i``, and its assertion ``a_record_lag`` checks that lag for every record that needs no replica in every
simulation, the hub's included. Port 0 keeps the last three values of ``itp_time_q``, writes the value of the last-symbol cycle into a four-entry table
indexed by the record's tag, and copies it into a three-entry table indexed by slot when ``lnh_rx_ack`` binds the
header to a buffer. ``pkt_stamp_o`` reads the slot table with ``pkt_o.slot``, and a bind in the same cycle is
bypassed, because the Rx header buffer can present the header in the cycle of its bind. The router copies the
stamp into ``itp_o.stamp``. Other ports tie ``pkt_stamp_o`` to zero.

``lnh_itp``
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``cfg_i``
     - in
     - ``itp_unit`` only
   * - ``link_i[NP]``, ``config_done_i[NP]``
     - in
     - link state and configuration of every port
   * - ``itp_i``, ``itp_valid_i``
     - in
     - an ITP from the upstream port, already acknowledged and its buffer released (``lnh_local_hdr_t``)
   * - ``time_o``
     - out
     - integer part of the time counter
   * - ``itp_o``, ``itp_valid_o[NP]``, ``itp_ready_i[NP]``
     - out, out, in
     - the held ITP, shared by every port, and one valid per port. A copy is taken when valid and ready.
   * - ``itp_miss_o[NP]``
     - out
     - one-cycle pulse per port whose untaken copy was replaced

Eligibility (U0 and ``config_done_i``) is registered, because ``link_i`` comes from outside the core. When
``itp_valid_i`` is set, the ITP is stored with ``itp`` set and the pending flag of every port becomes its registered
eligibility, so ``itp_valid_o`` rises one cycle after the router's valid. A pending flag clears when the scheduler
takes the copy or when the port is no longer eligible. Valid therefore falls without a take when a port leaves U0
or loses its configuration, one cycle late, and the scheduler applies the same condition itself. Port 0 is never
eligible. Every valid is low in the cycle of an arrival (``itp_valid_o`` is ``pending_q`` gated by
``itp_valid_i``), so no copy is taken in that cycle. A port that still holds a pending flag when the next ITP
arrives gets a pulse on ``itp_miss_o``, which ``lnh_hub`` counts in the port's ``ITP_MISS``, also when the router
delivers ITPs in consecutive cycles. Every new copy therefore starts with a rising ``itp_valid_o[p]`` one cycle after the router's valid,
which is how the scheduler tells a new copy from the old one, because two ITPs can carry the same stamp
(``ITP_UNIT`` of 0).

``lnh_tx_itp_patch``
--------------------

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Use
   * - ``flush_i``
     - in
     - link reset or link not in U0. Clears the header tracking.
   * - ``time_i``
     - in
     - the port's registered copy of the time
   * - ``hdr_i``
     - in
     - the header the framer holds (``hdr_o`` of ``lnh_tx_framer``), stable until its start set has been taken
   * - ``sym_i``, ``sym_ready_i``
     - in
     - the framer's output word and ``tx_ready_i``
   * - ``sym_o``
     - out
     - the word to the PCS
   * - ``corr_wr_o``, ``corr_wr_valid_o``
     - out
     - the Correction of a patched copy and its sequence number, to ``lnh_tx_replay``

The stage adds no cycle. ``sym_o`` is ``sym_i`` with at most four bytes replaced, selected by registered state.
It follows the stream of taken words. Outside a header, the first SHP symbol starts one, and a counter of header
symbols taken gives the position of every lane until the 20 symbols of start set and header have passed. A second
header can start in the word in which the first one ends.

In the cycle in which the start set's first symbol is taken, the stage registers T1 - stamp (a 24-bit subtract), the
received Correction, the sequence number and whether to patch (``itp`` set and ``corr_fixed`` clear in ``hdr_i``).
The next cycle forms the saturating sum, and the one after registers the change of the CRC-16. CRC-16 is affine in
its data, so the change is the CRC, without seed, of the changed Correction bits alone. Correction bytes (header
bytes 5 and 6) are at least two words after the first start symbol and CRC-16 bytes (12 and 13) at least four, so
each value is in its register before its byte is presented, and a word held by ``tx_ready_i`` does not change.
``corr_wr_valid_o`` is set two cycles after the start, once per patched copy. ``flush_i`` clears only the header
tracking, so a write-back still follows a start that the link's exit from U0 cuts off, and ``lnh_tx_replay`` takes
it in every state except the drain after a link reset.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Checks
   * - ``a_upstream_never``, ``a_miss_upstream_never``
     - no copy and no miss on port 0
   * - ``a_pending_eligible``
     - a copy is offered only to a port eligible in the cycle before
   * - ``a_miss_after_arrival``, ``a_copy_stable``
     - a miss only in the cycle after an arrival, and ``itp_o`` stable between arrivals
   * - ``a_arrival_gap``
     - no copy is offered in the cycle of an arrival
   * - ``a_input_is_itp``
     - the router delivers only ITPs
   * - ``a_corr_ready``, ``a_crc_ready``
     - the Correction and the CRC-16 change are registered before their bytes are presented
   * - ``a_start_is_itp``, ``a_header_data``
     - a header flagged ``itp`` carries the ITP type, and a word that continues a header starts with a data symbol
   * - ``a_hdr_held``, ``a_output_stable``
     - the framer holds the header of a start set it offers, and a word offered and not taken does not change

Verification
------------

``make test-itp`` runs ``lnh_itp`` in the large build's size for 200,000 cycles against a reference written from
the rules above: a 24.16 counter, eligibility seen one cycle late, the held ITP, a pending flag per port and no
valid in the cycle of an arrival. Link states, configuration, ``itp_unit``, arrivals (some in consecutive cycles)
and readiness are random, and some phases repeat one stamp. The test fails unless arrivals, takes, misses,
withdrawals, repeated stamps and consecutive arrivals all occur.

``make test-itp_record_lag`` sends 4,000 good headers, some followed by a link command, through
``lnh_rx_deframer`` with random SKP symbols and idle cycles, and requires each record exactly three cycles after
the header's last symbol, which is the lag the stamp of port 0 assumes.

``make test-tx_itp_patch`` feeds 6,000 random packets (headers with and without ``itp`` and ``corr_fixed``, link
commands, DPHs and DPPs) to the stage in words of one to four symbols with random ``tx_ready_i`` and a time that
starts just below the counter's wrap. Expected bytes follow the Correction rule of the specification, with the
CRC-16 recomputed over the whole header by a serial one-bit-per-step loop, and every write-back must arrive within
three cycles of its start. ``flush_i`` pulses at random and, more often, in the two cycles after a start, and the
stream then restarts at a packet boundary. A write-back is still required for every start taken before a flush. The run fails unless a header starts in every lane and both saturated and unsaturated
Corrections occur.
