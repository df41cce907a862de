Router
------

``lnh_router`` takes one accepted header per cycle from the receive header buffers of the ports and from the
controller's transmit path, and one descriptor per cycle returned by a downstream scheduler whose port is in U3.
It writes the header store entry of the header's buffer and places its descriptor in the queue of one scheduler,
or releases the descriptor when the header is dropped or handed to a unit of the core. Nothing downstream of the
router can stall it, so it routes one header or return in every cycle in which one is waiting.

Pipeline
~~~~~~~~

Every input passes a two-entry skid buffer, so ``pkt_ready_o`` and ``ctl_pkt_ready_o`` are registered. The
skid buffer of port 0 also carries ``pkt_stamp_i``, the ITP time stamp that port 0 presents with each header. The
returns of the downstream schedulers share one more skid buffer, filled by a round-robin arbiter over
``ret_valid_i`` of ports 1 to N, so ``ret_ready_o`` is the arbiter's grant qualified by a registered ready. A
round-robin arbiter over the N+1 port inputs, the controller input and the return input (in that order) grants
one skid head per cycle and moves past the granted input. The granted header is decoded and routed, and
then the target port's link state and ``config_done_i`` decide deferral. The header store write, the enqueues, the
release of a dropped header, ``wake_o``, ``itp_o``, ``lmp_o`` and the event pulses of one header are issued
together in one cycle, a fixed number of cycles after the input handshake (``make test-router_smoke`` checks the
current figure, which is the same for a return).

Routing
~~~~~~~

The nibble of the Route String at the hub's depth d is DW0 bits 5+4d to 8+4d, selected by a five-way mux on
``cfg_i.hub_depth``. The first matching row of the table decides. A source port counts as configured when its
``config_done_i`` bit is set one stage after the decision, so a header that directly follows the LMP completing
the configuration of its port is taken as configured.

.. list-table::
   :header-rows: 1

   * - Source
     - Header
     - Outcome
   * - return input
     - returned descriptor
     - upstream egress, deferred-return queue
   * - controller
     - any
     - upstream egress, source queue of the controller
   * - any port
     - LMP
     - released, ``lmp_valid_o`` of the source port with DW0 to DW2 on ``lmp_o``
   * - port not configured
     - any type but LMP
     - released, ``uncfg_drop_o`` of the source port
   * - port 0
     - ITP
     - released, ``itp_valid_o`` with ``itp_o``
   * - port 1 to N
     - ITP
     - released, ``itp_drop_o``
   * - port 1 to N
     - any type but LMP and ITP
     - upstream egress, source queue of that port
   * - port 0
     - any type but LMP and ITP, depth not valid or hub depth above 4
     - controller
   * - port 0
     - any type but LMP and ITP, nibble 0 and device address equal to ``hub_addr``
     - controller
   * - port 0
     - any type but LMP and ITP, nibble 1 to N
     - downstream port given by the nibble
   * - port 0
     - any type but LMP and ITP, any other nibble or address
     - released, ``misroute_o``

The ``src`` field of the stored entry and of every enqueue is set to the input the header arrived on, and the
controller input uses the controller endpoint number (N+1). ``itp_o`` carries DW0 to DW2 as received, the DL bit
of the received LCW, ``itp`` set and the stamp that came with the header. ``lmp_o`` is one register shared by all
ports, and only the ``lmp_valid_o`` bit of the source port is set.

A returned descriptor is enqueued at the upstream egress with ``deferred`` set and ``has_dpp`` clear, and nothing
is written to the header store. The upstream scheduler sets DF and Hub Depth when it reads the entry. Returns take
the router's single output slot, so the upstream egress still receives at most one enqueue per cycle.

Deferral
~~~~~~~~

A header routed to port q is enqueued at q when q is configured and in U0, Recovery or U3. Otherwise it is
deferred. The stored entry gets DF set, Hub Depth set to ``hub_depth`` and ``has_dpp`` cleared, and descriptor 2s
is queued at the upstream egress with ``deferred`` set. When q is configured and in U1 or U2, the same header store
write also carries ``copy``, descriptor 2s+1 is queued at q (also with ``deferred`` set) and ``wake_o[q]`` pulses.
A port that is down, in Polling or not configured gets no copy. The copy is an ordinary entry of the port 0
source queue of q, so it keeps its place behind earlier headers for that port.

