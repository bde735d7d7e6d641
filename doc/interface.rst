Aragonite-D2D interface specification
=====================================

Aragonite-D2D joins two dies in one package. Each die holds one ``ag_top``, and the two instances face each
other through 18 lanes of 32 bits in each direction plus a 64-bit sideband message port. Sixteen lanes carry
data and two are spares. Every flit is 256 bytes, carries messages of AXI4, AXI4-Stream and a three-class
coherence port in 16-byte slots, and is protected by two CRC-32 fields. Everything runs on one clock,
``clk_i``, which is the 320 MHz PHY word clock, so one cycle moves 512 bits at x16.

Ports
-----

All ports are synchronous to ``clk_i``. Valid and ready follow the AXI rules (a transfer happens in a cycle in
which both are high, and valid never waits for ready).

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
     - byte address of a 32-bit register
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB4 response (wait states only after reset), error for an unmapped or unaligned address
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled interrupt status bit is set
   * - ``time_o``
     - out
     - 64
     - time counter, zero in reset and until the third rising edge of ``clk_i`` after ``rst_ni`` rises (when
       ``pready_o`` rises), and one higher at every edge from then on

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

.. list-table:: AXI4 ports
   :header-rows: 1
   :widths: 8 34 34 24

   * - Channel
     - Subordinate port (requests to the far die)
     - Manager port (the far die's requests)
     - Width
   * - AW
     - ``s_axi_awvalid_i``, ``s_axi_awready_o``
     - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - 1, 1
   * -
     - ``s_axi_awid_i``, ``s_axi_awaddr_i``, ``s_axi_awlen_i``, ``s_axi_awsize_i``, ``s_axi_awburst_i``
     - ``m_axi_awid_o``, ``m_axi_awaddr_o``, ``m_axi_awlen_o``, ``m_axi_awsize_o``, ``m_axi_awburst_o``
     - 8, 64, 8, 3, 2
   * -
     - ``s_axi_awlock_i``, ``s_axi_awcache_i``, ``s_axi_awprot_i``, ``s_axi_awqos_i``, ``s_axi_awregion_i``
     - ``m_axi_awlock_o``, ``m_axi_awcache_o``, ``m_axi_awprot_o``, ``m_axi_awqos_o``, ``m_axi_awregion_o``
     - 1, 4, 3, 4, 4
   * - W
     - ``s_axi_wvalid_i``, ``s_axi_wready_o``
     - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - 1, 1
   * -
     - ``s_axi_wdata_i``, ``s_axi_wstrb_i``, ``s_axi_wlast_i``
     - ``m_axi_wdata_o``, ``m_axi_wstrb_o``, ``m_axi_wlast_o``
     - 512, 64, 1
   * - B
     - ``s_axi_bvalid_o``, ``s_axi_bready_i``
     - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - 1, 1
   * -
     - ``s_axi_bid_o``, ``s_axi_bresp_o``
     - ``m_axi_bid_i``, ``m_axi_bresp_i``
     - 8, 2
   * - AR
     - ``s_axi_arvalid_i``, ``s_axi_arready_o``
     - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - 1, 1
   * -
     - ``s_axi_arid_i``, ``s_axi_araddr_i``, ``s_axi_arlen_i``, ``s_axi_arsize_i``, ``s_axi_arburst_i``
     - ``m_axi_arid_o``, ``m_axi_araddr_o``, ``m_axi_arlen_o``, ``m_axi_arsize_o``, ``m_axi_arburst_o``
     - 8, 64, 8, 3, 2
   * -
     - ``s_axi_arlock_i``, ``s_axi_arcache_i``, ``s_axi_arprot_i``, ``s_axi_arqos_i``, ``s_axi_arregion_i``
     - ``m_axi_arlock_o``, ``m_axi_arcache_o``, ``m_axi_arprot_o``, ``m_axi_arqos_o``, ``m_axi_arregion_o``
     - 1, 4, 3, 4, 4
   * - R
     - ``s_axi_rvalid_o``, ``s_axi_rready_i``
     - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - 1, 1
   * -
     - ``s_axi_rid_o``, ``s_axi_rdata_o``, ``s_axi_rresp_o``, ``s_axi_rlast_o``
     - ``m_axi_rid_i``, ``m_axi_rdata_i``, ``m_axi_rresp_i``, ``m_axi_rlast_i``
     - 8, 512, 2, 1

.. list-table:: AXI4-Stream and coherence ports
   :header-rows: 1
   :widths: 40 40 20

   * - To the far die
     - From the far die
     - Width
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - 1, 1
   * - ``s_axis_tdata_i``, ``s_axis_tkeep_i``, ``s_axis_tlast_i``
     - ``m_axis_tdata_o``, ``m_axis_tkeep_o``, ``m_axis_tlast_o``
     - 512, 64, 1
   * - ``s_axis_tid_i``, ``s_axis_tdest_i``
     - ``m_axis_tid_o``, ``m_axis_tdest_o``
     - 8, 8
   * - ``coh_X_tx_valid_i``, ``coh_X_tx_ready_o``
     - ``coh_X_rx_valid_o``, ``coh_X_rx_ready_i``
     - 1, 1
   * - ``coh_X_tx_payload_i``, ``coh_X_tx_has_data_i``, ``coh_X_tx_data_i``
     - ``coh_X_rx_payload_o``, ``coh_X_rx_has_data_o``, ``coh_X_rx_data_o``
     - 120, 1, 512

``X`` stands for each of the three coherence classes, ``req`` (request), ``snp`` (snoop) and ``rsp``
(response).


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
     - credit code (see Returns under Classes, credits and ordering)
   * - 3
     - 7:0
     - credit count (0 means no credit return)

The slot map (bytes 4 to 7, read as a little-endian 32-bit word) gives two bits per slot, slot ``s`` at bits
``2s+1:2s``: 0 empty, 1 head of a message, 2 body of a message. Bit 30 is the up flag (the sender holds the
peer's link-up message and has applied it, see Cold and warm link-up). Bit 31 is zero.

CRC rule. CRC0 is the standard CRC-32 (IEEE 802.3 polynomial, reflected, initial value and final XOR all
ones) of bytes 0 to 123, stored little-endian in bytes 124 to 127. CRC1 is the same over bytes 128 to 251,
stored in bytes 252 to 255. zlib's ``crc32()`` over the byte range gives the field. A flit is good only when
both CRCs match. Both CRCs and the ack fields are computed anew every time a flit is sent.

Flit kinds:

* Payload flits carry messages, a credit return in the header, or both. They take the next sequence number.
* Idle flits carry only the header and the up flag. They are sent whenever nothing else is ready, so the lanes
  never stop.
* Control flits carry one link control message in slot 0 (ping, echo, and later time sync and the register
  retrain handshake), and their slot map marks slot 0 as the head of a one-slot message. They are not
  sequenced.

In idle and control flits the sequence field holds the sequence of the next payload flit the sender will
send, which during a replay is the next replayed one. The ack fields give the receiving side of the sending
die. The ack kind is 0 in a flit without the up flag and otherwise 1 (ack) or 2 (nak), with the ack sequence set
to its expected sequence, the sequence of the next payload flit it will accept. Sequence numbers are 8 bits and
start from 0 after reset and after every cold link-up. The credit fields of idle and control flits are
zero. The rules for sequences, acks and naks are given under Replay.

Messages
--------

A message takes one to five consecutive slots of one flit and never crosses flits. Its byte ``k`` sits in
slot ``head + k / 16`` at offset ``k % 16``. Message byte 0 is the message head, with the class in bits 3:0 and
the length in slots in bits 6:4. Bit 7 is zero. Unused bytes of a message and empty slots are zero.

A flit carries at most as many messages as it has cycles at the width at which it was packed: 4 at x16, 8 at
x8 and 15 at x4. The receiver extracts one message per cycle. So that extraction keeps up after a width
increase, a payload flit that holds ``m`` messages is followed by the next payload flit no earlier than ``m``
cycles after it was chosen, and idle flits fill the gap. At an unchanged width this rule never delays a flit.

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
     - bits ``8k+23:8k+16``: credits returned on credit code ``k``, 0 to 11
   * - 1 ping
     - control flits
     - 23:16 tag, 95:32 launch stamp
   * - 2 echo
     - control flits
     - 23:16 tag, 95:32 launch stamp, 127:96 arrival stamp of the ping minus its launch stamp
   * - 3 sync, 4 sync acknowledge
     - control flits
     - 23:16 tag, 95:32 launch stamp (see Deterministic latency and time)
   * - 5 leave, 6 ready
     - control flits
     - 95:32 launch stamp, other fields zero (see Register retrain)

The launch stamp of a control message is the sender's time counter in the cycle in which the flit's first word
is on ``lane_tx_o``. The sender writes it into the message before the CRCs are computed, so it predicts the
launch cycle, counting a marker that goes out ahead of the flit. No nak word goes out between the stamping of
a control flit and its launch, so the prediction is exact. The arrival stamp is the receiver's time counter
two cycles after the flit's first word leaves the receiver's deskew buffer, at the stage where control words
are separated from data. The stage is the same on both dies and for every flit. Its offset from the deskew
output therefore adds equally to both directions of a round trip, is part of every measured delay, and cancels
wherever an arrival stamp is compared with a launch stamp plus a measured delay.

Classes, credits and ordering
-----------------------------

Each die's receive buffer keeps the head of a message apart from its data. The head store holds 256 heads,
a head being the first slot of a message (message bits 127:0). The data store holds 256 data entries of
512 bits, each the other four slots of a five-slot message (message bits 639:128). Every message takes one
head entry. A data message, which is any message longer than one slot, also takes one data entry. W, R and
stream messages are always data messages, coherence messages are data messages when they carry data, and AW,
AR and B messages never are.

Credits come in two kinds, one per store. A head credit stands for one head entry and a data credit for one
data entry. A message takes one head credit of its class, and a data message also takes one data credit of its
class. A message is sent only when every credit it needs is available, and it takes them in one cycle. A
coherence class therefore waits with a data message at its queue head while it has head credits but no data
credit, even if a message without data stands behind it.

The sender keeps a mirror of each far store per class: the free reserved credits and the class's use of that
store's shared pool under a per-class cap, as advertised by the receiving die (see Arbitration and credits
under Registers). A message takes a reserved credit of a kind first and a shared one of that kind otherwise. A
request-class message may take a shared credit of a kind only while at least two shared credits of that kind
are free, so that one further head entry and one further data entry always stay free for a response (the
bubble rule). Response classes are 3, 4 and 8. Credits returned refill the class's shared use of that kind
first and its reservation after. Before the first cold link-up every count is zero and nothing is sent. The
advertisement is sent in the link-up handshake and applied only at a cold link-up. Credits of either kind never
go negative, and neither store overflows.

Returns
~~~~~~~

A credit is owed back when a message is read out of the receive buffer into its port's output queue. The
receiver keeps twelve owed counters, each named by a credit code.

.. list-table:: Credit codes
   :header-rows: 1
   :widths: 12 88

   * - Code
     - Counter
   * - 0 to 8
     - head credits of class ``c`` equal to the code. For classes 1, 3 and 5 every head credit returned also
       returns one data credit of the same class.
   * - 9, 10, 11
     - data credits of coherence classes 6, 7 and 8
   * - 12 to 15
     - not used

A coherence message with data therefore owes one credit on the code of its class and one on that code plus 3.

Owed credits ride in the header of the next payload flit, one counter per flit. The header's credit code field
carries the code and its count field up to 255 credits of that counter. The counter owed most goes first, and
ties go to the lower code. A credit link message carries the owed count of all twelve counters, each up to 255,
and is sent in one of two cases:

* Spare room. At least two counters are owed, one to four slots of the flit being packed are left, and no
  waiting message of a class that has its credits fits in them.
* Urgency. One counter owes at least half of what this die advertises for its class and kind (reserved plus
  cap, halved and rounded down, and at least 1), the flit has a free slot, and the message would not take the
  slot that a waiting five-slot message with its credits needs (5, 10 or 15 slots left).

When either case holds, the link credit message is picked ahead of the data messages.

A spare-room message is meant for the tail of the flit it was picked for. That flit can close before the
message is placed, because it reached its message cap or was handed to the sender. The message is then
dropped and its counts stay owed if a message of a class with its credits was waiting in the cycle before.
Otherwise it opens the next flit, where no waiting message needs the slot. A link credit message therefore
takes room from a waiting data message only at urgency. An urgent message is never dropped, and it opens the
next flit when its own flit closes first.

When a header return and a link credit message meet, the header takes its amount first. A spare-room message,
and any link message picked in the cycle a payload flit is chosen, carries only the rest of the counter that the
header return on offer holds. That return then stays on offer, unchanged, until a payload flit takes it or an
urgent message withdraws it. An urgent message picked in any other cycle carries every counter in full, and the
return on offer is withdrawn. A spare-room message is picked only while a header return is on offer that no
payload flit takes in the same cycle. While a spare-room message waits to be placed, the return on offer does
not change, and once a payload flit has taken it no new one is offered until the message is placed or dropped.

Default configuration and wire delay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link supports a wire delay of up to 40 cycles in each direction, counted from a lane word leaving one die's
``lane_tx_o`` to the arrival of the least delayed lane at the other die's ``lane_rx_i``. The lane skew of up to
96 UI comes on top of it. This covers the range of the time transfer (8 to 40 cycles).

The reset values of the credit registers reserve 4 head credits for every class and 4 data credits for each data
class (1, 3, 5, 6, 7 and 8), leave a head pool of 220 and a data pool of 232, and cap every class at 140 shared
head credits and 108 shared data credits. With both dies at these values and any wire delay up to 40 cycles:

* A class alone reaches its full rate at x16, which is one message per cycle for one-slot messages and three
  five-slot messages per flit (0.75 per cycle).
* The three coherence classes together, with one-slot messages, reach one message per cycle at x16 and x8 and
  15 per flit (0.9375 per cycle) at x4.
* Isolation. While the output port of one class is held not ready at the far die, every other class keeps at
  least half the rate it had before that stall, as long as its own sources and port are unchanged.

Order
~~~~~

Within one class and one direction, messages are delivered in the order they were accepted. Between classes
the order is free, and a test must not assume it. The stream keeps beat order, and the coherence port keeps
order per class.

Arbitration
~~~~~~~~~~~

Classes that have a message, the credits it needs and room in the flit are served by weighted round robin with
the weights of ``WEIGHT0`` and ``WEIGHT1``. In one round class ``c`` gets up to its weight of picks, a weight
of 0 counting as 1. A class with a message and its credits that does not fit keeps its picks for the next
flit, and the round ends only when no class with a message and its credits has picks left. When the flit being
packed has no room left, every class with a message and its credits competes for the next flit. One message
is taken per cycle.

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

What the lanes carry depends on the training state:

* Off. Every physical lane sends zero.
* Pattern. Every one of the 18 physical lanes ``p`` sends blocks of 32 words: the pattern word of ``p``, then
  31 words of scrambler output over zero data from the seed of lane number ``p``, restarted in every block.
* Align. The active lanes send a marker with flit mode 0 every 16 words and scrambled zeros between. The
  marker count starts at 0 on entry to align and runs on, modulo 128, through the flit states.
* Flits. The active lanes first send one flit time of scrambled zeros, then a marker with flit mode 1, and
  then flits without a gap. The word after a flit-mode marker is always the first word of a flit.

Markers with the flit-mode bit set go out only immediately before the first word of a flit, at the first flit
boundary once at least ``AM_INTERVAL`` cycles, counting the marker's own cycle and not counting nak words,
have passed since the previous marker.
A nak word may go out between any two words, except directly after a marker. Each control word delays the flit
stream by one cycle.

A receiver takes a cycle as a control cycle when more than half of the active lanes carry the marker or the
nak code. It is a marker cycle when at least as many lanes carry the marker code as the nak code, and a nak
cycle otherwise. A nak cycle names sequence ``x`` when more than half of the active lanes carry ``x`` with the
inverted ``x`` as check byte, and it is ignored otherwise. A marker cycle is a flit-mode marker when more than
half of the active lanes carry the marker code with bit 7 set. A marker cycle restarts the descramblers, and a
flit-mode marker also restarts flit framing.

Lane map. Logical lane ``i`` is sent on the ``i``-th good physical lane of the sender, counting from lane 0,
and unused physical lanes send zero. The receiver undoes reversal. When the lanes are reversed, physical lane
``p`` of the sender arrives on physical lane ``17 - p`` of the receiver. At x16 up to two bad lanes are
repaired. With more, the link falls to x8 or x4, and with fewer than four good lanes in either direction the
training fails. The width is the same in both directions and is capped by either die's ``CTRL.max_width``.

Alignment and skew. Each receive lane searches all 32 bit offsets for its control word (pattern words in
pattern mode, markers with its own logical lane number otherwise). An offset is taken after two hits at the
expected spacing (32 words in pattern mode, 16 in align mode). The offset is kept while the lanes stay in the
align and flit states, so the receive delay is fixed from then on. All active lanes are then deskewed in
8-word elastic buffers that start on one common marker. The last lane may start up to seven words after the
first, which covers a lane-to-lane skew of 224 UI whatever the bit offsets, more than the 96 UI required. The
common wire delay does not count against this figure. The receiver is locked when the start marker and the
next two markers are right on every active lane (code, logical lane and count). A wrong marker or a missing
one before that restarts the deskew. With clean markers on every active lane, the receiver locks within 256
cycles of the first align-mode marker reaching it.

Receive lanes after flits. When a die leaves the flit states (ping, link-up and up) for any other state, its
transmit lanes follow the new state at once, but its receive lanes go on taking flits for 64 cycles. This
covers the flits that the peer sent whole before it stopped and that are still on the wire, up to the wire
limit, the skew and the receive path. Their headers are used as set out under Replay, so an ack that the peer
sent just before a reset is taken even when its first training message arrives on the sideband ahead of those
flits. They deliver no messages or credit returns because the die's up flag is already clear, and a flit among
them that fails its checks is counted as a CRC error as usual. Meanwhile the receive lanes keep the width, the
lane map and the ``AM_INTERVAL`` value of the link that was up, so a write to ``AM_INTERVAL`` after the die
left the flit states reaches them only at the next training. A die in request does not move to pattern while
its receive lanes still take flits.

End of the peer's words. A die whose lanes leave the align and flit states sends zero on every lane, as the
off lanes of request, back-off, disabled and reset do. Once locked, the receiver takes the first word cycle in
which every active lane carries zero (before descrambling) as the end of the peer's words. From that cycle on
its receive lanes drop the lock and the flit mode and pass nothing on: no beats, no control words and no
marker errors. This lasts until the lanes start alignment again at the next pattern or align state. A flit that
is still incomplete at the end of the peer's words, or when the 64 cycles above run out, is dropped without a
count, because the peer cut it short or the own die stopped taking it. Markers and nak words carry their codes,
and data words are scrambled, so a peer that still sends gives such a cycle only when its payload equals the
scrambler output on every active lane in that cycle. That flit is then lost to a retrain and resent by replay.

Training and link states
------------------------

Training runs over the sideband. A sideband message is 64 bits: bits 63:60 opcode, bits 59:8 payload and
bits 7:0 a CRC-8 (polynomial 0x07, initial value 0, no reflection and no final XOR, over bits 63:8, most
significant bit first). Payload bit ``k`` is message bit ``k + 8``. A message with a bad CRC, or with opcode 0
or 8 to 15, is dropped and counted in ``CNT_SB_DROP``. Messages may be delayed and lost, so every step resends
its messages until it is done, and every step has a timeout.

Each die numbers its trainings. The attempt number is 8 bits wide, is 1 after reset and goes up by one at every
entry to the request state. Every training message carries the sender's attempt number and, as echo, the
receiver's attempt number as the sender holds it, so that copies from an earlier training are dropped. Unused
payload bits are sent as zero and ignored on receipt.

.. list-table:: Sideband messages
   :header-rows: 1
   :widths: 8 14 14 64

   * - Opcode
     - Name
     - Payload bits
     - Field
   * - 1 to 6
     - every training message
     - 51:44
     - attempt, the sender's attempt number
   * -
     -
     - 43:36
     - echo, the receiver's attempt number as held by the sender (0 in a train request without the held bit)
   * - 1
     - train request
     - 35
     - cold, the sender's cold flag
   * -
     -
     - 34
     - held, the sender holds the receiver's train request, so the echo is valid
   * -
     -
     - 33
     - pattern, the sender is in the pattern state and its lanes send the pattern
   * -
     -
     - 32:31
     - maximum width of the sender for this training, coded as ``CTRL.max_width`` (3 is read as x16)
   * - 2
     - result
     - 35:18
     - lane mask, bit ``n`` set when the receiver's transmit physical lane ``n`` was heard good
   * -
     -
     - 17
     - reversed, the sender receives the lanes reversed (for information only)
   * - 3
     - locked
     - none
     - the sender's receiver is aligned and deskewed
   * - 4
     - credit
     - 35:32
     - class, 0 to 8
   * -
     -
     - 31
     - kind, 0 for the head store and 1 for the data store
   * -
     -
     - 30:22
     - entries of that store reserved for that class
   * -
     -
     - 21:13
     - cap of that class on the shared pool of that store
   * - 5
     - link-up
     - 35
     - cold, the sender's cold flag
   * -
     -
     - 34:27
     - expected sequence, the next payload sequence the sender expects to receive (see Replay)
   * -
     -
     - 26:18
     - size of the sender's shared head pool
   * -
     -
     - 17:9
     - size of the sender's shared data pool
   * - 6
     - retrain
     - none
     - the sender leaves the link named by its attempt and echo
   * - 7
     - mailbox
     - 51:0
     - software message, not part of training

Link states
~~~~~~~~~~~

The state is shown in ``STATUS.state``. Lanes are described under Lanes above.

.. list-table::
   :header-rows: 1
   :widths: 6 10 22 62

   * - Code
     - State
     - Lanes
     - Left when
   * - 0
     - disabled
     - off
     - ``CTRL.link_en`` is 1, to request
   * - 1
     - reset
     - off
     - one cycle after reset, to request (or to disabled)
   * - 2
     - request
     - off
     - the die holds the peer's train request, the peer holds its own, and the receive lanes have stopped
       taking flits (see Lanes), to pattern
   * - 3
     - pattern
     - pattern
     - the own result is ready and the peer's result is held, to result
   * - 4
     - result
     - pattern
     - width and maps are chosen, three cycles later, to align (to back-off with fewer than four good lanes)
   * - 5
     - align
     - markers
     - the receiver is locked and the peer's locked message is held, to ping
   * - 6
     - ping
     - idle and control flits
     - the round trip is measured, to link-up
   * - 7
     - link-up
     - idle and control flits
     - the up flag is set and a good flit with the up flag arrives, to up (the die commits)
   * - 8
     - up
     - flits, payload allowed
     - a retrain starts, to request
   * - 9
     - back-off
     - off
     - ``BACKOFF`` cycles have passed, to request

``CTRL.link_en`` at 0 moves every state to disabled at once, without passing through another state. The state
register takes the bit one edge after ``CTRL`` does. After a write that clears it in access cycle A,
``STATUS.state`` still shows the old state in A + 1 and is disabled from A + 2. A ``CTRL.retrain`` request moves
any state from request to up back to request. A new train request or a retrain message from the peer does the
same in any state from pattern to up. In request a new train request replaces the held one, and a retrain
message is ignored. A step that lasts ``TRAIN_TIMEOUT`` cycles or more, in any state from request to link-up,
fails and goes to back-off. The step timer restarts at every state change and at every restart of the training.
Every entry to request drops everything held from the peer, except the train request that caused the restart.

Acceptance and resend
~~~~~~~~~~~~~~~~~~~~~

A die ignores training messages in disabled, reset and back-off. Otherwise it takes them as follows:

* A train request whose attempt differs from the held peer attempt, or that arrives when none is held, is a
  new request. In request it replaces the held one. In any later state it restarts the training, and in up
  this counts as a retrain.
* A train request with the held attempt updates what is known of the peer. With the held bit set and an echo
  equal to the own attempt it tells the die that the peer holds its request, and the pattern bit adds that
  the peer's lanes send the pattern.
* A cold train request without the held bit and with the held attempt also restarts the training when it
  arrives in align, ping, link-up or up. Only a peer that was reset and came back with the same attempt number
  sends it. This relies on sideband delays far below the length of the pattern step.
* Every other training message is taken only when its attempt equals the held peer attempt and its echo
  equals the own attempt. Such a message also tells the die that the peer holds its request, and a result
  tells it that the peer's lanes send the pattern.
* Only the first copy of a result and of a link-up message is kept. A credit message replaces the held values
  of its class and kind.

Each state sends its messages as one burst. A burst goes out on entry to the state, when its content changes
(the own result becomes ready, the own receiver locks), and again 256 cycles after the previous burst ended,
until the state is left.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Burst
   * - request
     - a retrain message once, if this die started the retrain from up, then a train request
   * - pattern
     - a train request with the pattern bit, or the result once the own result is ready
   * - result
     - the result
   * - align
     - the result, then locked once the own receiver has locked in this state
   * - ping
     - locked, until the die receives a flit-mode marker
   * - link-up
     - eighteen credit messages (head credits of classes 0 to 8 in order, then data credits of classes 0 to
       8), then the link-up message
   * - up, back-off, disabled
     - nothing

``TRAIN_TIMEOUT`` must cover the pattern step, which is the wait for the peer's pattern, ``PATTERN_WORDS``
cycles and several resend periods.

Pattern test
~~~~~~~~~~~~

The lanes send the pattern from entry to the pattern state. The test window opens once the die knows that the
peer's lanes send the pattern (the peer's train request with the pattern bit, or its result). A receive lane
is good when, ``PATTERN_WORDS + 1`` cycles after the window opened, it is aligned on pattern words and has
shown no more wrong words since the window opened than ``PATTERN_WORDS`` bits 23:16 allow. Every word is
checked against the pattern heard on that lane. A die keeps its lanes in pattern mode until it holds the
peer's result, so the peer's window is always covered.

