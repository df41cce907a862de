Register block and controller mailbox
=====================================

``lnh_hubctl`` is the APB4 slave of the core. It holds the configuration registers and drives them to the other
units as ``cfg_o``, makes the microsecond tick, keeps the event counters and the interrupt status, and gives the
hub's embedded controller a mailbox for sending headers upstream and for taking the headers routed to the hub. The
mailbox lives in ``lnh_hubctl_mbx``, the power and link management registers with the LMP queues in
``lnh_hubctl_lmp``, and every counter is one ``lnh_hubctl_counter``. The register map itself is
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
     - hub depth and address, TT mask, Type 2 wait, cut-through lines, idle interval, ITP time unit
   * - ``tick_o``
     - out
     - one-cycle pulse every ``US_CYCLES`` cycles
   * - ``link_i[NP]``
     - in
     - link state and speed, read through ``PORT_STATE`` and watched for ``PORT_CHANGE``. Port 0's entry is what
       its LTSSM reports, also in the unsupported Gen 1x2 mode.
   * - ``up_lanes_i``
     - in
     - lane count of port 0 (``lnh_lanes_e``) as its LTSSM reports it, read through ``UP_LINK``
   * - ``lmp_state_i[NP]``
     - in
     - configuration state of each port, read through ``LMP_STATE``
   * - ``retrain_o[NP]``
     - out
     - ``PORT_RETRAIN`` bits
   * - ``port_evt_i[NP]``
     - in
     - event pulses of each port, one per counter
   * - ``ecc_second_i[NP]``
     - in
     - a second ``ECC_CORR`` (bit 0) or ``ECC_UNCORR`` (bit 1) event of the port in the cycle, when the pool and
       the port's Tx header buffer report together
   * - ``hs_drop_i[NP]``, ``misroute_i``, ``itp_drop_i``
     - in
     - event pulses for the global counters
   * - ``lpm_cfg_o[NP]``
     - out
     - ``LPM_CFG`` of each port, U3_REQ and RESUME as one-cycle pulses
   * - ``lmp_cfg_o``
     - out
     - payloads of Port Capability, Port Configuration and Port Configuration Response
   * - ``lmp_tx_o``, ``lmp_tx_valid_o``, ``lmp_tx_ready_i``
     - out, in
     - LMP sent by the controller, with its port number
   * - ``lmp_rx_i[NP]``, ``lmp_rx_valid_i[NP]``, ``lmp_rx_ready_o[NP]``
     - in, out
     - captured LMPs of each port, into the LMP receive queue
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
set is unmapped, as are the counter blocks and ``LPM_CFG`` registers of ports that the build does not have. Writes to read-only and read-clear registers are ignored without an error, and write-only
registers read as zero.

Configuration and tick
----------------------

Configuration fields are limited when written, so that a unit never sees a value outside its range. The stored
value is the one read back. ``HUB_CFG.HUB_DEPTH`` is stored as written, because the router must see a depth above
4 to treat it as not valid.

.. list-table::
   :header-rows: 1

   * - Field
     - Written value
     - Stored value
   * - ``US_CYCLES``
     - 0 or 1
     - 2
   * - ``TYPE2_WAIT``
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
``hs_drop_i`` bit that is set in a cycle, plus a header dropped by the mailbox. A port's ``ECC_CORR`` and
``ECC_UNCORR`` add two when ``ecc_second_i`` is set with the event. The per-port counter file has
NP × 16 counters, 128 in the large build, and a registered read through one multiplexer. Events are counted in the
cycle they arrive, so each counter is one 16-bit increment and a saturation test between flops. The read path
runs from ``paddr`` through the address decode and the multiplexer to ``prdata``, within the setup cycle, because
the two-cycle access leaves no room for a second stage.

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
   * - 4 LMP_RX
     - every cycle in which the LMP receive queue is not empty
   * - 5 LINK_CHANGE
     - every cycle in which a ``PORT_CHANGE`` bit is set
   * - 6 LMP_TX_DONE
     - the cycle after ``lmp_tx_valid_o`` and ``lmp_tx_ready_i`` were both set

MBX_RX, LMP_RX and LINK_CHANGE therefore cannot be cleared while their condition holds. Software clears them after
releasing the packet, emptying the queue or clearing ``PORT_CHANGE``.

Link state
----------

``link_i``, ``up_lanes_i`` and ``lmp_state_i`` are registered once, and ``PORT_STATE``, ``UP_LINK`` and
``LMP_STATE`` read the registered copies. ``UP_LINK`` repeats port 0's four bits of ``PORT_STATE`` and adds the
lane count in bit 4, because the eight ports of the large build leave no free bit in ``PORT_STATE``. A port's
``PORT_CHANGE`` bit is set on the clock edge that loads a state different from the registered one, so the
bit and the new ``PORT_STATE`` appear together. Speed and lane count are not compared. A flag that is cleared by reset masks the comparison in the first
cycle after reset, because the registered copy then holds its reset value rather than a state the link reported.

Power and link management registers
-----------------------------------

``lnh_hubctl_lmp`` decodes the window from 400h to 5FFh by word index. ``LPM_CFG`` holds the two timeouts,
FORCE_PM_ACCEPT and the U1 and U2 enables per port, and a write loads the U3_REQ and RESUME flops, which clear in the next cycle. The nine
payload registers store DW0 bits 31:9 and the full DW1 and DW2, and drive ``lmp_cfg_o`` directly.