A port in U3 is treated like a port in U0 here, and its scheduler returns every queued descriptor to the router.
Going through the queue keeps a header routed in U3 behind the headers that were already queued for the port.

Queue bounds
~~~~~~~~~~~~

The upstream deferred-return queue of a class never holds more descriptors than port 0 has slots (three in the
small build, five in the large). Every descriptor that reaches it is the primary descriptor 2s of one of the port 0
slots, whether it was deferred by the router or
returned from a port in U3, because a scheduler in U3 releases deferred copies (2s+1) instead of returning them.
A primary descriptor is in at most one queue at a time, and a slot is not reused before its descriptors are
released. A downstream queue holds descriptors of port 0 slots only, at most one per slot, so the returns and the
U3 enqueues keep that bound there as well.

Scheduler
---------

Every port has its own ``lnh_sched``. It holds the descriptors routed to that egress, picks the next one under
the link, credit and DPP rules, reads its header from the header store and hands it to ``lnh_tx_replay``.

Queues
~~~~~~

Queues are kept per source and per class as flop FIFOs with one entry for each slot of port 0 (three in the
small build, five in the large). That is enough because no source owns more buffers of one class, and an enqueue
into a full queue is an assertion failure.

.. list-table::
   :header-rows: 1

   * - Egress
     - Sources
     - Queues
   * - upstream (port 0)
     - ports 1 to N, controller, deferred returns
     - 2 x (N+2)
   * - downstream port
     - port 0 (deferred copies included)
     - 2

At the upstream egress an enqueue with ``deferred`` set goes to the deferred-return queue whatever its source.

Eligibility
~~~~~~~~~~~

A queue head can be picked when all of these hold:

* the link is in U0, ``config_done_i`` is set and ``gate_i`` (the power management entry gate) and ``flush_i``
  are clear,
* the remote credit of its class, ``credit_i[cls]``, exceeds the number of headers of that class already picked
  and not yet taken by ``lnh_tx_replay``,