Receive lane ``p`` counts as straight when it is good and hears lane number ``p``, and as crossed when it is
good and hears ``17 - p``. The die receives reversed when more lanes are crossed than straight. Lanes that hear
any other number are left out. The result mask is given in the peer's transmit numbering, so for a crossed
lane ``p`` the bit is ``17 - p``.

Width and lane maps
~~~~~~~~~~~~~~~~~~~

Both dies compute the same choice from the two masks and the two maximum widths:

* The good count is the smaller of the number of lanes in the peer's result (own transmit lanes heard good)
  and in the own result (peer transmit lanes heard good).
* The width is the largest of x16, x8 and x4 that is not above the good count and not above either die's
  maximum width. With fewer than four good lanes the training fails.
* Logical lane ``i`` is sent on the ``i``-th set bit of the peer's result and received from the ``i``-th set
  bit of the own result, both counted from lane 0 in the sender's numbering.

The width, the lane sets and the reversal change only in the result state and stay fixed while flits run.

Round trip
~~~~~~~~~~

In the ping state each die sends idle and control flits. Once it has received a flit-mode marker from the
peer, it sends a ping (link message operation 1) with a tag that counts its pings. Only one ping is in flight.
A ping without an echo of its tag after 256 cycles is replaced by a new one with the next tag. In the ping,
link-up and up states every ping received is answered with an echo (operation 2) carrying the same tag and the
low 32 bits of the ping's arrival stamp minus its launch stamp. An echo not yet sent is replaced by the answer
to a newer ping, and an echo waiting to be sent goes out before a ping.

