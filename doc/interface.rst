=====================
Lanin-HUB interface
=====================

Lanin-HUB is the SuperSpeed routing core of a USB 3.2 Gen 2x1 hub. Port 0 faces the host (the upstream port) and
ports 1 to N face devices (the downstream ports), with N = 4 in the small build (``lnh_hub_small``) and N = 7 in
the large build (``lnh_hub_large``). Each port connects to a PCS and LTSSM outside the core. The core terminates
the link layer of every port, stores packets in one shared SECDED-protected pool and forwards them. Everything
runs on one clock, ``clk_i``, with one active-low asynchronous reset, ``rst_ni``.

This document specifies what is seen at the ports and registers. Figures and codes taken from the USB 3.2
specification are those of the *USB 3.2 packet formats and timers digest*, sections 2, 3, 4, 5, 7 and 8. Where
that digest does not lay a field out, this document assigns it and says so.

Ports
=====

``NP`` is the number of ports (N + 1). Port arrays are indexed by port number.

.. list-table::
   :header-rows: 1
   :widths: 22 10 22 46

   * - Signal
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Core clock, 450 MHz nominal.
   * - ``rst_ni``
     - in
     - logic
     - Core reset, active low, asynchronous assertion. Deassertion is synchronized inside the core.
   * - ``rx_sym_i[NP]``
     - in
     - ``lnh_rx_sym_t``
     - Received symbols from each PCS, four per cycle. No backpressure.
   * - ``tx_sym_o[NP]``
     - out
     - ``lnh_tx_sym_t``
     - Symbols to each PCS, one to four per transfer.
   * - ``tx_ready_i[NP]``
     - in
     - logic
     - The PCS takes ``tx_sym_o`` in this cycle if it is valid.
   * - ``link_i[NP]``
     - in
     - ``lnh_link_status_t``
     - Link state and speed reported by each LTSSM.
   * - ``link_req_o[NP]``
     - out
     - ``lnh_link_req_e``
     - Link request to each LTSSM, held until the LTSSM reports the requested state.
   * - ``apb_req_i``
     - in
     - ``lnh_apb_req_t``
     - APB4 request (``paddr`` 12 bits, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``).
   * - ``apb_rsp_o``
     - out
     - ``lnh_apb_rsp_t``
     - APB4 response (``pready``, ``prdata``, ``pslverr``).
   * - ``irq_o``
     - out
     - logic
     - Level interrupt to the hub's embedded controller.

The groups are structs passed to ``lnh_hub`` as type parameters. The build is chosen by the configuration struct
``lnh_cfg_t`` (``LNH_CFG_SMALL`` or ``LNH_CFG_LARGE``), and the two thin tops fix it.

Symbol interface
================

A received word carries four symbols, lane 0 first in time. Each lane has a byte and a kind: ``DATA``, ``SHP``,
``DPHP``, ``SDP``, ``END``, ``EDB``, ``SLC``, ``EPF`` or ``SKP``. When ``valid`` is set, every lane carries a
symbol. The PCS fills lanes that have nothing to carry with ``SKP``, and it may place ``SKP`` anywhere, including
inside a packet. The core removes every ``SKP`` and realigns. Logical idle is never delivered. A cycle with
``valid`` low carries nothing.

A transmitted word carries ``count`` symbols (1 to 4) in lanes 0 to ``count``-1. The remaining lanes are logical
idle. The word is taken in a cycle with ``valid`` and ``tx_ready_i`` both set. The PCS takes words only while the
link is in U0, so ``tx_ready_i`` must be low in every cycle in which ``link_i`` does not report U0. A word the core
offers as the link leaves U0 is then never taken and is discarded by the core. The core never sends ``SKP``, so the
PCS inserts its own. A packet may start in any lane, and symbols are packed back to back within a burst.

Symbol kinds are delivered decoded. The byte of a control symbol is ignored on receive and sent as zero.

Framing
-------

.. list-table::
   :header-rows: 1

   * - Set
     - Symbols
   * - HPSTART
     - SHP SHP SHP EPF
   * - DPHSTART
     - DPHP DPHP DPHP EPF
   * - SDPSTART
     - SDP SDP SDP EPF
   * - DPPEND
     - END END END EPF
   * - DPPABORT
     - EDB EDB EDB EPF
   * - SLCSTART
     - SLC SLC SLC EPF