* for a DPH (``has_dpp``), its slot is closed, or cut-through is allowed and the slot reports both
  ``cut_ready`` and ``begun`` (the writer has taken the DPP's first beat). The pool reader holds the start set until the start threshold is in (``doc/units/buf.rst``, Readers).

Cut-through is allowed when the source is a port whose speed is at least this port's speed and either this port
runs at Gen 1 or the ingress Length replica was valid (``len_ok``). Controller and deferred entries never cut
through. On a Gen 1 link ``lnh_tx_replay`` reports its single credit count on both classes, so the picked-header
count used there is the sum over both classes.

Arbitration
~~~~~~~~~~~

Type 1 goes before Type 2. A counter of Type 1 picks made while a Type 2 head is eligible holds its value while no
Type 2 head is eligible and clears on every Type 2 pick. A DPH that moves up to the head of its queue behind a
popped head can be picked only one cycle later, once its registered slot status has caught up. In that first
cycle it counts as eligible for the counter when its slot status already allows the pick, because it was queued
and ready before. Once the counter reaches ``type2_wait_i``, the next pick is Type 2, so an eligible Type 2 head
waits for at most ``type2_wait_i`` Type 1 picks. The register block never passes 0, which would give Type 2
priority whenever it is eligible. Within a class a round-robin arbiter over the sources grants
every source that stays eligible within as many picks of that class as there are sources. Local headers take part
in the Type 1 class as described below.

Local headers
~~~~~~~~~~~~~

Headers made inside the core arrive on two ports of their own, ``lmp_i`` from ``lnh_lmp`` and ``itp_i`` from
``lnh_itp`` (downstream ports only), each with valid and ready. A local header is taken when it is picked. It
leaves on ``pkt_o`` with ``local_hdr`` set, DW0 to DW2 and DL from the source, ``itp`` and ``stamp`` from the
source for an ITP copy, Type 1, ``has_dpp`` clear, ``len_ok`` set, ``src`` set to the own port and ``desc`` 0. It
reads nothing from the header store and is never released.

.. list-table::
   :header-rows: 1

   * - Source
     - Picked when
   * - ``lmp_i``
     - the link is in U0, ``gate_i`` is clear and a Type 1 credit is free, whether the port is configured or not and
       during a flush with the link in U0
   * - ``itp_i``
     - the queue-head rules of a Type 1 header hold and no Type 1 header from port 0 that was queued before the
       copy was offered is still queued

An LMP is picked ahead of every queue head, and a Type 2 pick due under the Type 2 wait goes ahead of an ITP copy
but not of an LMP. Both count as Type 1 picks for the Type 2 wait and in the picked-header count of the credit
check. A copy is new in the cycle ``itp_valid_i`` rises. ``lnh_itp`` holds ``itp_valid_i`` low in the cycle of the
router's ``itp_valid_o`` and offers every copy, first or replacing, in the cycle after. In the rising cycle the
scheduler records the depth of the port 0 Type 1 queue, picks nothing from that queue, and then counts the depth
down as the queue pops. The copy is ordered when the count is zero. An enqueue in the cycle before the rise is
left out of the count, which keeps the order also for a copy offered one cycle later. ``lnh_hub`` asserts that
every rise comes one or two cycles after the router's ``itp_valid_o``. A local header can be picked while headers
picked before it still wait for their header store response or sit in the prefetch buffer. It waits in its own
register until none of them is left and then drives ``pkt_o``, and no header is picked from the queues while it
waits. It therefore leaves after every header picked before it and ahead of every header picked after it, so the
order on ``pkt_o`` is the pick order of the table above. A second local header is picked only after the first has
been taken or dropped.
An LMP stays there through Recovery, U1, U2 and U3, which keeps ``pending_o`` set and wakes the link from U1 or
U2, and it is discarded when the link goes down. An ITP copy stays there through Recovery only and is discarded
when the link is in any other state outside U0.

Header read and prefetch
~~~~~~~~~~~~~~~~~~~~~~~~

A pick loads the registered ``hs_req_o``. The response arrives ``LNH_HS_LATENCY`` cycles after the request
handshake and is matched in order with a tag of the picked descriptor. The read of a primary descriptor also lets the pool reader of
the egress start fetching the slot's lines before the framer asks for them (``doc/units/buf.rst``, Readers). The final entry takes ``len`` from the
entry when ``len_ok`` is set and from the slot's byte count otherwise, ``has_dpp`` is cleared for a deferred
entry, and DF and Hub Depth (``hub_depth_i``) are set for it, since a header returned from a port in U3 was
stored without them. The result enters a two-entry buffer that drives ``pkt_o``. At most two queue headers are
picked and not yet taken, which keeps the next header ready behind the one on ``pkt_o``, so two headers leave on
consecutive cycles. A local header can wait behind them, so up to three headers count against the credit check.
``pkt_valid_o`` is withdrawn while ``gate_i`` is set, so a header picked just before the gate
rose waits until it clears or the link has been in U1 or U2.

Errors and flush
~~~~~~~~~~~~~~~~

A header store response with ``bad`` set is not forwarded. Its descriptor is released and ``hs_drop_o`` pulses.

While ``flush_i`` is asserted no header is picked, ``pkt_valid_o`` is withdrawn one cycle after ``flush_i`` rises,
and every descriptor held by the scheduler is released on ``release_o``, one per cycle. Responses that arrive
during the flush go first, then the prefetch buffer, then the queue heads in round-robin order. Enqueues that
arrive during the flush are queued and released in the same way. When ``flush_i`` is removed, anything still
queued stays queued. A local header is not released. With the link in U0 (a flush from the upstream port) it stays
and is sent, and LMPs are still picked.

Return from U3
~~~~~~~~~~~~~~

On a downstream port whose link is in U3, nothing is offered on ``pkt_o`` (a held LMP waits), and every descriptor
the scheduler holds goes back to the router on ``ret_o`` with valid and ready, one per cycle. The picked headers go
first, in pick order, once their header store responses are in, and then the queue heads in round-robin order
over the queues, so each queue keeps its order. ``ret_o`` carries the descriptor, class, source and ``len_ok``, with
``deferred`` set and ``has_dpp`` clear, and holds until ``ret_ready_i``. A descriptor queued with ``deferred`` set
is a copy whose primary has already gone upstream. It is released on ``release_o`` instead. A flush takes
precedence over the return. When the link leaves U3, the descriptors still held are sent as usual.

Status outputs
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning (registered)
   * - ``wait_credit_o[c]``
     - a head of class c, or for class 0 a local header, meets every rule except credit
   * - ``pending_o``
     - a queue holds a descriptor, or a picked header (local headers included) has not been taken
   * - ``hs_drop_o``
     - an uncorrectable header store read was dropped