With launch stamp ``t1`` of the ping, its arrival ``t2``, launch ``t3`` of the echo and its arrival ``t4``,
the echo with the expected tag gives:

* lane round trip = ``(t4 - t3) + (t2 - t1)``, computed on the low 32 bits of the stamps, so that the two
  dies' counters may differ by any offset,
* one-way delay D = lane round trip / 2, rounded down, shown in ``RTT`` bits 31:16,
* flit round trip = lane round trip + 2 x (W + 2), shown in ``RTT`` bits 15:0, where W is the flit time of 4,
  8 or 16 cycles at x16, x8 or x4 and 2 is the receive CRC check after the last beat.

Both register fields saturate at 65535. The die moves to link-up with its first measurement. It may still send
one more ping, with the next tag, after its first echo, and it ignores the echo of that ping. As set out
under Link messages, the lane round trip runs from the launch of a flit to its arrival stage in both
directions.

Cold and warm link-up
~~~~~~~~~~~~~~~~~~~~~

In link-up each die sends its credit advertisement and the link-up message until it commits. When it holds
all nineteen of the peer's messages:

1. The link-up is cold when the own cold flag or the cold bit of the peer's link-up message is set.
2. At a cold link-up the die drops its transmit queues, flushes its receive buffer, restarts its sequence
   numbers and loads the peer's credit advertisement, all in one cycle. Traffic in flight is aborted as set
   out for each port below.
3. In the next cycle, or at once for a warm link-up, the die sets its up flag and from then on accepts
   payload flits. The flits it chooses from the second cycle after that carry the up flag, because by then
   the peer's expected sequence has been applied to its sender (see Replay). Flits chosen in the cycle the
   up flag is set and the next one do not carry it.
4. The die commits when a good flit with the up flag arrives while its own up flag is set. It enters up,
   clears its cold flag and its count of failed trainings, and only now sends payload flits, in flits that
   carry the up flag.

A warm link-up keeps queues, buffer contents, sequence numbers, the replay buffer and credits. The cold flag
is set by reset, by
``CTRL.link_en`` at 0, after ``COLD_AFTER`` failed trainings in a row, and on leaving request when the peer's
train request carried the cold flag. Only a commit clears it. Because a die keeps its cold flag until it
commits, a training that breaks after one die has cold-started and before the other has committed is cold
again on both dies. A lost link-up message therefore cannot leave one die cold-started and the other with old
state.

Retrain and failure
~~~~~~~~~~~~~~~~~~~

From up a die retrains on any of these:

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Trigger
     - Condition
     - Retrain message sent
   * - CRC errors
     - CRC errors reach the threshold of ``CRC_THRESH`` within one window
     - yes
   * - marker errors
     - marker errors of one physical lane reach ``MARKER_THRESH`` within one window
     - yes
   * - register
     - ``CTRL.retrain`` is written with 1, and the leave handshake is done (see Register retrain)
     - yes
   * - replay limit
     - more than ``REPLAY_TIMEOUT.limit`` replays start while the oldest unacked payload flit stays the same
     - yes
   * - peer stopped
     - the receive lanes see the end of the peer's words (see Lanes)
     - yes
   * - peer
     - a retrain message, or a new train request
     - no

Error windows are fixed, back to back and ``CRC_THRESH`` bits 15:0 cycles long, and the first starts when the
die enters up. The counts restart in every window. A threshold of 0 disables its trigger. A retrain is counted
in ``CNT_RETRAIN`` and goes to request with the next attempt number. It is warm unless a cold condition holds.

The die samples ``CTRL.max_width`` at every entry to the request state. That value goes out in its train
requests and caps the width choice until the next entry, so a write during a training applies from the next
retrain, restart of the training or end of a back-off. A write that sets ``CTRL.retrain`` together with a new
width retrains at the new width.

``CTRL.retrain`` in any state from request to link-up restarts the training without counting a failure, and
in back-off it ends the wait. A failed step (a timeout, or fewer than four good lanes) is counted in
``CNT_TRAIN_FAIL``, sets the training failure flags and waits in back-off.

Status
~~~~~~

The state, width, up flag, cold flag and reversal are shown in ``STATUS``, the lanes in use in ``LANE_TX`` and
``LANE_RX``, and the last measurement in ``RTT``. The width, lane sets and reversal keep their values from the
last training until the next result state. ``RTT`` keeps its value until the next measurement. ``STATUS.cold``
is the die's own cold flag. Once the request step is done it shows whether the coming link-up is cold, but
before that the peer's flag can still make it cold.

Error behaviour
---------------

A received flit that fails either CRC, or that passes both CRCs but breaks one of the rules below, is dropped
whole, header included. It gives no message, no credit return, no control message and no up flag, and it is
counted once as a CRC error (``CNT_CRC`` and the CRC retrain threshold). Such a flit causes no nak by itself.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Error
     - Behaviour
   * - flit fails CRC0 or CRC1
     - dropped whole, counted as a CRC error
   * - slot map with code 3, a body slot without a head or body before it, or a message over five slots (any
       flit kind)
     - dropped whole, counted as a CRC error
   * - flit kind 3
     - dropped whole, counted as a CRC error
   * - payload flit with a head whose length differs from its run of head and body slots in the map
     - dropped whole, counted as a CRC error
   * - payload flit with a head of class 9 to 14, of class 15 with an operation other than credit, or with a
       length its class never uses (see the class table, a link message takes one slot)
     - dropped whole, counted as a CRC error
   * - payload flit whose header credit count is not zero and whose credit code is above 11
     - dropped whole, counted as a CRC error
   * - control flit whose slot map does not mark slot 0 as the head of a one-slot message, or whose slot 0
       holds another class than 15, another length than 1, or an operation other than 1 to 6
     - dropped whole, counted as a CRC error
   * - flit cut short by the next start of flit before its fourth beat
     - dropped whole, counted as a CRC error
   * - payload flit that finds all three receive flit buffers busy
     - dropped whole, counted as a CRC error
   * - good payload flit while the die's up flag is clear
     - ignored without a count (no messages, credits or sequence update)
   * - marker word wrong on a lane after lock (code, logical lane or count)
     - marker error counter of that physical lane incremented
   * - no marker cycle for ``max(2 x AM_INTERVAL, 64)`` word cycles after lock
     - marker error on every active lane, then the count starts again
   * - control word corrupted on a minority of lanes
     - still taken as a control word
   * - nak word whose sequence is not on more than half of the active lanes with a right check byte
     - ignored, the nak timer and the header naks repeat the sequence
   * - bad sideband CRC, or sideband opcode 0 or 8 to 15
     - message dropped, ``CNT_SB_DROP`` incremented
   * - training message from an earlier attempt
     - ignored without a count
   * - lost sideband message
     - the step resends it, or times out and training restarts after back-off
   * - lane dead or too noisy in the pattern test
     - repaired by the lane map, or the width falls
   * - peer die reset
     - seen as the end of the peer's words, then a retrain without any error counted, followed by a cold
       link-up

