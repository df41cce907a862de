=====================
Lanin-HUB interface
=====================

Lanin-HUB is the SuperSpeed routing core of a USB 3.2 hub. Port 0 faces the host (the upstream port) and runs
Gen 1x1, Gen 2x1 or Gen 2x2. Ports 1 to N face devices (the downstream ports) and run Gen 1x1 or Gen 2x1, with N = 4 in the small build (``lnh_hub_small``) and N = 7 in
the large build (``lnh_hub_large``). Each port connects to a PCS and LTSSM outside the core. The core terminates
the link layer of every port, stores packets in one shared SECDED-protected pool and forwards them. Everything
runs on one clock, ``clk_i``, with one active-low asynchronous reset, ``rst_ni``.

This document specifies what is seen at the ports and registers. Figures and codes taken from the USB 3.2
specification are those of the *USB 3.2 packet formats and timers digest*, sections 2, 3, 4, 5, 7 and 8. Where
that digest does not lay a field out, this document assigns it and says so.

Ports
=====

``NP`` is the number of ports (N + 1). Port 0 has ports of its own, and the downstream port arrays are indexed by
port number, 1 to N.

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
   * - ``up_rx_sym_i``
     - in
     - ``lnh_up_rx_sym_t``
     - Received symbols from port 0's PCS, at most one word of eight per cycle. No backpressure (see Rates).
   * - ``up_tx_sym_o``
     - out
     - ``lnh_up_tx_sym_t``
     - Symbols to port 0's PCS, one to eight per transfer.
   * - ``up_tx_ready_i``
     - in
     - logic
     - Port 0's PCS takes ``up_tx_sym_o`` in this cycle if it is valid.
   * - ``up_link_i``
     - in
     - ``lnh_up_link_status_t``
     - Link state, speed and lane count reported by port 0's LTSSM.
   * - ``up_link_req_o``
     - out
     - ``lnh_link_req_e``
     - Link request to port 0's LTSSM, held until the LTSSM reports the requested state.
   * - ``ds_rx_sym_i[1:N]``
     - in
     - ``lnh_rx_sym_t``
     - Received symbols from each downstream PCS, at most one word of four per cycle.
   * - ``ds_tx_sym_o[1:N]``
     - out
     - ``lnh_tx_sym_t``
     - Symbols to each downstream PCS, one to four per transfer.
   * - ``ds_tx_ready_i[1:N]``
     - in
     - logic
     - The PCS takes ``ds_tx_sym_o`` in this cycle if it is valid.
   * - ``ds_link_i[1:N]``
     - in
     - ``lnh_link_status_t``
     - Link state and speed reported by each downstream LTSSM.
   * - ``ds_link_req_o[1:N]``
     - out
     - ``lnh_link_req_e``
     - Link request to each downstream LTSSM.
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

The groups are structs passed to ``lnh_hub`` as type parameters, port 0's of their own (``up_rx_sym_t``,
``up_tx_sym_t``, ``up_link_status_t``). The build is chosen by the configuration struct ``lnh_cfg_t``
(``LNH_CFG_SMALL`` or ``LNH_CFG_LARGE``), and the two thin tops fix it. Where this document names ``rx_sym_i``,
``tx_sym_o``, ``tx_ready_i``, ``link_i`` or ``link_req_o`` of a port, port 0's ``up_`` signal or the downstream
port's ``ds_`` signal is meant.

Symbol interface
================

A received word carries four symbols on a downstream port and eight on port 0, lane 0 first in time, in every mode
of the port. Port 0's PCS de-stripes its two lanes in Gen 2x2, so the core sees one symbol stream. Each lane has a byte and a kind: ``DATA``, ``SHP``,
``DPHP``, ``SDP``, ``END``, ``EDB``, ``SLC``, ``EPF`` or ``SKP``. When ``valid`` is set, every lane carries a
symbol. The PCS fills lanes that have nothing to carry with ``SKP``, and it may place ``SKP`` anywhere, including
inside a packet. The core removes every ``SKP`` and realigns. Logical idle is never delivered. A cycle with
``valid`` low carries nothing.

A transmitted word carries ``count`` symbols (1 to 4, or 1 to 8 on port 0) in lanes 0 to ``count``-1. The remaining
lanes are logical idle. The word is taken in a cycle with ``valid`` and ``tx_ready_i`` both set. The PCS takes words
only while the link is in U0, so ``tx_ready_i`` must be low in every cycle in which ``link_i`` does not report U0. A
word the core offers as the link leaves U0 is then never taken and is discarded by the core. The core never sends
``SKP``, so the PCS inserts its own. ``tx_sym_o.valid`` can be low in a cycle with ``tx_ready_i`` set, also inside a
packet, and the PCS then inserts ``SKP``, as it may anywhere. A packet may start in any lane, and symbols are packed
back to back within a burst.

Symbol kinds are delivered decoded. The byte of a control symbol is ignored on receive and sent as zero.

Rates
-----

The link rate R of a downstream port is 1,210 words in 1,800 cycles of ``clk_i`` on Gen 2 and 500 words in 1,800
cycles on Gen 1 (1.21 GB/s and 0.5 GB/s at 450 MHz). On port 0, whose words carry eight symbols, R is 1,210 words
in 1,800 cycles in Gen 2x2 (2.42 GB/s), 605 in Gen 2x1 and 250 in Gen 1x1. A PCS may deliver a word on ``rx_sym_i`` in every cycle for any length of
time, and the core takes a word per cycle on every port at once without loss. Cut-through forwarding rests on two
further rules.

* Inside a DPP, from SDPSTART to DPPEND, the PCS delivers in any n consecutive cycles at least ⌊W·n·R⌋ - 16
  symbols other than SKP, where W is the number of symbols in the port's word. The 16 symbols are the margin for SKP inside a DPP.
* ``tx_ready_i`` is set in at most ⌈n·R⌉ of any n consecutive cycles while the link is in U0.

A PCS that breaks either rule can cause a cut-through DPP to be ended with DPPABORT, as described under
Forwarding. No other function depends on them.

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

A framing set is recognized when at least three of its four symbols are the expected kinds. A DPP ends at the first
position at which DPPEND or DPPABORT is recognized. A DPPEND received as END END EPF EPF also has three of four one
symbol earlier, so it ends the DPP one symbol early and the DPP is bad. A header packet is a start set followed by
16 bytes. A link command is SLCSTART followed by the 16-bit command word and an identical copy, each least
significant byte first. A data packet payload (DPP) is SDPSTART, the data bytes, four CRC-32 bytes and DPPEND, or
DPPABORT for a nullified DPP. A DPP of zero data bytes carries only its CRC-32.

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
     - Selects the LMP (see Link management).
   * - TT
     - DW1 14:12
     - Periodic mask selects the credit class of a DPH.
   * - ITP Correction
     - DW1 20:8
     - Increased by the residence time on every copy of an ITP (see Isochronous timestamp packets).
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

