============
Architecture
============

Lanin-HUB terminates the link layer of every port, keeps every packet it has acknowledged in one shared pool and
forwards it on the egress link with that link's own sequence numbers, credits and replay. Each hop recovers from
errors on its own. The core runs on one clock, so there is no clock-domain crossing inside it.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Unit
     - Instances
     - Function
   * - ``lnh_rx_deframer``
     - per port
     - SKP removal and realignment, framing, header records with CRC results, link commands with the copy rule,
       the Gen 2 Length replica, and the DPP stream with its CRC-32 checked and stripped (``lnh_rx_dpp_strip``).
   * - ``lnh_rx_ack``
     - per port
     - Sequence and error checks, LGOOD_n and LBAD, ignore-until-LRTY, three strikes, the receive buffers and
       their credits, the advertisement on entry to U0.
   * - ``lnh_tx_replay``
     - per port
     - Sequence numbers, remote credits, the Tx header buffer and replay, PENDING_HP_TIMER and CREDIT_HP_TIMER.
   * - ``lnh_tx_framer``
     - per port
     - Link commands between packets, header framing with CRC-16 and CRC-5, the replica, the DPP with CRC-32,
       DPPABORT on underrun or a bad DPP, LUP and LDN.
   * - ``lnh_sched``
     - per port
     - Egress queues per source and class, Type 1 ahead of Type 2 with a bounded wait, round robin among
       sources, cut-through eligibility.
   * - ``lnh_router``
     - one
     - One header per cycle, arbitrated among the ports and the controller. Routing, deferral and drops.
   * - ``lnh_buf``
     - one
     - The pool with SECDED, the header store, the buffer writers and readers, buffer release.
   * - ``lnh_hubctl``
     - one
     - APB registers, the microsecond tick, counters, interrupts and the controller mailbox
       (``lnh_hubctl_mbx``).

``lnh_port`` groups the per-port units. It also holds the link request logic, the flag that marks the port as
configured from its first entry to U0 until the link goes down, and the stand-in for the power unit, which answers
every LGO_U1, LGO_U2 and LGO_U3 with LXU. ``lnh_hub`` holds the reset synchronizer, the ports and the shared
units, and ``lnh_hub_small`` and ``lnh_hub_large`` fix its configuration. Common blocks (FIFO, skid buffer,
round-robin arbiter, RAM wrappers, SECDED encoder and decoder, reset synchronizer, microsecond timer) sit in
``rtl/common``.

Buffers and credits
===================

A credit given to a link partner is a promise that the hub can store one packet of maximum size, so every credit
is backed by a fixed buffer. Each port owns the three receive buffers of the Credits and buffers section of the
interface specification, and the controller owns one more for the packets it sends. A buffer is 1,024 bytes of
pool (32 lines of 32 bytes) and one header store entry, and it has two descriptors, the second for the copy a
deferral makes.

.. list-table::
   :header-rows: 1

   * - Build
     - Ports
     - Buffers
     - Pool used
     - Pool banks
   * - small
     - 5
     - 16
     - 16 KiB of 16 KiB
     - 2 x 256 lines
   * - large
     - 8
     - 25
     - 25 KiB of 32 KiB
     - 4 x 256 lines

Buffer s holds pool lines 32s to 32s+31. With B banks, line L sits in bank L mod B at address L / B, so
consecutive lines of a packet fall in different banks. Each line is stored as four (72,64) SECDED words (288 bits).
Because every buffer belongs to one (port, class) pair, no free list is needed and an idle link holds only its own
buffers. The fixed split removes any search or reservation logic, at the price of one buffer per idle pair.

A buffer is returned, and its credit sent again, when every live descriptor of the buffer has been released, its
DPP writer has closed and no reader is active. A release that comes before the writer closes is only recorded,
which keeps a writer from filling lines that already belong to another packet.

Packet flow
===========

On ingress the deframer delivers header records to ``lnh_rx_ack`` and the DPP stream to the pool writer of its
port. ``lnh_rx_ack`` checks each header, acknowledges it, binds it to a free buffer of its class and tells the
writer whether the DPP that follows belongs to that buffer or is to be discarded. The writer stages the stream
until that decision arrives, then writes whole lines. The header waits in the Rx header buffer until the router
takes it.

The router writes the header store entry of the buffer and places a descriptor in a queue of the egress scheduler.
The scheduler picks a queue head, reads its header store entry and hands it to ``lnh_tx_replay``, which assigns
the sequence number, consumes a remote credit and keeps the header for replay. The framer sends it and pulls the
DPP from the pool reader of its port. When the partner acknowledges the header with LGOOD_n, ``lnh_tx_replay``
releases the descriptor.

.. include:: units/link_framing.rst
.. include:: units/rx_ack.rst
.. include:: units/tx_replay.rst

Router and scheduler
====================

.. include:: units/router_sched.rst
.. include:: units/buf.rst
.. include:: units/hubctl.rst