Up to three CRC errors can arise in one cycle. They are queued and counted one per cycle, so none is lost.
When a die leaves flit mode (a retrain, link enable cleared, or a reset), the flit on its lanes may be cut
short in any beat. The peer drops it without a count (see Lanes). Every flit that is sent whole carries good
CRCs.

A payload flit lost to a CRC failure or a format error is resent by replay, so its messages and its credit
return arrive once and in order. The same holds for the payload flits in flight in either direction when the
link drops for a warm retrain. A payload flit that arrives malformed every time it is resent ends in a retrain
at the replay limit. A dropped control flit is not resent, and the ping and sync retries repeat the exchange.

Replay
------

Replay is go-back-N over payload flits with 8-bit sequence numbers. Sequence arithmetic is modulo 256. For
two sequences ``a`` and ``b``, ``b - a`` below means ``(b - a) mod 256``.

Sender
~~~~~~

The sender numbers each new payload flit with its next sequence ``N`` and keeps it in its replay buffer until
it is acknowledged. The oldest unacked sequence is ``O``, and at most 32 payload flits are unacked
(``N - O <= 32``). With 32 unacked, no new payload flit is sent, and idle and control flits keep flowing. A
resent flit is the original byte for byte except the ack kind, the ack sequence, the up flag and both CRCs,
which are regenerated on every send. Its sequence, flit kind, credit class and count, slot map and slots are
those of the first send, so a credit return in it still counts once.