A framing set is recognized when at least three of its four symbols are the expected kinds. A header packet is a
start set followed by 16 bytes. A link command is SLCSTART followed by the 16-bit command word and an identical
copy, each least significant byte first. A data packet payload (DPP) is SDPSTART, the data bytes, four CRC-32
bytes and DPPEND, or DPPABORT for a nullified DPP. A DPP of zero data bytes carries only its CRC-32.

On a Gen 2 link a data packet header (DPH) that is not deferred starts with DPHSTART and is followed, before its
DPP, by the Length replica: two identical 16-bit copies, each holding the DPP data length in bits 10:0 and a CRC-5
over those bits in bits 15:11. A deferred DPH, every other header and every header on a Gen 1 link start with
HPSTART. A DPHSTART received on a Gen 1 link is taken as HPSTART.

Header packet
-------------

The 16 bytes are four little-endian doublewords, DW0 first. DW0 to DW2 are the header proper, DW3 bits 15:0 hold
the CRC-16 and DW3 bits 31:16 the Link Control Word (LCW).

.. list-table::
   :header-rows: 1

   * - Field
     - Position
     - Use in the core
   * - Type
     - DW0 4:0
     - LMP 00000b, TP 00100b, DPH 01000b, ITP 01100b. Other values are treated as TP.
   * - Route String
     - DW0 24:5
     - Nibble at the hub's depth selects the downstream port.
   * - Device Address
     - DW0 31:25
     - Compared with the hub address when the nibble is 0.
   * - LMP SubType
     - DW0 8:5
     - Not used in this release.
   * - TT
     - DW1 14:12
     - Periodic mask selects the credit class of a DPH.
   * - ITP Correction
     - DW1 20:8
     - Not used in this release.
   * - Header Sequence Number
     - LCW 3:0
     - 0 to 7 on Gen 1 (bit 3 is zero), 0 to 15 on Gen 2.
   * - Hub Depth
     - LCW 8:6
     - Set on a deferred header.
   * - DL
     - LCW 9
     - Carried through, set on every resend.
   * - DF
     - LCW 10
     - Set on a deferred header.
   * - CRC-5
     - LCW 15:11
     - Over LCW 10:0.

Every other field passes through the core unchanged. The DPH Data Length field is not laid out by the digest and
is not read by the core. A DPP's length is found by its framing, and on Gen 2 the replica carries it.

CRCs
----

All three CRCs take data bits least significant bit of each byte first. The remainder is inverted and placed with
its most significant bit first on the wire, so the field value is the bit-reversed, inverted remainder. A
receiver may check either by recomputing or by the residual over data and field.

.. list-table::
   :header-rows: 1

   * - CRC
     - Covers
     - Polynomial
     - Seed
     - Residual
   * - CRC-16
     - DW0 to DW2
     - 100Bh
     - FFFFh
     - F6AAh
   * - CRC-5
     - LCW 10:0, link command bits 10:0, replica bits 10:0
     - 00101b
     - 11111b
     - 01100b
   * - CRC-32
     - DPP data bytes
     - 04C11DB7h
     - FFFFFFFFh
     - C704DD7Bh

Link commands
-------------

A command word holds the command in bits 10:0 (Class 10:9, Type 8:7, SubType 6:0) and its CRC-5 in bits 15:11.
The codes below are assigned by this core.

.. list-table::
   :header-rows: 1

   * - Command
     - Class
     - Type
     - SubType (6:0)
   * - LGOOD_n
     - 00
     - 00
     - n
   * - LCRD_x, LCRD1_x, LCRD2_x
     - 00
     - 01
     - bit 3 is 0 for Gen 1 and Type 1, 1 for Type 2. Bits 1:0 are x (A = 0).
   * - LRTY
     - 00
     - 10
     - 0
   * - LBAD
     - 00
     - 11
     - 0
   * - LGO_U1, LGO_U2, LGO_U3
     - 01
     - 00
     - 1, 2, 3
   * - LAU, LXU, LPMA
     - 01
     - 01, 10, 11
     - 0
   * - LUP, LDN
     - 10
     - 00, 11
     - 0

A received link command is accepted when both copies have a valid CRC-5 and are equal, or when exactly one copy has
a valid CRC-5, in which case that copy is used. It is ignored and counted (``LCMD_DROP``) when neither copy checks or
when both check and differ. An accepted word with an unassigned code is ignored.

