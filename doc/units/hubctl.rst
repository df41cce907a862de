Register block and controller mailbox
=====================================

``lnh_hubctl`` is the APB4 slave of the core. It holds the configuration registers and drives them to the other
units as ``cfg_o``, makes the microsecond tick, keeps the event counters and the interrupt status, and gives the
hub's embedded controller a mailbox for sending headers upstream and for taking the headers routed to the hub. The
mailbox lives in ``lnh_hubctl_mbx`` and every counter is one ``lnh_hubctl_counter``. The register map itself is
given in the interface specification and in ``sw/include/lnh_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Use
   * - ``apb_req_i``, ``apb_rsp_o``
     - in, out
     - APB4 slave
   * - ``irq_o``
     - out
     - level interrupt
   * - ``cfg_o``
     - out
     - hub depth and address, TT mask, Type 2 wait, cut-through lines, idle interval
   * - ``tick_o``
     - out
     - one-cycle pulse every ``US_CYCLES`` cycles
   * - ``link_i[NP]``
     - in
     - link state and speed, read through ``PORT_STATE``
   * - ``retrain_o[NP]``
     - out
     - ``PORT_RETRAIN`` bits
   * - ``port_evt_i[NP]``
     - in
     - event pulses of each port, one per counter
   * - ``hs_drop_i[NP]``, ``misroute_i``, ``itp_drop_i``, ``lmp_drop_i``
     - in
     - event pulses for the global counters
   * - ``ecc_uncorr_i``
     - in
     - uncorrectable error seen by the controller's pool reader or header store read
   * - ``ctl_pkt_o``, ``ctl_pkt_valid_o``, ``ctl_pkt_ready_i``
     - out
     - header sent by the controller, to the router
   * - ``bind_o``, ``bind_valid_o``, ``dpp_o``, ``dpp_valid_o``
     - out
     - pool writer of the controller endpoint
   * - ``slot_free_i``
     - in
     - the controller's slot has been freed
   * - ``enq_i``, ``enq_valid_i``
     - in
     - hub-addressed header from the router
   * - ``slot_stat_i[NUM_SLOTS]``
     - in
     - slot status from the pool
   * - ``hs_req_o``, ``hs_req_valid_o``, ``hs_req_ready_i``, ``hs_rsp_i``, ``hs_rsp_valid_i``
     - out, in
     - header store read of the controller endpoint
   * - ``rd_req_o``, ``rd_req_valid_o``, ``rd_req_ready_i``, ``rd_i``, ``rd_valid_i``, ``rd_ready_o``,
       ``rd_abort_o``
     - out, in
     - pool reader of the controller endpoint
   * - ``release_o``, ``release_valid_o``
     - out
     - descriptor release of a received packet

Register access
---------------

An access is taken in its setup cycle. The address is decoded there and the read data, ``pslverr`` and every side
effect of the access are registered, so ``pready``, ``prdata`` and ``pslverr`` come from flops in the access cycle.
Writes also take effect in the setup cycle, because ``pwdata`` is valid from then on. ``pready`` is a flop that is
held low by reset. An access whose setup cycle falls in reset is taken in the first cycle after reset and completes
one cycle later. A read of ``MBX_RX_DATA`` is not taken while the shown packet has a DPP that has not been read to
its end and the pool reader has no beat ready, so ``pready`` stays low until the beat is there.

Byte strobes and protection bits are ignored, because every access is a full word. An address with bit 1 or bit 0
set is unmapped, as are the counter blocks of ports that the build does not have and the offsets 2Ch to 3Fh of
every counter block. Writes to read-only and read-clear registers are ignored without an error, and write-only
registers read as zero.

Configuration and tick
----------------------

Configuration fields are limited when written, so that a unit never sees a value outside its range. The stored
value is the one read back.

.. list-table::
   :header-rows: 1

   * - Field
     - Written value
     - Stored value
   * - ``HUB_CFG.HUB_DEPTH``
     - 5 to 7
     - 4
   * - ``US_CYCLES``
     - 0 or 1
     - 2
   * - ``TYPE2_WAIT``
     - 0
     - 1
   * - ``CUT_LINES``
     - 0
     - 1
   * - ``MBX_TX_INFO`` length
     - above 1,024
     - 1,024

The tick comes from a down counter that reloads ``US_CYCLES`` - 1 when it reaches zero. A new ``US_CYCLES`` value
therefore takes effect after the tick in progress, and the first tick after reset comes 450 cycles after reset.

A ``PORT_RETRAIN`` bit is cleared in the cycle after its link reports ``DOWN`` and cannot be set while the link
reports ``DOWN``. Writing it again after the link has left ``DOWN`` starts a new retrain.

Counters
--------

