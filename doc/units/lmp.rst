Link management
===============

``lnh_lmp`` runs the port configuration exchange of one port, sends the port's LMPs and passes every received LMP
to the controller. One instance sits in each ``lnh_port``. Parameter ``PORT`` selects the side of the exchange
(port 0 is the upstream port) and names the port in assertion messages. Received LMPs reach it from the router
after ``lnh_rx_ack`` has acknowledged them and the router has released their buffers, and the LMPs it sends enter
the scheduler through its LMP source, so sequence numbers, credits and replay are those of every other header.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Use
   * - ``link_reset_i``
     - in
     - level, the link is down. Every state except the capture entry is held cleared.
   * - ``u0_entry_i``
     - in
     - one-cycle pulse on entry to U0. The first one after a link reset starts the exchange.
   * - ``link_state_i``
     - in
     - link state, read only by an assertion
   * - ``lmp_cfg_i``
     - in
     - payload registers of Port Capability, Port Configuration and Port Configuration Response
       (``lnh_lmp_cfg_t``)
   * - ``rx_i``, ``rx_valid_i``
     - in
     - DW0 to DW2 of a received LMP, from the router. There is no ready, because the unit takes every LMP.
   * - ``rx_traffic_i``
     - in
     - pulse, the router takes a received header that is not an LMP from ``lnh_rx_ack``
   * - ``tx_o``, ``tx_valid_o``, ``tx_ready_i``
     - out, out, in
     - LMP offered to the scheduler (``lnh_local_hdr_t`` with ``dl``, ``itp`` and ``stamp`` zero)
   * - ``tx_ack_i``
     - in
     - pulse from ``lnh_tx_replay``, the oldest LMP handed over is acknowledged
   * - ``ctl_i``, ``ctl_valid_i``, ``ctl_ready_o``
     - in, in, out
     - LMP the controller sends on this port
   * - ``up_o``, ``up_valid_o``, ``up_ready_i``
     - out, out, in
     - captured LMP toward the controller's LMP receive queue
   * - ``state_o``
     - out
     - ``lnh_lmp_state_e`` for ``LMP_STATE``
   * - ``config_done_o``
     - out
     - the port is configured
   * - ``lmp_drop_o``
     - out
     - pulse, an LMP was not captured (reserved SubType or capture entry occupied)

Every output is registered except ``ctl_ready_o``, which is the inverse of a register, and ``config_done_o``.

Exchange
--------

The state register follows ``LMP_STATE`` (IDLE, CAP, CFG, DONE). Two flags record the LMPs the exchange owes. The
first ``u0_entry_i`` after a link reset moves IDLE to CAP and owes Port Capability. A link that is in U0 when the
core reset ends has not come from Polling and is about to be retrained, so the unit waits for one link reset
before it starts. In CAP the partner's step
(Port Capability on a downstream port, Port Configuration on the upstream port) moves the state to CFG and owes the
reply (Port Configuration or Port Configuration Response). A downstream port reaches DONE when a Port Configuration
Response arrives after its Port Configuration has been handed to the scheduler. The upstream port reaches DONE on
the acknowledgment of its Response, or on ``rx_traffic_i`` once the Response has been handed over, which covers a
lost LGOOD_n. Every other configuration LMP leaves the state alone.

The upstream port finds the acknowledgment of its Response by position. A four-bit count holds the LMPs handed to
the scheduler and not yet acknowledged. When the Response is handed over, a second count is loaded with its place
in that order, and each ``tx_ack_i`` lowers it. The acknowledgment that finds it at one completes the exchange.
``lnh_tx_replay`` releases at most one header per cycle, and it pulses ``tx_ack_i`` for every LMP it releases,
including those released by the advertisement after Recovery, so the count stays exact.

``config_done_o`` is high in DONE, and also in the cycle of the LMP, acknowledgment or header that completes the
exchange. The router reads it for a header one stage after its route decision, so a TP right behind the
completing Response, and the host's header that completes the upstream port, are both seen as configured.

Send register
-------------

One register holds the LMP offered to the scheduler. When it is empty or handed over in this cycle it loads, in
this order, Port Capability, the reply, or the controller's LMP. The exchange LMPs are built from the payload
registers with Type 00000b and their SubType in DW0. The controller's LMP waits in a buffer of one entry, and its
Type bits are replaced by 00000b when it is loaded. A link reset empties the send register, the controller's
buffer and both flags, and ``ctl_ready_o`` stays high while the link is down, so an LMP written for a port that is
down is taken and discarded.

Capture
-------

A received LMP of a defined SubType (1 to 7) is written into the capture entry when the entry is empty or handed
on in the same cycle. Otherwise, and for every reserved SubType, ``lmp_drop_o`` pulses in the next cycle. The
capture entry is not cleared by a link reset, because the LMP in it was received and acknowledged before the link
went down.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``a_tx_held``, ``a_up_held``
     - an offered LMP is held unchanged until taken, except that a link reset withdraws ``tx_valid_o``
   * - ``a_tx_is_lmp``
     - every header offered has Type 00000b
   * - ``a_ack_has_lmp``, ``a_count_bounded``, ``a_rsp_within_unacked``
     - every acknowledgment has an LMP outstanding, the count never wraps, and the Response lies within it
   * - ``a_down_is_idle``, ``a_start_in_u0``
     - a link reset returns the state to IDLE, and the exchange starts only in U0
   * - ``a_done_from_cfg``, ``a_done_stays``
     - DONE is entered only from CFG and left only by a link reset
   * - ``a_reply_in_cfg``
     - the reply is owed or offered only in CFG and only once

``lnh_port`` adds ``a_uncfg_lmp_only``: every header that ``lnh_tx_replay`` hands to the framer while the link is
up and the port is not configured is an LMP. Configuration falls in the cycle the link goes down, in which the
framer can still take a header. The framer drops that header, and ``a_quiet_outside_u0`` keeps it off
``tx_sym_o``, so the take is left out of the check.

Verification
------------

``make test-lmp_upstream`` and ``make test-lmp_downstream`` run ``dv/lmp/lnh_lmp_tb.sv`` with ``PORT`` 0 and 1
for 60,000 cycles each. The testbench holds a model of the exchange written from the interface specification and
a partner that runs its own side after every training from Polling. The link model trains, enters Recovery, U1,
U2 and U3, and goes down at random, also in mid-exchange. The partner sends stray LMPs of every SubType, and extra
configuration LMPs while an exchange is under way. The scheduler takes LMPs only in U0 and at random, the partner
acknowledges them in order after a delay, the controller sends LMPs with random Type bits, and its receive queue
stalls for long stretches. Every cycle the testbench compares the state, ``config_done_o``, the offered LMP, the
capture entry and ``ctl_ready_o`` with the model, and at the end the number of ``lmp_drop_o`` pulses. It fails if
any of the cases it aims at did not occur: completed exchanges, out-of-order and early configuration LMPs,
reserved SubTypes, a full capture entry, a controller LMP sent and one discarded by a link down, a link down and a
Recovery during an exchange, a core reset with the link in U0, an exchange LMP loaded ahead of a waiting controller
LMP, and on the upstream port a Response acknowledged behind another LMP and an exchange completed by a header
from the host. The upstream run loses the LGOOD_n of one Response in three, which is acknowledged 3,000 cycles
later, and the scheduler model holds at most eight LMPs unacknowledged, as ``lnh_tx_replay`` does.