Link status and requests
========================

``link_i.state`` is one of ``DOWN``, ``POLLING``, ``U0``, ``U1``, ``U2``, ``U3`` and ``RECOVERY``. A link is up in
U0, U1, U2, U3 and Recovery. ``link_i.speed`` is valid while the link is up and must not change then.

``link_req_o`` is one of ``NONE``, ``U1``, ``U2``, ``U3``, ``U0``, ``RECOVERY`` and ``RETRAIN``. A request is held
until the LTSSM reports the matching state (``DOWN`` for ``RETRAIN``), then drops to ``NONE``. The core raises
requests in this order of priority:

1. ``RETRAIN`` from the core reset until the link reports ``DOWN``, and while ``PORT_RETRAIN`` bit p is set.
2. ``RECOVERY`` after a link-layer error or timer expiry on that port (see Errors).
3. ``U0`` when a header is deferred to a downstream port in U1 or U2, or queued for it while it is in U1 or U2.

The LTSSM model takes a link from Recovery back to U0 or down, and from U1 or U2 to U0 through Recovery.

Link layer
==========

Each port runs its link layer on its own hop. The rules below hold on every port and in both directions. The
partner is expected to follow the same rules.

Credits and buffers
-------------------

Each port has three receive buffers. On a Gen 2 link the first holds Type 1 packets (TPs, ITPs, LMPs and DPHs
whose TT is in ``TT_PERIODIC``) and the other two hold Type 2 packets (every other DPH). On a Gen 1 link the three
form the one credit class. A buffer holds one packet of up to 1,024 data bytes, and its credit is returned when
the packet has left the hub (see Packet release). The hub therefore advertises at most one Type 1 and two Type 2
credits on a Gen 2 link and three on a Gen 1 link.

The hub's transmitter holds up to four remote credits per class, as advertised by the partner with LCRD_x in
letter order A, B, C, D, A, and consumes one for each new header. A resend consumes none.

Receiving headers
-----------------

A header is good when its CRC-16 and LCW CRC-5 check, it contains no control symbol, and its sequence number is
the one expected. A good header for which the partner holds a credit is acknowledged with LGOOD_n (n is its
sequence number) and stored. A good header without a credit is dropped and the port requests Recovery
(``NO_CREDIT``).

A header that fails a check draws LBAD. The receiver then ignores every header and DPP until LRTY arrives, while
link commands are still processed. The third failure in a row requests Recovery and sends no LBAD. A good header
clears the count. A Gen 2 DPH that fails its CRC while both replica copies are valid and equal draws LBAD, and the
DPP that follows is skipped by the replica length plus four bytes. If the copies are not both valid and equal, the
port requests Recovery. The replica of a good DPH is used only to forward its length.

The hub sends LGOOD_n or LBAD within 1.5 µs of a header's last symbol on Gen 2 and 3.0 µs on Gen 1, and in the
order of the headers. Latency is counted from the cycle in which the header's last symbol is on ``rx_sym_i`` to
the cycle in which the first symbol of the command is taken on ``tx_sym_o``. Forwarding latency is counted the
same way, to the first symbol of the forwarded header's start set.

Transmitting headers
--------------------

New headers carry sequence numbers 0, 1, 2, and so on, modulo 8 on Gen 1 and 16 on Gen 2. The transmitter keeps
every unacknowledged header. LGOOD_n must name the oldest unacknowledged header, and that header is then
released. Any other LGOOD_n requests Recovery. LCRD_x out of letter order, or one that would raise the count above
four, requests Recovery.

On LBAD the transmitter finishes the packet in progress, sends LRTY and resends every unacknowledged header in
order with DL set, each DPH followed by its DPP. An LBAD that arrives during a replay restarts it from the oldest
unacknowledged header after the packet in progress. LBAD with nothing unacknowledged draws one LRTY.

Link commands go out only between packets, never inside a header, between a DPH and its replica or DPP, or inside
a DPP. At each packet boundary the order is LGOOD_n or LBAD, LRTY, LCRD_x, power management commands, then the next
packet. A header that the framer already holds when an LBAD arrives is sent before the LRTY, because the
transmitter counts it as sent and resends it after the LRTY with the rest.