Every counter is a 16-bit flop that adds its events and saturates at FFFFh. A read clears the counter in the
setup cycle of the access, and the value returned is the count up to the cycle before. An event in the setup cycle
or the access cycle is counted after the clear, so no event is lost or counted twice. ``HS_DROP`` adds every
``hs_drop_i`` bit that is set in a cycle, plus a header dropped by the mailbox. The per-port counter file has
NP × 11 counters and a registered read through one multiplexer.

Interrupts
----------

``IRQ_STATUS`` bits are set by these events. A set in the same cycle as a write of one to the bit wins over the
clear. ``irq_o`` is a flop that follows the OR of the enabled status bits one cycle later.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
   * - 0 ECC_UNCORR
     - ``ecc_uncorr_i``, any port's ECC_UNCORR event, any ``hs_drop_i`` bit, a header dropped by the mailbox
   * - 1 RECOVERY
     - any port's RECOVERY event
   * - 2 MBX_RX
     - every cycle in which ``MBX_RX_INFO.VALID`` is 1
   * - 3 MBX_TX_DONE
     - ``slot_free_i`` while the transmit side is busy

MBX_RX therefore cannot be cleared while a packet is waiting. Software clears it after the release.

Controller mailbox
------------------

Transmit
~~~~~~~~

The controller writes the three header words and ``MBX_TX_INFO``, then the DPP as data words, then bit 0 of
``MBX_TX_CTRL``. The first data word binds the controller's slot (slot ``NUM_SLOTS`` - 1) at the pool writer of
endpoint NP, and the bind leaves in the same cycle as the first beat. Every later data word is one beat of four
bytes, and the word that reaches the length in ``MBX_TX_INFO`` is the last beat and carries only the bytes still
due. Data words past the length are ignored. A packet without DPP, or with an empty DPP, is bound by the send
itself, and an empty DPP is one beat with no bytes.

The send places the header on ``ctl_pkt_o`` with the controller as source, the controller's slot, DL, DF and Hub
Depth zero, the length from ``MBX_TX_INFO`` with ``len_ok`` set, and the credit class of the TT rule (Type 2 for a
DPH whose TT bit is clear in ``TT_PERIODIC``, Type 1 for everything else). ``MBX_TX_STATUS.BUSY`` is set from the
send until ``slot_free_i``, which also sets MBX_TX_DONE. While BUSY is set, data words and sends are ignored, but
the header words and ``MBX_TX_INFO`` can be written for the next packet.

A send before every data word has been written ends the stream with an empty beat marked bad. The egress then ends
the DPP with DPPABORT instead of sending short data.

Receive
~~~~~~~

Hub-addressed headers from the router enter a queue of four descriptors in arrival order. Only the upstream
port's three slots can route to the controller, so the queue cannot overflow. The head of the queue is read from
the header store. A header without DPP is shown at once. For a DPH the mailbox waits until the slot reports
closed, takes the slot's length and bad status, requests a read of the slot from the pool reader, and shows the
packet when the first beat has arrived.

While a packet is shown, ``MBX_RX_INFO.VALID`` is 1 and the header words, length, has-DPP bit and bad bit can be
read. The bad bit also picks up a bad flag on a beat that is read. Each read of ``MBX_RX_DATA`` returns the next
beat, with the bytes past the beat's count as zero, and pops it. While the next beat is not yet there, the read
waits as described under Register access. When no packet is shown, the packet has no DPP or the DPP has been read to
the end, the read returns zero at once. A write of bit 0 of ``MBX_RX_CTRL`` releases the packet's descriptor, aborts
the pool read if the last beat has not been read, and moves to the next header. The header and info registers read
as zero while no packet is shown, and a release with no packet shown is ignored.

A header store response with an uncorrectable error drops the packet. Its descriptor is released, ``HS_DROP``
counts it and ECC_UNCORR is set.

Verification
------------

``make test-hubctl_regs`` runs the unit testbench ``dv/hubctl/lnh_hubctl_tb.sv`` on the small build with
Verilator assertions on and a fixed seed. An APB driver checks the two-cycle access on every transfer, and it
allows a held ``MBX_RX_DATA`` read of up to 64 cycles. The expected values come from the register table of the
interface specification and from the rules above. The
testbench covers reset values, an access held through reset and an access in the first cycle after reset, read and
write of every RW register with the range limits, read-only and write-only behavior, ``pslverr`` and zero data
on unmapped addresses, ``PORT_STATE``, the tick period for several ``US_CYCLES`` values, retrain clearing,
every counter, saturation, a read with an event in the cycle before, in the setup and in the access cycle, the
interrupt sources, enables and W1C, and both mailbox sides. The pool writer, router, header store and pool reader
are behavioral stand-ins written from the unit contracts. One directed case holds the stand-in reader back to
check a held ``MBX_RX_DATA`` read. The testbench runs the small build only, and the large register block is
simulated only inside the top-level tests.