Each ack or nak sequence ``x`` that reaches the sender (a header of a good flit that carries the up flag, a nak
word, or the peer's expected sequence at a link-up) is classified against ``O`` and ``N``. While the die's own
up flag is clear, a header counts only while the receive lanes still take the flits of the link that was up
(see Lanes). The flits the peer sends in a new training are therefore never taken as acks before the die
sets its up flag.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Action
   * - ``x - O <= N - O``
     - Every flit before ``x`` is acknowledged, and ``O`` becomes ``x``. A nak with ``x != N`` also restarts
       transmission from ``x`` (below).
   * - ``O - x`` from 1 to 32
     - Stale, ignored whole. A nak word can overtake a flit whose header carries an older ack.
   * - any other
     - Ignored whole. The peer never sends it.

A restart from ``x`` makes ``x`` the next flit to send, and the flits ``x`` to ``N - 1`` are resent in order
from the next flit boundary on, ahead of waiting control messages and new payload. New payload follows once
they are sent. A restart during a replay starts the replay again from its own sequence. An ack that passes the
next flit to send moves the replay on to the ack. These events restart transmission:

* A nak word or a header nak, unless it names the sequence of the last restart and arrives within two flit
  round trips (2 x ``RTT.rtt`` cycles in which the link was up) of that restart. Such a repeated nak only
  acknowledges. Only cycles in the up state count because the resend of a restart taken at a link-up cannot
  start before it, while the peer names that sequence in its headers until the first resent flit arrives. A header
  or nak word that arrives while the die's own up flag is clear also only acknowledges.
* The replay timeout. When flits are unacked and ``O`` has not moved for ``REPLAY_TIMEOUT.timeout`` cycles in
  which the link was up, the sender restarts from ``O`` and counts a timeout. The timer restarts at every
  change of ``O`` and at every restart.
* A link-up, where the peer's expected sequence is taken as an ack and, if it differs from ``N``, as a restart.
  The die's flits carry the up flag only once this ack and restart have been applied, so its first flit with
  the up flag names the restart sequence and its first payload flit after the link-up is the one the peer
  expects.

Every restart from a sequence other than ``N`` is counted in ``CNT_REPLAY``. The restarts since ``O`` last
moved are counted as well, and when this count exceeds ``REPLAY_TIMEOUT.limit`` (unless the limit is 0) the
die retrains, counting the retrain in ``CNT_RETRAIN`` and ``CNT_REPLAY_RETRAIN``.

Pacing. A flit packed at a narrow width may be resent at a wider one. The pacing rule of Messages holds for
resent flits as well, with ``m`` the number of messages in the resent flit, so the receiver never extracts
more than one message per cycle.

Receiver
~~~~~~~~

The receiver keeps its expected sequence ``E``. It looks at a flit only when the flit passes both CRCs and
the error rules, carries the up flag, and the receiver's own up flag is set. Flits that fail any of these
conditions cause no nak. For such a flit with sequence ``s``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Action
   * - payload flit with ``s = E``
     - Accepted, its messages and credit return are delivered, and ``E`` becomes ``E + 1``.
   * - payload flit with ``E - s`` from 1 to 32
     - Duplicate. Its messages and credit return are dropped, and its ack fields are used.
   * - any flit with ``s - E`` from 1 to 32
     - A payload flit was lost. Its messages and credit return are dropped, its ack fields are used, and the
       receiver starts to nak if it is not naking already.
   * - any other
     - Only the ack fields are used.

While naking, the receiver sends ack kind 2 in every header, and it stops when the flit ``E`` is accepted. On
starting to nak it requests one nak word on its lanes at once. The nak word carries ``E`` as it stands when
the word is sent, and a request not yet sent is withdrawn when the flit ``E`` is accepted. If the receiver is
still naking ``NAK_TIMER`` cycles after its last nak word request, it requests another. Every nak word sent
is counted in ``CNT_NAK``. A nak word waits while a control flit is between its stamp and its launch (see
Link messages), and a marker comes first when both fall in one slot.

Retrain, link-up and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

A warm retrain keeps the replay buffer, ``N``, ``O``, ``E`` and the credits. A payload flit that was numbered
before the link dropped is kept and resent, even if it never left the lanes in full. At the link-up each die
sends its ``E`` in the link-up message, and the peer takes it as an ack and restarts from it (above), so every
message sent before, during and after a warm retrain arrives once and in order, at the new width. A die stops
naking at every link-up.

A cold link-up drops the replay buffer and sets ``N``, ``O`` and ``E`` to zero on both dies. The messages in
payload flits that the die sent and the peer had not acknowledged, and those that had left the transmit queue
but were not yet in a sent flit, are dropped with the queues and counted as set out for each port.

A reset of die A is a cold link-up for die B. It loses these transfers and no others:

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Direction
     - Transfers lost
     - Counted
   * - accepted on A, for B
     - every transfer accepted by A's ports and not delivered on B's ports by the cold link-up, including the
       ones B held in its receive buffer. Those already in B's output FIFOs are still delivered.
     - not counted
   * - accepted on B, for A
     - the transfers still in B's transmit queues, or in B's payload flits that A had not acknowledged to B,
       at the cold link-up (stream beats and coherence messages)
     - on B: stream in ``CNT_DROPPED``, coherence in ``CNT_COH_LOST``
   * - accepted on B, for A
     - the transfers A had acknowledged but not delivered on its ports when its reset began
     - not counted

An acknowledgement counts here when it reached B before the cold link-up, in a nak word, in a good flit that A
sent before its reset, or as the expected sequence of a link-up message of A on which B linked up warm.
B takes the acks of every good flit that A sent whole before its reset, whatever the sideband delay, because
its receive lanes keep taking flits for a while after it leaves up (see Lanes).
The counters follow this rule, so a transfer that A delivered but had not yet acknowledged to B is counted
although it was not lost. Both counts can be predicted from the wire and the ports alone. AXI transactions cut by a cold link-up are completed as set out
under AXI4 ports and are not counted.

Replay start
~~~~~~~~~~~~

When a receiver starts to nak, the first word of the first resent flit is on the sender's ``lane_tx_o`` no
later than the flit round trip plus 8 cycles after the nak decision, at every width and wire delay. A
testbench observes both ends on the sender's ``lane_tx_o``. With ``F`` the first flit after the lost one that
the receiver takes (good, with the up flag), ``L`` the cycle of the first word of ``F`` on the sender's
``lane_tx_o``, ``D`` and ``R`` the ``RTT.one_way`` and ``RTT.rtt`` fields and ``W`` the flit time (4, 8 or 16
cycles), the nak decision is cycle ``L + D + W + 2``, and the first resent word must appear by cycle
``L + D + W + 2 + R + 8``. This holds also when the nak word waits behind a control flit, which happens while
up when the decision falls while a sync or sync acknowledge of the receiving die is between its stamp and its
launch. It assumes the nak word arrives readable. A nak word that the sender ignores (see Lanes) is repeated
by the nak timer and the header naks, so the bound then grows by up to ``NAK_TIMER`` cycles.

Stream port
-----------

Each beat accepted on ``s_axis`` becomes one stream message and appears on the far die's ``m_axis`` with the
same TDATA, TKEEP, TLAST, TID and TDEST, in order. ``s_axis_tready_o`` comes from a flop and is high in a
cycle only when, in the cycle before, the link was up, ``CTRL.stream_en`` was 1, no cold link-up took place
and the transmit queue had room after that cycle's transfers. The one exception is the tail of a packet cut by
a cold link-up, described below. ``m_axis`` supports full backpressure, and a beat stays unchanged until it is
taken. When the link drops for a warm retrain, queued beats wait and none is dropped from the queue.

At a cold link-up the transmit queue is dropped, together with a beat accepted in the cold link-up cycle and
every beat that had left the queue and was not acknowledged by the peer (see Replay). If
an input packet was open (a beat without TLAST was accepted since the last TLAST), the remaining input beats of
that packet are accepted and dropped up to and including its TLAST, with ``s_axis_tready_o`` high even while
the link is down or the stream is disabled. Every dropped beat is counted in ``CNT_DROPPED``. On the output,
beats already received are still delivered. If an output packet is then open, one beat with TLAST 1, TKEEP and
TDATA zero and the same TID and TDEST ends it and is counted in ``CNT_ABORTED`` when it is taken. No new beat
is delivered before it. A packet cut by a cold link-up therefore never joins a later one.

A beat with TKEEP all zero is carried like any other beat. With TLAST set it looks like an abort beat on
``m_axis``, and only ``CNT_ABORTED`` tells the two apart.

Coherence port
--------------

Each class (request, snoop, response) is a separate port in each direction. A message carries a 120-bit
payload, and 64 bytes of data when ``has_data`` is set. The adapter does not interpret it. A message without
data takes one slot and one with data takes five. Order is kept per class. ``coh_*_tx_ready_o`` follows the
rule of ``s_axis_tready_o`` with ``CTRL.coh_en`` as the enable. ``coh_*_rx_has_data_o`` repeats the sender's
flag, and ``coh_*_rx_data_o`` is zero when it is clear. A class that is not drained stops only itself, so a
stalled response port never blocks the request or snoop ports, and the reverse.

At a cold link-up the messages in the three transmit queues are dropped, together with a message accepted in
the cold link-up cycle and every message that had left the queues and was not acknowledged by the peer (see
Replay), and each is counted in ``CNT_COH_LOST``. Messages already received are still delivered.

AXI4 ports
----------

Each die has an AXI4 subordinate port (``s_axi_*``), which takes requests from a local manager and forwards
them to the far die, and an AXI4 manager port (``m_axi_*``), which issues the far die's requests to local
memory. Data is 512 bits and IDs are 8 bits. AW and AR travel in classes 0 and 2, W in class 1, R in class 3
and B in class 4, laid out as in the AXI message table. Every field is carried unchanged: ID, address, length,
size, burst type, lock, cache, prot, QoS, region, WDATA, WSTRB, WLAST, RDATA, RRESP, RLAST and BRESP. The
bridge accepts every burst type (FIXED, INCR and WRAP) and every size, narrow transfers included, and checks
none of the AXI address rules. It never splits, merges or reorders beats. EXOKAY and DECERR from the far
memory reach the local manager unchanged.

Valid and ready follow the AXI4 handshake rules on both ports. Every ready output of the bridge comes from a
flop. Every valid output of the bridge stays high, with its payload unchanged, until its transfer.

Normal operation
~~~~~~~~~~~~~~~~

Subordinate port:

* An AW or AR is accepted only while a tracker of its direction is free. There are 32 read trackers and 32
  write trackers. A read holds its tracker from its AR transfer until its last R beat first appears on
  ``s_axi_rvalid_o``. A write holds its tracker from its AW transfer until its B first appears on
  ``s_axi_bvalid_o``. A tracker freed in a cycle can take a new AR or AW in that cycle. At the limit the ready
  stays low, and a request is never refused or answered early.
* A W beat is accepted only when it is owed, that is when some accepted AW has not yet had all its beats
  accepted. A W beat that arrives ahead of its AW waits with ``s_axi_wready_o`` low. W beats belong to writes
  in AW acceptance order. The manager must give WLAST on beat ``len + 1`` and on no other beat. The bridge
  counts W beats by ``len`` on both dies and never by WLAST. A WLAST on another beat is carried unchanged to
  the far memory, and the design's assertions stop a simulation at it.
* ``s_axi_awready_o`` and ``s_axi_arready_o`` are high in a cycle only when, in the cycle before, the link was
  up (``STATUS.up``), ``CTRL.axi_en`` was 1, no cold link-up took place, no SLVERR completion of that
  direction was still to be given, a tracker stayed free after that cycle's transfers, and the class queue
  had room. ``s_axi_wready_o`` follows the same rule with an owed beat in place of a free tracker, and without
  ``CTRL.axi_en``, so that a write accepted before the enable was cleared still gets its data.
* Each accepted AW, W beat and AR becomes one message. Within each class, messages reach the far die in
  acceptance order. Between the three classes the order is free.
* R and B messages from the far die are presented on ``s_axi_r*`` and ``s_axi_b*`` in the order they arrive.
  R beats of different IDs may arrive interleaved, exactly as the far memory returned them. Within one ID, R
  beats and B responses come back in request order, because the far memory keeps AXI order per ID and every
  class keeps its order. A response whose ID has no tracked request is a protocol error of the far die and
  is caught by an assertion.

Manager port:

* AW and AR messages are presented on ``m_axi_aw*`` and ``m_axi_ar*`` in arrival order, as they arrive.
* W beats are presented in arrival order, but a W beat is presented no earlier than the cycle after the AW
  of its burst first appears on ``m_axi_awvalid_o``. A memory that takes W ahead of AW therefore never sees
  write data without its address. At most eight bursts may have their AW presented and their W beats not yet
  all presented. A ninth AW waits.
* ``m_axi_rready_o`` and ``m_axi_bready_o`` are high in a cycle only when, in the cycle before, the R (or B)
  transmit queue had room after that cycle's transfers, or the port was draining (see below). Each R beat and
  each B becomes one message, in the order taken.
* ``CTRL.axi_en`` has no effect on the manager port, which always serves the far die.

Responses
~~~~~~~~~

Responses must be sinkable at the link, or a stalled request class could hold the receive buffer and block
them. We keep this without extra reservation inside the bridge:

* The manager port takes R and B from local memory only when its transmit queue for that class can hold
  them. A full queue holds ``m_axi_rready_o`` or ``m_axi_bready_o`` low, and nothing is dropped.
* The subordinate port takes R and B from the receive buffer whenever its output queue has room. It never
  waits for an AW, W or AR transfer to do so, and its responses depend only on ``s_axi_rready_i`` and
  ``s_axi_bready_i``.
* Classes 3 and 4 are response classes. They have their own reserved receive entries and are exempt from
  the bubble rule, so W and stream data held in the receive buffer can never take their last entry.

A local manager that never takes its R or B stalls only classes 3 and 4 in its direction, after their
reserved entries and caps are used. Like the coherence response port, the other classes keep moving.

Warm retrain
~~~~~~~~~~~~

While the link is down for a warm retrain the subordinate port holds ``s_axi_awready_o``,
``s_axi_wready_o`` and ``s_axi_arready_o`` low and keeps every tracker. R and B already received are still
presented. Requests and responses waiting in transmit queues on either port wait, and none is dropped. The
manager port keeps presenting what it holds and takes R and B while its queues have room. After the retrain
every transaction completes normally.

The bridge relies on every class delivering every message once and in order, which replay gives across CRC
errors and warm retrains (see Replay). The design's assertions stop a simulation at the first broken tracker
invariant.

Cold link-up
~~~~~~~~~~~~

At a cold link-up, in the cycle given under Cold and warm link-up, the subordinate port does the following:

* AW, W and AR messages waiting in its transmit queues are dropped. So is a W beat accepted in that cycle.
* R and B messages received but not yet presented are dropped, and so is every R or B message that reaches
  the port later for a transaction tracked at the cold link-up. A beat that is already on ``s_axi_rvalid_o``
  or ``s_axi_bvalid_o`` stays and completes unchanged, and counts for its transaction.
* Every tracked read is completed with its remaining R beats, each with RRESP SLVERR (2), RDATA zero, the
  read's RID, and RLAST on the last. Reads are completed one after another in AR acceptance order, and each
  read's beats are consecutive.
* Every tracked write is completed with one B with BRESP SLVERR and its BID, in AW acceptance order. Its
  owed W beats are still accepted (with ``s_axi_wready_o`` high even while the link is down) and dropped, and
  its B is given only once all its W beats have been accepted.
* No new AW (or AR) is accepted until the B (or the last R beat) of every write (or read) tracked at the cold
  link-up has first appeared on the port, which is when its tracker is freed. The new request may be
  accepted in the cycle in which that response is taken.

Read and write completions are independent of each other. SLVERR completions start in the cycle after the
cold link-up, give at most one R beat and one B per cycle, and wait for ``s_axi_rready_i`` and
``s_axi_bready_i`` like any response.

At a cold link-up the manager port does the following:

* AW, W and AR messages received but not yet presented are dropped. An AW, W beat or AR already presented
  stays presented, unchanged, until it is taken.
* Every burst whose AW has been presented gets the rest of its W beats, each with WSTRB zero and WDATA zero
  and WLAST on its last beat, after any beat that was already presented.
* R and B messages waiting in its transmit queues are dropped.
* The port drains: every response still due from memory, for each AR or AW taken by memory before or after
  the cold link-up that was presented before it, is taken with ``m_axi_rready_o`` or ``m_axi_bready_o`` high
  and dropped. Until the drain is over (no response still due, no burst still owed W beats, no request from
  before still presented) no new request from the far die is presented. R and B taken while draining are
  never sent.

Link down for good
~~~~~~~~~~~~~~~~~~

The link is down for good from a cycle in which ``STATUS.up`` is 0 and either ``STATUS.state`` is disabled
(0), or ``STATUS.state`` is back-off (9) with ``STATUS.cold`` at 1, until the next cold link-up. In both cases
the next link-up is certain to be cold, so nothing outstanding can complete. It is shown in
``STATUS.axi_down``.

On entry the subordinate port completes every tracked transaction with SLVERR as at a cold link-up, and drops
R and B received from then on. ``STATUS.axi_down`` is set in the same cycle as the state that causes it. An R
beat or a B that is on the port in the entry cycle was loaded while the link was still up. Like any beat
already presented it stays and completes unchanged, so one read (when that beat is its last) and one write can
complete normally from the entry cycle on.

While the link is down for good the port accepts new AW and AR at once (with ``CTRL.axi_en`` at 1 and a free
tracker), without waiting for the completions under way, and answers each with SLVERR behind them in
acceptance order: a read gets ``len + 1`` SLVERR beats, and a write gets its W beats accepted and dropped and
then one SLVERR B. The rule that new requests wait for the SLVERR completions applies only once the link is
no longer down for good. The manager port is not changed by this state, since the cold link-up that ends it
drains the port.

Limits, order and counts
~~~~~~~~~~~~~~~~~~~~~~~~

* Within one ID, responses come back in request order in every case, SLVERR completions included, because
  SLVERR completions follow acceptance order and new requests wait until they are done.
* Between IDs, normal responses come back in the order the far memory gave them, and the order is free.
* A read and a write travel in different classes, so a read and a write to overlapping addresses that are
  outstanding together reach the far memory in either order, and the read returns whatever the far memory
  gives. The bridge compares no addresses. A manager that needs the written data waits for the B before it
  issues the read. Writes reach the far manager port in AW acceptance order and reads in AR acceptance order,
  whatever their IDs and addresses.
* ``CNT_AXI_SLVERR`` counts subordinate transactions completed with SLVERR by the bridge (one per read and one
  per write), in the cycle their last R beat or their B first appears on the port. A response with SLVERR
  that came from the far memory is not counted.
* ``CNT_AXI_WFILL`` counts W beats the manager port presents with WSTRB zero after a cold link-up.
* ``CNT_AXI_RESP_DROP`` counts R beats and B responses dropped by the manager port: those in its transmit
  queues at a cold link-up and those taken from memory while draining.
* ``ERR_STATUS.axi_abort`` is set whenever one of these three counters counts.

Reset
~~~~~

In reset and in the three cycles given under Reset, every AXI valid and ready output is low and every other
AXI output is zero. After reset the link is not up, so the subordinate port accepts nothing until the first
link-up, and a request presented in the first cycle after reset waits. The first link-up after reset is cold,
which has no effect on the bridge since nothing is tracked. A reset of the far die is seen here as a lost link
and a cold link-up, with the outcome above on both ports.

Deterministic latency and time
------------------------------

Time counter
~~~~~~~~~~~~

``time_o`` counts ``clk_i`` cycles. It is zero in reset and until the third rising edge of ``clk_i`` after
``rst_ni`` rises (when ``pready_o`` rises), and one higher at every edge from then on, except when a slave
steps it after a sync. A step adds the die's computed offset once, so from that cycle on the counter reads its
old count plus the offset. Every compare of a due time uses bits 31:0 of ``time_o``.

One die is time master (``CTRL.time_master``). Exactly one of the two dies must be set as master for time sync
to run. A die that is not master is the slave. The master sends a sync after every rise of ``STATUS.up`` and
when ``CTRL.sync`` is written with 1 while it is up. ``CTRL.sync`` has no effect on a slave or while the link
is not up.

Sync
~~~~

Sync and its acknowledge are control flits, stamped and launched by the same rules as a ping or echo flit.

.. list-table:: Sync link messages
   :header-rows: 1

   * - Operation
     - Fields
   * - 3 sync
     - 23:16 tag, 95:32 launch stamp ``t1``
   * - 4 sync acknowledge
     - 23:16 tag of the sync answered, 95:32 launch stamp of the acknowledge

The master numbers its syncs with an 8-bit tag. It waits for the acknowledge of its latest tag and sends a new
sync with the next tag when none has arrived 1,024 cycles after the sync was launched. An acknowledge with
another tag is ignored. A corrupted sync or acknowledge flit is dropped like any bad flit (see Error
behaviour) and changes no counter, so the master's retry repeats the exchange.

A slave takes a sync that arrives in the link-up or up state. With ``t2`` the arrival stamp of the sync and
``D`` its own ``RTT.one_way``, it steps its counter by ``t1 + D - t2`` (64 bits, two's complement) and
answers with a sync acknowledge carrying the same tag. It answers every sync it takes, so a lost acknowledge
is repaired by the master's retry, whose step is zero. A master ignores a received sync, and a slave ignores a
received acknowledge. With both dies set as master, or neither, no exchange completes and ``STATUS.synced``
stays clear on both dies, so deterministic acceptance never opens.

The master launches syncs at least 64 cycles apart, counted from launch to launch. Every ``CTRL.sync`` written
on the master while the link is up is followed by a sync launched after the write, unless the link drops
first. A write that arrives while an earlier requested sync still waits for that spacing is merged with it.
Whether a write that meets a sync already on its way to the lanes gives one further sync is not specified.

A link drop during an exchange ends it. A sync or acknowledge not yet launched is dropped with the other
control messages, a sync that reaches the slave outside the link-up and up states is ignored, and the master
sends a new sync with the next tag after the next rise of ``STATUS.up``. A step that the slave computed from a
sync taken before the drop is still applied to its counter, without an acknowledge.

``CTRL.time_master`` should be set while the link is down. A write that changes it while the link is up
clears ``STATUS.synced`` of that die from the cycle after the write, and its part in an exchange under way
ends: a sync or acknowledge not yet handed to the lanes is dropped, one already handed over is still sent,
and a step under way is still applied. A die that becomes master sends its first sync at the next
``CTRL.sync`` or the next rise of ``STATUS.up``. The peer's role and flag do not change.

``STATUS.synced`` is set on the master when the acknowledge of its latest sync arrives, and on the slave when
the launch of its acknowledge starts. It is cleared on both dies when ``STATUS.up`` falls, and on the master
when a sync requested by ``CTRL.sync`` is sent. With equal delays in both directions the two counters then
read the same value in the same cycle. An asymmetry of the delays leaves an error of half of it.

Deterministic mode
~~~~~~~~~~~~~~~~~~

Deterministic mode (``CTRL.det_mode``), the latency ``DET_N`` and the stream share ``STREAM_SHARE`` are
registers of the sending die and apply to its own ``s_axis`` beats. A beat accepted while ``det_mode`` is 1
carries the deterministic flag and the due time, bits 31:0 of ``time_o`` in its acceptance cycle plus
``DET_N``. A beat accepted while ``det_mode`` is 0 carries flag and due time zero. A register write reaches
the stream port one cycle after it reaches the register (see Acceptance).

The receiving die presents a flagged beat on ``m_axis`` first in the cycle in which bits 31:0 of its own
``time_o`` equal the due time. With both counters synchronized, ``m_axis_tvalid_o`` therefore rises for the
beat exactly ``DET_N`` cycles after the cycle in which the beat was accepted on the far die. Unflagged beats
are delivered as in reliable mode. Order is kept across flagged and unflagged beats. The sink must hold
``m_axis_tready_i`` high while flagged beats arrive. A flagged beat that the receiver cannot present by its
due cycle, for instance because it was resent after a replay or waited behind a beat held by the sink, is
presented as soon as it can be and counted in ``CNT_LATE``. A flagged beat is late when its due time, read as
a signed 32-bit difference from bits 31:0 of ``time_o``, has passed in the cycle in which it could first be
presented.

Acceptance
~~~~~~~~~~

In deterministic mode ``s_axis_tready_o`` follows the reliable-mode rule of the stream port and, besides, is
high only while deterministic acceptance is open (``STATUS.det_open``). Acceptance is open when the die is in
deterministic mode, ``STATUS.synced`` is set and none of these closures holds:

* After an accepted write lowers ``DET_N``, acceptance stays closed for the old value minus the new value
  cycles from the second cycle after the access cycle, so that beats keep their order and their latency. A
  write that raises it closes nothing.
* Before the die sends a control flit while up (sync, sync acknowledge, leave or ready), acceptance closes
  until every beat accepted so far has launched, and reopens after the control flit has launched.
* A register retrain of either die closes acceptance until the link drops (see Register retrain).
* While ``DET_N`` is below ``TRAINED_MIN`` acceptance stays closed, until a write of ``DET_N`` is accepted.

The delayed retrain fires as set out under Register retrain, and it is never carried to a later link-up.
In deterministic mode every ``CTRL.retrain`` is delayed this way, also one written
while the link is not up. When the request fires, it acts as a ``CTRL.retrain`` written in the state the link
is then in. If a retrain of the peer, an error threshold or the end of the peer's words took the link down
during the wait, the request restarts the training under way without counting a failure, or ends a back-off.
With ``CTRL.link_en`` cleared it has no effect. Further writes of ``CTRL.retrain`` during the wait are merged
with the waiting request. Acceptance stays closed from the request until the link is next up.

No other register write closes acceptance. A write of ``CTRL``, ``DET_N`` or ``STREAM_SHARE`` in access cycle
A applies to the stream port from cycle A + 2. A beat accepted in A + 1 still carries the flag and due time of
the old setting and was accepted under the old share, and a beat accepted in A + 2 carries the new ones.

While acceptance is open, the die accepts at most ``STREAM_SHARE`` beats per flit time (4, 8 or 16 cycles at
x16, x8 and x4). Each flit it sends while in deterministic mode keeps five slots per share beat for the
stream. The other classes share the rest of the flit by the weighted arbiter, so at least five slots of every
flit remain for them. Credit link messages never take a slot kept for the stream.

The tail of a packet cut by a cold link-up is accepted and dropped as described under Stream port, whether
acceptance is open or not. Its beats are never sent, so they do not count towards ``STREAM_SHARE``.

Register retrain
~~~~~~~~~~~~~~~~

A retrain requested by ``CTRL.retrain`` waits until no flagged beat of either die can still be on the link,
so that every beat reaches the far ``m_axis`` exactly at its due time. We use two link messages for it, leave
and ready, which follow the beats their sender has accepted on the same lanes.

* The requesting die closes acceptance at the request. In up it sends a leave message, which goes out once
  every beat it accepted has launched.
* A die that receives a leave message in link-up or up closes acceptance until it leaves both states. Once
  every beat it accepted is due, it sends a ready message.
* The retrain of the requesting die starts when every beat it accepted is due and, if it sent a leave
  message, the ready message has arrived, or up has fallen, or 1,024 cycles have passed since the request.

Every beat a die accepted is due ``DET_N`` cycles after the request or the leave message, plus what is left of
a closure after a lowered ``DET_N``, and at once on a die outside deterministic mode. A register retrain in up
therefore always waits for the peer's answer, about one round trip plus the peer's ``DET_N``. Outside up it
waits only for its own beats. A retrain started by errors or by the peer is not delayed. When the leave or the
ready message is lost to a bit error, the retrain starts after the 1,024 cycles, and the peer's beats still in
flight may then arrive late and are counted in ``CNT_LATE``.

Trained minimum
~~~~~~~~~~~~~~~

``TRAINED_MIN`` is a worst-case bound on ``DET_N``: at or above it every flagged beat from this die reaches the
far ``m_axis`` by its due time, for any traffic in either direction, any marker position, one nak word on this
die's lanes, a share of two and either time role. It is not the least value that works on a given link, which
can be one to three cycles lower. It is computed from the width and ``RTT.one_way`` at every link-up and is zero until the first link-up:

   ``TRAINED_MIN`` = D + r + 4B + 13

with D the ``RTT.one_way`` field, r bit 0 of ``RTT.rtt`` and B the beat time (1, 2 and 4 cycles at x16, x8 and
x4). That is D + r + 17 at x16, D + r + 21 at x8 and D + r + 29 at x4. The value saturates at 255. Its terms
are set out in the microarchitecture document. Note that ``TRAINED_MIN`` can exceed 64, in which case no
``DET_N`` is accepted at that width and delay.

A write of ``DET_N`` is accepted when the value lies in 24 to 64 and is not below ``TRAINED_MIN``. Otherwise
the old value is kept and ``ERR_STATUS.det_refused`` is set. ``TRAINED_MIN`` keeps the value of the last
link-up while the link is down, so a write during a retrain is judged against it. A write of ``STREAM_SHARE``
is accepted for 1 and 2. A write of 0 or 3 keeps the old value and sets ``ERR_STATUS.det_refused``. Both
checks look at the register field (bits 6:0 of ``DET_N``, bits 1:0 of ``STREAM_SHARE``) as the write leaves it
after the byte strobes are applied, so bits above the field play no part. When a link-up gives a
``TRAINED_MIN`` above ``DET_N``, ``ERR_STATUS.det_min`` is set, whatever the mode.

Reset
-----

While ``rst_ni`` is low, and in the cycle it is released and the two following cycles of synchronization,
every valid and ready output is low, every lane drives zero, the sideband is idle and ``irq_o`` is low. No
port accepts a transfer while the logic behind it is in reset. The internal reset is released at the second
rising edge of ``clk_i`` after ``rst_ni`` rises, and ``pready_o`` rises at the third. An APB transfer that
reaches its access phase earlier is held with wait states and then completes normally, so the first transfer
completes at the fourth rising edge at the earliest. Like any read it returns the register values of the cycle
before it completes. The stream and coherence inputs accept nothing until the link is up. With link enable at
its reset value of 1 the die starts training at once, as a cold link-up.

The peer sees a reset of this die as a lost link followed by a cold link-up. The transfers in flight that
the reset loses, and the counts the peer keeps of them, are listed under Replay.

Registers
---------

The registers sit on the APB4 port and are clocked by ``clk_i``. Every register is one aligned 32-bit word.
Outside the first cycles after reset (see Reset) every transfer completes without wait states. A read returns
the value the register held in the cycle before the access cycle that completes the transfer, and a write
takes effect at the clock edge that completes it.

A transfer is answered with ``pslverr_o`` and has no effect when the address is not listed below or is not a
multiple of four, or when it writes ``MBOX_TX_HI`` while ``MBOX_STATUS.tx_busy`` is set. Writes to read-only
registers and fields are ignored without an error, and reserved fields read as zero. ``pstrb_i`` selects the
bytes written, and a write-one bit acts only when its byte strobe is set. ``pprot_i`` is ignored.

Access types:

* RW: read and write.
* RO: read only.
* W1C: write one to clear. An event in the same cycle as the clear wins, so no event is lost.
* W1S: write one to trigger. The bit reads as zero.
* RC: error counter. It saturates at all ones, and any write to it clears it whatever the strobes. An event in
  the cycle of the clear is counted after the clear.


Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 12 7 14 7 8 44

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x000
     - CTRL
     - 0
     - link_en
     - RW
     - 1
     - Link enable. Clearing it disables the link, and the next link-up after it is set again is cold.
   * -
     -
     - 1
     - retrain
     - W1S
     - 0
     - Writing 1 requests one retrain.
   * -
     -
     - 3:2
     - max_width
     - RW
     - 2
     - Widest width training may choose: 0 is x4, 1 is x8, 2 is x16. A write of 3 is stored as 2. Sampled at
       every entry to the request state (see Retrain and failure).
   * -
     -
     - 4
     - det_mode
     - RW
     - 0
     - Deterministic latency mode for this die's stream beats.
   * -
     -
     - 5
     - time_master
     - RW
     - 0
     - This die is time master.
   * -
     -
     - 6
     - sync
     - W1S
     - 0
     - Writing 1 on the time master while up sends a sync.
   * -
     -
     - 8
     - axi_en
     - RW
     - 1
     - AXI4 bridge enable. While 0, ``s_axi_awready_o`` and ``s_axi_arready_o`` stay low. Owed W beats are
       still accepted and the manager port is not affected.
   * -
     -
     - 9
     - stream_en
     - RW
     - 1
     - AXI4-Stream enable. While 0, ``s_axis_tready_o`` stays low except for the tail of a cut packet.
   * -
     -
     - 10
     - coh_en
     - RW
     - 1
     - Coherence port enable. While 0, the three ``coh_*_tx_ready_o`` stay low.
   * - 0x004
     - STATUS
     - 3:0
     - state
     - RO
     - 1
     - Link state, codes as in the link state table. Reset (1) lasts one cycle.
   * -
     -
     - 5:4
     - width
     - RO
     - 0
     - Width chosen by the last training, coded as in ``CTRL.max_width``.
   * -
     -
     - 6
     - up
     - RO
     - 0
     - The link is up and payload flits may be sent.
   * -
     -
     - 7
     - cold
     - RO
     - 1
     - The die's own cold flag.
   * -
     -
     - 8
     - reversed
     - RO
     - 0
     - The peer's lanes arrive in reverse order.
   * -
     -
     - 9
     - credit_pending
     - RO
     - 0
     - A written credit configuration (``HEAD_CREDITc``, ``DATA_CREDITc`` or ``POOL``) differs from the
       advertised one.
   * -
     -
     - 10
     - locked
     - RO
     - 0
     - The receive lanes are aligned and deskewed.
   * -
     -
     - 11
     - axi_down
     - RO
     - 0
     - The link is down for good as defined for the AXI4 ports, and the subordinate port answers SLVERR.
   * -
     -
     - 12
     - synced
     - RO
     - 0
     - The time counter has been synchronized since the last link-up.
   * -
     -
     - 13
     - det_open
     - RO
     - 0
     - Deterministic stream acceptance is open.
   * -
     -
     - 24:16
     - rxbuf_used
     - RO
     - 0
     - Head store entries in use, 0 to 256.
   * - 0x008
     - LANE_TX
     - 17:0
     -
     - RO
     - 0
     - One bit per physical lane used to send.
   * - 0x00C
     - LANE_RX
     - 17:0
     -
     - RO
     - 0
     - One bit per physical lane of this die's ``lane_rx_i`` used to receive.
   * - 0x010
     - RTT
     - 15:0
     - rtt
     - RO
     - 0
     - Flit round trip at the current width, in cycles.
   * -
     -
     - 31:16
     - one_way
     - RO
     - 0
     - One-way lane delay D, in cycles.
   * - 0xFFC
     - ID
     - 31:0
     -
     - RO
     - 0x41470100
     - Block identification.

Deterministic latency
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 15 7 12 7 8 43

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x020
     - DET_N
     - 6:0
     -
     - RW
     - 64
     - Deterministic latency N in cycles. A refused write keeps the old value.
   * - 0x024
     - STREAM_SHARE
     - 1:0
     -
     - RW
     - 2
     - Stream beats per flit in deterministic mode, 1 or 2. A refused write keeps the old value.
   * - 0x028
     - TRAINED_MIN
     - 31:0
     -
     - RO
     - 0
     - Trained minimum N, zero until the first link-up.

Training and lane parameters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These registers feed the lane, training and replay logic directly. A write is used from the cycle after its
access cycle, ``AM_INTERVAL`` from the cycle after that. They may be written while the link trains or is up,
with these outcomes:

* Every timer and count is compared with its register as "at least" in every cycle. A value lowered below a
  timer or count already under way therefore acts at once: a lowered ``TRAIN_TIMEOUT`` fails the step, a
  lowered ``BACKOFF`` ends the wait, a lowered ``PATTERN_WORDS`` ends the test window, a lowered CRC window
  ends the error window, a lowered ``CRC_THRESH`` or ``MARKER_THRESH`` retrains when the counts of the
  current window reach it, and a lowered ``REPLAY_TIMEOUT`` or ``NAK_TIMER`` expires a running timer.
* A raised value lengthens the step, window or timer under way.
* ``COLD_AFTER`` and the replay limit are compared at the next failed training and at the next restart of
  transmission.
* ``AM_INTERVAL`` sets the marker spacing from the next flit, and the receiver checks the peer's markers
  against its own value. Both dies should therefore hold the same value.

To keep a training or a window whole, software should change them while the link is disabled. A zero in
``AM_INTERVAL``, ``PATTERN_WORDS`` bits 15:0, the CRC window or ``TRAIN_TIMEOUT`` is not supported.

.. list-table::
   :header-rows: 1
   :widths: 8 15 7 12 7 8 43

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x030
     - AM_INTERVAL
     - 15:0
     -
     - RW
     - 4096
     - Least number of word cycles from a flit-mode marker to the next, counting the earlier marker's own
       cycle and not counting nak words.
   * - 0x034
     - PATTERN_WORDS
     - 15:0
     - words
     - RW
     - 512
     - Pattern test window, in cycles.
   * -
     -
     - 23:16
     - err_max
     - RW
     - 2
     - Wrong words a lane may show and still pass the pattern test.
   * - 0x038
     - CRC_THRESH
     - 15:0
     - window
     - RW
     - 4096
     - Error window, in cycles, for the CRC and marker retrain triggers.
   * -
     -
     - 23:16
     - thresh
     - RW
     - 8
     - CRC errors within one window that start a retrain. 0 disables the trigger.
   * - 0x03C
     - MARKER_THRESH
     - 7:0
     -
     - RW
     - 4
     - Marker errors on one lane within one window that start a retrain. 0 disables the trigger.
   * - 0x040
     - TRAIN_TIMEOUT
     - 19:0
     -
     - RW
     - 20000
     - Cycles allowed for each training step.
   * - 0x044
     - BACKOFF
     - 19:0
     -
     - RW
     - 2000
     - Cycles between a failed training and the next attempt.
   * - 0x048
     - COLD_AFTER
     - 3:0
     -
     - RW
     - 3
     - Failed trainings in a row after which the die sets its cold flag. 0 disables this rule.
   * - 0x04C
     - REPLAY_TIMEOUT
     - 15:0
     - timeout
     - RW
     - 1024
     - Cycles without ack progress, while flits are unacked and the link is up, before the sender replays
       from the oldest unacked flit. 0 is not supported.
   * -
     -
     - 23:16
     - limit
     - RW
     - 8
     - Replays allowed while the oldest unacked flit stays the same. One more starts a retrain. 0 disables
       the trigger.
   * - 0x0F0
     - NAK_TIMER
     - 15:0
     -
     - RW
     - 256
     - Cycles after a nak word request before the receiver requests another while it still naks. 0 is not
       supported.

Arbitration and credits
~~~~~~~~~~~~~~~~~~~~~~~

The weights take effect at once. The credit registers describe this die's two receive stores as advertised to
the peer. A write changes only the pending copy (``HEAD_CREDITc``, ``DATA_CREDITc`` and ``POOL``). The
advertised copy (``HEAD_ACTIVEc``, ``DATA_ACTIVEc`` and ``POOL_ACTIVE``) is sent in the link-up step and used
for this die's urgency trigger. It follows the pending copy in every cycle in which ``STATUS.up`` is 0,
``STATUS.state`` is not 7 (link-up), and either ``STATUS.cold`` is 1 or the state is 0 (disabled). A write
therefore never changes live credit state, and a value written while the link is up or during a warm retrain
stays pending until the next cold link-up, as ``STATUS.credit_pending`` shows. For each store, software must
keep the sum of the nine reservations and the pool at or below 256. A larger sum is not supported. The peer
can then send more messages than the store holds, and a message that finds its store full is dropped and
sets ``ERR_STATUS.rxbuf_overflow``. Its credits are never returned, its port loses it, and a simulation stops
at the design's assertion on the overflow. Classes 0, 2 and 4 carry no data, so their data fields read as zero
and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 10 14 7 12 7 8 42

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x050
     - WEIGHT0
     - 4c+3:4c
     - weight of class c
     - RW
     - 1
     - Arbiter weight of class ``c`` (0 to 7). The register resets to 0x11111111.
   * - 0x054
     - WEIGHT1
     - 3:0
     - weight of class 8
     - RW
     - 1
     - Arbiter weight of class 8.
   * - 0x300 + 16c
     - HEAD_CREDITc (c = 0 to 8)
     - 8:0
     - reserved
     - RW
     - 4
     - Head entries reserved for class ``c``, pending.
   * -
     -
     - 24:16
     - cap
     - RW
     - 140
     - Most shared head entries class ``c`` may hold, pending.
   * - 0x304 + 16c
     - DATA_CREDITc (c = 0 to 8)
     - 8:0
     - reserved
     - RW
     - 4
     - Data entries reserved for class ``c``, pending. Read-only zero for classes 0, 2 and 4.
   * -
     -
     - 24:16
     - cap
     - RW
     - 108
     - Most shared data entries class ``c`` may hold, pending. Read-only zero for classes 0, 2 and 4.
   * - 0x308 + 16c
     - HEAD_ACTIVEc (c = 0 to 8)
     - 8:0, 24:16
     - reserved, cap
     - RO
     - 4, 140
     - ``HEAD_CREDITc`` as advertised.
   * - 0x30C + 16c
     - DATA_ACTIVEc (c = 0 to 8)
     - 8:0, 24:16
     - reserved, cap
     - RO
     - 4, 108
     - ``DATA_CREDITc`` as advertised (zero for classes 0, 2 and 4).
   * - 0x390
     - POOL
     - 8:0
     - head_pool
     - RW
     - 220
     - Shared head entries, pending (256 minus nine reservations of 4).
   * -
     -
     - 24:16
     - data_pool
     - RW
     - 232
     - Shared data entries, pending (256 minus six reservations of 4).
   * - 0x394
     - POOL_ACTIVE
     - 8:0, 24:16
     - head_pool, data_pool
     - RO
     - 220, 232
     - ``POOL`` as advertised.
   * - 0x398
     - DATA_USED
     - 8:0
     - data_used
     - RO
     - 0
     - Data store entries in use, 0 to 256.

Credit mirror
~~~~~~~~~~~~~

The mirror registers show this die's mirror of the peer's two stores (see Classes, credits and ordering), per
class and kind. Every field is zero after reset. A cold link-up loads them from the peer's advertisement: each
``free`` field takes the peer's reservation of its class and kind, each ``shared`` field becomes zero, and the
pool fields take the peer's pools. From then on every credit taken lowers ``free`` of its class and kind by
one when it comes from the reservation, or raises ``shared`` and lowers the pool field of its kind when it is
a shared one. A credit return raises the pool and lowers ``shared`` first, and raises ``free`` after. A warm
retrain does not load the mirror. In deterministic mode the die holds up to four stream credits of each kind
ahead for flagged beats, reserved ones first, and the mirror counts them as taken until the die has left the
mode and no flagged beat is left. With no message in flight, no stream credit held ahead and every message
read out of the peer's stores, ``free`` equals the peer's ``HEAD_ACTIVEc`` or ``DATA_ACTIVEc`` reservation,
``shared`` is zero and the pool fields equal the peer's ``POOL_ACTIVE``.

.. list-table::
   :header-rows: 1
   :widths: 10 14 7 12 7 8 42

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x400 + 8c
     - HEAD_MIRRORc (c = 0 to 8)
     - 8:0
     - free
     - RO
     - 0
     - Head credits of class ``c`` left in its reservation at the peer.
   * -
     -
     - 24:16
     - shared
     - RO
     - 0
     - Shared head entries at the peer held by class ``c``.
   * - 0x404 + 8c
     - DATA_MIRRORc (c = 0 to 8)
     - 8:0
     - free
     - RO
     - 0
     - Data credits of class ``c`` left in its reservation at the peer. Zero for classes 0, 2 and 4.
   * -
     -
     - 24:16
     - shared
     - RO
     - 0
     - Shared data entries at the peer held by class ``c``. Zero for classes 0, 2 and 4.
   * - 0x448
     - POOL_MIRROR
     - 8:0
     - head_free
     - RO
     - 0
     - Shared head entries free at the peer.
   * -
     -
     - 24:16
     - data_free
     - RO
     - 0
     - Shared data entries free at the peer.

Error counters
~~~~~~~~~~~~~~

All counters are RC and reset to zero. The marker counters are 16 bits wide and the others 32 bits. A
counter that several events reach in one cycle adds them all.

``CNT_CRC`` and ``CNT_MARKERp`` count only errors on words that the peer sent. These are never counted:

* the words after the end of the peer's words (see Lanes), up to the next alignment
* the words after the receive lanes stop taking flits, 64 cycles after the die left the flit states
* a flit cut short because either die left the flit states

The CRC and marker retrain triggers see the same errors. Without bit errors on the lanes, both counters
therefore stay at zero on both dies through warm and cold retrains of every cause, a cleared and set
``CTRL.link_en`` and a reset of either die. With bit errors, ``CNT_CRC`` grows by one for every flit that the
peer sent whole with a corrupted word and that arrived while the receive lanes took flits.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Address
     - Name
     - Bits
     - Counts
   * - 0x100
     - CNT_CRC
     - 31:0
     - Received flits dropped as CRC errors (see Error behaviour).
   * - 0x104
     - CNT_RETRAIN
     - 31:0
     - Retrains started from the up state, for any reason.
   * - 0x108
     - CNT_TRAIN_FAIL
     - 31:0
     - Failed training steps.
   * - 0x10C
     - CNT_NAK
     - 31:0
     - Nak words sent by this die.
   * - 0x110
     - CNT_REPLAY
     - 31:0
     - Restarts of transmission from an earlier sequence (see Replay).
   * - 0x114
     - CNT_TIMEOUT
     - 31:0
     - Replay timeouts.
   * - 0x118
     - CNT_LATE
     - 31:0
     - Flagged stream beats presented after their due time.
   * - 0x11C
     - CNT_DROPPED
     - 31:0
     - Stream input beats dropped at cold link-ups: the beats in the transmit queue, a beat accepted in the
       cold link-up cycle, the rest of a cut input packet, and the beats that had left the queue and were
       not acknowledged by the peer.
   * - 0x120
     - CNT_ABORTED
     - 31:0
     - Stream output packets ended by an abort beat, counted when the beat is taken.
   * - 0x124
     - CNT_COH_LOST
     - 31:0
     - Coherence messages dropped at cold link-ups: those in the transmit queues, a message accepted in the
       cold link-up cycle, and those that had left the queues and were not acknowledged by the peer.
   * - 0x128
     - CNT_SB_DROP
     - 31:0
     - Received sideband messages dropped for a bad CRC-8 or an opcode other than 1 to 7.
   * - 0x12C
     - CNT_REPLAY_RETRAIN
     - 31:0
     - Retrains started by the replay limit (also counted in ``CNT_RETRAIN``).
   * - 0x140 + 4p
     - CNT_MARKERp (p = 0 to 17)
     - 15:0
     - Marker errors on physical lane ``p``.
   * - 0x188
     - CNT_AXI_SLVERR
     - 31:0
     - Subordinate transactions completed with SLVERR by the bridge (see AXI4 ports).
   * - 0x18C
     - CNT_AXI_WFILL
     - 31:0
     - W beats presented by the manager port with WSTRB zero after a cold link-up.
   * - 0x190
     - CNT_AXI_RESP_DROP
     - 31:0
     - R beats and B responses dropped by the manager port at and after a cold link-up.

Error status and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ERR_STATUS`` bits are set by their events. ``INT_STATUS`` collects events in the same way, and ``irq_o`` is
high while any ``INT_STATUS`` bit is set together with its ``INT_ENABLE`` bit. ``irq_o`` is driven from a flop
and follows the event by two cycles. A write of ``INT_ENABLE`` or ``INT_STATUS`` in access cycle A changes
``irq_o`` from cycle A + 2, so enabling a bit that is already set raises ``irq_o`` then.

.. list-table::
   :header-rows: 1
   :widths: 9 12 6 15 7 7 44

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Set when
   * - 0x014
     - ERR_STATUS
     - 0
     - train_fail
     - W1C
     - 0
     - A training step failed.
   * -
     -
     - 1
     - rxbuf_overflow
     - W1C
     - 0
     - A message arrived while the head store was full, or a data message while the data store was full, and
       was dropped (only possible if the peer breaks its credits or the credit registers overfill a store).
   * -
     -
     - 2
     - sb_drop
     - W1C
     - 0
     - A received sideband message was dropped.
   * -
     -
     - 3
     - stream_drop
     - W1C
     - 0
     - Stream input beats were dropped at a cold link-up.
   * -
     -
     - 4
     - stream_abort
     - W1C
     - 0
     - An abort beat ended a stream output packet.
   * -
     -
     - 5
     - coh_lost
     - W1C
     - 0
     - Coherence messages were dropped at a cold link-up.
   * -
     -
     - 6
     - axi_abort
     - W1C
     - 0
     - ``CNT_AXI_SLVERR``, ``CNT_AXI_WFILL`` or ``CNT_AXI_RESP_DROP`` counted.
   * -
     -
     - 7
     - det_refused
     - W1C
     - 0
     - A write of ``DET_N`` or ``STREAM_SHARE`` was refused.
   * -
     -
     - 8
     - det_min
     - W1C
     - 0
     - A link-up gave a trained minimum above ``DET_N``.
   * - 0x018
     - INT_STATUS
     - 0
     - link_up
     - W1C
     - 0
     - ``STATUS.up`` rose.
   * -
     -
     - 1
     - link_down
     - W1C
     - 0
     - ``STATUS.up`` fell.
   * -
     -
     - 2
     - train_fail
     - W1C
     - 0
     - A training step failed.
   * -
     -
     - 3
     - retrain
     - W1C
     - 0
     - A retrain started from the up state.
   * -
     -
     - 4
     - mbox_rx
     - W1C
     - 0
     - A mailbox message was received, also when it was dropped as an overrun.
   * -
     -
     - 5
     - mbox_tx_done
     - W1C
     - 0
     - The mailbox message was handed to the sideband output register.
   * -
     -
     - 6
     - error
     - W1C
     - 0
     - Any ``ERR_STATUS`` bit was set by an event.
   * - 0x01C
     - INT_ENABLE
     - 6:0
     -
     - RW
     - 0
     - One enable per ``INT_STATUS`` bit.

Time and mailbox
~~~~~~~~~~~~~~~~

A read of ``TIME_LO`` returns bits 31:0 of the time counter (``time_o``) and latches bits 63:32 into
``TIME_HI`` in the same cycle, so reading ``TIME_LO`` and then ``TIME_HI`` gives one consistent 64-bit value.

The sideband pins belong to the register block, which adds and checks the CRC-8 of every message. Opcodes 1 to
6 go to training and opcode 7 to the mailbox. A waiting training message is sent ahead of a waiting mailbox
message. Software sends a mailbox message by writing ``MBOX_TX_LO`` and then ``MBOX_TX_HI``. The write to
``MBOX_TX_HI`` sends, and ``tx_busy`` stays set until the message has been handed to the sideband output
register. The payload is taken from both registers as the ``MBOX_TX_HI`` write leaves them, so a write of
``MBOX_TX_LO`` while ``tx_busy`` is set changes only the next message. A received mailbox message lands in
``MBOX_RX_LO`` and ``MBOX_RX_HI`` and sets ``rx_valid``. While ``rx_valid`` is set, a further message is
dropped and sets ``rx_overrun``, and the stored one is kept. A message that arrives in the cycle in which
``rx_valid`` is cleared is stored.

.. list-table::
   :header-rows: 1
   :widths: 8 14 7 12 7 8 44

   * - Address
     - Name
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x200
     - TIME_LO
     - 31:0
     -
     - RO
     - 0
     - Time counter bits 31:0.
   * - 0x204
     - TIME_HI
     - 31:0
     -
     - RO
     - 0
     - Time counter bits 63:32 as latched by the last ``TIME_LO`` read.
   * - 0x210
     - MBOX_TX_LO
     - 31:0
     -
     - RW
     - 0
     - Mailbox payload bits 31:0 to send.
   * - 0x214
     - MBOX_TX_HI
     - 19:0
     -
     - RW
     - 0
     - Mailbox payload bits 51:32 to send. A write sends the message.
   * - 0x218
     - MBOX_RX_LO
     - 31:0
     -
     - RO
     - 0
     - Received mailbox payload bits 31:0.
   * - 0x21C
     - MBOX_RX_HI
     - 19:0
     -
     - RO
     - 0
     - Received mailbox payload bits 51:32.
   * - 0x220
     - MBOX_STATUS
     - 0
     - rx_valid
     - W1C
     - 0
     - A received message waits in ``MBOX_RX_LO`` and ``MBOX_RX_HI``.
   * -
     -
     - 1
     - rx_overrun
     - W1C
     - 0
     - A message arrived while ``rx_valid`` was set and was dropped.
   * -
     -
     - 2
     - tx_busy
     - RO
     - 0
     - A message written to ``MBOX_TX_HI`` has not yet been handed to the sideband output register.