After ``IDLE_US`` microseconds with nothing sent, the upstream port sends LUP and the downstream ports send LDN.
The interval runs on the microsecond tick from the last symbol the PCS took, so the command is offered after
``IDLE_US`` to ``IDLE_US`` + 1 µs of idle link.

Entry to U0
-----------

A packet or link command that is cut off because the link leaves U0 is discarded, and the receiver starts again
at the next framing set.

Entry to U0 from Polling or Recovery clears the ignore-until-LRTY state and the failure count and ends any replay.
Each side then sends LGOOD_n for the last header it received correctly (n is the modulus minus one after Polling)
and one LCRD_x for each free buffer, starting at A in each class. The transmitter restarts its remote credit count
at zero and its letters at A. On the partner's LGOOD_n it releases every buffered header up to n, counted within
the unacknowledged window so that the wrap from 15 to 0 works, and resends the rest in order with DL set. These
resends consume credits from the new advertisement. A header that the hub has acknowledged is never lost by a
Recovery.

The first LGOOD_n received after entry to U0 is the partner's advertisement. LCRD_x received before it is
accepted. A buffer that is freed while the link is out of U0 is covered by the next advertisement and sends no
LCRD_x of its own. After the advertisement the next letter of a class is the number of buffers advertised in it,
modulo four. An advertised number outside the unacknowledged window acknowledges nothing, and every buffered
header is resent.

Timers
------

Timers count a microsecond tick made from ``US_CYCLES``. A timer of T µs expires on the T+1-th tick after it
starts, which stays within the 0 to +50 % tolerance.

.. list-table::
   :header-rows: 1

   * - Timer
     - Length
     - Runs
     - On expiry
   * - PENDING_HP_TIMER
     - 10 µs
     - in U0 while a header is unacknowledged or the advertisement is awaited. Stopped from LBAD until the first
       resend, restarted by each LGOOD_n that leaves headers outstanding.
     - Recovery
   * - CREDIT_HP_TIMER
     - 5,000 µs
     - while a header waits for a credit of its class
     - Recovery

Routing
=======

Every stored header is routed by the core in the order its port received it.

From the upstream port, LMPs stay on the link and ITPs are handled as described under Not in this release. A TP or
DPH goes to the hub's controller while ``HUB_CFG.DEPTH_VALID`` is 0. Otherwise the Route String nibble at the hub's
depth d (DW0 bits 8+4d to 5+4d) decides. A nibble of 0 with a Device Address equal to ``HUB_CFG.HUB_ADDR`` goes to
the controller. A nibble from 1 to N goes to that downstream port. Any other nibble, and a nibble of 0 with
another Device Address, is dropped and counted (``MISROUTE``). A Hub Depth above 4 is treated as not valid.

From a downstream port, TPs and DPHs go to the upstream port. ITPs from a downstream port are dropped and counted
(``ITP_DROP``). Headers written by the controller go to the upstream port.

Deferral
--------

A header routed to a downstream port that is down, in U1, U2 or U3, or whose configuration is not complete, is
deferred. It goes back upstream without its DPP, with DF set and Hub Depth set to ``HUB_CFG.HUB_DEPTH``. For a port
in U1 or U2 a copy with the same DF and Hub Depth values and no DPP is also queued for the port, the port requests U0, and the copy leaves when the
port is in U0, in order with the port's other headers. A header routed to a port in Recovery is not deferred. It
waits in the port's queue like every header already queued for a port that leaves U0.

Forwarding
----------

A DPH and its DPP leave together. A DPH is sent as soon as it is routed when its source port runs at the speed of
the egress port or faster, the egress is Gen 1 or the DPH had a valid replica, and ``CUT_LINES`` lines (32 bytes
each) of its DPP are stored or the DPP is complete. Otherwise the DPH waits until its whole DPP is stored. A DPP
that the egress overtakes, or that arrived bad, is ended with DPPABORT.

Ordering
========

Each link delivers each header exactly once and in sequence order. Headers from one ingress port to one egress port
in one class leave in the order they arrived. Type 1 headers may pass Type 2 headers. An egress sends Type 1 ahead of
Type 2, but after ``TYPE2_WAIT`` Type 1 headers in a row while a Type 2 header is ready, a Type 2 header goes next.
A header is ready when it is queued for the egress, its DPP is far enough along for the cut-through rule above
and the link holds a credit of its class. It counts as sent when the egress picks it for transmission.
Among ingress ports of one class the order is round robin, so it is free between ports. Nothing is sent to a port
outside U0. Remote credits stay between 0 and the advertised count.

