Router
------

``lnh_router`` takes one accepted header per cycle from the receive header buffers of the ports and from the
controller's transmit path. It writes the header store entry of the header's buffer and places its descriptor in
the queue of one scheduler, or releases the descriptor when the header is dropped. Nothing downstream of the
router can stall it, so it routes one header in every cycle in which one is waiting.

Pipeline
~~~~~~~~

Every input passes a two-entry skid buffer, so ``pkt_ready_o`` and ``ctl_pkt_ready_o`` are registered. A
round-robin arbiter over the N+1 port inputs and the controller input (the controller is the last requester)
grants one skid head per cycle and moves past the granted input. The granted header is decoded and routed, and
then the target port's link state and ``config_done_i`` decide deferral. The header store write, the enqueues, the
release of a dropped header, ``wake_o`` and the event pulses of one header are issued together in one cycle, a
fixed number of cycles after the input handshake (``make test-router_smoke`` checks the current figure).

Routing
~~~~~~~

The nibble of the Route String at the hub's depth d is DW0 bits 5+4d to 8+4d, selected by a five-way mux on
``cfg_i.hub_depth``.

.. list-table::
   :header-rows: 1

   * - Source
     - Header
     - Outcome
   * - controller
     - any
     - upstream egress, source queue of the controller
   * - any port
     - LMP
     - released, ``lmp_drop_o``
   * - any port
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
controller input uses the controller endpoint number (N+1).

Deferral
~~~~~~~~

A header routed to port q is enqueued at q when q is configured and in U0 or Recovery. Otherwise it is deferred.
The stored entry gets DF set, Hub Depth set to ``hub_depth`` and ``has_dpp`` cleared, and descriptor 2s is
queued at the upstream egress with ``deferred`` set. When q is configured and in U1 or U2, the same header store
write also carries ``copy``, descriptor 2s+1 is queued at q (also with ``deferred`` set) and ``wake_o[q]`` pulses.
A port that is down, in Polling, in U3 or not configured gets no copy. The copy is an ordinary entry of the port 0
source queue of q, so it keeps its place behind earlier headers for that port.

Scheduler
---------

Every port has its own ``lnh_sched``. It holds the descriptors routed to that egress, picks the next one under
the link, credit and DPP rules, reads its header from the header store and hands it to ``lnh_tx_replay``.

Queues
~~~~~~

Queues are kept per source and per class as flop FIFOs of three descriptors. Three entries are enough because a
source owns at most three buffers per class, and an enqueue into a full queue is an assertion failure.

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

* the link is in U0, ``config_done_i`` is set and ``gate_i`` and ``flush_i`` are clear (``lnh_port`` ties
  ``gate_i`` low in this release),
* the remote credit of its class, ``credit_i[cls]``, exceeds the number of headers of that class already picked
  and not yet taken by ``lnh_tx_replay``,
* for a DPH (``has_dpp``), its slot is closed, or cut-through is allowed and the slot reports ``cut_ready``.

Cut-through is allowed when the source is a port whose speed is at least this port's speed and either this port
runs at Gen 1 or the ingress Length replica was valid (``len_ok``). Controller and deferred entries never cut
through. On a Gen 1 link ``lnh_tx_replay`` reports its single credit count on both classes, so the picked-header
count used there is the sum over both classes.

Arbitration
~~~~~~~~~~~

Type 1 goes before Type 2. A counter of Type 1 picks made while a Type 2 head is eligible holds its value while no
Type 2 head is eligible and clears on every Type 2 pick. Once it reaches ``type2_wait_i``, the next pick is Type 2,
so an eligible Type 2 head waits for at most ``type2_wait_i`` Type 1 picks. The register block never passes 0, which
would give Type 2 priority whenever it is eligible. Within a class a round-robin arbiter over the sources grants
every source that stays eligible within as many picks of that class as there are sources.

Header read and prefetch
~~~~~~~~~~~~~~~~~~~~~~~~

A pick loads the registered ``hs_req_o``. The response arrives ``LNH_HS_LATENCY`` cycles after the request
handshake and is matched in order with a tag of the picked descriptor. The final entry takes ``len`` from the
entry when ``len_ok`` is set and from the slot's byte count otherwise, ``has_dpp`` is cleared for a deferred
entry, and the result enters a two-entry buffer that drives ``pkt_o``. At most two headers are picked and not yet
taken, which keeps the next header ready behind the one on ``pkt_o``, so two headers leave on consecutive cycles.

Errors and flush
~~~~~~~~~~~~~~~~

A header store response with ``bad`` set is not forwarded. Its descriptor is released and ``hs_drop_o`` pulses.

While ``flush_i`` is asserted no header is picked, ``pkt_valid_o`` is withdrawn one cycle after ``flush_i`` rises,
and every descriptor held by the scheduler is released on ``release_o``, one per cycle. Responses that arrive
during the flush go first, then the prefetch buffer, then the queue heads in round-robin order. Enqueues that
arrive during the flush are queued and released in the same way. When ``flush_i`` is removed, anything still
queued stays queued.

Status outputs
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning (registered)
   * - ``wait_credit_o[c]``
     - a head of class c meets every rule except credit
   * - ``pending_o``
     - a queue holds a descriptor, or a picked header has not been taken
   * - ``hs_drop_o``
     - an uncorrectable header store read was dropped