Port 0 also reports ``lanes`` (x1 or x2), under the same rule. Its modes are Gen 1x1, Gen 2x1 and Gen 2x2. The
core takes the mode at each entry to U0, and the credit maximum, the sequence window and the lengths of PM_LC_TIMER
and PM_ENTRY_TIMER follow that mode until the next entry. Gen 1x2 is not supported. While port 0 reports it in any
state, the core treats port 0 as down (see Resets) and sends nothing on it, and ``PORT_STATE`` shows the state, speed
and lane count as reported.

``link_req_o`` is one of ``NONE``, ``U1``, ``U2``, ``U3``, ``U0``, ``RECOVERY`` and ``RETRAIN``. A request is held
until the LTSSM reports the matching state (``DOWN`` for ``RETRAIN``), then drops to ``NONE``. The core raises
requests in this order of priority:

1. ``RETRAIN`` from the core reset until the link reports ``DOWN``, while ``PORT_RETRAIN`` bit p is set, and from
   an uncorrectable error in the port's Tx header buffer until the link reports ``DOWN`` (see Errors).
2. ``RECOVERY`` after a link-layer error or timer expiry on that port (see Errors), PM_LC_TIMER included.
3. ``U0`` when a header is deferred to a downstream port in U1 or U2, while a port in U1 or U2 is busy or holds
   U3_REQ, and after RESUME on a port in U3 (see Power management).
4. ``U1``, ``U2`` or ``U3`` after a power management handshake, and ``U2`` from U1 on the U2 inactivity timeout.

A request of item 4 is also dropped when the link moves to any state other than the requested one. The LTSSM model
takes a link from Recovery back to U0 or down, from U0 to U1, U2 or U3 and from U1 to U2 on request, and from U1,
U2 or U3 to U0 through Recovery.

The core raises a request of U1, U2 or U3 in U0 only when it holds no power management command for the link and
``tx_sym_o.valid`` has been low for 4 cycles in a row, so LPMA has left and the LTSSM may act on the request at
once. The core requests U0 from U1 as soon as it has something to send, and the LTSSM holds that request until
U1_MIN_RESIDENCY_TIMER (3 µs) has run since the entry to U1.

Link layer
==========

Each port runs its link layer on its own hop. The rules below hold on every port and in both directions. The
partner is expected to follow the same rules.

Credits and buffers
-------------------

Each downstream port has three receive buffers. On a Gen 2 link the first holds Type 1 packets (TPs, ITPs, LMPs
and DPHs whose TT is in ``TT_PERIODIC``) and the other two hold Type 2 packets (every other DPH). On a Gen 1 link
the three form the one credit class. A buffer holds one packet of up to 1,024 data bytes, and its credit is
returned when the packet has left the hub (see Packet release). The hub therefore advertises at most one Type 1 and
two Type 2 credits on a Gen 2 link and three on a Gen 1 link.

Port 0 has one Type 1 buffer and ``up_type2`` Type 2 buffers of the configuration struct, two in the small build and
four in the large build. It advertises all of them in Gen 2x1 and Gen 2x2, and on Gen 1 its first three buffers
form the one class of three credits.

.. list-table::
   :header-rows: 1

   * - Mode
     - Letters per class
     - Remote credits per class
     - Sequence window
   * - Gen 1x1
     - A to D
     - 4 (one class)
     - 7
   * - Gen 2x1
     - A to D
     - 4
     - 15
   * - Gen 2x2 (port 0)
     - A to G
     - 7
     - 15

The hub's transmitter holds up to the mode's remote credits per class, as advertised by the partner with LCRD_x
in letter order (A, B, C, D, A in x1 and A to G, then A in x2, letter x in SubType bits 2:0), and consumes one for
each new header. A resend consumes none. The hub's own LCRD_x follow the same letter order.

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
the mode's maximum, requests Recovery.

No new header starts while the number of unacknowledged headers equals the mode's sequence window, whatever the
credits. Resends are not limited. Credits alone do not bound that number, because the LCRD_x of a buffer can
arrive after its LGOOD_n was lost, and with the limit an LGOOD_n received after Recovery always names one header of
the window.

On LBAD the transmitter finishes the packet in progress, sends LRTY and resends every unacknowledged header in
order with DL set, each DPH followed by its whole DPP. An LBAD that arrives during a replay restarts it from the
oldest unacknowledged header after the packet in progress, with one more LRTY. LBAD with nothing unacknowledged
draws one LRTY.

The packet in progress is one whose start set the hub has begun no later than 5 cycles after the last symbol of
the LBAD is on ``rx_sym_i``. With ``tx_ready_i`` high, the first symbol of such a start set is on ``tx_sym_o`` no
later than 8 cycles after that last symbol, and it comes later only when ``tx_ready_i`` holds it back. Every
header that the hub has taken for sending but not yet begun is withdrawn and goes out after the LRTY in its place
in the replay. The LRTY leaves at the first packet boundary after the packet in progress, behind nothing but the
hub's own LGOOD_n and LBAD. A withdrawn header counts as a resend and carries DL like the rest.

Link commands go out only between packets, never inside a header, between a DPH and its replica or DPP, or inside
a DPP. At each packet boundary the order is LGOOD_n or LBAD, LRTY, LCRD_x, power management commands, then the next
packet.

An acknowledgment that is about to fall due goes ahead of the next packet. From the cycle after an SHP or DPHP
symbol is on ``rx_sym_i`` until the LGOOD_n or LBAD of that header has been handed to the framer, the port starts
no new packet on the same link. Link commands still leave. The hold is counted per packet and ends after 48
cycles in which it held a packet back, so the transmitter starts a packet at least once in every 48 cycles plus
the link commands and the packet before it, however densely the partner sends headers. A packet is in progress
from the cycle the first symbol of its start set is offered on ``tx_sym_o`` until its last symbol is taken.
With no packet in progress at a header's last symbol, its LGOOD_n or LBAD is taken within 120 cycles. Two cases
are left out. A packet that the framer had started in or before the cycle of the header's first SHP or DPHP
symbol but that waits behind a link command held by ``tx_ready_i`` still goes first, and a packet can go first once the hold of
48 cycles is used up by earlier headers. A header whose last symbol arrives while a packet is in progress waits
for that packet to end, so its acknowledgment can take the length of one DPP more.

After ``IDLE_US`` microseconds with nothing sent, the upstream port sends LUP and the downstream ports send LDN.
The interval runs on the microsecond tick from the last symbol the PCS took, so the command is offered after
``IDLE_US`` to ``IDLE_US`` + 1 µs of idle link. A LUP or LDN that has fallen due but is not yet offered is
dropped when another word is taken on ``tx_sym_o`` first, or when another packet or link command is started
ahead of it, because either one restarts the interval. A word that ``tx_ready_i`` holds across the end of the
interval therefore leaves with no LUP or LDN behind it, and the next one falls due a full interval after that
word. LUP and LDN are never sent closer than ``IDLE_US`` µs after the word before them.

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
modulo the number of letters of the mode. An advertised number outside the unacknowledged window acknowledges nothing, and every buffered
header is resent.