Packet release
==============

A stored packet leaves its buffer, and the buffer's credit is returned to its ingress link, when every copy of its
header has been acknowledged on its egress link (or dropped or consumed by the core), the last transmission of its
DPP has ended, and its DPP has been completely received.

Errors
======

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
     - Counter
   * - header CRC-16 or CRC-5 fails, control symbol inside a header
     - LBAD, ignore until LRTY, Recovery on the third in a row
     - ``HDR_ERR``
   * - header sequence number wrong
     - as above
     - ``SEQ_ERR``
   * - header without a credit
     - dropped, Recovery
     - ``NO_CREDIT``
   * - neither link command copy checks, or both check and differ
     - ignored
     - ``LCMD_DROP``
   * - LGOOD_n out of order, LCRD_x out of order or over four, timer expiry
     - Recovery
     - ``RECOVERY``
   * - DPP CRC-32 fails, DPPABORT, DPP framing lost, over 1,024 bytes
     - DPP marked bad, ended with DPPABORT at the egress
     - ``DPP_BAD``
   * - egress overtakes its ingress, bad DPP at the egress
     - DPPABORT
     - ``TX_EDB``
   * - single-bit ECC error in the pool or header store
     - corrected
     - ``ECC_CORR``
   * - double-bit ECC error in the pool
     - DPP ended with DPPABORT, interrupt
     - ``ECC_UNCORR``
   * - double-bit ECC error in the header store
     - header dropped, interrupt
     - ``HS_DROP``, and ``ECC_UNCORR`` of the port that read the entry
   * - Route String nibble out of range
     - dropped
     - ``MISROUTE``

Every LBAD sent counts in ``LBAD_SENT``, every replay in ``REPLAY`` and every Recovery request in ``RECOVERY``.

Resets
======

The core reset clears every unit. While ``rst_ni`` is low, ``tx_sym_o`` is not valid, ``link_req_o`` is
``RETRAIN``, ``irq_o`` is low and ``apb_rsp_o.pready`` is low. Deassertion takes effect two cycles after ``rst_ni``
rises. Because the link partners keep their sequence and credit state, every port holds ``RETRAIN`` from the core
reset until its LTSSM reports ``DOWN``, so a core reset takes every link down and every link returns through Polling.
Every register returns to its reset value. The first APB access may start in the first cycle after the
deassertion has taken effect. An earlier access is held
with ``pready`` low until then.

A link that is down (``DOWN`` or ``POLLING``) holds that port's link layer in reset. Its received symbols are
ignored and it sends nothing. Sequence numbers, credits, the replay buffer and the receive state are cleared.
Headers queued for the port are discarded, and buffers they hold are freed once their DPPs are complete. Packets the
port has already received continue to their egress. When the upstream link goes down, every header queued for a
downstream port is discarded as well. The controller retrains a downstream port by setting its ``PORT_RETRAIN`` bit.

Registers
=========

