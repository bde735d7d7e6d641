Aragonite-D2D interface specification
=====================================

Aragonite-D2D joins two dies in one package. Each die holds one ``ag_top``, and the two instances face each
other through 18 lanes of 32 bits in each direction plus a 64-bit sideband message port. Sixteen lanes carry
data and two are spares. Every flit is 256 bytes, carries messages of AXI4, AXI4-Stream and a three-class
coherence port in 16-byte slots, and is protected by two CRC-32 fields. Everything runs on one clock,
``clk_i``, which is the 320 MHz PHY word clock, so one cycle moves 512 bits at x16.

This document gives what is seen at the ports and registers. It is written so that a reference model and
tests can be built from it alone. Values that the tests need are given once, here.

Ports
-----

All ports are synchronous to ``clk_i``. Valid and ready follow the AXI rules (a transfer happens in a cycle in
which both are high; valid never waits for ready).

.. list-table:: Clock, reset, registers and time
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - PHY word clock, 320 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released inside through a two-flop synchronizer
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB4 response, no wait states, error for an unmapped address
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled interrupt status bit is set
   * - ``time_o``
     - out
     - 64
     - time counter, counts ``clk_i`` cycles from reset

.. list-table:: Lanes and sideband
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``lane_tx_o``
     - out
     - 18 x 32
     - one word per physical lane per cycle, bit 0 sent first
   * - ``lane_rx_i``
     - in
     - 18 x 32
     - words from the peer's ``lane_tx_o``, possibly skewed, reversed and corrupted
   * - ``sb_tx_valid_o``, ``sb_tx_ready_i``, ``sb_tx_data_o``
     - out, in, out
     - 1, 1, 64
     - sideband messages to the peer
   * - ``sb_rx_valid_i``, ``sb_rx_data_i``
     - in
     - 1, 64
     - sideband messages from the peer, one per cycle at most, never back-pressured

.. list-table:: Protocol ports
   :header-rows: 1

   * - Group
     - Signals
     - Notes
   * - AXI4 subordinate ``s_axi_*``
     - AW, W, B, AR, R channels, 512-bit data, 8-bit ID, 64-bit address, ``len``, ``size``, ``burst``,
       ``lock``, ``cache``, ``prot``, ``qos``, ``region``
     - requests from the local manager to the far die
   * - AXI4 manager ``m_axi_*``
     - the same channels in the other direction
     - the far die's requests issued here
   * - AXI4-Stream in ``s_axis_*``
     - ``tvalid``, ``tready``, ``tdata`` (512), ``tkeep`` (64), ``tlast``, ``tid`` (8), ``tdest`` (8)
     - beats to the far die
   * - AXI4-Stream out ``m_axis_*``
     - the same signals
     - beats from the far die
   * - Coherence ``coh_req``, ``coh_snp``, ``coh_rsp``
     - per class ``tx_valid``, ``tx_ready``, ``tx_payload`` (120), ``tx_has_data``, ``tx_data`` (512) in, and
       the same as ``rx_*`` out
     - opaque messages, one class per port

The AXI4 subordinate and manager ports are specified below but are not yet built. In this release they hold
every valid and ready output low and every other output at zero.

Flit format
-----------

A flit is 256 bytes sent as four 64-byte beats. Byte 0 goes first. Beat ``b`` holds flit bytes ``64b`` to
``64b+63``, and byte ``i`` of a beat is beat bits ``8i+7:8i``.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - header
   * - 4 to 7
     - slot map
   * - 8 to 123
     - slots 0 to 6, then bytes 0 to 3 of slot 7
   * - 124 to 127
     - CRC0
   * - 128 to 251
     - bytes 4 to 15 of slot 7, then slots 8 to 14
   * - 252 to 255
     - CRC1

Slot ``s`` byte ``j`` is flit byte ``8 + 16s + j`` when that is below 124, and four bytes further on
otherwise. Slot 7 therefore straddles CRC0.