Timers
------

Timers count a microsecond tick made from ``US_CYCLES``. A timer of T µs expires on the T+1-th tick after it
starts, which stays within the 0 to +50 % tolerance.

A timer that covers a header or link command sent by the hub starts on the wire, in the cycle in which the PCS
takes the word on ``tx_sym_o`` that holds the last symbol of that header or command (``tx_sym_o.valid`` and
``tx_ready_i`` both set). The last symbol of a header is the high byte of its LCW, and that of a link command is
the high byte of its second copy. A header or command that waits in the core behind a DP already leaving starts
its timer only once it has left. Measured from that cycle to the cycle in which ``link_req_o`` shows the action
on expiry, a timer of T µs takes at least T × ``US_CYCLES`` + 1 cycles and at most (T + 1) × ``US_CYCLES`` + 4
cycles. A request of U1 or U2 on PM_ENTRY_TIMER expiry can wait longer, for the quiet transmitter of Link status
and requests.

.. list-table::
   :header-rows: 1

   * - Timer
     - Length
     - Runs
     - On expiry
   * - PENDING_HP_TIMER
     - 10 µs
     - in U0 while the advertisement is awaited, from the entry to U0, and while a header that has left is
       unacknowledged. Started when a header leaves and the timer is not running. Restarted by each LGOOD_n that
       leaves a header outstanding that has left, and stopped by one that leaves none. Stopped from LBAD until the
       first resend leaves.
     - Recovery
   * - CREDIT_HP_TIMER
     - 5,000 µs
     - while a header waits for a credit of its class
     - Recovery
   * - PM_LC_TIMER
     - 4 µs, 8 µs on port 0 in Gen 2x2
     - from the cycle LGO_Ux leaves until LAU or LXU is received
     - Recovery
   * - PM_ENTRY_TIMER
     - 8 µs, 16 µs on port 0 in Gen 2x2
     - from the cycle LAU leaves until LPMA is received
     - the state is requested

Power management
----------------

Every port runs power management on its own link, as initiator and as responder. It sends and receives LGO_U1,
LGO_U2, LGO_U3, LAU, LXU and LPMA, holds the entry gate of its scheduler and raises the link requests U1, U2, U3
and U0. Its settings are the fields of its ``LPM_CFG`` register.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - U1_TIMEOUT
     - 00h disables U1, and the port answers LGO_U1 with LXU and never sends it. 01h to FEh enable U1 and give
       the inactivity time in µs after which the port may send its own LGO_U1 (on the upstream port, its own
       LGO_U1 or LGO_U2). FFh enables U1, and the port accepts LGO_U1 but never sends it (the upstream port then
       sends neither LGO_U1 nor LGO_U2).
   * - U2_TIMEOUT
     - The same encoding for U2, in units of 256 µs (01h is 256 µs, FEh is 65,024 µs). 01h to FEh also give the
       U2 inactivity timeout in U1. On a downstream port 01h to FEh let the port send LGO_U2 after that
       inactivity time. On the upstream port the field never lets the port send LGO_U2.
   * - FORCE_PM_ACCEPT
     - The port answers every LGO_U1 and LGO_U2 with LAU, whatever U1_TIMEOUT, U2_TIMEOUT and its traffic.
   * - U3_REQ
     - Writing 1 asks a downstream port to send LGO_U3.
   * - RESUME
     - Writing 1 asks a port in U3 to return to U0.
   * - U1_ENABLE
     - The hub's U1 enable. It lets the upstream port send LGO_U1, and is ignored on a downstream port.
   * - U2_ENABLE
     - The hub's U2 enable. It lets the upstream port send LGO_U2, and is ignored on a downstream port.

With every field at its reset value a port refuses LGO_U1 and LGO_U2 and sends no LGO_Ux. The controller decodes
Set Link Function and U2 Inactivity Timeout LMPs, which reach it raw, and writes FORCE_PM_ACCEPT and U2_TIMEOUT.
On the upstream port a received timeout of 00h is written as FFh, so that the port keeps accepting LGO_U2 and runs
no U2 inactivity timeout. The controller writes U1_ENABLE and U2_ENABLE of the upstream port when the host enables
or disables the hub's U1 and U2, and chooses the upstream port's U1_TIMEOUT itself, because the host gives a hub
no U1 timeout.

A port is busy while a header is queued for it (deferred copies and LMPs included), a header it has picked is not
yet sent, a header it has sent is unacknowledged, or, in U0, a header it has received is not yet acknowledged and
passed to the router, an LCRD_x is owed, or its own advertisement or the partner's is not complete since the
entry to U0. An ITP copy waiting for the port does not make it busy. The inactivity count of a port
restarts while the port is busy and in every link state other than U0 and U1, and otherwise advances on each
microsecond tick. A timeout of T µs expires on the T+1-th tick of the count, as for every timer.

**Responder.** A port that receives LGO_U1 or LGO_U2 answers LAU when that state is enabled and the port is not
busy, and LXU otherwise. With FORCE_PM_ACCEPT set the answer is LAU. The upstream port answers LGO_U3 with LAU
whatever its traffic, and a downstream port answers LGO_U3 with LXU. After LAU the port runs PM_ENTRY_TIMER and
requests the state when LPMA arrives or the timer expires.

**Initiator.** A downstream port sends LGO_U2 when U2_TIMEOUT is 01h to FEh and the inactivity count has reached
it, and otherwise LGO_U1 when U1_TIMEOUT is 01h to FEh and the count has reached it. The upstream port sends
LGO_U2 when U2_ENABLE is set, U2_TIMEOUT is not 00h and every downstream port is in U2 or U3 or down, and otherwise
LGO_U1 when U1_ENABLE is set and every downstream port is in U1, U2 or U3 or down. Either needs U1_TIMEOUT of 01h
to FEh and the inactivity count to have reached it. On LAU the port sends LPMA and requests the state once LPMA has
left (see Link status and requests). On LXU the link stays in U0. If
neither arrives before PM_LC_TIMER expires, the port requests Recovery and counts it in ``RECOVERY``. A request
refused with LXU is not sent again until the port has been busy or the link has left U0. The inactivity count
carries on through a refusal, so on a downstream port a refused LGO_U1 is followed by LGO_U2 when U2_TIMEOUT is
reached. A port in U1 requests U2 when U2_TIMEOUT is 01h to FEh and the inactivity count reaches it while the port
is not busy, so both ends of the link leave U1 for U2 after the same inactivity time. On the upstream port this
needs neither U2_ENABLE nor U1_ENABLE.