The register block is an APB4 slave with 12-bit byte addresses and 32-bit registers. Accesses are full-word.
Unmapped addresses read as zero, ignore writes and answer with ``pslverr``. Every access completes in two cycles
(setup and one access cycle with ``pready`` set), except that an access during reset waits as stated above and a
read of ``MBX_RX_DATA`` holds ``pready`` low until the next four bytes of the packet are available.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - Offset
     - Name
     - Access
     - Fields and reset value
   * - 000h
     - ID
     - RO
     - 4C4E4801h
   * - 004h
     - BUILD
     - RO
     - 3:0 downstream ports, 7:4 pool banks, 15:8 buffers (slots)
   * - 010h
     - HUB_CFG
     - RW
     - 2:0 HUB_DEPTH (0 to 4), 3 DEPTH_VALID, 14:8 HUB_ADDR. Reset 0.
   * - 014h
     - US_CYCLES
     - RW
     - 9:0 cycles per microsecond tick (2 or more). Reset 450.
   * - 018h
     - TT_PERIODIC
     - RW
     - 7:0 bit t set makes a DPH with TT = t Type 1. Reset 0.
   * - 01Ch
     - TYPE2_WAIT
     - RW
     - 7:0 Type 1 headers in a row before a ready Type 2 header goes (1 or more). Reset 4.
   * - 020h
     - CUT_LINES
     - RW
     - 2:0 lines of a DPP stored before a cut-through DPH may start (1 to 7). Reset 2.
   * - 024h
     - IDLE_US
     - RW
     - 15:0 idle interval before LUP or LDN, in µs. Reset 10.
   * - 040h
     - PORT_RETRAIN
     - RW
     - bit p requests retrain of port p. Cleared by the core when the link reports DOWN. Reset 0.
   * - 044h
     - PORT_STATE
     - RO
     - 4 bits per port from bit 4p: 2:0 link state (encoding of ``lnh_link_state_e``), 3 speed (1 = Gen 2).
       Follows ``link_i`` within three cycles.
   * - 050h
     - IRQ_STATUS
     - W1C
     - 0 ECC_UNCORR, 1 RECOVERY (any port), 2 MBX_RX (a packet for the controller is waiting), 3 MBX_TX_DONE.
   * - 054h
     - IRQ_ENABLE
     - RW
     - Same bits. ``irq_o`` is set while any bit is set in both IRQ_STATUS and IRQ_ENABLE, one cycle after the status. Reset 0.
   * - 060h
     - MISROUTE
     - RC
     - Counter
   * - 064h
     - ITP_DROP
     - RC
     - Counter
   * - 068h
     - LMP_DROP
     - RC
     - Counter
   * - 06Ch
     - HS_DROP
     - RC
     - Counter
   * - 100h + 40h p
     - port p counters
     - RC
     - +00h HDR_ERR, +04h SEQ_ERR, +08h LBAD_SENT, +0Ch REPLAY, +10h RECOVERY, +14h NO_CREDIT, +18h LCMD_DROP,
       +1Ch DPP_BAD, +20h TX_EDB, +24h ECC_CORR, +28h ECC_UNCORR
   * - 300h, 304h, 308h
     - MBX_TX_HDR0..2
     - RW
     - DW0 to DW2 of the header the controller sends.
   * - 30Ch
     - MBX_TX_INFO
     - RW
     - 10:0 DPP length in bytes, 16 has DPP.
   * - 310h
     - MBX_TX_DATA
     - WO
     - Appends four DPP bytes, byte 0 in bits 7:0.
   * - 314h
     - MBX_TX_CTRL
     - WO
     - Writing bit 0 sends the packet upstream.
   * - 318h
     - MBX_TX_STATUS
     - RO
     - 0 BUSY (the controller's buffer holds a packet not yet released).
   * - 320h, 324h, 328h
     - MBX_RX_HDR0..2
     - RO
     - DW0 to DW2 of the oldest header routed to the controller.
   * - 32Ch
     - MBX_RX_INFO
     - RO
     - 10:0 DPP length, 16 has DPP, 17 DPP bad, 31 VALID.
   * - 330h
     - MBX_RX_DATA
     - RO
     - Next four DPP bytes of the current packet.
   * - 334h
     - MBX_RX_CTRL
     - WO
     - Writing bit 0 releases the current packet and moves to the next.

Counters are 16 bits, saturate at FFFFh, and clear when read (RC). A counter event in the cycle of the read is
counted after the clear.

Not in this release
===================

The following parts of the hub are not built, and the core behaves as stated instead.

* LMP exchange (Port Capability, Port Configuration and Response). A port counts as configured from its entry to
  U0. Received LMPs are acknowledged on the link and dropped (``LMP_DROP``).
* Power management. The core never sends LGO_Ux and answers every LGO_U1, LGO_U2 and LGO_U3 with LXU.
* ITP multicast and Correction. Received ITPs are acknowledged and dropped (``ITP_DROP``).

The power unit, when it is built, follows these rules in addition to the ones above.

* LGO_U3 is sent on a downstream port only with nothing unacknowledged on it. When the port reaches U3, every
  header still queued for it is returned upstream as deferred, with DF and Hub Depth set and no DPP, and its
  buffer is freed.
* A downstream port that has sent LGO_U1 or LGO_U2 and receives a crossing LGO_U1 or LGO_U2 answers it with LXU.
  The upstream port in the same position waits for the partner's answer to its own request before it answers
  the partner's.