.. list-table:: Header (bytes 0 to 3)
   :header-rows: 1

   * - Byte
     - Bits
     - Field
   * - 0
     - 7:0
     - sequence
   * - 1
     - 7:0
     - ack sequence
   * - 2
     - 1:0
     - ack kind: 0 none, 1 ack, 2 nak
   * - 2
     - 3:2
     - flit kind: 0 payload, 1 idle, 2 control
   * - 2
     - 7:4
     - credit class
   * - 3
     - 7:0
     - credit count (0 means no credit return)

The slot map (bytes 4 to 7, read as a little-endian 32-bit word) gives two bits per slot, slot ``s`` at bits
``2s+1:2s``: 0 empty, 1 head of a message, 2 body of a message. Bit 30 is the up flag (the sender holds the
peer's link-up message). Bit 31 is zero.

CRC rule. CRC0 is the standard CRC-32 (IEEE 802.3 polynomial, reflected, initial value and final XOR all
ones) of bytes 0 to 123, stored little-endian in bytes 124 to 127. CRC1 is the same over bytes 128 to 251,
stored in bytes 252 to 255. zlib's ``crc32()`` over the byte range gives the field. A flit is good only when
both CRCs match. Both CRCs and the ack fields are computed anew every time a flit is sent.

Flit kinds:

* Payload flits carry messages, a credit return in the header, or both. They take the next sequence number.
* Idle flits carry only the header and the up flag. They are sent whenever nothing else is ready, so the lanes
  never stop.
* Control flits carry one link control message in slot 0 (ping, echo, and later time sync). They are not
  sequenced.

In idle and control flits the sequence field holds the sequence of the next payload flit the sender will
send. The ack sequence is the sequence of the last good payload flit received (ack kind 1), or ack kind 0
before any has been received. Sequence numbers are 8 bits and start from 0 after reset and after every cold
link-up.

Messages
--------

A message takes one to five consecutive slots of one flit and never crosses flits. Its byte ``k`` sits in
slot ``head + k / 16`` at offset ``k % 16``. Message byte 0 is the message head: bits 3:0 are the class and
bits 6:4 the length in slots. Bit 7 is zero. Unused bytes of a message and empty slots are zero.

A flit carries at most as many messages as it has cycles at the width at which it was packed: 4 at x16, 8 at
x8 and 15 at x4. The receiver extracts one message per cycle.

.. list-table:: Classes
   :header-rows: 1

   * - Class
     - Traffic
     - Kind
     - Slots
   * - 0
     - AXI AW
     - request
     - 1
   * - 1
     - AXI W
     - request
     - 5
   * - 2
     - AXI AR
     - request
     - 1
   * - 3
     - AXI R
     - response
     - 5
   * - 4
     - AXI B
     - response
     - 1
   * - 5
     - stream
     - request
     - 5
   * - 6
     - coherence request
     - request
     - 1 or 5
   * - 7
     - coherence snoop
     - request
     - 1 or 5
   * - 8
     - coherence response
     - response
     - 1 or 5
   * - 15
     - link messages
     - consumed by the link layer, no credit
     - 1

Message layouts are given as bit ranges of the message, bit 0 being bit 0 of message byte 0.

.. list-table:: Stream message (class 5, five slots)
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - head
   * - 8
     - TLAST
   * - 9
     - deterministic flag
   * - 23:16
     - TID
   * - 31:24
     - TDEST
   * - 63:32
     - due time
   * - 127:64
     - TKEEP
   * - 639:128
     - TDATA

.. list-table:: Coherence message (classes 6 to 8)
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - head, length 1 without data or 5 with data
   * - 127:8
     - payload
   * - 639:128
     - data, present only at length 5

.. list-table:: AXI messages
   :header-rows: 1

   * - Class
     - Bits
   * - AW, AR (1 slot)
     - 15:8 ID, 79:16 address, 87:80 len, 90:88 size, 92:91 burst, 93 lock, 97:94 cache, 100:98 prot,
       104:101 qos, 108:105 region
   * - W (5 slots)
     - 8 last, 127:64 strobes, 639:128 data
   * - R (5 slots)
     - 15:8 ID, 17:16 resp, 18 last, 639:128 data
   * - B (1 slot)
     - 15:8 ID, 17:16 resp

.. list-table:: Link messages (class 15, one slot)
   :header-rows: 1

   * - Operation (bits 15:8)
     - Carried in
     - Fields
   * - 0 credit
     - payload flits
     - bits ``8c+23:8c+16``: credits returned for class ``c``, 0 to 8
   * - 1 ping
     - control flits
     - 23:16 tag, 95:32 launch stamp
   * - 2 echo
     - control flits
     - 23:16 tag, 95:32 launch stamp, 127:96 arrival stamp of the ping minus its launch stamp
   * - 3 sync, 4 sync acknowledge
     - control flits
     - deterministic latency and time (not yet built)

The launch stamp of a control message is the sender's time counter in the cycle the flit's first word leaves
the sender's lane stage. The arrival stamp is the receiver's time counter in the cycle the flit's first word
leaves the receiver's deskew.

Classes, credits and ordering
-----------------------------

Each die's receive buffer holds 128 messages of any class. A credit is one entry. The sender keeps a mirror
of the far buffer per class: reserved credits (default 4) and use of a shared pool (default 128 minus the sum
of the reservations) under a per-class cap (default 92, the whole default pool). A message takes a reserved credit first and a shared
one otherwise. A request-class message may take a shared credit only while at least two pool entries are free,
so that one further entry always stays free for a response (the bubble rule). Response classes are 3, 4 and 8.
Credits returned refill the class's shared use first and its reservation after. The advertisement
(reservations, caps and pool size of the receiving die) is sent in the link-up handshake and applied only at a
cold link-up. Credits never go negative, and the receive buffer never overflows.

Credits come back when the receiving port takes a message out of the buffer. They ride in the header of the
next payload flit, one class per flit, the class owed most first (ties to the lower class), up to 255 at a
time. A credit link message with a count for every class is sent only when at least two classes are owed and
the flit being packed has a slot that no waiting message can use, or when one class's owed count reaches half
of what this die advertises for it. It never takes the place of a data message.

Order. Within one class and one direction, messages are delivered in the order they were accepted. Between
classes the order is free, and a test must not assume it. The stream keeps beat order, and the coherence port
keeps order per class.

Arbitration. Classes that have a message, a credit and room in the flit are served by weighted round robin
with the weights of the class weight registers. A weight of 0 counts as 1. Link messages go first. One
message is taken per cycle.

Lanes
-----

Width and striping. The link runs at x16, x8 or x4 active logical lanes (K). A beat takes 16/K cycles. In
cycle ``c`` of a beat, logical lane ``l`` carries beat bytes ``4(cK+l)`` to ``4(cK+l)+3``, the first of them in
word bits 7:0.

Scrambler. Each logical lane ``l`` has an additive scrambler with a 23-bit state ``s``, seed ``0x2AAAAA XOR
(l << 8)``. For each data bit, in order bit 0 to 31: ``out = s[22] XOR s[17]``, ``s = {s[21:0], out}``, and
the bit is XORed with ``out``. The state is set to the seed for the first data word after every marker.
Control words are neither scrambled nor advance the state.

Control words are sent unscrambled on every active lane in the same cycle. Bits 31:16 hold the code.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits 31:16
     - Bits 15:8
     - Bits 7:0
   * - marker
     - ``0xF628``
     - logical lane
     - bit 7 flit mode, bits 6:0 marker count
   * - nak
     - ``0x5C71``
     - sequence
     - inverted sequence
   * - pattern
     - ``0x9C3E``
     - physical lane
     - inverted physical lane

Markers with the flit-mode bit set go out only immediately before the first word of a flit, at the first flit
boundary once at least ``AM_INTERVAL`` cycles (register, default 4096), not counting nak words, have passed since the previous marker.
The word after such a marker is always the first word of a flit. A nak word may go out between any two words.
Each control word delays the flit stream by one cycle. A receiver takes a cycle as a control word when more
than half of the active lanes carry a control code.

Lane map. Logical lane ``i`` is sent on the ``i``-th good physical lane of the sender, counting from lane 0,
and unused physical lanes send zero. The receiver undoes reversal: when the lanes are reversed, physical lane
``p`` of the sender arrives on physical lane ``17 - p`` of the receiver. At x16 up to two bad lanes are
repaired. With more, the link falls to x8 or x4, and with fewer than four good lanes in either direction the
training fails. The width is the same in both directions and is capped by either die's maximum width register.

Skew. Each receiver aligns every lane to its bit offset (0 to 31) and deskews all active lanes in an 8-word
elastic buffer, which covers lane-to-lane skew of up to 96 UI plus the bit offset.

Training and link states
------------------------

Training runs over the sideband. A sideband message is 64 bits: bits 63:60 opcode, bits 59:8 payload and
bits 7:0 a CRC-8 (polynomial 0x07, initial value 0, over bits 63:8, most significant bit first). A message
with a bad CRC is dropped. Messages may be delayed and lost, so every step resends its message until it
completes, and every step has a timeout.

.. list-table:: Sideband opcodes
   :header-rows: 1

   * - Opcode
     - Name
     - Use
   * - 1
     - train request
     - start of training, with the cold flag
   * - 2
     - result
     - lanes heard good in the pattern test, reversal
   * - 3
     - locked
     - deskew locked
   * - 4
     - credit
     - one class of the credit advertisement
   * - 5
     - link-up
     - cold flag, expected sequence, pool size
   * - 6
     - retrain
     - the peer asks for a retrain
   * - 7
     - mailbox
     - software message, 52 bits

The payload layout of each training message is given in the training section below.

The link states, as shown in the status register, are:

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Lanes
     - What happens
   * - 0
     - disabled
     - zero
     - link enable is 0
   * - 2
     - request
     - zero
     - train requests are exchanged with the cold flags
   * - 3
     - pattern
     - pattern on all 18
     - each physical lane sends its lane number and a PRBS; each receiver checks every lane
   * - 4
     - result
     - pattern
     - results are exchanged and the width and lane maps chosen
   * - 5
     - align
     - markers
     - bit alignment and deskew lock
   * - 6
     - ping
     - flits
     - idle and control flits flow, round trip measured by ping and echo
   * - 7
     - link-up
     - flits
     - credit advertisement and link-up messages exchanged
   * - 8
     - up
     - flits
     - payload flows
   * - 9
     - back-off
     - zero
     - wait after a failed training, then request again

Cold and warm link-up. A die comes up cold after its own reset, after link enable was cleared, and after a set
number of trainings in a row failed (register, default 3). A link-up is cold when either die's train request
carries the cold flag. At a cold link-up each die drops its transmit queues, flushes its receive buffer,
restarts sequence numbers and loads the peer's credit advertisement, and traffic in flight is aborted as set
out for each port below. A warm link-up keeps all of this. A die keeps its cold flag until it commits to the
link-up, and it commits only when it holds the peer's link-up message and has received a good flit with the up
flag. A die sets the up flag only once it holds the peer's link-up message, and sends payload flits only after
it has committed. So a lost link-up message cannot leave one die cold-started and the other with old state:
the die that did not commit still has its cold flag at the next training, and both start cold.

Round trip. Each die sends a ping control flit and the peer answers with an echo. With launch stamp ``t1`` of
the ping, its arrival ``t2``, launch ``t3`` of the echo and its arrival ``t4``, the lane round trip is
``(t4 - t1) - (t3 - t2)`` and the one-way delay D is half of it. The round trip register shows the flit round
trip at the current width, which adds two flit collections and CRC checks to the lane round trip.

Retrain. From the up state a die retrains when CRC errors reach the CRC threshold within the CRC window, when
marker errors on one lane reach the marker threshold within the same window, when software sets the retrain
bit, or when the peer asks (a retrain or train request message). The die that starts a retrain sends a retrain
message to the peer. A retrain is warm unless a cold condition holds. A width change written to the maximum
width register takes effect at the next training.

Failure. A training step that times out ends the training: the training failure interrupt and counter are
set, the die waits for the back-off time and requests again.

Error behaviour
---------------

.. list-table::
   :header-rows: 1

   * - Error
     - Behaviour
   * - flit fails CRC0 or CRC1
     - dropped whole, header included, CRC error counter incremented; it causes no nak by itself
   * - good payload flit with a malformed slot map
     - dropped and counted as a CRC error
   * - marker word wrong on a lane
     - marker error counter of that physical lane incremented
   * - no marker for two marker intervals
     - marker error on every active lane
   * - control word corrupted on a minority of lanes
     - still taken as a control word
   * - bad sideband CRC
     - message dropped
   * - lost sideband message
     - the step resends it, or times out and training restarts after back-off
   * - lane dead or too noisy in the pattern test
     - repaired by the lane map, or the width falls
   * - peer die reset
     - seen as a lost link (CRC and marker errors, then retrain), followed by a cold link-up

Until replay is built, a payload flit lost to a CRC failure is not resent, and its messages and credit return
are lost.

Reset
-----

While ``rst_ni`` is low, and in the cycle it is released and the two following cycles of synchronization,
every valid and ready output is low, every lane drives zero, the sideband is idle and ``irq_o`` is low. No port
accepts a transfer while the logic behind it is in reset. In the first cycle after the synchronizer releases,
the registers read their reset values and accept writes. The stream and coherence inputs accept nothing until
the link is up. With link enable at its reset value of 1 the die starts training at once, as a cold link-up.

The peer sees a reset of this die as a lost link followed by a cold link-up. Traffic in flight in either
direction may be lost at that cold link-up, within the rules of each port.

Stream port
-----------

Each beat accepted on ``s_axis`` becomes one stream message and appears on the far die's ``m_axis`` with the
same TDATA, TKEEP, TLAST, TID and TDEST, in order. ``s_axis_tready`` is high only while the transmit queue has
room, the link is up and the stream is enabled. ``m_axis`` supports full backpressure.

At a cold link-up the transmit queue is dropped. If an input packet was open (a beat without TLAST was accepted
since the last TLAST), the remaining input beats of that packet are accepted and dropped up to and including
its TLAST, and counted as dropped. On the output, beats already received are still delivered. If an output
packet is then open, one beat with TLAST 1, TKEEP all zero and the same TID and TDEST ends it and is counted as
aborted. A packet cut by a cold link-up therefore never joins a later one.

Coherence port
--------------

Each class (request, snoop, response) is a separate port in each direction. A message carries a 120-bit
payload, and 64 bytes of data when ``has_data`` is set. The adapter does not interpret it. Order is kept per
class. At a cold link-up queued transmit messages are dropped and counted.

AXI4 ports (not yet built)
--------------------------

The subordinate port forwards AW, W and AR in their classes and returns R and B. It allows 32 reads and 32
writes outstanding, tracking each by ID, length and beats returned. During a warm retrain it holds ready low
and keeps its trackers. At a cold link-up, or while the link is down for good, it completes every outstanding
transaction with SLVERR in acceptance order, accepts and drops owed W beats, and answers new requests with
SLVERR.

The manager port issues AW, W and AR as their classes deliver them. It presents the W beats of a burst only
once that burst's AW has been presented on AWVALID, and it keeps that AWVALID asserted through a cold link-up,
so write data never reaches the memory without its address. At a cold link-up it finishes owed W beats with
WSTRB zero and drains and drops responses still due.

Deterministic latency and time (not yet built)
----------------------------------------------

In deterministic mode a stream beat accepted on one die appears on the far die's ``m_axis`` exactly N cycles
later, N being a register of the sending die from 24 to 64. One die is time master. After every link-up the
master sends a sync control flit carrying its launch stamp ``t1``, and the slave steps its counter by
``t1 + D`` minus its own arrival stamp and answers with a sync acknowledge. The rules below settle cases found
in review and bind the design.

* A sync, ping or echo flit is launched in the cycle its stamp predicts. A nak word is held from the moment
  such a flit is stamped until its first word has left, and a marker is announced a flit ahead.
* When a sync arrives while the slave's stream acceptance is open, the slave closes acceptance, lets the
  accepted beats leave, sends the acknowledge as a control flit and opens acceptance again. A lost acknowledge
  is thus answered on the master's retry.
* The guaranteed stream share is one or two beats per flit. A write of three or more is refused with an error
  status and the old value kept, so at least five slots of every flit remain for the other classes.
* A request for N outside 24 to 64 or below the trained minimum is refused with an error status and the old
  value kept.

Registers
---------

The register map is given in the register section that follows this document's data path sections.