**Entry gate.** The gate is set when the port decides to send LGO_Ux or to answer a received LGO_Ux, and stays set
until LXU is sent or received (the LXU a downstream port sends to a crossing request excepted) or the link leaves
U0. PM_LC_TIMER expiry does not clear it, because a partner whose LAU was lost still enters the state on its
PM_ENTRY_TIMER, so the gate stays set and nothing more is started until the link has left U0 for Recovery. While it
is set the scheduler starts no header on the port, ITPs, LMPs and deferred copies included. Headers that the link
layer took from the scheduler before the gate was set, at most one per remote credit of the link, still leave while
it is set. This also holds after an LAU given whatever the traffic, and the state is requested once they have left.
The port decides between LAU and LXU, or whether to send its LGO_Ux at all, only after the gate has been set for 4
cycles, so that a header picked just before the gate counts as busy. An initiator that is then busy, or whose start
condition above no longer holds (a timeout written to 00h, or a downstream port back in U0 for the upstream port),
clears the gate and sends nothing. An LGO_Ux received while the port is still deciding whether to send its own, or
waits before LGO_U3, ends the initiation unsent and is answered by the responder rule with the gate kept set and the
4 cycles counted again. A held U3_REQ stays held. Link commands other than LGO_Ux, LAU and LPMA still flow while the
gate is set.

**Wake.** A port in U1 or U2 requests U0 while it is busy or holds U3_REQ, so a link that reaches U1 or U2 with
anything queued for it is woken at once. A header deferred to a downstream port in U1 or U2 wakes it as stated
under Deferral.

**U3.** U3_REQ on a downstream port is held from the write until the link is in U3 or goes down, the partner refuses
LGO_U3 with LXU, or PM_LC_TIMER expires for LGO_U3 a second time in a row. The port sets the entry gate, waits until
nothing is in flight or unacknowledged on it (headers may stay queued), and sends LGO_U3. The headers that the link
layer took before the gate was set count as in flight. PM_LC_TIMER, LAU, LPMA and LXU then follow the initiator
rules. An LGO_U3 that is cut off by Recovery, or whose first PM_LC_TIMER expires, is sent again once the link is
back in U0. A suspend that is refused or given up leaves the port in U0, which the controller sees in
``PORT_STATE``. A new write of U3_REQ starts the count of expiries afresh, and ``PORT_RETRAIN`` ends a held request
by taking the link down. U3_REQ on the upstream port is ignored, and so is U3_REQ written while the link is down
(``DOWN`` or ``POLLING``). When a downstream port reaches U3, every header still queued for it, and any header
picked but not yet sent, is returned upstream as deferred, with DF and Hub Depth set and no DPP, and its buffer is
freed (Deferral gives the order and the exceptions). Headers routed to it while it is in U3 are deferred without a
copy. RESUME on a port in U3 requests U0 until the link reports U0 or goes down, and is ignored in every other
state. On the upstream port this is a remote wake, which the controller requests only when the host has enabled it.
A wake started by the partner is seen as a change of the port's link state in ``PORT_STATE``, with its
``PORT_CHANGE`` bit and the LINK_CHANGE interrupt, as for every change of link state.

**Crossing requests.** A downstream port that has decided to send LGO_Ux (after the 4 cycles of the entry gate) and
receives LGO_U1 or LGO_U2 before its answer replies LXU once its own LGO_Ux is sent, and keeps waiting for its own
answer. The upstream port in the same position holds the received request until the partner answers its own. After
LXU it answers the held request by the responder rule, and after LAU or PM_LC_TIMER expiry it drops the held request
unanswered. With both ends following these rules exactly one of two crossing requests succeeds, and both ends reach
the same state.

LAU, LXU and LPMA that arrive with no request of the port outstanding are ignored, and so is LGO_Ux while the port
answers an earlier one or completes an accepted handshake. ``LPM_ENTRY`` counts every LAU the port sends or
receives in a handshake, and ``LPM_REJECT`` every LXU it sends or receives in one. An ignored LAU or LXU is not
counted, and neither is a move from U1 to U2 on the inactivity timeout. A command counts when the framer takes it
in U0, even if the link leaves U0 before it is on the wire. Its timer starts only when it leaves (see Timers), so a
command cut off by the link leaving U0 starts none. A command offered in the cycle the link leaves U0 is not
taken.

Link management
===============

Link management packets (LMPs) are headers with Type 00000b. They pass between the two ends of one link and are
never routed to another port or to the controller's mailbox. The hub sends and receives them as Type 1 headers
under the link layer rules above, so each LMP waits for a Type 1 credit, carries a sequence number, is
acknowledged with LGOOD_n and is resent after LBAD or Recovery like any other header. A received LMP is
acknowledged on its link and its buffer is released at once.

The SubType in DW0 bits 8:5 selects the LMP. The digest lays out no LMP field beyond Type and SubType, so the core
reads nothing else, and every payload is passed to the controller raw.

.. list-table::
   :header-rows: 1

   * - SubType
     - LMP
     - On receive
   * - 0001b
     - Set Link Function
     - captured for the controller
   * - 0010b
     - U2 Inactivity Timeout
     - captured for the controller
   * - 0011b
     - Vendor Device Test
     - captured for the controller
   * - 0100b
     - Port Capability
     - port configuration, captured for the controller
   * - 0101b
     - Port Configuration
     - port configuration, captured for the controller
   * - 0110b
     - Port Configuration Response
     - port configuration, captured for the controller
   * - 0111b
     - Precision Time Management
     - captured for the controller
   * - 0000b, 1000b to 1111b
     - reserved
     - dropped and counted (``LMP_DROP`` of the port)

The controller decodes Set Link Function and U2 Inactivity Timeout and applies them by writing ``LPM_CFG`` of the
port.

Port configuration
------------------

Every entry of a port to U0 from Polling starts the exchange below. Until it completes the port is not
configured.

.. list-table::
   :header-rows: 1
   :widths: 16 28 30 26

   * - Port
     - At entry to U0
     - Then
     - Configured when
   * - downstream
     - sends Port Capability
     - sends Port Configuration when the partner's Port Capability is received
     - Port Configuration Response is received
   * - upstream
     - sends Port Capability
     - sends Port Configuration Response when the host's Port Configuration is received
     - the partner acknowledges that Response with LGOOD_n

The upstream port also becomes configured when it receives a good TP, DPH or ITP after it has handed its
Response to its link layer, because the host sends one only once it has received the Response. That header is
routed as coming from a configured port. A lost LGOOD_n for the Response therefore costs no traffic.