A write to ``LMP_TX_CTRL`` with BUSY clear copies ``LMP_TX_DW0..2`` and the port into the flops behind
``lmp_tx_o`` and sets ``lmp_tx_valid_o``, which is BUSY. The top level demultiplexes the request to the named port
and returns that port's ready. A port number at or above NP is ignored, so ``lmp_tx_o.port`` is always a port of the
build.

The receive side is an ``lnh_rr_arb`` over ``lmp_rx_valid_i`` in front of an ``lnh_fifo`` of four entries of port
and three doublewords. ``lmp_rx_ready_o`` is the grant gated by the FIFO's registered ready, so a port's handshake
depends on the other ports' valid bits and on flops only. The arbiter pointer moves only when an LMP is taken.
Each port's ``lmp_rx`` stream must hold valid and data until ready, which an assertion checks.

Controller mailbox
------------------

Transmit
~~~~~~~~

The controller writes the three header words and ``MBX_TX_INFO``, then the DPP as data words, then bit 0 of
``MBX_TX_CTRL``. The first data word binds the controller's slot (``lnh_ctl_slot(CFG)``, the last of the
``lnh_num_slots(CFG)`` slots, 15 in the small build and 26 in the large) at the pool writer of endpoint NP, and
the bind leaves in the same cycle as the first beat. Beats are ``lnh_dpp_beat_t`` of eight byte lanes, of which
the controller fills lanes 0 to 3 and clears the rest, with a count of at most four. Every later data word is one
beat of four bytes, and the word that reaches the length in ``MBX_TX_INFO`` is the last beat and carries only the bytes still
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
port's slots (three in the small build, five in the large) can route to the controller. The packet at the head
leaves the queue when it is taken for reading, so the four entries and the packet being read or shown cover all
five slots of the large build and the queue cannot overflow. ``a_rx_queue_room`` checks this. The head of the queue is read from
the header store. A header without DPP is shown at once. For a DPH the mailbox waits until the slot reports
closed, takes the slot's length and bad status, requests a read of the slot from the pool reader, and shows the
packet when the first beat has arrived.

While a packet is shown, ``MBX_RX_INFO.VALID`` is 1 and the header words, length, has-DPP bit and bad bit can be
read. The bad bit also picks up a bad flag on a beat that is read. Each read of ``MBX_RX_DATA`` returns the next
beat, with the bytes past the beat's count as zero, and pops it. The controller's reader delivers at most four
bytes a beat, which an assertion checks, and lanes 4 to 7 of ``rd_i`` are not read. While the next beat is not yet there, the read
waits as described under Register access. When no packet is shown, the packet has no DPP or the DPP has been read to
the end, the read returns zero at once. A write of bit 0 of ``MBX_RX_CTRL`` releases the packet's descriptor, aborts
the pool read if the last beat has not been read, and moves to the next header. The header and info registers read
as zero while no packet is shown, and a release with no packet shown is ignored.

A header store response with an uncorrectable error drops the packet. Its descriptor is released, ``HS_DROP``
counts it and ECC_UNCORR is set.

Verification
------------

``make test-hubctl_regs`` runs the unit testbench ``dv/hubctl/lnh_hubctl_tb.sv`` on the small build and
``make test-hubctl_regs_large`` runs it on the large build (``-GLARGE=1``), each with Verilator assertions on and a
fixed seed. An APB driver checks the two-cycle access on every transfer, and it allows a held ``MBX_RX_DATA`` read
of up to 64 cycles. The expected values come from the register table and register text of the interface
specification and from the rules above.

The testbench covers reset values, an access held through reset and an access in the first cycle after reset,
read and write of every RW register with the range limits, ``HUB_DEPTH`` 5 to 7 read back and driven on
``cfg_o`` as written, read-only and write-only behavior, ``pslverr`` and zero
data on unmapped addresses (including the counter blocks and ``LPM_CFG`` of missing ports and the old 068h),
``PORT_STATE`` and ``UP_LINK`` (port 0 in every state, both speeds and both lane counts, Gen 1x2 in U0 shown as
reported, and a change of speed and lane count alone setting no ``PORT_CHANGE`` bit), the slot count in ``BUILD``
and the controller's slot against the figures of the specification (16 and 27 slots), the tick period for several ``US_CYCLES`` values, and retrain clearing. It covers all sixteen
counters of every port and the three global counters, saturation, a read with an event in the cycle before, in the
setup and in the access cycle, the interrupt sources, enables and W1C, and both mailbox sides.

For the new registers it checks ``ITP_UNIT`` and ``cfg_o.itp_unit``, ``PORT_CHANGE`` against state changes drawn at
random (a speed change alone, a change on each port alone, W1C of other bits, a change before, in the setup and in
the access cycle of the clear, and no change from the state seen after reset), the LINK_CHANGE level and
``irq_o``, ``LMP_STATE``, ``LPM_CFG`` of every port with the fields on ``lpm_cfg_o`` and the U3_REQ and RESUME
pulses counted in cycles on every port, the nine payload registers and ``lmp_cfg_o``, and ``LMP_TX_*`` on every
port with the port holding ready low, a second send and a rewrite while busy, a send to a missing port, and twelve
back-to-back sends taken at random. The LMP receive queue is checked against a model of the four entries and the
round-robin rule in every cycle, with single LMPs, every port offering three at once and ports offering again
while the queue drains. A reset with an LMP pending on each side ends with both sides empty.

The pool writer, router, header store, pool reader and the ports' LMP streams are behavioral stand-ins written
from the unit contracts. The stand-in reader fills the byte lanes past the count, lanes 4 to 7 included, with
random values. One directed case holds the stand-in reader back to check a held ``MBX_RX_DATA`` read.