The progress of each port is shown in ``LMP_STATE``.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - State
     - Downstream port
     - Upstream port
   * - IDLE
     - link down, or up and not yet in U0 since Polling
     - as downstream
   * - CAP
     - Port Capability sent or waiting to be sent, partner's Port Capability awaited
     - Port Capability sent or waiting to be sent, Port Configuration awaited
   * - CFG
     - Port Configuration sent or waiting to be sent, Response awaited
     - Response sent or waiting to be sent, its LGOOD_n or a TP, DPH or ITP awaited
   * - DONE
     - configured
     - configured

Configuration survives Recovery, U1, U2 and U3. An exchange that is interrupted by Recovery continues after it,
because its LMPs are resent like any header. When the link goes down (``DOWN`` or ``POLLING``) the configuration is
lost, ``LMP_STATE`` returns to IDLE and every LMP the port has not yet handed to its link layer is discarded.

A configuration LMP that the table does not expect has no effect on the state and is captured like any other LMP.
This covers the following cases:

* a Port Capability received by a downstream port after its first one, and every Port Capability received by the
  upstream port,
* a Port Configuration received by a downstream port, or by the upstream port after its first one,
* a Port Configuration Response with no Port Configuration outstanding, that is, received by the upstream port,
  or by a downstream port before its Port Configuration has been handed to its link layer or after it is
  configured.

LMPs the hub sends
------------------

Each LMP of the exchange has DW0 bits 4:0 set to 00000b, bits 8:5 set to its SubType and bits 31:9 taken from
bits 31:9 of the first payload register. DW1 and DW2 are the second and third payload registers. The payload
registers are ``LMP_CAP_DW0..2`` for Port Capability, ``LMP_CFG_DW0..2`` for Port Configuration and
``LMP_RSP_DW0..2`` for Port Configuration Response. An LMP takes the register values of the cycle in which the
port prepares it for sending, at the earliest one cycle after the exchange calls for it. The controller therefore
writes them before the link trains. The reset values are zero, so configuration completes with no access by the
controller.

The controller sends any LMP on any port by writing ``LMP_TX_DW0..2`` and then ``LMP_TX_CTRL`` with the port
number. The port sends DW0 to DW2 as written, except that DW0 bits 4:0 are sent as 00000b. The port takes the LMP
into a buffer of one entry, which clears ``LMP_TX_STATUS.BUSY``. The LMP waits while the link is up and outside
U0. A port whose link is down takes the LMP and discards it, and the same happens to an LMP still waiting in the
port when its link goes down.

The port prepares its LMPs one at a time and offers each to its link layer. When it prepares the next one, an
exchange LMP that is owed goes ahead of the controller's. LMPs leave in U0 ahead of every other header, whether the
port is configured or not, and only while the power management entry gate is clear. An LMP waiting to be sent
counts as a queued header for power management.

Capture for the controller
--------------------------

Every received LMP of a defined SubType is captured raw (DW0 to DW2) into the LMP receive queue of four entries
with the number of its port, and sets ``IRQ_STATUS.LMP_RX``. The controller reads it through ``LMP_RX_DW0..2`` and
``LMP_RX_INFO`` and removes it with ``LMP_RX_CTRL``. Each port holds one captured LMP on its way to the queue. An
LMP that arrives while that entry is still occupied is not captured and counts in the port's ``LMP_DROP``. Its
effect on the port configuration applies all the same.

Traffic before configuration
----------------------------

Only link commands and LMPs leave a port that is not configured. A header routed to a downstream port that is not
configured is deferred (see Deferral). A header queued for the upstream port waits until the upstream port is
configured, but only while its link is up. A header routed to port 0 while its link is down (or reports Gen 1x2) is
discarded, and its buffer is freed once its DPP is complete.

A TP, DPH or ITP received on a port that is not configured is acknowledged on its link, dropped and counted in
the port's ``UNCFG_DROP``. Its buffer is released at once and its DPP is discarded. The one exception is the
header that completes the upstream port's configuration, described under Port configuration.

Routing
=======

Every stored header is routed by the core in the order its port received it.

From the upstream port, LMPs stay on the link and ITPs are copied as described under Isochronous timestamp packets. A TP or
DPH goes to the hub's controller while ``HUB_CFG.DEPTH_VALID`` is 0. Otherwise the Route String nibble at the hub's
depth d (DW0 bits 8+4d to 5+4d) decides. A nibble of 0 with a Device Address equal to ``HUB_CFG.HUB_ADDR`` goes to
the controller. A nibble from 1 to N goes to that downstream port. Any other nibble, and a nibble of 0 with
another Device Address, is dropped and counted (``MISROUTE``). A Hub Depth above 4 is treated as not valid.

From a downstream port, TPs and DPHs go to the upstream port. ITPs from a downstream port are dropped and counted
(``ITP_DROP``). Headers written by the controller go to the upstream port.

Every LMP goes to the link management of the port that received it. A TP, DPH or ITP from a port that is not
configured is dropped before any of the rules above (see Traffic before configuration). On a downstream port, a
header received after the Port Configuration Response that completes the configuration counts as coming from a
configured port.

Deferral
--------

A header routed to a downstream port that is down, in U1, U2 or U3, or whose configuration is not complete, is
deferred. It goes back upstream without its DPP, with DF set and Hub Depth set to ``HUB_CFG.HUB_DEPTH``. For a port
in U1 or U2 a copy with the same DF and Hub Depth values and no DPP is also queued for the port, the port requests U0, and the copy leaves when the
port is in U0, in order with the port's other headers. A header routed to a port in Recovery is not deferred. It
waits in the port's queue like every header already queued for a port that leaves U0.

When a downstream port reaches U3, the headers queued for it and those picked but not yet sent go back upstream in
the same way, one per cycle, in the order in which they were queued within each class. A Type 1 header can go back
ahead of a Type 2 header queued before it. A header routed to the port while it is in U3 follows them. A deferred
copy queued for the port is released instead, because its header has already gone upstream. An ITP copy is withdrawn
(see Isochronous timestamp packets), and an LMP waits for the port to return to U0. If the link leaves U3 before
every header has gone back, the rest stay queued and are sent when the port is in U0.

Forwarding
----------

A DPH and its DPP leave together. A DPH may start before its DPP is complete (cut-through) when its source port
runs at the speed of the egress port or faster, the egress is Gen 1 or the DPH had a valid replica, and the
ingress has received the start threshold of the speed pair in bytes of the DPP, or ``CUT_LINES`` x 32 bytes if
that is more. Port 0 in Gen 2x2 is faster than every downstream port. Otherwise the DPH waits until its whole
DPP is stored. A DPP that arrived bad, or that the egress
overtakes because a PCS broke the rate rules of the symbol interface, is ended with DPPABORT. While both PCSs keep
those rules, a cut-through DPP on a clean link is never ended with DPPABORT.

.. list-table::
   :header-rows: 1

   * - Ingress to egress
     - Start threshold, small build
     - Start threshold, large build
   * - Gen 2 to Gen 2
     - 8 bytes
     - 8 bytes
   * - Gen 2 to Gen 1
     - 8 bytes
     - 8 bytes
   * - Gen 1 to Gen 1
     - 8 bytes
     - 8 bytes
   * - Gen 2x2 to Gen 2 or Gen 1
     - 8 bytes
     - 8 bytes

The thresholds count DPP data bytes, without SDPSTART, and are the same in both builds. With the hub idle, the
DPH's start set leaves between 1 and 40 cycles after the threshold byte is on ``rx_sym_i``.

Isochronous timestamp packets
-----------------------------

Every ITP received correctly on the upstream port is acknowledged on its link like any header, and its receive
buffer is freed at once. The core holds the ITP in its own registers and sends one copy on every eligible
downstream port. ITPs are not routed, so the Route String, the Device Address and ``HUB_CFG`` play no part. An ITP
from a downstream port is dropped and counted (``ITP_DROP``).

The core takes the ITP between 1 and 64 cycles after its last symbol is on ``rx_sym_i``, and in that cycle a
downstream port is eligible when its link is in U0 and its configuration is complete. A port whose link state or
configuration changes within that window may or may not get a copy. An ITP is never deferred and never wakes a
link, so a port in U1, U2, U3, Recovery or down, or not yet configured, gets no copy.

Each copy is a Type 1 header of its egress. It waits for a Type 1 credit and for the port's scheduler and counts as
Type 1 for ``TYPE2_WAIT``. A copy leaves after every Type 1 header that the upstream port received before the ITP
and that is routed to the same port, and ahead of every Type 1 header that the upstream port received after the
ITP. Its order against headers from other sources is free.

A copy that has not been sent is withdrawn when its link leaves U0 or its configuration is lost, and a withdrawn
copy is not counted. The one exception is a copy that the port's scheduler has already picked when its link enters
Recovery. Such a copy can instead be sent after the Recovery, with DL set like every resend. Once sent, the copy is
a header of the link like any other. It carries a sequence number, is acknowledged by LGOOD_n, is resent after LBAD
or Recovery, and is discarded when the link goes down.

When a new ITP arrives while a port still holds a copy of the previous one that the scheduler has not picked, the
new ITP replaces that copy, and the replaced copy is counted in the port's ``ITP_MISS``. The port then gets the new
ITP if it is eligible.

Correction
~~~~~~~~~~

A time counter advances by ``ITP_UNIT`` every cycle of ``clk_i``. It is an unsigned fixed-point number with 24
integer and 16 fraction bits, and it wraps. The core records the integer part T0 in the cycle in which the last
symbol of the ITP is on ``rx_sym_i`` of the upstream port, and the integer part T1 in the cycle in which the first
symbol of a copy's start set is taken on ``tx_sym_o`` of its port (``valid`` and ``tx_ready_i`` both set). The
Correction field of the copy is

    min(1FFFh, C + ((T1 - T0) mod 2^24))

where C is the Correction of the received ITP. For a residence of R cycles, T1 - T0 is floor(R x ``ITP_UNIT`` /
2^16) or one more, so the Correction is accurate to one unit. The residence includes every delay at the egress: a
packet already leaving, ``tx_ready_i`` held low, an LBAD and its LRTY, and a Recovery before the first
transmission. The rule holds while R x ``ITP_UNIT`` / 2^16 stays below 2^24, which is 37 ms at the reset value of
``ITP_UNIT``. A longer residence, possible only through long Recovery, can give a Correction that is too small.

The copy's first transmission is the first one whose start set's first symbol is taken. Every later transmission
of that copy carries the same Correction and has DL set, as every resend does, also when the link enters Recovery
in the cycles right after that symbol. A copy that was picked but never
started before its link left U0 takes its Correction at the first transmission after the link returns, with DL
set. Every copy carries the DL bit of the received ITP. The core recomputes the CRC-16 of every copy whose
Correction it changes. Every other field of the ITP, including Bus Interval Adjustment Control and the
Isochronous Timestamp, is sent as received.

``ITP_UNIT`` holds the Correction units per cycle of ``clk_i`` with 16 fraction bits. The controller sets it to the
period of ``clk_i`` divided by the Correction unit (the isochronous timestamp granularity). Its reset value of
010000h counts one unit per cycle. A new value takes effect in the cycle after the write, and a copy in the hub at
that moment is measured partly at the old rate and partly at the new.

Ordering
========

Each link delivers each header exactly once and in sequence order. Headers from one ingress port to one egress port
in one class leave in the order they arrived. Type 1 headers may pass Type 2 headers. An egress sends Type 1 ahead of
Type 2, but after ``TYPE2_WAIT`` Type 1 headers in a row while a Type 2 header is ready, a Type 2 header goes next.
A header is ready when it is queued for the egress and the link holds a credit of its class, and a DPH only once
its whole DPP is stored or, where the cut-through rule above lets it start early, the first data bytes of its DPP
have arrived. A ready cut-through DPH starts once its start threshold is in. A header counts as sent when the egress
picks it for transmission.
Among ingress ports of one class the order is round robin, so it is free between ports. Nothing is sent to a port
outside U0. Remote credits stay between 0 and the advertised count.

LMPs and ITP copies are Type 1 headers of their egress. An LMP goes ahead of every header of its port that is not
yet picked, and it counts as a Type 1 header for ``TYPE2_WAIT``. Headers that go back upstream as deferred keep the
order of their arrival among those of one class routed to one downstream port. A header returned from a port in U3
can follow deferred headers that the upstream port received after it for other downstream ports.

Packet release
==============

A stored packet leaves its buffer, and the buffer's credit is returned to its ingress link, when every copy of its
header has been acknowledged on its egress link (or dropped or consumed by the core), the last transmission of its
DPP has ended, and its DPP has been completely received.

Errors
======

SECDED protects the pool banks, the header store and the Tx header buffer of every port. The pool and the header
store carry a (72,64) code on every 64-bit word. Each of the eight words of a downstream port's Tx header buffer,
and of the sixteen of port 0's, holds the ``lnh_hentry_t``, the sequence number, the ITP flag and the stamp (148
bits) with 9 check bits of one code above them (157 bits), and the ITP Correction that the port keeps per entry for resends carries 6 check bits of its own.
The Rx header buffers, pipeline registers and control state (pointers, descriptors, classes and flags) carry no
check bits, so an upset there is not detected.

A word of the Tx header buffer is checked each time it is read for sending, on its first transmission and on
every resend, and so is a stored Correction that the read puts into the header. A single-bit error is corrected in
the header that leaves and counts one ``ECC_CORR`` event of the port for that read. An uncorrectable error (two
flipped bits, or a syndrome that matches no single bit) stops the port offering headers, so that header and every
later one stay unsent, and counts one ``ECC_UNCORR`` event of the port, which also sets the ECC_UNCORR interrupt.
From the next cycle the port requests ``RETRAIN`` on ``link_req_o`` until its LTSSM reports ``DOWN``, as after
``PORT_RETRAIN``. The link therefore goes down, and its replay buffer and the headers queued for it are discarded
as for any link that goes down (see Resets). No header read with an uncorrectable error leaves on ``tx_sym_o``.
Link commands, the receive side and the headers sent before the error are unaffected until the link leaves U0.

A port's ``ECC_CORR`` and ``ECC_UNCORR`` count the pool's events for that port and its Tx header buffer's events
together. When both report in the same cycle, the counter advances by two.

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
   * - DPP CRC-32 fails, DPPABORT, DPP framing lost, over 1,024 bytes. A DPP cut off by its link leaving U0, or
       owed to an accepted DPH at that moment, is closed bad at the next entry to U0 and counts as framing lost.
       It is not counted when the link goes down first. A DPP whose header failed a check or was not accepted,
       and a DPP that arrives while the receiver ignores headers and DPPs until LRTY, is not counted.
     - DPP marked bad, ended with DPPABORT at the egress
     - ``DPP_BAD``
   * - egress overtakes its ingress, bad DPP at the egress
     - DPPABORT
     - ``TX_EDB``
   * - single-bit ECC error in the pool or header store
     - corrected
     - ``ECC_CORR``
   * - single-bit ECC error in a Tx header buffer word or Correction read for sending
     - corrected in the header sent
     - ``ECC_CORR`` of the port
   * - double-bit ECC error in the pool
     - DPP ended with DPPABORT, interrupt
     - ``ECC_UNCORR``
   * - double-bit ECC error in the header store
     - header dropped, interrupt
     - ``HS_DROP``, and ``ECC_UNCORR`` of the port that read the entry
   * - uncorrectable ECC error in a Tx header buffer word or Correction read for sending
     - that header and every later one unsent, ``RETRAIN`` until ``DOWN``, interrupt
     - ``ECC_UNCORR`` of the port
   * - Route String nibble out of range
     - dropped
     - ``MISROUTE``
   * - TP, DPH or ITP received on a port that is not configured
     - dropped
     - ``UNCFG_DROP``
   * - LMP with a reserved SubType, or received while the port's captured LMP still waits for the queue
     - dropped, not captured
     - ``LMP_DROP`` of the port

Every LBAD sent counts in ``LBAD_SENT``, every LRTY the port sends in ``REPLAY`` and every Recovery request in
``RECOVERY``. The resends after a Recovery are not counted in ``REPLAY``.

The pool keeps a DPP in lines of 32 bytes, each made of four SECDED codewords, and codeword w of line L holds
bytes 32·L + 8·w to 32·L + 8·w + 7 of the DPP. An egress that reads a line of a DPP from the pool checks only the
codewords that hold at least one byte of the DPP as stored, which are those with 32·L + 8·w less than its stored
length (at most 1,024 bytes). A codeword past the end of the DPP is not checked, because none of its bytes are
sent. An error in it is not counted in ``ECC_CORR`` or ``ECC_UNCORR``, raises no interrupt and does not end the
DPP with DPPABORT, whether it is a single-bit or a double-bit error. Among the checked codewords of one line read,
a corrected error counts once in ``ECC_CORR`` and a double-bit error counts once in ``ECC_UNCORR`` of the egress
port, however many codewords have one. A line that the egress takes from its ingress before the line reaches the
pool is not checked.

Resets
======

The core reset clears every unit. While ``rst_ni`` is low, ``tx_sym_o`` is not valid, ``link_req_o`` is ``RETRAIN``,
``irq_o`` is low and ``apb_rsp_o.pready`` is low. Deassertion takes effect two cycles after ``rst_ni`` rises.
Because the link partners keep their sequence and credit state, every port holds ``RETRAIN`` from the core reset
until its LTSSM reports ``DOWN``, so a core reset takes every link down and every link returns through Polling.
Every register returns to its reset value. The setup phase of the first APB access may be in the second cycle after
the cycle in which ``rst_ni`` rises, and such an access completes with one access cycle. An earlier access is held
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
     - 2:0 HUB_DEPTH (above 4 not valid), 3 DEPTH_VALID, 14:8 HUB_ADDR. Reset 0.
   * - 014h
     - US_CYCLES
     - RW
     - 9:0 cycles per microsecond tick (2 or more). Reset 450. A new value applies from the next tick, and the tick
       in progress keeps its length.
   * - 018h
     - TT_PERIODIC
     - RW
     - 7:0 bit t set makes a DPH with TT = t Type 1. Reset 0. A DPH keeps the class given to it on arrival, so
       the register is written only while no DPH is in the hub.
   * - 01Ch
     - TYPE2_WAIT
     - RW
     - 7:0 Type 1 headers in a row before a ready Type 2 header goes (1 or more). Reset 4.
   * - 020h
     - CUT_LINES
     - RW
     - 2:0 lines (32 bytes each) of a DPP that must have been received before a cut-through DPH may start, where
       that is more than the start threshold of the speed pair (0 to 7). Reset 0.
   * - 024h
     - IDLE_US
     - RW
     - 15:0 idle interval before LUP or LDN, in µs. Reset 10. A new value applies to the interval in progress,
       and a LUP or LDN already offered still leaves.
   * - 028h
     - ITP_UNIT
     - RW
     - 23:0 Correction units per cycle of ``clk_i``, unsigned with 16 fraction bits (8.16). Reset 010000h.
   * - 040h
     - PORT_RETRAIN
     - RW
     - bit p requests retrain of port p. Cleared by the core when the link reports DOWN. Reset 0.
   * - 044h
     - PORT_STATE
     - RO
     - 4 bits per port from bit 4p: 2:0 link state (encoding of ``lnh_link_state_e``), 3 speed (1 = Gen 2).
       Follows ``link_i`` within three cycles.
   * - 048h
     - PORT_CHANGE
     - W1C
     - bit p is set when the link state of port p changes (see Link state). Reset 0.
   * - 04Ch
     - LMP_STATE
     - RO
     - 2 bits per port from bit 2p: 0 IDLE, 1 CAP, 2 CFG, 3 DONE (encoding of ``lnh_lmp_state_e``). Port p is
       configured while its field is DONE.
   * - 050h
     - IRQ_STATUS
     - W1C
     - 0 ECC_UNCORR, 1 RECOVERY (any port), 2 MBX_RX (a packet for the controller is waiting), 3 MBX_TX_DONE,
       4 LMP_RX (an LMP is waiting in the LMP receive queue), 5 LINK_CHANGE (any bit of PORT_CHANGE),
       6 LMP_TX_DONE.
   * - 054h
     - IRQ_ENABLE
     - RW
     - Same bits. ``irq_o`` is set while any bit is set in both IRQ_STATUS and IRQ_ENABLE, one cycle after the status. Reset 0.
   * - 058h
     - UP_LINK
     - RO
     - Port 0: 2:0 link state and 3 speed as in PORT_STATE, 4 LANES (1 = x2). Follows ``up_link_i`` within three
       cycles.
   * - 060h
     - MISROUTE
     - RC
     - Counter
   * - 064h
     - ITP_DROP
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
       +1Ch DPP_BAD, +20h TX_EDB, +24h ECC_CORR, +28h ECC_UNCORR, +2Ch ITP_MISS, +30h UNCFG_DROP,
       +34h LMP_DROP, +38h LPM_ENTRY, +3Ch LPM_REJECT
   * - 300h, 304h, 308h
     - MBX_TX_HDR0..2
     - RW
     - DW0 to DW2 of the header the controller sends.
   * - 30Ch
     - MBX_TX_INFO
     - RW
     - 10:0 DPP length in bytes (0 to 1,024, a larger value is stored as 1,024), 16 has DPP.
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
     - Writing bit 0 releases the current packet and moves to the next. The next packet shows in
       ``MBX_RX_INFO`` some cycles after the release, and VALID reads 0 until then.
   * - 400h + 4p
     - LPM_CFG port p
     - RW
     - 7:0 U1_TIMEOUT, 15:8 U2_TIMEOUT, 16 FORCE_PM_ACCEPT, 19 U1_ENABLE, 20 U2_ENABLE. Reset 0. 17 U3_REQ
       and 18 RESUME are write-only request bits that read as zero.
   * - 500h, 504h, 508h
     - LMP_CAP_DW0..2
     - RW
     - Payload of the Port Capability LMP the hub sends: DW0 bits 31:9, DW1 and DW2. DW0 bits 8:0 read as zero.
       Reset 0.
   * - 510h, 514h, 518h
     - LMP_CFG_DW0..2
     - RW
     - Payload of the Port Configuration LMP a downstream port sends, as above. Reset 0.
   * - 520h, 524h, 528h
     - LMP_RSP_DW0..2
     - RW
     - Payload of the Port Configuration Response LMP the upstream port sends, as above. Reset 0.
   * - 540h, 544h, 548h
     - LMP_TX_DW0..2
     - RW
     - DW0 to DW2 of an LMP the controller sends (see LMPs the hub sends). Reset 0.
   * - 54Ch
     - LMP_TX_CTRL
     - WO
     - 2:0 port. Writing sends the LMP of LMP_TX_DW0..2 on that port. Ignored while BUSY is 1 and for a port
       the build does not have.
   * - 550h
     - LMP_TX_STATUS
     - RO
     - 0 BUSY (an LMP written to LMP_TX_CTRL has not yet been taken by its port).
   * - 560h, 564h, 568h
     - LMP_RX_DW0..2
     - RO
     - DW0 to DW2 of the oldest LMP in the LMP receive queue.
   * - 56Ch
     - LMP_RX_INFO
     - RO
     - 2:0 port it arrived on, 31 VALID.
   * - 570h
     - LMP_RX_CTRL
     - WO
     - Writing bit 0 removes the oldest LMP from the queue.

Counters are 16 bits, saturate at FFFFh, and clear when read (RC). A counter event in the cycle of the read is
counted after the clear.

A write takes effect at the clock edge that ends its setup cycle. Where an event sets a W1C bit in the setup cycle
of a write that clears it, the event wins and the bit stays set. This holds for ``IRQ_STATUS`` and
``PORT_CHANGE``.

Link state
----------

``PORT_STATE`` and ``LMP_STATE`` show each port's link status and configuration state one cycle late. Bit p of
``PORT_CHANGE`` is set in the cycle in which ``PORT_STATE`` first shows a new link state of port p, so a read of
``PORT_STATE`` after the bit is seen returns that state or a later one. A change of speed or lane count alone is not
a change. The state reported in the first cycle after reset is taken as the starting point and is not a change.

Port 0 is shown in ``PORT_STATE`` like every other port, and ``UP_LINK`` adds its lane count. The four bits of
port 0 in ``PORT_STATE`` are repeated in ``UP_LINK`` so that one read returns the whole mode. ``PORT_STATE`` has no
free bit in the large build, whose eight ports fill all 32 bits. Both registers show what ``up_link_i`` reports,
also in the unsupported Gen 1x2 mode, in which the core treats port 0 as down. The controller can tell that mode
from ``UP_LINK`` (speed 0 with LANES 1).

Interrupts
----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Bit
     - Set
   * - 0 ECC_UNCORR
     - by every uncorrectable ECC error of the Errors table, in the cycle in which it is counted
   * - 1 RECOVERY
     - by every Recovery request of any port
   * - 2 MBX_RX
     - in every cycle in which ``MBX_RX_INFO.VALID`` is 1
   * - 3 MBX_TX_DONE
     - when the buffer of the packet sent through ``MBX_TX_CTRL`` is released
   * - 4 LMP_RX
     - in every cycle in which ``LMP_RX_INFO.VALID`` is 1
   * - 5 LINK_CHANGE
     - in every cycle in which any bit of ``PORT_CHANGE`` is 1
   * - 6 LMP_TX_DONE
     - when the port named in ``LMP_TX_CTRL`` takes the LMP, one cycle after BUSY clears

MBX_RX, LMP_RX and LINK_CHANGE are levels, so writing one to them has no lasting effect until the packet is
released, the LMP receive queue is empty or ``PORT_CHANGE`` is cleared.

Power and link management registers
-----------------------------------

``LPM_CFG`` exists for every port of the build, upstream port included. Its fields reach the port in the access
cycle of the write, and their meaning is given under Power management. A write with U3_REQ or RESUME set gives the
port a request of one cycle, the access cycle of the write, and the register keeps no trace of it. Both bits may be
set in one write, and both requests are then given.

``LMP_CAP_DW0..2``, ``LMP_CFG_DW0..2`` and ``LMP_RSP_DW0..2`` store what is written, except DW0 bits 8:0, which
are not stored. A write to ``LMP_TX_CTRL`` while BUSY is 0 copies ``LMP_TX_DW0..2`` and the port number and sets
BUSY, so the three registers can be rewritten for the next LMP at once. BUSY clears when the port takes the LMP.

The LMP receive queue holds four LMPs in arrival order, each with the number of its port. While it holds fewer
than four, it takes one LMP per cycle from the ports that offer one. When several offer at once, it takes the
first of them at or after the port that follows the one taken last, in increasing port number with wrap-around,
and port 0 comes first after reset. A port whose LMP is not taken keeps offering it. ``LMP_RX_DW0..2`` and
``LMP_RX_INFO`` show the oldest LMP and read as zero while the queue is empty. Writing one to bit 0 of
``LMP_RX_CTRL`` removes the oldest LMP, and such a write to an empty queue is ignored.
