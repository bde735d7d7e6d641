Aragonite-D2D microarchitecture
===============================

Each die holds one ``ag_top``, which contains six units and a reset synchronizer, all on ``clk_i``. On the
transmit side ``ag_proto`` keeps one queue per class, ``ag_arb`` picks one message per cycle under the credit
rules, ``ag_flit`` packs the messages into flits with header and CRCs, and ``ag_lane`` stripes, scrambles and
maps the beats onto the 18 physical lanes. The receive side runs the same way back, through the shared receive
buffer in ``ag_arb`` to the output FIFOs of ``ag_proto``. ``ag_train`` runs the link state machine over the
sideband and steers the lanes and the flit layer. ``ag_regs`` holds the APB registers and owns the sideband
pins.

::

   protocol                                                                   lanes
   ports     +----------+  queues  +---------+  picks   +---------+  beats  +---------+  18 x 32
   <-------->| ag_proto |--------->| ag_arb  |--------->| ag_flit |-------->| ag_lane |<-------->
             |          |<---------| (rxbuf) |<---------|         |<--------|         |
             +----------+ by class +---------+ messages +---------+  beats  +---------+
                                        ^                   ^                   ^
                                        | cold start,       | control flits,    | mode, width,
                                        | credits           | up flag           | maps
                                        +---------+---------+-------------------+
                                                  |
   APB,      +----------+  config, status,  +----------+
   sideband  | ag_regs  |<----------------->| ag_train |
   <-------->|          |  sideband messages|          |
             +----------+                   +----------+

Cycle counts below are read from the RTL, and the behaviour at the ports is that of the interface
specification. A figure from a run names the make target and test that measured it.

A few rules hold for every unit. Control state has an asynchronous active-low reset, and data registers that
sit behind a reset valid bit have none. Every unit output comes from flops, except on the transmit path from
``ag_proto`` through ``ag_arb`` into ``ag_flit``, described under ``ag_arb``. Large storage sits behind the RAM
wrappers. Small storage that is written and read in many places (deskew buffers, flit buffers, protocol FIFOs)
is built from flops.

ag_lane
-------

The lane unit is split by job:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``ag_lane``
     - configuration registers, static lane selects, instances
   * - ``ag_lane_tx``
     - word planning, striping, scrambling, control words, transmit lane map
   * - ``ag_lane_rx``
     - one per physical lane: input register, 32-offset search, lock, aligned word, pattern checker
   * - ``ag_lane_deskew``
     - start on a common marker, 18 elastic buffers of 8 words
   * - ``ag_lane_destripe``
     - receive lane map with reversal, control word majority, descrambling, beat assembly, lock check, marker
       errors
   * - ``ag_scrambler``
     - one unrolled 32-bit step of x^23 + x^18 + 1, holding the keystream of the next data word

Every configuration input (mode, width, maps, reversal, marker interval, pattern limits) is registered once in
``ag_lane``. The maps become one-hot selects in that register stage, so the 18-way lane multiplexers on both
sides are AND-OR trees with static selects. Only the receive drain (see Receive) also decodes ``mode_i``
before its register, which puts a few gates between the mode register of ``ag_train`` and the receive outputs.

Transmit
~~~~~~~~

A planner decides the kind of every lane word three cycles before it is on ``lane_tx_o``: data, marker, nak,
scrambled fill, pattern word, PRBS or zero.

.. list-table:: Transmit pipeline
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - t - 1
     - slot planned, marker and nak state updated
   * - t
     - ``tx_beat_ready_o`` high for word 0 of a beat, beat taken into the beat register
   * - t + 1
     - word selected for each logical lane, keystream XORed, control word inserted, lane map applied
   * - t + 2
     - word on ``lane_tx_o`` (``LaneTxLat``), ``tx_flit_launch_o`` for the first word of a flit
   * - r, r + 3
     - ``tx_nak_req_i`` in cycle r, earliest nak word on the lanes and ``tx_nak_sent_o`` in r + 3, carrying
       ``tx_nak_seq_i`` of the cycle in which the word was planned
   * - h, h + 3
     - ``tx_nak_hold_i`` high in cycle h, no nak word from h + 3 on while the hold stays high

The planner follows these rules:

- In flit mode a counter holds the word cycles since the last marker. Nak words do not advance it. At the
  first word of every flit the next marker is armed when the count plus one flit time reaches
  ``am_interval_i``, and the armed marker goes out immediately before the next flit. Because nak words are
  not counted, arming one flit ahead gives exactly the first boundary at which the interval has passed.
- On entry to flit mode the planner sends one flit time of scrambled fill, then the first flit-mode marker.
- ``tx_marker_notice_o`` is high while a marker is armed or in the two plan registers, and during the fill.
  It therefore rises at least one flit time before every flit-mode marker and falls after it.
- A one-cycle nak request sets a pending flag, and ``tx_nak_cancel_i`` clears it, a request in the same
  cycle winning. The word takes ``tx_nak_seq_i`` in the cycle it is planned, so it carries the requester's
  expected sequence as it stands then, and a request that the requester has withdrawn is never sent. A nak
  word may take any planned slot except a marker and the slot after a marker. Requests outside flit mode are
  dropped.
- Every marker and nak word delays ``tx_beat_ready_o`` by one cycle. Nothing else stalls it.
- The planner leaves flit mode on ``mode_i`` itself, one cycle before the registered mode, because the framer
  turns to idle beats in the cycle the flit states end. Otherwise the beat taken in that cycle, the first beat
  of an idle flit, would follow the last beats of the cut flit on the wire and could complete it with a bad
  CRC at the peer.

Each physical lane has its own scrambler. In align and flit modes it is seeded with the seed of the logical
lane it carries, and in pattern mode with the seed of the physical lane. The seed is loaded by every marker and
every pattern word. The scrambler stores only the 32 keystream bits of the next word, because the state after
a word is its last 23 keystream bits.

Receive
~~~~~~~

.. list-table:: Receive pipeline
   :header-rows: 1
   :widths: 22 58 20

   * - Stage
     - Step
     - Cycle
   * - input
     - lane word registered per physical lane, previous and current word form a 64-bit window
     -
   * - align
     - aligned word taken from the window at the locked offset, while the 32 offsets starting at bits 1 to 32
       are compared and registered for the search
     -
   * - deskew
     - 8-word buffer per lane with a common read pointer, read without an output register, the latest lane
       passed straight through
     - e
   * - unmap
     - logical lanes selected with reversal from the buffer read, marker and nak codes flagged, nak check bytes
       and sequence compares registered
     - e + 1
   * - control and beat
     - majority vote and framing, descrambled words written into the beat register, ``rx_beat_valid_o``,
       and ``rx_flit_arrive_o`` for the first word of a flit
     - e + 2 (x16), e + 3 (x8), e + 5 (x4) for a beat, e + 2 for the arrival

Alignment compares the 32 offsets in parallel and picks the lowest hit with a prefix-OR tree. An offset locks
when it hits again exactly 32 words later in pattern mode, 16 words later in align mode, or at any distance in
flit mode. The offset is kept across the change from align to flit mode, and any other mode change drops it.

We checked with a bit-level model that the align stream (marker and 15 scrambled words, all 16 logical lanes,
all 128 counts) and the pattern stream (all 18 lanes) hit only at the true word boundary.

Offset o takes the word that starts at bit o + 1 of the window, so a word that arrives whole on a word
boundary is taken from the current word and not from the previous one. The last bit of every aligned word
thus reaches ``word_o`` two cycles after it was on ``lane_i``, and a lane with a skew of s UI adds
ceil(s / 32) cycles to the lane delay, the same as the wire itself. With offsets at bits 0 to 31, skews of 0,
32, 64 and 96 UI added one more cycle, so two directions with equal wire delays but different skews on the
latest lane could differ by a cycle and leave an odd lane round trip.

The word path runs one cycle ahead of the registered search, so the pattern checker takes the aligned word
one cycle later, in step with the search. The pattern checker starts at the first aligned word of a lane,
which gives the lane number heard. From then
on position 0 of every 32-word block is compared with the pattern word and positions 1 to 31 with the
keystream. Wrong words are counted and saturate at 255. ``pattern_clear_i`` zeroes the count and keeps the
alignment.

The deskew waits until every active lane is aligned. The first marker seen on any active lane, with count C,
sets the start count to C + 1. Each lane starts writing at its own marker with that count, so entry 0 of every
buffer holds the same marker. All buffers are read together from the cycle in which the last lane starts, and
from then on each is written and read every cycle. The last lane is then always empty at the read, and an
empty lane gives its input word, so the read multiplexer is the only logic the latest lane adds. A lane that starts more than seven cycles after the first
restarts the deskew on the next marker.

From ``tx_flit_launch_o`` to ``rx_flit_arrive_o`` the delay is a fixed number of cycles plus the wire plus
ceil(s / 32) for the latest active lane, for every width, lane map, reversal and set of dead lanes.
``make test-unit-lane`` (delay test) measures 5 + ceil(s / 32) cycles through the bench link model, which
registers each word once, for latest-lane skews of 0 to 96 UI.

After the release, the start marker and the next two markers must be right on every active lane, and the
third raises ``rx_locked_o``. A wrong marker or a marker loss before that restarts the deskew. The lock then
holds until the mode leaves align and flit. Marker errors are counted only after lock. The loss timer counts
data and nak cycles and fires after ``max(2 x am_interval_i, 64)`` of them. The floor of 64 keeps short
intervals at x4, where a flit with its marker takes 17 cycles, from raising false errors.

No field of a control word is taken from a single lane. A marker is a flit-mode marker when more than half of
the active lanes carry the marker code with bit 7 set. A nak sequence is taken only when more than half of the
active lanes carry it with a right check byte, and the nak word is dropped otherwise. Such a sequence is always
on one of the lower half of the active lanes (0 to 7 at x16, 0 to 3 at x8, 0 and 1 at x4), so lanes 0 to 7 are
the candidates. The unmap stage registers each lane's check and its sequence compare with every candidate (144
flags). The control stage counts the agreeing lanes of each candidate and ORs the sequences of the winners,
which can only be one value. The count and select are 26 generic gate levels from the unmap register, fewer
than the unit's longest path, so the nak word keeps its latency.

The marker's lane and count fields are checked per lane. The deskew start count comes from the lowest lane
with a marker, but every lane must then start on its own marker with that count, so a wrong count on one lane
only delays the start by a marker.

The receive side has its own mode register. It follows ``mode_i`` except when the mode drops from flit to off,
where it stays in flit mode for 64 more cycles (``RxDrainCycles``). The alignment, deskew, framing, receive
lane maps and width are kept meanwhile, so the peer's last flits still on the wire come out as beats and their
headers reach ``ag_replay``. The loss timer keeps its marker interval as well, because a lower value written
in a drain would end a timer that is already running and raise a marker error on every lane.
A peer that resets can get its first train request to us over a short sideband before its
last flits have crossed a long wire, and without the drain their acks were lost. The one-way delay measured in
the top-level tests (``make test-top``, ``lane_delay_*``) is the delay of the latest lane plus 4 cycles, so the last beat of a flit whose last word
left the peer before it stopped arrives within about 50 cycles at the 40-cycle wire limit, inside the 64 cycles
at every width.

``rx_flit_mode_o`` falls a few cycles after the drain ends, and ``ag_train`` waits for that before it leaves
request, so the receive lanes never change to pattern in the middle of a drain. ``rx_locked_o`` is held low
during the drain, so ``STATUS.locked`` still falls when the flit states end. Any other mode that does arrive
during a drain ends it. The receive side then passes through off for one cycle, so the alignment restarts, and
its outputs are held low for eight cycles while the old words leave the pipeline.

A peer that stops sends zero on every lane. ``ag_lane_destripe`` checks the unmapped words after lock, and the
first cycle with zero on every active lane is taken as the end of the peer's words. That word is not passed on
as data, and the cycle after it restarts the destriper as a wrong marker before lock would, which drops the lock
and the flit mode and restarts the deskew. Nothing after the peer's last word can then become a beat, a nak
word, a marker error or a loss of markers, during a drain or while this die is still up. ``ag_flit_recv`` sees
the flit mode fall and, one cycle later so that a last beat in the falling cycle is still taken, closes a flit
that is still open without counting it and frees its buffer. The same happens when a drain ends with a flit
open. In up, ``ag_train`` retrains when the flit mode falls, which there only happens at the end of the peer's
words, so a peer that resets or stops is still seen as a lost link without any error counted. A peer's
retrain message that arrives in the same cycle wins, and the retrain is then the peer's.

The zero test is 16 compares of 32 bits and an AND in front of the data flag, which also enables the beat
write. Data words
are scrambled, so a peer that still sends gives an all-zero cycle only when its payload equals the scrambler
output on every active lane in that cycle. That flit is lost to a warm retrain and resent by replay.

The arrival pulse is taken after the vote because that is the first point at which a flit's first word is
known. At x16 it comes with beat 0, and at x8 and x4 one and three cycles ahead of it. A nak word inside the
first beat of a flit delays that beat by one cycle but not the arrival pulse. The flit layer therefore pairs
each start-of-flit beat with the arrival pulse of its own cycle, or else with the last one before it, rather
than counting cycles.

Storage and checks
~~~~~~~~~~~~~~~~~~

The deskew holds 18 x 8 words of 32 bits in flops, and the nak vote 144 flags. The unit has 18 transmit
scramblers, 18 pattern checkers and 16 descramblers.

Assertions: one beat per ready in flit mode, start of flit on every fourth beat, launch exactly ``LaneTxLat``
cycles after a start-of-flit beat, nak words only in flit mode, never a nak word and a marker together, no gap
in the flit word stream, a data word with the flit start after every flit-mode marker, no deskew overflow or
underflow, the first released word is the start marker, a receive mode that differs from the transmit mode only
in a drain or on its way out of one, one-to-one lane maps, offset held once locked, the newest bits of an
aligned word two cycles after they entered, one word class per cycle after the vote, at most one nak
sequence with a majority, the arrival pulse with
beat 0 at x16, and known values on
ready, lock and lane outputs.

ag_train
--------

``ag_train`` holds the link state machine, the peer state and the resend logic. Four sub-modules do the rest:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``ag_train_sb``
     - builds and parses the 52-bit payloads, holds the transmit message until taken, registers received
       messages
   * - ``ag_train_map``
     - samples the pattern checkers, finds reversal, chooses the width and both lane maps
   * - ``ag_train_rtt``
     - sends pings, answers them with echoes, computes the round trip
   * - ``ag_train_err``
     - counts CRC and marker errors per window while the link is up

The state register, the 8-bit attempt number, the cold flag, a 4-bit count of failed trainings and a 20-bit
saturating step timer make up the control state. Received messages are qualified against the held peer
attempt and the own attempt in the cycle in which ``ag_train_sb`` presents them. The peer's request, result
mask, locked message, eighteen credit messages and link-up message are held in flops until the next entry to
request.

Each state sends one burst of messages. A 5-bit burst index walks the messages of the burst, one per cycle in
which the sideband takes a message, and a 9-bit counter restarts the burst 256 cycles after it ended. The
burst also restarts on entry to a state and when the own result or the own lock appears. A retrain started by
this die is remembered with the old attempt and echo and sent once at the head of the request burst.

Request moves to pattern only with ``rx_flit_mode_i`` low. After the flit states this holds request until the
receive drain of ``ag_lane`` is over, and at a first training the input is already low.

.. list-table:: Training pipelines
   :header-rows: 1
   :widths: 50 50

   * - Path
     - Cycles
   * - sideband pins to ``ag_train_sb`` output
     - 3 (two in ``ag_regs``, one in ``ag_train_sb``)
   * - ``ag_train_sb`` output to ``sb_tx_valid_o`` at the pins
     - 1
   * - pattern window opened to checker sample
     - ``pattern_words`` + 1
   * - sample to own result ready
     - 2
   * - entry to the result state to width and maps
     - 3 (choose, positions, maps)
   * - echo on ``ctrl_rx_valid_i`` to ``done`` and ``rtt``
     - 3
   * - error count over threshold to retrain
     - 1

``ag_train_map`` counts the straight and crossed lanes, picks the reversal by majority and then builds each map
from prefix counts of the masks: lane ``n`` takes logical position ``k`` when ``k`` set bits lie below it. No
loop searches for the ``i``-th set bit. The width follows from the smaller count and both maximum widths.

``ag_train_rtt`` keeps one ping in flight with a 9-bit retry timer of 256 cycles and one pending echo, which a
newer ping replaces. It works on the low 32 bits of the stamps. The lane round trip is registered, then
saturated to 16 bits, halved for D and extended by 2 x (width cycles + 2) for the flit round trip.

``ag_train_err`` runs fixed windows of ``crc_window`` cycles from entry to up. The CRC count and one count per
physical lane are 8 bits, saturate, and restart at each window with that cycle's events. The threshold compare
is on the registered counts.

At link-up ``cold_start_o`` pulses for one cycle with ``peer_adv_o`` loaded in the same cycle, and
``up_flag_o`` rises one cycle later, at once for a warm link-up. ``peer_expected_seq_o`` is loaded with the up
flag. Every output is registered.

Assertions: the link is up only with the up flag, the up flag only with flits running and all peer messages
held, the cold start is a single pulse before the up flag and followed by it, no cold flag while up, commit
only on a good flit with the up flag, maps and width stable while flits run, lanes off in disabled, the reset
state lasts one cycle, the pattern clear only in pattern mode, one ping in flight, a stable transmit message
while not taken on the sideband and on the control message port, and a map choice only after the own result.
In ``ag_train_map`` the lane counts of both maps equal the chosen width.

``peer_expected_seq_o`` goes to ``ag_replay``. A retrain request from ``ag_replay`` (the replay limit) starts a
retrain like the error thresholds, sends the retrain message and is counted in ``replay_retrain_o`` as well.

The ping and echo messages leave through ``ag_time``, which merges them with the time sync messages on their
way to ``ag_flit`` (see ag_time). ``cfg_i.retrain_req`` also comes from ``ag_time``, which delays a register
retrain in deterministic mode. ``ag_det_bound`` computes the trained minimum from the width and ``RTT`` at
every link-up (see Deterministic bounds).

ag_flit
-------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Job
   * - ``ag_flit_pack``
     - slot packer with two flit images, message cap per width, ``pack_slots_free_o``
   * - ``ag_flit_send``
     - flit choice, header, launch stamp, CRC insertion, beat serializer, nak hold, replay store beats
   * - ``ag_replay``, ``ag_replay_rx``
     - sequence numbers, replay buffer, ack and nak processing, receive sequence and nak requests (below)
   * - ``ag_flit_recv``
     - framing, buffer allocation, header and map decode, CRC check, verdict and its outputs
   * - ``ag_flit_extract``
     - three flit buffers, extraction queue, one message per cycle in slot order
   * - ``ag_crc32_part``, ``ag_crc32_shift``
     - CRC-32 XOR trees and 32 x 32 shifts, masks computed at elaboration

The packer and the send path meet at a plain interface (message count, slot map, slots and a take strobe),
and ``ag_replay`` offers its stored flits to the send path beside the packed one. The send path fills in the
ack fields, the up flag and both CRCs on every send.

Transmit
~~~~~~~~

The packer has two flit images, each a slot image, a slot map and a message count. One is open and takes one
pick per cycle in its next free slots. The open flit closes when it holds 4, 8 or 15 messages or its 15 slots
are used, and the other image, which is then empty, opens in the same cycle. The send path takes the closed
flit when there is one and the open flit otherwise. ``pack_slots_free_o`` is registered and gives the free
slots of the open flit. It shows zero only while a closed flit is waiting and the open one is full as well, so
packing goes on while the send path waits for its choice.

Every signal the packer returns to the arbiter is decoded from registers (its own, the send path's and the
configuration) and never from the pick. The arbiter applies the same placement rule to its own stage, so both sides agree on every transfer
without a path from the packer through the arbiter and back. A plain pick (``pick_kept_i`` low) is placed when
its length fits ``pack_slots_free_o``, with two exceptions:

* A link credit message waits while ``pack_link_ok_o`` is low, which is while the send path may take the open
  flit in this cycle (``choice_due`` of ``ag_flit_send``, the choice without the lane's ready). The arbiter
  picked the message for the tail of that flit. In a cycle where the take does not come after all, the
  message waits one cycle more and then goes into the same flit.
* A pick with ``pick_spare_i`` is not placed while more than four slots are free. The arbiter drops it then
  and hands its counts back (see ``ag_arb``).

A pick in the cycle the send path takes the open flit opens the next flit at slot 0.

In deterministic mode an image keeps its first five slots per share beat for flagged stream beats. The keep is
set when the image opens (``STREAM_SHARE``, or 0 outside the mode), and an empty open image takes up a larger
keep at once. The other classes pack from the slot after the kept ones, and the flit closes for them when they
reach the message cap less the kept beats or the last slot. ``pack_slots_free_o`` therefore counts only their
slots. A flagged beat comes with ``pick_kept_i`` and goes into the next kept slot of the flit that is sent
next, which is the closed image while one waits and the open one otherwise. The kept slots of a closed image
stay open until the send path takes it. Because the kept slots come first and extraction runs in slot order, a
flagged beat is the first or second message of its flit. A flagged beat that meets an image without kept slots
(only around a change of mode) is packed like any other message and needs five free slots. It waits instead
while the open image has or takes up kept slots, because a later flagged beat placed there would go ahead of
it in slot order.

``pick_ready_o`` answers for a flagged beat only. Which image the beat goes to depends on the take of the same
cycle, so the packer works out the kept room for both outcomes and raises the ready when the beat fits in
either (in the no-take case alone while ``choice_due`` is low). Beats of the acceptance window are picked at
least one cycle before their choice, while ``choice_due`` is low, so for them the ready is exactly the room
under the actual take and costs no cycle. ``KeptReadyHolds`` asserts that a kept pick taken on this ready
finds room under the actual take.

The second image keeps picks flowing while a full flit waits for its choice. With one image, a flit at its cap
would show no free slots until the send path took it, and no pick could be placed in that cycle. At x16 and x8
that loses one cycle per flit, and the ``rate_x16`` and ``rate_x8`` runs then saw flits of 3 and 4 (7 and 8)
messages in turn. The take changes only packer registers. No path runs from the lane ready to the arbiter,
because the link message rule reads ``choice_due`` instead of the take.

The send path chooses the next flit 2B - 2 cycles after ``ag_lane`` takes beat 2 of the current one, which is
two cycles before the lane takes beat 0 of the next one, or three with a marker between (B is the beat time
below). At x16 that is the cycle beat 2 is taken. It chooses a resent flit
that ``ag_replay`` has staged, when the link is up, ``tx_up_o`` of ``ag_replay`` is set and pacing allows it,
else a waiting control message when the nak hold is up, else the packed flit when ``ag_replay`` allows a new
flit, the link is up, ``tx_up_o`` is set, it holds a message or a header credit is waiting, and pacing allows
it, else an idle flit. The up flag of the flit and its ack kind come from ``tx_up_o`` as well, so a flit
chosen before it rises carries neither. Pacing keeps the next
payload flit ``m`` cycles away after a flit of ``m`` messages. While ``flit_en_i`` is low the send path
rebuilds an idle flit every cycle with beat 0 in the output register and CRC0 computed from it, so a start of
flit is waiting when ``ag_lane`` first raises ready.

In the table, d is the choice, B the beat time (1, 2 and 4 cycles at x16, x8 and x4) and m is 1 when a
marker precedes the next flit.

.. list-table:: Transmit pipeline
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Step
   * - d
     - flit chosen, header and stamp formed, flit staged (at x16 beat 3 of the current flit is loaded)
   * - d + 1
     - header credit taken and patched in, CRC0 from beats 0 and 1 of the staged flit, beat 0 loaded (as the
       lane takes beat 3 at x16, while the lane waits at x8 and x4)
   * - d + 2
     - CRC1 from beats 2 and 3
   * - d + 2 + m
     - beat 0 taken by ``ag_lane`` (CRC0 goes into beat 1 as it is loaded, CRC1 into beat 3)
   * - d + 4 + m
     - first word on the lanes, ``tx_flit_launch_i``

A pick accepted in cycle p joins the flit chosen at the first choice after p, which gives a pick-to-launch
time of 5 + m cycles at best and 4B + 4 + m at worst, plus any nak words and markers, when no pacing or
control flit intervenes. A pick that joins an open flit while a closed flit waits is sent one choice later, at
worst 8B + 4 + m cycles after it was accepted. This only happens while the flits leave full, and never to a flagged
stream beat, which goes into the kept slots of the closed flit. A pick is placed in the cycle the arbiter
hands it over. Only a link credit message can wait one cycle longer, in a cycle where a choice was due and no
take came.

The stamp of a control message is written at d as ``time_i + 4 + m``. From beat 2 of the flit before, the lane
takes one beat per beat time, so this is the launch cycle as long as no nak word moves the lane. Only a nak
word planned in the cycle beat 2 is taken or later can move it, because the word planned in the cycle before
was the first word of beat 2. So ``tx_nak_hold_o`` is raised from the cycle after beat 1 is taken while a
control message waits, and a control flit is chosen only when the hold was already up as beat 2 was taken.
The hold stays up until the flit has launched, or drops after the choice when a resent flit took it. A nak word therefore waits at most B - 1 + 2B + 3 + m cycles behind a
control flit (6 at x16, 9 at x8, 15 at x4, markers included).

A new payload flit is stored in the replay buffer from the staged image, beat 0 in d + 1 (after the header
credit is patched in) and beats 1 to 3 in the next three cycles. The ack fields and the up flag in the stored
copy are don't-care, because they are regenerated on every send. A resent flit is taken from the image that
``ag_replay`` offers and goes through the same header, CRC and serializer steps as a new one.

CRC
~~~

Each CRC covers 124 bytes. The CRC is affine in the data, so it is split into a linear part per byte field and
a constant, the all-ones preset advanced over 992 zero bits and inverted. The linear part is an XOR tree per
output bit whose masks are computed at elaboration by running the reflected register (0xEDB88320) backwards.
On transmit two trees, over the first 64 bytes of a half and over the remaining 60, serve both halves in
cycles d + 1 and d + 2. On receive one 64-byte tree runs on every beat with the CRC field of beats 1 and 3
masked to zero. The result of beats 1 and 3 is rewound by 512 bits through a fixed 32 x 32 matrix and XORed
with the registered result of beat 0 or 2. The deepest CRC path is one 512-input XOR tree, about nine levels of
two-input XOR, between registers.

Receive
~~~~~~~

.. list-table:: Receive pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - t
     - beat b on ``rx_beat_i``, written to its flit buffer, CRC tree, message heads of this beat checked, at b
       = 0 header and slot map decoded and the arrival stamp attached
   * - t + 1
     - CRC accumulated, at b = 3 the verdict taken, first message picked when no older flit is queued, the
       rest of the flit queued for extraction
   * - t + 2
     - verdict outputs (``rx_crc_err_o``, ``rx_up_flag_o``, ``ctrl_rx_valid_o``, ``rx_credit_valid_o``,
       ``rx_expected_seq_o``), first message on ``rx_msg_o`` or ``rx_link_o``, then one per cycle

The arrival stamp is ``time_i`` in the cycle of ``rx_flit_arrive_i``. The arrival pulse comes ahead of its
start-of-flit beat by a number of cycles that a nak word inside beat 0 can change, so the stamp is held until
the next start of flit takes it.

Only payload flits take one of the three flit buffers, claimed when beat 0 shows the payload kind. Idle and
control flits keep only their decoded header. A buffer is freed after its last message or, for a flit that is
not extracted, at the verdict. Flits are extracted in arrival order from a queue of buffer numbers, and the
extractor takes the lowest remaining head of the oldest flit each cycle. When the queue is empty, the flit
under verdict gives its first head in the verdict cycle. The buffer number, heads and lengths of that flit
are registers, so the message multiplexer does not wait for the CRC compare, which gates only the valid and
the queue update. At x16, back-to-back payload flits of
four messages hold a buffer for eight cycles, from beat 0 to the pick of the last message. Extraction falls behind
only when a flit carries more messages than its flit time has cycles, which happens after a width increase,
and the sender's pacing keeps that backlog within the three buffers.

The verdict rules and the cases counted as CRC errors are those of the specification's error table. A payload
head must give a length that its class uses (five for W, R and stream, one for AW, AR, B and credit messages,
one or five for coherence), and a control flit must hold a one-slot link message of a control operation in
slot 0. The receive buffer sizes its data by length and the ports by class, and their assertions on class
and length then never see a fault of the peer. Up to
three errors (a bad verdict, a cut flit and a flit without a buffer) can meet in one cycle, so a 3-bit count
queues them and ``rx_crc_err_o`` pulses once per cycle. A good payload flit is accepted while ``up_flag_i`` is
high, whatever its sequence.

``cold_start_i`` frees every buffer, drops the extraction queue, clears the received sequence, restarts the
transmit sequence at 0 and empties both packer images. The flit on the lanes and the one already staged
still carry the old sequence number.

A received flit caught by the cold start still reaches its verdict, because a cold link-up exempts no flit
from the specification's CRC count (Error counters). This covers a flit being collected at the cold start,
one that starts or ends in its cycle and one whose verdict falls in it. Such a flit is counted as a CRC
error if it fails and has no other effect. It writes and claims no buffer from the cold start cycle on and
is never taken, so a good one is dropped. A start in the cold start cycle needs no buffer and so never
overruns. Flits that start later are received as usual.

Storage and checks
~~~~~~~~~~~~~~~~~~

The flit buffers are three images of 15 slots of 128 bits in flops. The two packer images and the staged
transmit flit are three more.

Assertions: a pick only into free slots, a kept pick only with room under the actual take and placed exactly
when ``pick_ready_o`` is high, a flagged beat packed as a plain message only into an image without kept slots
(``FallbackOnlyWithoutKeep``), no link message into a flit that leaves in the same cycle, a take only while a
choice is due, one header credit take per choice, never a message and a link message in one cycle, launch
exactly when predicted and only then, the stamp equal to ``time_i`` at launch, the hold up while a control flit
is in flight, a constant width while flits run, payload only while the link is up, one-slot control messages,
pick lengths of 1 to 5, free slots consistent with the slots used, an empty second packer image unless a flit
is closed, a closed flit never empty, an arrival pulse before every start of flit and only one per flit,
claims and writes only of owned buffers, no claim or write in the cold start cycle or for a flit it caught,
no take of a caught flit, extraction only of busy buffers, a bounded error queue, kept picks only of
five-slot messages, kept beats within the keep of their image, the other classes behind the kept slots, and
no flit choice earlier than the predicted one.

ag_replay
---------

``ag_replay`` sits inside ``ag_flit`` between the packer, the send path and the deframer. ``ag_replay`` holds
the transmit side (sequence numbers, replay buffer, ack and nak processing, timeout, fetch of resent flits)
and ``ag_replay_rx`` the receive side (expected sequence, nak state, nak timer). The replay buffer is one
``ag_ram_1p`` of 128 x 512 (eight ``fakeram7_128x64``), flit ``s`` at addresses ``{s[4:0], beat}``. It is
written as new payload flits go out and read only while replaying, and a store always wins the port. The
sequence width, the window and the beat width are parameters (8, 32 and 512 in the product), so that the
formal proofs can run the same RTL at small sizes. The window must be a power of two below half the sequence
range, so that a stale ack can never be taken for one inside the window.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, asynchronous reset
   * - ``up_flag_i``
     - in
     - 1
     - own up flag (``ag_train``)
   * - ``link_up_i``
     - in
     - 1
     - link committed, payload may be sent
   * - ``cold_start_i``
     - in
     - 1
     - one-cycle cold link-up pulse
   * - ``peer_expected_seq_i``
     - in
     - 8
     - peer's expected sequence from its link-up message, read in the cycle ``up_flag_i`` rises
   * - ``rtt_i``
     - in
     - 16
     - flit round trip (``RTT.rtt``)
   * - ``replay_timeout_i``, ``replay_limit_i``, ``nak_timer_i``
     - in
     - 16, 8, 16
     - ``REPLAY_TIMEOUT.timeout``, ``REPLAY_TIMEOUT.limit``, ``NAK_TIMER``
   * - ``tx_next_seq_o``
     - out
     - 8
     - N, the sequence of the next new payload flit
   * - ``tx_idle_seq_o``
     - out
     - 8
     - sequence field for idle and control flits, the next flit to send (N unless replaying)
   * - ``tx_up_o``
     - out
     - 1
     - up flag of the flits sent, set from the second cycle after ``up_flag_i`` rises and cleared with it.
       Payload flits are chosen only while it is set
   * - ``tx_new_ok_o``
     - out
     - 1
     - a new payload flit may be chosen (not replaying, fewer than 32 unacked, no drop count running)
   * - ``tx_new_take_i``
     - in
     - 1
     - the send path chose a new payload flit, numbered ``tx_next_seq_o``
   * - ``tx_new_stream_i``, ``tx_new_coh_i``
     - in
     - 2, 4
     - stream and coherence messages in that flit, with ``tx_new_take_i``
   * - ``store_valid_i``, ``store_beat_i``, ``store_data_i``
     - in
     - 1, 2, 512
     - beats of the new flit, 0 to 3 in order, from the cycle after the take
   * - ``replay_valid_o``
     - out
     - 1
     - a resent flit is staged
   * - ``replay_flit_o``
     - out
     - 2048
     - its stored image (header with sequence, kind and credit fields, slot map, slots)
   * - ``replay_take_i``
     - in
     - 1
     - the send path chose the staged flit (only with ``replay_valid_o``)
   * - ``ack_kind_o``, ``ack_seq_o``
     - out
     - 2, 8
     - ack fields for every header sent
   * - ``rx_expected_seq_o``
     - out
     - 8
     - E, for the deframer's accept check
   * - ``rx_hdr_valid_i``, ``rx_hdr_i``
     - in
     - 1, 32
     - header of a received flit that passed every check, carried the up flag and arrived with the own up
       flag set
   * - ``rx_ack_valid_i``
     - in
     - 1
     - ``rx_hdr_i`` holds the header of a good flit with the up flag, taken with the own up flag clear only
       while the receive lanes still take the flits of the link that was up
   * - ``rx_nak_valid_i``, ``rx_nak_seq_i``
     - in
     - 1, 8
     - nak word received (``ag_lane``)
   * - ``tx_nak_req_o``, ``tx_nak_cancel_o``, ``tx_nak_seq_o``
     - out
     - 1, 1, 8
     - nak word request and withdrawal pulses, and E for the word (``ag_lane``)
   * - ``tx_nak_sent_i``
     - in
     - 1
     - a nak word went out (``ag_lane``)
   * - ``retrain_o``
     - out
     - 1
     - pulse, the replay limit was exceeded
   * - ``cnt_nak_o``, ``cnt_replay_o``, ``cnt_timeout_o``
     - out
     - 1 each
     - counter pulses
   * - ``drop_stream_o``, ``drop_coh_o``
     - out
     - 2, 4
     - messages of one unacked flit dropped by a cold start, one flit per cycle

Transmit side
~~~~~~~~~~~~~

The state is N (``next_q``), O (``oldest_q``), the next flit to send (``send_q``, equal to N unless
replaying), the sequence of the last restart with a guard timer, the replay timer and the restart count.
The guard timer is loaded with 2 x ``RTT.rtt`` at a restart and counts down only while the link is up. Two
32-entry flop tables hold the stream and coherence message counts of every stored flit.

The ack fields of a header are used on ``rx_ack_valid_i``, so a die that has already dropped its up flag
still takes the acks in the peer's last flits. At a peer reset the peer's first training message on the
sideband can overtake those flits, and the acks must count until the cold link-up. ``ag_flit`` raises
``rx_ack_valid_i`` with the own up flag clear only while the receive lanes are still in the flit mode that
ran on from the up state, and for three cycles after, which covers the verdict of a flit whose last beat came
as they stopped. The lanes always stop before the pattern step. Without this gate, a reset peer that enters
link-up well after the survivor cold-starts at once and sends flits that ack sequence 0, which would reach the
survivor before its own cold start and retire its unacked flits across the wrap through 0. A header nak restarts only
with ``rx_hdr_valid_i``. Nak words are registered whatever the own up flag, because a nak word also
acknowledges every flit before its sequence. One that arrived with the up flag clear only moves O (and
``send_q`` if it passes it). It never restarts, so no resend starts before the link is up, and the restart at
the next warm link-up is the only one. A peer that sends a nak word and resets before its next header thus
leaves the survivor dropping only the flits it had not received.

Events are registered as they arrive (the IN stage) and applied one per cycle in the next cycle (the K stage)
in this order: the link-up ack, a nak word, a replay timeout, a header. A header registered together with
another event stays in its IN register and is applied in the next cycle, unless a newer header replaces it.
It can carry the last ack before a peer reset, so dropping it would make the survivor count a flit that the
peer had received as dropped. K classifies the
sequence against O and N as the specification sets out, moves O, and on a restart sets ``send_q``,
invalidates the staged flit and stops the fetch in progress. ``send_q`` has one writer with this priority: a
restart, then an ack beyond ``send_q``, then the increment of a take.

The link-up ack is registered in the cycle ``up_flag_i`` rises and applied by K in the next, so ``send_q``
and the stage are right from the second cycle. Until then ``send_q`` can still name the flit after the last
one sent, and a resent flit fetched before the link dropped can still be staged. ``tx_up_o`` therefore
rises in the second cycle, and the send path neither sets the up flag nor chooses payload before it. We
did not bypass the IN stage for the link-up ack, because ``send_q`` would then still change one cycle after
the rise and the send path would need the hold anyway. The first flit with the up flag can thus come one
flit time later than the rise allows, and so can the peer's commit.

The fetch reads the four beats of flit ``send_q`` into a staging register while ``send_q`` differs from N
and no store is running. It then reads beats 0 and 1 of flit ``send_q + 1``, if that flit is also to be
resent, into two early registers and waits for the take. At the take the early beats move to the staging
register, and beats 2 and 3 are read in the next two cycles, so the next flit is staged four cycles after
the take. This is one flit time at x16, and resent flits leave at every choice at all three widths. A beat
of the next flit that arrives in the cycle of the take is written straight into the staging register. A
store takes the port whenever it comes and the fetch resumes after it. The first flit after a restart is
staged four reads and one cycle after the fetch starts.

We kept the one-port ``ag_ram_1p`` of 128 x 512. A second port would not help, because the four reads
alone fill a flit time at x16, and a 1,024-bit read would need a 64-word macro, which the wrapper does not
map. The early registers add 1,024 flops without reset.

A cold start copies N into the drop walk and clears the state. K applies nothing in the cycle of the cold
start, so a header or nak word still in its IN register then, or arriving in that cycle, would be lost, and it
can carry the peer's last ack before a reset. The walk therefore starts at the furthest of O and those acks
that lies inside the window. The walk then gives the counts of one
unacked flit per cycle on ``drop_stream_o`` and ``drop_coh_o``. ``tx_new_ok_o`` stays low until it ends, so no
new flit overwrites a count not yet read.

Receive side
~~~~~~~~~~~~

E and the nak state change in the cycle after ``rx_hdr_valid_i``. A payload header with sequence E advances E,
clears naking and pulses ``tx_nak_cancel_o``. The deframer checks the up flag when it accepts the flit, and E
advances even if the up flag has dropped in between. Otherwise a flit delivered just as a retrain starts would
be accepted again from the replay after the warm link-up (``replay_ber_x16`` found this). A header ahead of E by 1 to 32 starts naking if it was not, and
pulses ``tx_nak_req_o``. The nak timer restarts at every request and requests again on expiry. Naking also
clears at every rise of ``up_flag_i`` and at a cold start.

Latencies
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Path
     - Cycles
   * - ``rx_hdr_valid_i`` to ``rx_expected_seq_o``, ``ack_*_o``, ``tx_nak_req_o``
     - 1
   * - ``rx_nak_valid_i`` or ``rx_hdr_valid_i`` to O, ``tx_idle_seq_o`` and ``tx_new_ok_o``
     - 2
   * - ``rx_nak_valid_i`` (restart, no store running) to ``replay_valid_o``
     - 7
   * - ``replay_take_i`` to the next ``replay_valid_o`` (no store running)
     - 4
   * - ``tx_new_take_i`` to ``tx_next_seq_o`` incremented
     - 1
   * - replay timer expiry to restart applied
     - 2
   * - ``up_flag_i`` rise to link-up ack applied and ``tx_up_o`` set
     - 2
   * - ``cold_start_i`` to the first ``drop_*_o``
     - 2

With the send path's own latency, a nak word that reaches ``ag_replay`` at x16 gives the first resent word on
the lanes within 7 + 3 + 1 + 4 cycles (staging, wait for the choice, marker, choice to launch), plus up to
3 cycles for a store in progress.

Assertions: N - O at most 32, ``send_q`` within O to N, the RAM never written and read in one cycle, reads
only of unacked flits while replaying, stores only after a take and in beat order, a take only of a staged
flit after all four of its reads, one event applied per cycle, no restart from a nak word that arrived with
the own up flag clear, ``tx_up_o`` only after the link-up ack has left K, nak requests only while naking and
cancels only after a request, E never moved but by an accepted flit or a cold start, a new flit only into a
slot whose flit is acknowledged, a resent flit carrying the sequence of ``send_q``, and a restart from every
replay timeout that meets no link-up ack or nak word.

ag_arb and ag_rxbuf
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``ag_arb``
     - output stage towards ``ag_flit``, credit kinds a queued message needs, link credit message policy, pick
       order
   * - ``ag_credit_tx``
     - sender mirror of one far store (reservations, shared pool, caps, bubble rule), instantiated once per
       kind
   * - ``ag_credit_rx``
     - the twelve owed counters, header return and link credit message contents
   * - ``ag_wrr``
     - weighted round robin over the data classes
   * - ``ag_rxbuf``
     - receive buffer, a head store with one linked list per class and a data store

Receive buffer
~~~~~~~~~~~~~~

The head store is a 256 x 128 ``ag_ram_1r1w`` (four ``fakeregfile_128x64``, two deep and two wide) and the
data store a 256 x 512 ``ag_ram_1r1w`` (sixteen macros, two deep and eight wide). The links of the class lists
are a third ``ag_ram_1r1w``, 256 x 64 (two macros, 17 bits of each word used). The word of a head entry holds
the next head entry of its list, together with that next entry's data pointer and data flag. The rest is
flops:

* a free map of 256 bits for each store, one bit per idle entry,
* per class the first and the second entry of its list, each with its data pointer and data flag,
* per class the tail entry, the head count and the data count.

A write takes the lowest idle entry of the head map and, for a data message, the lowest idle entry of the data
map. The lowest entry is found by a tree of pairwise choices, eight levels deep. The head RAM gets message bits
127:0 and the data RAM bits 639:128 in the same cycle, and the link to the new entry is written into the word
of the class's tail.

A read takes the first entry of the picked class and reads both stores in the same cycle. Their addresses come
straight from per-class flops through one nine-way mux. The head entry and its data entry (if any) are marked
idle at once, and a freed entry can be written again from the next cycle, so the stores never see a read and a
write of one address. One write and one read take place every cycle, and the read latency is the same for
every class.

We keep two entries of each list in flops, so that the list walk does not add a cycle to the read. A read moves
the second entry to the front and reads the link RAM at the second entry to fetch the third. The RAM delivers
it in the next cycle, when it stands in for the second entry of that class (``second_pending_q``) and is
loaded into the flops. A class read in back-to-back cycles therefore takes its new second entry from the RAM
output, which also drives the link read address of that cycle. The macro's library gives 218 ps from clock to
output and 50 ps of address setup, and the RAM output passes one 2:1 mux more than the flops that address the
stores, ahead of the same nine-way pick mux. The path has not been timed by ``make synth`` yet.

The link RAM is read only for a list of three or more entries. The word being read then belongs to the second
entry and the link write goes to the tail, so the RAM never reads and writes one word in a cycle. An append
that leaves its list with one or two entries after the cycle's read goes straight into the first or the
second entry flops.

The layout flow's synthesis of ``ag_rxbuf`` alone (its ``synth`` step with ``syn/pnr/config.mk`` and
``SYNTH_HIERARCHICAL=1``) gave these figures, against the same run on the earlier free rings and flop link
arrays. The last ``make synth`` ran before this change.

.. list-table:: ``ag_rxbuf`` after synthesis, ASAP7
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Free maps and link RAM
     - Free rings and flop links
   * - cells of its own
     - 9,993
     - 54,829
   * - flops of its own
     - 1,747
     - 9,555
   * - area of its own
     - 1,414 um²
     - 7,669 um²
   * - cells with wrappers and macros
     - 14,582 (22 macros)
     - 58,994 (20 macros)
   * - area with wrappers and macros
     - 8,090 um²
     - 13,737 um²

Unit contract
~~~~~~~~~~~~~

This is what the ``ag_rxbuf`` testbench may rely on. Sizes and ``RxBufRdLat`` come from ``ag_pkg``.

.. list-table:: ``ag_rxbuf`` ports
   :header-rows: 1
   :widths: 24 8 16 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - clock, asynchronous active-low reset
   * - ``flush_i``
     - in
     - logic
     - empty both stores (cold start)
   * - ``wr_valid_i``
     - in
     - logic
     - write one message this cycle
   * - ``wr_msg_i``
     - in
     - ``msg_t``
     - the message, class in bits 3:0 and length in slots in bits 6:4
   * - ``rd_class_ready_i``
     - in
     - 9 bits
     - class ``c`` may be read this cycle
   * - ``rd_first_i``
     - in
     - 9 bits
     - classes read ahead of the round robin (deterministic stream release)
   * - ``rd_valid_o``
     - out
     - logic
     - ``rd_msg_o`` holds a message read out
   * - ``rd_msg_o``
     - out
     - ``msg_t``
     - the whole message, bits 639:128 zero for a one-slot message
   * - ``freed_head_o``
     - out
     - 9 bits
     - pulse, a read of class ``c`` freed a head entry
   * - ``freed_data_o``
     - out
     - 9 bits
     - pulse, a read of class ``c`` freed a data entry
   * - ``head_used_o``, ``data_used_o``
     - out
     - 9 bits each
     - entries in use in each store, 0 to 256
   * - ``class_heads_o``, ``class_data_o``
     - out
     - 9 x 9 bits each
     - entries of each store held by class ``c``
   * - ``overflow_o``
     - out
     - logic
     - pulse, a write was dropped because a store was full

Rules:

* Counts. All counts and the used outputs are registered. A write in cycle ``t`` counts from cycle ``t + 1``,
  and a read picked in cycle ``t`` leaves the counts from cycle ``t + 1``. ``head_used_o`` equals the sum of
  ``class_heads_o`` and ``data_used_o`` the sum of ``class_data_o`` in every cycle.
* Writes. A message of class 0 to 8 is written when ``wr_valid_i`` is high and ``flush_i`` is low. A message
  longer than one slot is a data message and takes one data entry besides its head entry. A write that finds
  the head store full, or a data message that finds the data store full, is dropped whole and
  ``overflow_o`` pulses in the next cycle. Fullness is judged on the registered counts, so a write in the cycle
  in which a read frees the last entry is still dropped. Writes of class 9 to 15 are not allowed (an assertion
  fires).
* Read pick. In each cycle without ``flush_i`` one class is picked among those with ``class_heads_o`` nonzero
  and ``rd_class_ready_i`` set. If any such class has ``rd_first_i`` set, the pick is made among those only.
  Within the chosen set the pick is round robin: the first class above the last class picked, wrapping from 8
  to 0. The pointer starts at class 8 after reset and after a flush, so class 0 comes first.
* Read timing. A read picked in cycle ``t`` gives ``freed_head_o`` (and ``freed_data_o`` for a data message)
  for its class in cycle ``t + 1`` and ``rd_valid_o`` with the message in cycle ``t + 2`` (``RxBufRdLat``).
  ``rd_valid_o`` is high for exactly one cycle per read. A message written in cycle ``t`` can be picked from
  cycle ``t + 1`` on.
* Order. Each class delivers its messages in the order they were written, whatever the other classes do.
* Flush. In a cycle with ``flush_i`` high the write is ignored and no read is picked. From the next cycle both
  stores are empty. Reads picked before the flush still complete, with their freed pulses and ``rd_valid_o``.
* Reset. After reset both stores are empty. ``rd_msg_o`` is undefined while ``rd_valid_o`` is low.

Assertions in the unit: known write class and length, occupancy of each store equal to the sum of its class
counts and to its size less the idle entries of its free map, class counts within the store size, a one-hot
read pick of a non-empty ready class, no read and write of one entry in any of the three RAMs, a data flag
exactly for the data messages, read data two cycles after the pick, one-hot freed pulses, a data pulse only
with a head pulse of the same class. The second entry of every list of two or more entries equals the link of
its first, whether it is taken from the flops or from the link RAM, and at most one class waits on the link
RAM.

Credits and arbitration
~~~~~~~~~~~~~~~~~~~~~~~

``ag_credit_tx`` mirrors one far store. ``ag_arb`` instantiates it twice, for head credits and for data
credits. Each keeps per class the free reserved credits and the shared entries in use, and the free entries
of the pool, all 9 bits wide. It is loaded from its half of ``peer_adv_i`` at the cold start. ``ag_arb``
splits the returns by kind before they reach the mirrors: header code ``c`` below 9 returns head credits of
class ``c`` and, for classes 1, 3 and 5, as many data credits, and codes 9 to 11 return data credits of
classes 6 to 8. The link credit message adds its twelve counts in the same way. Header and link returns may
arrive together and are added per class after one register stage.

To keep the pool and cap compares off the arbiter path, each mirror registers flags of its refilled state
(reserved at least one and two, shared use one and two below the cap, pool free at least one, two and three).
The next cycle combines them with the class of the one message taken in between from that store. The result
is exact, and an assertion compares it every cycle with the direct formula, so a class with credits can send
in every cycle. ``ag_arb`` makes a class eligible when its head credit is available and, if its queued
message is longer than one slot, its data credit too. A data take goes to the data mirror only for such
messages.

``ag_arb`` has one registered output stage, loaded whenever it is empty or being taken. The stage is shown on
``pick_valid_o`` whenever it holds a message, the link is up and no flagged beat goes ahead of it. Whether it
is taken follows from the packer's answers by the rule given under ``ag_flit`` (Transmit): the message fits
``pack_slots_free_i``, a link credit message needs ``pack_link_ok_i``, and a dropped spare message is never
taken. The packer applies the same rule on its side and reports the result on ``pick_placed_i``, which the
arbiter only checks. ``pick_spare_o`` tells the packer which staged message the arbiter would drop. The
room the arbiter plans with is the packer's free slots less the message being taken (free-after). A class
waits when its queue head is valid and it has the credits it needs. A waiting class is a candidate when its
message fits the free-after room and the round robin leaves it open. With no room left every waiting class
fits the next flit. The link credit message is picked first when its policy allows, and the weighted round
robin serves the rest. The stage marks a link message picked
for spare room. If the packer then shows more than four free slots while the message is still staged, its flit
has closed or gone to the sender. When a registered flag shows that a class with its credits had a message
waiting in the cycle before, the stage drops the message and hands its twelve counts back to the owed
counters. Otherwise the message opens the next flit. An urgent link message is never dropped.

The round robin gives class ``c`` up to its weight of picks per round and moves its pointer past every grant,
so classes interleave within a round. The round ends only when no waiting class has picks left, whether it
fits or not. Until then only classes with picks left are open, so a five-slot class that meets a flit tail
keeps its picks for the next flit even when the tail then stays empty. ``ag_wrr`` forms the open set from the
waiting set and its own registers, and ``ag_arb`` masks the candidates with it. The waiting set comes from the
queue heads and the credit mirrors, not from the packer's free slots, so the mask joins the candidates beside
the fit check rather than after it.

Owed counts are 9 bits per credit code and rise two cycles after a read is picked. The header return (most owed
code, ties to the lower code, at most 255) and both link message triggers are registered from the previous
cycle's counts and held low for one cycle after any decrease, except for an offer kept over a link take as
described below, so a registered count is never above what is owed. A header take while the return is invalid
carries nothing. The flit sender may decide on a payload flit for its header credit alone
(``hdr_credit_chosen_i``) and take the credit a cycle later. An offer valid in the cycle of the choice is
still valid at the take, so an empty payload flit never goes out.

A spare-room link message, and any link message taken in the cycle a payload flit is chosen, leaves a valid
offer that is not being taken owed and carries only the rest of that counter. ``ag_arb`` tells the two kinds
apart on ``link_spare_i``. The offer is then held (``kept_q``), valid and unchanged, until a header takes it,
so the amount left out goes out in the next payload flit, which can be the link message's own flit. An urgent
message taken in any other cycle carries every owed count (each at most 255), the held offer included, and the
offer lapses for a cycle. A link message taken while no offer is held carries every owed count, less the amount
of a header take in the same cycle. The link counts are formed from registers only.

While the stage of ``ag_arb`` holds a spare-room link message (``stage_spare_q``, on ``link_pending_i``), the
header registers are not loaded. The message can still be dropped and its counts owed again, and a header
formed from the counts left after its take would return a smaller counter or nothing. An offer held when the
message was picked stays until a payload flit takes it, and after that take no new offer is formed until the
message has been placed or dropped. ``link_multi_o``, the spare-room trigger, is raised for the next cycle only
when the header return will be valid in it and no payload flit is chosen in this cycle, whose take would fall in
it. Every spare-room pick therefore meets an offer that is not being taken and leaves it behind, and no header is
formed from counts that a staged message has taken.

.. list-table:: Latencies
   :header-rows: 1
   :widths: 70 30

   * - Path
     - Cycles
   * - queue head granted to ``pick_valid_o``
     - 1
   * - ``rx_msg_valid_i`` to earliest ``rx_valid_o``
     - 3
   * - read pick to ``rx_valid_o`` (``RxBufRdLat``)
     - 2
   * - read pick to owed count
     - 2
   * - read pick to ``hdr_credit_*``
     - 3
   * - credit return at the input to usable by a pick
     - 2

``tx_ready_o`` is the grant of the cycle in which a class is loaded into the stage. It depends on
``tx_valid_i`` and on the packer's answers (``pick_ready_i``, ``pack_slots_free_i``, ``pack_link_ok_i``)
within the cycle, as it must for a queue head to leave once per cycle. ``pack_slots_free_i`` is a packer
register. ``pick_ready_i`` and ``pack_link_ok_i`` are decoded in the packer from its images and from
``choice_due``, which ``ag_flit_send`` decodes from its beat counter, wait counter, beat valid flag,
``flit_en_i`` and the choice delay of the width. The paths across unit boundaries on the transmit side
therefore run one way in each cycle:

* From the registers of ``ag_flit_send`` through ``choice_due`` and the kept-room decode of the packer, and
  from the packer's own registers, through the room and fit checks, the round robin and the credit takes into
  ``ag_arb``'s own state and the pop of the ``ag_proto`` queues. This path crosses three unit boundaries
  (``ag_flit_send``, ``ag_flit_pack``, ``ag_arb``, ``ag_proto``).
* From the ``ag_proto`` queue heads and the arbiter's stage through ``pick_valid_o`` and ``pick_msg_o`` into
  the packer's images. Nothing the packer computes from the pick returns to ``ag_arb`` in the same cycle.
* From the registers of ``ag_flit_send`` and the packer's message count through the payload choice
  (``hdr_credit_chosen_i``) to the amount that a link message leaves out in ``ag_credit_rx``, which ends in
  the owed counters and the arbiter's stage, and to the spare-room trigger register.

The queue heads of ``ag_proto`` come from flops, and their pop depends on them within the cycle as in any
valid and ready handshake. One path does return to ``ag_proto``: a flagged beat taken on the kept path in
cycle t lowers ``det_slot_o`` of ``ag_flit`` in the same cycle, which ``ag_stream`` registers as its
acceptance for cycle t + 1.

Sizing
~~~~~~

A class runs at full rate only while its credits cover the credit round trip L, from the pick to the cycle the
returned credit can be used again. Before the stores were split, a ``rate_x4`` run at a one-way delay of 41
cycles showed L = 180 at x4 (84 cycles from the pick to the far buffer, under 1 in the buffer, 27 owed at the
far die and 69 on the way back), which three one-slot classes could not cover from 128 five-slot entries. With
the split stores and 132 head credits, a one-slot class alone at the 40-cycle wire plus 96 UI of skew reached
0.986 messages per cycle at x16, so L is about 134 cycles there. With the wire counted to the most skewed lane
(3 cycles less each way) it reached 1.000, 0.900 and 0.710 at x16, x8 and x4, which puts L near 147 at x8 and
186 at x4.

We size the defaults on these figures:

* A one-slot class alone at x16 needs about L head credits. Reserved 4 plus a head cap of 140 gives 144, which
  leaves about 7% over L. A data class alone needs about 0.75 L of each kind, about 100, under the 112 data
  credits (reserved 4 plus a data cap of 108).
* The three coherence classes at x4 need about 0.94 x 186, so 175 head credits, out of up to 232 (the head pool
  and their reservations).
* A stalled one-slot class holds at most 144 head entries, which leaves 80 of the head pool. A stalled class
  whose messages always carry data (W, R, stream) holds at most 112 data entries and as many heads, which
  leaves 124 data and 112 head entries of the pools. A single running class can then hold at least 83 head
  and 107 data entries (one less for a request class, because of the bubble), and several running classes
  hold more. A class that ran at rate r before the stall needs r L / 2 entries to keep half of it. That is at
  most 72 for a class alone, because r L never exceeded its 144 credits, and about 87 for the coherence
  classes together at x4.
* A stalled W also holds the AW messages of the bursts it blocks, 18 heads in ``axi_w_stall``. With a data
  cap of 128 the two left 0 to 3 entries of the head pool while the R, stream and coherence classes ran, fewer
  than the two a request class needs, so the responses took the last entries and the coherence snoops fell
  to 40% of their rate. The cap of 108 leaves about 20 more entries in the pool.

Assertions: in ``ag_credit_tx`` a one-hot take only with a credit, eligibility equal to the direct formula,
reservation, cap and pool bounds, pool conservation, returns within what is outstanding, the bubble kept after
a shared request take, no take during a load. In ``ag_credit_rx`` a nonzero header count within the owed count
and of a code 0 to 11, one-hot freed head pulses and a freed data pulse only with the head pulse of its class, a
link take only while a count is owed, no owed counter saturation, owed counts within the store size, an offer
kept valid and unchanged over a link take that keeps it (``OfferKeptOverLink``) and then until a header or an
urgent take (``OfferKeptUntilTaken``), no offer after any other link take (``OfferLapsesOverLink``), a valid
offer that is not being taken whenever ``link_multi_o`` is high (``SpareLeavesOffer``), a spare-room take that
keeps the offer and carries a count (``SpareTakeKeeps``), while a spare-room message is staged an offer that
stays unchanged unless it is taken (``NoOfferWhilePending``) and none after a take (``PendingTakeEmpties``), a
header take after every choice, and known valid and take signals. In ``ag_wrr`` a one-hot grant only to an
open requester, a grant whenever an open requester is there, and requesters only among the waiting
classes. In ``ag_arb`` no store overflow, a pick only while the link is up and the message
fits, a link message taken only with ``pack_link_ok_i``, a drop only of a spare link message flagged to the
packer, no stage transfer beside a kept pick, the packer's ``pick_placed_o`` equal to the arbiter's own
transfer (stage taken or kept pick taken) in every cycle and low when a spare message is dropped with no
kept pick beside it (``PlacedMatchesTransfer``, ``DroppedNeverPlaced``), the stage held until taken, one-hot ``tx_ready_o`` only with
``tx_valid_i``, queue heads of the right class and length, a data take only for a message longer than one
slot, and a link message only with room.
In deterministic mode ``ag_arb`` also asserts a kept pick only of a flagged stream head, a bank within its
depth that holds a credit for every kept pick, no bank fill together with a round-robin pick, and one path at
a time for the stream.

Deterministic mode adds a share tier between the link message and the round robin, and a path around the
stage. The tier keeps a bank of up to ``StreamBankDepth`` (4) stream credits of each kind, taken from the
mirrors one per cycle while the die is in deterministic mode and the stream is eligible. A fill uses the take
port in cycles the round robin leaves free, and goes ahead of the round robin only while the bank holds fewer
than two credits. Fills that always went first fell in the cycles after the kept slots were used, which are
the cycles in which the other classes can be picked, and halved their rate in ``det_send_x16``. ``ag_stream``
accepts a flagged beat only while the bank covers it, so the beat never waits for a credit. A flagged beat at the queue head skips the round robin and the stage: it is offered from the queue head
with ``pick_kept_o``, uses a bank credit, and goes ahead of the staged message, which waits a cycle. The round
robin leaves the stream out while its head is flagged, and the flagged path waits while the stage holds an
unflagged stream message, so beats keep their order. Outside the mode the bank is handed back to the mirrors as
a return once no flagged beat is left, in a cycle without a link credit message so that the return sum cannot
overflow. A cold start empties it with the mirrors. The bank takes reserved credits first, so with the default
configuration it holds the stream's own reservation and leaves the shared pools to the other classes. With a
stream reservation below four it holds up to four entries of the pools that the other classes cannot use
while the die is in deterministic mode.

The release pulls of the receiving side enter the buffer through ``rd_first_i`` (see Release).

ag_proto
--------

Each port direction has its own class, transmit queue and output FIFO, so a stalled consumer holds up only its
own class. The queues are ``ag_msg_fifo`` instances, small flop FIFOs with flush and a count of the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 28 20 20 20

   * - Class
     - Port
     - Transmit queue
     - Output FIFO
     - Message
   * - 5
     - AXI4-Stream
     - 4 beats
     - 4 beats
     - five slots
   * - 6
     - coherence request
     - 2 messages
     - 4 messages
     - one slot, or five with data
   * - 7
     - coherence snoop
     - 2 messages
     - 4 messages
     - one slot, or five with data
   * - 8
     - coherence response
     - 2 messages
     - 4 messages
     - one slot, or five with data

The input ready signals are flops, set from the previous cycle's link state, enable, cold start and the queue
count after that cycle's transfers. A beat or message accepted in cycle t is offered to ``ag_arb`` in t + 1. An
AXI or coherence class takes messages from the receive buffer only while its output FIFO has room for three
more, which covers the messages already picked during the ``RxBufRdLat`` cycles of the buffer read. The stream
counts its reads in flight instead (see Release).

At a cold start the stream input drops its queue and any beat accepted in that cycle, and a register remembers
an open input packet so that its tail is accepted and dropped through TLAST. On the output a settle counter
waits ``RxBufRdLat`` cycles for reads picked before the cold start. If the last beat written was not a TLAST,
an abort beat with the held TID and TDEST follows once the FIFO has drained, and the class takes nothing from
the buffer until the abort beat has been taken. The coherence classes drop their queues and count them, and
keep their output FIFOs.

Assertions: valid and data held on every output until taken, queue offers held and stable while not taken, no
take from a queue in the cold start cycle, output room kept, abort beats only for an open packet, no
acceptance while closed, received messages of the right class and length, a flagged beat accepted only with
every deterministic condition of the cycle before, and never behind an older beat in the queue while the link
is up.

A stream beat takes its deterministic flag from ``CTRL.det_mode`` and its due time from bits 31:0 of the time
counter plus ``DET_N``, both as they stand in its acceptance cycle. In deterministic mode ``s_axis_tready_o``
also needs the conditions given under Deterministic bounds.

AXI4 bridge
~~~~~~~~~~~

The subordinate port is ``ag_axi_sub`` with two ``ag_axi_track`` instances, one for reads and one for writes.
The manager port is ``ag_axi_mgr``. Both keep the AXI fields in compact queue entries and build the messages
at the queue outputs.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Port
     - Transmit queues
     - Receive queues
     - Other state
   * - subordinate
     - AW 2, AR 2, W 4 beats
     - R 4 beats, B 4
     - 32 + 32 trackers, 32 owed-W entries, R and B output registers
   * - manager
     - R 4 beats, B 4
     - AW 4, AR 4, W 6 beats
     - 8 owed-W bursts, AW, AR and W output registers, due counters

A tracker holds the ID, length and beats given, and sits on two linked lists in flops. The age list (head,
tail, next and previous pointers) keeps acceptance order and lets a transaction leave from the middle in one
cycle. The ID list (head and tail flags and a next pointer) keeps request order per ID. A response beat is
matched by comparing its ID with the 32 ID heads, of which at most one is valid. A new request finds the tail
of its ID the same way. Neither list is searched. SLVERR completion walks the age list from its head, and the
oldest transaction is always the head of its own ID, so abort beats and normal beats update the trackers
through the same match.

Assertions of ``ag_axi_track``: allocation only with room, every response beat matched to one ID head and
never past its length, the count equal to the valid trackers and ``room_o`` to a count below the depth, the
head valid and the head of its ID. In simulation a stamp per tracker checks that the tracker freed is the
oldest of its ID and that the head is the oldest of all.

Trackers are updated when a beat is loaded into the R or B output register, not at the handshake. A loaded
beat is already committed to the port, which lets the abort walk give one beat per cycle, and a beat that is
on the port at a cold link-up completes unchanged.

The owed-W queue of the subordinate holds the length and tracker of every write whose W beats are not all in,
in AW order. ``s_axi_wready_o`` needs an entry, so a W beat never arrives ahead of its AW. The SLVERR B of an
aborted write waits until its tracker is no longer at the head of this queue.

The manager loads an AW into its output register and pushes the burst length into its owed-W queue in the same
cycle. W beats load only for the burst at the head of that queue, so the first W beat shows one cycle after
AWVALID at the earliest. At a cold link-up the input queues are flushed and the output registers kept. A fill
flag then loads zero-strobe beats for the owed bursts, and a drain flag holds new AW and AR loads and drops
responses until the due counters (AR and AW transfers less RLAST and B transfers) reach zero.

Both ports wait ``RxBufRdLat`` cycles after a cold link-up, dropping messages picked before it.

Release
~~~~~~~

The receive half of ``ag_stream`` is ``ag_time_release``. It keeps a FIFO of four beats in flops, each with
its deterministic flag and due time, and its head drives ``m_axis``. A read that arrives while the FIFO is
empty drives ``m_axis`` in its arrival cycle instead and is pushed only if it is not taken then. An unflagged
head is shown at once, as in reliable mode. A flagged head is shown while ``time_i`` minus its due time, taken as a signed 32-bit number,
is zero or more. Beats leave in FIFO order whatever their flag, so order holds across flagged and unflagged
beats, and a flagged beat that waits for its due cycle holds back every beat behind it.

A flagged beat whose due time has already passed in the first cycle it is at the head is shown in that cycle,
and ``late_o`` pulses once for it. A head that waited for its due cycle never pulses. A shown beat stays
valid until it is taken, even if a slave's counter step moves ``time_i`` back below its due time.

``m_axis_tvalid_o`` passes through the 32-bit compare of the head's due time with ``time_i``. This is the
only output of the stream port with logic beyond a multiplexer, and it keeps the release exact across a
counter step. The head is taken from the FIFO or from the read data (``rd_msg_q`` of ``ag_rxbuf``) by the
registered FIFO count, so the pass-through adds one multiplexer level to the port paths.

Reading ahead
^^^^^^^^^^^^^

The due time of a message in the receive buffer is known only after the read. The release therefore reads any
stream message as soon as the FIFO can take it, and the beat waits for its due cycle in the FIFO. Two rules
make the reads fast enough:

* Read priority. ``ag_top`` decodes every flagged stream message that ``ag_flit`` writes into the buffer.
  The release counts these messages from their write to their arrival from the read. While the count is
  above zero it sets ``rd_first_i`` of the stream class, so the buffer reads the stream ahead of every other
  class. In reliable traffic no message is flagged and the read order is the round robin.
* Exact room. Every cycle in which the ready flop is high and the buffer holds a stream message
  (``rx_stream_held_o`` of ``ag_arb``, from the registered class count) is counted as a read. The ready
  flop is set when the FIFO count of the next cycle plus the reads in flight is below four. With the
  priority set, this count equals the buffer's own picks, so the FIFO reads again in the cycle after a beat
  leaves. Without it the round robin may pass the stream over, and the count is one read too high for a
  cycle, which only delays the stream.

At a cold link-up the count of flagged messages is cleared with the buffer. Reads that arrive in the
``RxBufRdLat`` cycles after it were picked before the flush and are not counted.

.. list-table:: Release of a flagged message
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Step
   * - w
     - message on ``rx_msg_o`` of ``ag_flit`` and written into the buffer
   * - w + 1
     - stream class read first, read picked
   * - w + 3
     - ``rd_valid_o``, beat shown if the FIFO is empty and its due cycle has come, else pushed into the FIFO

``DetReleaseLat`` in ``ag_pkg`` is therefore 3, and ``ag_det_bound`` adds it to the trained minimum.

Sizing
^^^^^^

We claim that every flagged beat k written in cycle w with a due time d of at least w + 3 is shown exactly at
d, as long as the link has no errors, the sink holds ``m_axis_tready_i`` high and the beats ahead of k were
on time. A beat read in cycle t arrives in t + 2 and is shown from then on once every beat ahead has left, so
it is enough that beat k is read by d - 2. Beat k is read in the first cycle from w + 1 in which every beat
ahead has been read and the FIFO with its reads in flight holds fewer than four beats. That cycle is the
latest of three:

* w + 1, which is at most d - 2.
* The cycle after the read of beat k - 1. Beat k - 1 was read by its own due time minus 2, which is at most
  d - 3, so beat k is read by d - 2.
* The cycle after beat k - 4 leaves the FIFO. The sender accepts at most one beat per cycle, so the due times
  of k - 4 to k - 1 are four different cycles before d, and beat k - 4 leaves by d - 4. Beat k is read by
  d - 3.

An unflagged beat between flagged ones leaves no later than the due time it would have had, because its
acceptance took one cycle as well, so the argument holds for mixed streams. Four entries match the read loop
of three cycles (leave, ready and read, arrival) with one to spare. The stream share of at most two beats per flit time is
not needed for the bound. It limits the average to one beat every two cycles at x16, so in steady traffic the
FIFO seldom fills.

The bound starts at the first flagged message. Unflagged stream messages that still wait in the buffer when
it is written are read ahead of it, so the first flagged beats after a change to deterministic mode can be
late if the stream's reads were behind in reliable mode.

Assertions: valid and data held until taken, reads in flight plus FIFO count within the four entries, every
arriving read counted two cycles before, no flagged beat shown before its due cycle, a flagged beat one cycle
before its due shown in the next cycle while the counter advances by one, a late beat shown at once and
counted once, priority only with a flagged message counted, no wrap of that count, abort beats only for an
open packet.

The release is tested with a real ``ag_rxbuf`` in its own bench (``make test-unit-release``), which is
described in the verification notes under Stream release bench.

ag_regs
-------

The APB slave samples read data and the error flag in the setup phase and drives them from flops in the access
phase, so ``prdata_o`` has no path from ``paddr_i``. ``pready_o`` is a flop that is low in reset and rises at
the first clock edge after the internal reset is released. A transfer whose setup phase fell inside reset
therefore samples again in its wait state. Writes act in the access phase. The ``CTRL.retrain`` write becomes
a one-cycle ``retrain_req`` one cycle later.

The credit configuration has a pending copy written by software and an advertised copy that follows it only
in the cycles allowed by the specification, so live credit state never changes. Seven 32-bit counters and 18
16-bit marker counters saturate and clear on any write, and an event in the clear cycle is kept. The sticky
error and interrupt bits take set-over-clear priority, and ``irq_o`` is registered from them.

The mirror registers read the state flops of the two ``ag_credit_tx`` instances in ``ag_arb`` (free
reservations, shared use per class, free pool) through the read mux, with no copy in ``ag_regs``. The path is
flop to flop, from ``ag_arb`` into the sampled read data.

``ag_sideband`` owns the pins. Its transmit register loads only when empty, training first and the mailbox
second, so the pins' ready never reaches ``ag_train``. The CRC-8 is computed on the load path by an unrolled
function. The register empties one cycle after a transfer, so at most one message leaves every two cycles,
which is far above the training need. On receive, one register takes the pins and a second holds the checked
message with its dispatch (training, mailbox or drop).

Assertions: APB access after setup with a stable address, a one-cycle retrain request, the advertised credit
copy frozen while up, reserved CTRL bits zero, known ``irq_o`` and ``pready_o``, a stable transmit message
while not taken, a right CRC on every sent message, training ahead of the mailbox, one dispatch per received
message, and no mailbox send while busy.

A write of ``DET_N`` or ``STREAM_SHARE`` is checked on the written field after the byte strobes are merged in,
so bits above the field play no part. The compare against ``trained_min_i`` uses the value of the write cycle.
The deterministic settings leave the unit from flops only, in two copies one cycle apart. ``det_next_o``
carries the register values of ``CTRL.det_mode``, ``DET_N`` and ``STREAM_SHARE`` with the lowering flags
``n_lower`` and ``n_drop`` (old value minus new) registered from the access cycle, and ``ag_time`` decides
acceptance on it. ``det_cfg_o`` carries the same settings one cycle later, and the stream units flag, stamp and
keep slots with it. A write of access cycle A therefore moves acceptance from A + 2, and a beat accepted in
A + 1 still carries the old flag and due time. The register keeps the APB inputs off the acceptance path,
which would otherwise run from ``pstrb_i`` through the strobe merge and the 7-bit compare into ``ag_time``
(15 cell levels) and missed setup after global routing of the ``ag_regs`` cut.
``ERR_STATUS.det_min`` is set by a compare of ``trained_min_i`` with ``DET_N`` in two cases: four cycles after
the rise of ``STATUS.up``, by which time the bound has been registered, and in any cycle in which
``trained_min_i`` changes. ``CTRL.sync`` becomes a one-cycle ``sync_req`` one cycle after the write, and
``det_late_i`` counts in ``CNT_LATE``.

ag_time
-------

``ag_time`` holds the time counter, the sync exchange, the merge of control messages in front of ``ag_flit``
and the deterministic acceptance state. Two sub-modules do the counting and the exchange.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``ag_time_count``
     - 64-bit counter as two 32-bit halves, step by a 64-bit offset in two cycles
   * - ``ag_time_sync``
     - master sync with tag, retry and spacing, slave offset pipeline, step and acknowledge, ``synced``
   * - ``ag_time``
     - control message merge and drain wait, closures, ``det_open``, delayed register retrain

Counter
~~~~~~~

The counter is two 32-bit halves. A carry flag is registered one count early and is set exactly when the low
half is all ones, so each half needs only a 32-bit adder. A step takes two cycles. In the step cycle the low
half of count + 2 + offset is formed, which is what the low half must read one cycle later plus one plus the
offset. Its carry out, less the carry the plain count takes into the upper half in between, is 0 or 1 and is
registered. In the apply cycle the low half is loaded and the upper half adds the offset's upper half and that
bit. ``time_o`` is therefore exact in every cycle, which the ``TimeCounts`` and ``TimeSteps`` assertions check
against a 64-bit sum.

The slave forms ``t1 + D - t2`` in 32-bit halves before the step. With r the cycle in which ``ctrl_rx_valid_i``
shows the sync:

.. list-table:: Slave step pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - r
     - sync taken when the die is slave, the state is link-up or up and no step is under way
   * - r + 1
     - low half of ``t1 - t2`` and its carry
   * - r + 2
     - upper half of ``t1 - t2``, low half plus ``D``
   * - r + 3
     - last carry into the upper half, offset complete
   * - r + 4
     - step cycle in ``ag_time_count``
   * - r + 5
     - apply cycle, counter reads old count plus offset from r + 6
   * - r + 6
     - sync acknowledge offered to the merge with the tag of the sync

Sync state
~~~~~~~~~~

The master keeps a request flag, the sync being handed over, a flag for a sync on its way to the lanes and a
flag for the wait on its acknowledge. A request comes from the rise of ``up_i``, from ``sync_req`` while up,
and from the retry. The tag goes up by one for each sync built. A 12-bit timer restarts at each sync launch,
and the retry fires when it reaches 1,024 with no acknowledge of the current tag. An acknowledge with an older
tag is ignored because the tag has moved on.

A new sync is built only 64 cycles or more after the previous launch. The slave's arrival stamp is taken when
the flit leaves deskew, and the step is applied about 40 cycles later at x4 (four beats, a nak word, the
verdict and the pipeline above). A second sync arriving inside that window would carry an arrival stamp from
before the first step, and the slave would step twice. The spacing keeps syncs out of the window, which can
otherwise only be entered by two writes of ``CTRL.sync`` in quick succession. A slave would drop a sync that
arrived during a step and leave the exchange to the master's retry, but the spacing keeps that from happening,
and the assertion ``SlaveFreeAtSync`` checks it in every test.

``synced`` on the master is set by the acknowledge of the current tag and cleared when up falls or a sync
requested by ``CTRL.sync`` launches. On the slave it is set in the cycle after the launch of its acknowledge
and cleared whenever the state is neither link-up nor up. This also clears it when a training that got as far
as link-up on the slave fails before up, which the specification does not mention, and keeps a stale time base
from opening acceptance after such a failure. Both flags are also gated by the link state on their way out, so
``STATUS.synced`` falls in the same cycle as ``STATUS.up``.

Control message merge
~~~~~~~~~~~~~~~~~~~~~

One message waits in a register in ``ag_time`` and at most one is in ``ag_flit`` between hand-over and launch,
so the launch pulse (``ctrl_tx_launch_o`` of ``ag_flit``, the first word of a control flit on the lanes) always
belongs to the message in flight, and its kind (training, sync or acknowledge) is known. Training's messages
load first. A training message therefore waits behind one earlier control flit at most, which the round trip
measurement does not see because it works on stamps. Both registers are cleared while ``flit_en_i`` is low,
as ``ag_flit`` drops its own copies then.

The waiting message is handed to ``ag_flit`` only once acceptance has been closed for ``tx_drain_i`` cycles.
An 8-bit counter, saturating, counts the cycles since ``det_open`` was last high. Outside deterministic mode it
is saturated, so control flits are not held, except for the drain wait right after the mode is turned off,
which keeps the rule for beats accepted just before.

Acceptance
~~~~~~~~~~

``det_open_q`` holds the acceptance state of the current cycle and drives ``STATUS.det_open``. Its next value
leaves as ``det_open_next_o`` for the stream sender, whose ready is a register, so that both change in the
same cycle. Mode and N are taken from ``det_next_i``, the settings the stream units use from the next cycle,
so a write that changes nothing, raises N or touches another field of ``CTRL`` leaves acceptance as it was. The
next value is low when any of these holds in the current cycle:

* The next ``det_mode`` is 0, the next ``synced`` is 0, or the next ``DET_N`` is below ``trained_min_i``. Up
  must also have been high in the cycle before, because the trained minimum of a new link-up is loaded one
  cycle after the rise of up, and a slave can be synced in the link-up state already. The next ``synced``
  comes from ``ag_time_sync`` before its flags are registered, so acceptance opens in the cycle in which
  ``STATUS.synced`` rises and is closed in the cycle after the launch of a sync requested by ``CTRL.sync``, in
  which the flag falls.
* ``n_lower`` of ``det_next_i``, a write one cycle before that lowers N, or the timer it loads with
  ``n_drop - 1`` still running. Acceptance is then closed for exactly ``n_drop`` cycles from the one that uses
  the new N. A second lowering inside the closure keeps the later end.
* A register retrain of this die or of the peer, from the request or the peer's leave message until the link
  state drops (see Register retrain below).
* A control message is loading into the merge register, waits there or is in ``ag_flit`` before its launch.
* ``tx_new_ok_i`` from ``ag_flit`` is low, so a replay holds new payload flits back. After a warm retrain the
  flits sent before it go out again first, and a beat accepted behind them would be late. This also covers
  the slave, whose acknowledge can leave between resent flits.

The drain wait before a control flit counts closed cycles of ``det_open_q``, which are the cycles in which the
stream port accepted nothing.

Register retrain
~~~~~~~~~~~~~~~~

The leave handshake of the specification runs in ``ag_time``, and its two messages take the merge after
training's and before the sync unit's. Both dies keep the same state, one side for their own request and one
for the peer's.

* Own request. ``CTRL.retrain`` in deterministic mode or in up sets ``retrain_wait_q`` and loads an 8-bit
  timer with the due wait, N plus the running lowering timer (0 outside deterministic mode). In up it also
  asks for a leave message and clears the answer flag. ``retrain_req_o`` goes to ``ag_train`` when the timer
  is down to 1 and the ready has arrived, up has fallen or a 1,024-cycle timer from the request has run out.
  A request outside up and outside deterministic mode passes straight through, as before.
* Peer's request. A leave message in link-up or up sets ``peer_hold_q`` and loads a second timer with the same
  due wait. At 1 the ready message is offered once. The hold clears when the state leaves link-up and up.

Both messages wait in the merge for the drain, so each goes out behind every beat accepted before it, and the
ready leaves only after the peer's own beats are due. A ready that arrives when no leave was sent is ignored.

Assertions: a counter that counts by one or steps by exactly the offset, a step carry of 0 or 1, no step while
one is applied and a held offset, one control message in flight and launches only for it, a stable waiting
message, acceptance closed while a control message waits or flies and during a retrain wait, acceptance only
when synced and in deterministic mode and not below the trained minimum, an open cycle that uses the N decided
for it, closed for ``n_drop`` cycles after a lowering write, single-cycle retrain requests, training's message
ahead of a sync, one role at a time in ``ag_time_sync``, an acknowledge only after a step, a held sync while
not taken, synced flags that clear after a link drop and the sync spacing.

Deterministic bounds
~~~~~~~~~~~~~~~~~~~~

A flagged stream beat takes one fixed path on the sending die. It is accepted only in a window that the send
path computes from its next flit choice, it is picked from the queue head into the kept slots of the flit sent
next in the cycle after, and it leaves with that flit. ``ag_det_bound`` turns this path into two figures at
every rise of ``STATUS.up``: the transmit drain bound, which ``ag_time`` waits out before a control flit, and
``TRAINED_MIN``. Both are registered and zero until the first link-up.

Whether the die is in deterministic mode in cycle t + 1 is known in cycle t from ``det_mode_next_i``, the mode
that the stream uses from cycle t + 1. When it is, ``s_axis_tready_o`` is set for cycle t + 1 only when, in cycle
t, the reliable-mode rule holds and besides:

- ``det_open_i`` is high, which is ``det_open_next`` of ``ag_time``, the acceptance state of cycle t + 1,
- nothing older than the beat accepted in t is left in the queue, and no unflagged stream message is in the
  arbiter's stage, in the packer or leaving the queue in t,
- the stream bank holds a credit for that beat and one more,
- ``det_slot_i`` is high.

The send path keeps the number of cycles to its next flit choice. At a choice it is set to the flit time W, one
more when a marker goes ahead of the flit just chosen, and it counts down from there. Nothing but a nak word can
move a choice later, and the count then waits at zero. A beat accepted in t + 1 is picked in t + 2 and joins
the next choice if that lies later, so ``det_slot_o`` is high while the count lies in 3 to k + 2, where k is the
number of kept slots still free in the flit sent next, at most ``STREAM_SHARE``. Each flit therefore gets at
most k flagged beats, which always find their kept slots, and the die accepts at most ``STREAM_SHARE`` beats
per flit time. We keep the window at the end of the flit time because a beat accepted earlier would only wait
longer for the same flit.

The kept slots are normally all free when the window opens, because beats of the window are picked after it.
The exception is a warm retrain. A flagged beat accepted before the link dropped can sit in a kept slot of a
packed flit that was not yet sent, and it leaves with the first new payload flits after the replay. Counting
the keep instead of the free slots let a new beat find no kept slot, wait a flit in the queue and arrive a flit
time late (``det_x4`` on seeds 403 and 442). A beat that waits in the queue also breaks the rule that nothing
older is queued at an acceptance, which the ``FlaggedNeverQueued`` assertion of ``ag_stream`` caught on seeds
441 and 443.

A second exception comes from the pacing. A flit of m messages keeps the next payload choice m cycles after its
own, which at the flit's own width is never more than the flit time W. A flit packed at a narrower width,
resent or still in the packer after a warm retrain to a wider one, can carry more (up to 8 at x16 and 15 at
x8), and its pacing then holds the next choice back by one flit time. A beat accepted in that choice's window
would launch W cycles late. ``ag_flit_send`` therefore raises ``choice_paced_o`` when the pace counter will
still be running at the next choice (the counter above the count to the choice, or at a choice the count of
the flit that may go above W), and the window stays shut for that choice. At a choice the count is taken from
the flit that may go whether it goes or not, so the window can at most be shut for one choice too many, and
only while an over-cap flit waits.

With B the beat time (1, 2 or 4 cycles), W = 4B, D the ``RTT.one_way`` field, r bit 0 of ``RTT.rtt`` and S the
largest share (2), the terms are:

.. list-table::
   :header-rows: 1
   :widths: 42 18 40

   * - From, to
     - Cycles
     - Reason
   * - acceptance to the choice of the flit, with the place of the beat among the kept beats
     - S + 1
     - the first beat of a window is accepted S + 1 cycles before the choice and goes into the first kept
       slot, a later beat is chosen sooner by as much as it sits further back
   * - one nak word
     - 1
     - a nak word delays either the choice or the launch
   * - choice to the first word on ``lane_tx_o``
     - 4 + 1
     - transmit pipeline of ``ag_flit`` and ``ag_lane`` with a marker ahead of the flit
   * - first word to the far arrival stamp
     - D + r
     - read on the far counter, see below
   * - arrival stamp to the last beat
     - 4B - 1
     - the arrival pulse comes with the first word of the flit, and the last beat is written with its last
       word
   * - last beat to the first message on ``rx_msg_o``
     - 2
     - verdict and extraction, the flagged beat being among the first S messages
   * - ``rx_msg_o`` to ``m_axis``
     - ``DetReleaseLat``
     - release unit

The drain bound is the sum of the first three rows, 9 cycles at every width, and covers a beat from its
acceptance to the launch of its flit. ``TRAINED_MIN`` is the sum of all rows, D + r + 4B + 10 +
``DetReleaseLat``, and saturates at 255. The bound needs no knowledge of the traffic in either
direction: the other classes never take kept slots, link credit messages go only into the slots of the other
classes, and the die sends control flits only after acceptance has closed and the drain bound has passed.
Errors are not covered, because a replay or more than one nak word delays a beat past its due time, and it is
then delivered late.

The term r is not a lane effect. Due times are compared on the far die's counter, and the slave steps its
counter by ``t1 + D - t2`` with D the round trip halved and rounded down. With d1 and d2 the delays from the
master to the slave and back, the slave then reads the master's count plus D - d1. A beat from the master
therefore reaches the slave D cycles later on the slave's counter, and a beat from the slave reaches the
master d1 + d2 - D = D + r cycles later on the master's counter. Equal delays in both directions give an even
round trip and r = 0. We keep r on both dies. ``TRAINED_MIN`` is loaded at link-up, while
``CTRL.time_master`` can be written at any time, and the term costs the master one cycle only on a link whose
directions differ by an odd number of cycles.

The bound is checked in every top-level test. ``ag_det_bound`` holds, for simulation only, the due time and
the acceptance cycle of every flagged beat that has not launched, and asserts that none gets older than the
drain bound, one cycle more for each nak word after the first. ``ag_flit_send`` carries the due times of the
flagged beats of each new payload flit down to its launch (only outside synthesis), and each launched beat
finds its own entry by its due time, so a beat left over from before a retrain cannot stand in for a later
one. Beats accepted before a replay or a link drop are forgiven but kept, and they leave the list when a later
beat launches, because flagged beats launch in acceptance order or not at all. A cold link-up empties the list
with the queues. A launch without an entry is an error of its own. ``make drain-check`` plants a launch one
flit time late in a copy of the tree and passes only when ``det_min_x16`` then fails on this assertion first.

With ``DetReleaseLat`` at 3, ``TRAINED_MIN`` is D + r + 17 at x16, D + r + 21 at x8 and D + r + 29 at x4. In
the PHY model D is the delay of the latest lane (the wire plus ceil(s / 32) for its skew) plus 4 cycles, so a
``DET_N`` of 64 is reached up to D + r = 47 at x16, which is the longest wire of the specification with
96 UI of skew (``det_change`` measures 64 there), 43 at x8 (a wire of about 36 cycles) and 35 at x4 (about 28
cycles). At a 64-cycle round trip (D = 32) the trained minimum is 61 at x4. On a 2-cycle wire with up to 96 UI
of skew ``det_min_x16`` measures 26 at x16. A one-cycle wire with the latest lane at 64 UI or less gives 24
(``det_min_low_x16``), so every ``DET_N`` of the range is usable on a short, well-matched link. The runs below measured the time from acceptance to the far ``rx_msg_o``,
which the bound allows up to ``TRAINED_MIN`` less ``DetReleaseLat``.

.. list-table::
   :header-rows: 1
   :widths: 30 10 8 8 14 15 15

   * - ``make test-top TB_TESTS=``
     - Width
     - Wire
     - D
     - ``TRAINED_MIN``
     - Worst measured
     - Allowed
   * - ``det_send_x16:501``
     - x16
     - 28
     - 35
     - 52
     - 48
     - 49
   * - ``det_send_x8:502``
     - x8
     - 20
     - 26
     - 48
     - 43
     - 45
   * - ``det_send_x4:503``
     - x4
     - 1
     - 8
     - 37
     - 33
     - 34
   * - ``det_send_share1:504`` (share 1)
     - x16
     - 10
     - 17
     - 34
     - 29
     - 31

Stage budget
^^^^^^^^^^^^

Every register that a flagged beat passes from its acceptance on ``s_axis`` to the far ``m_axis`` is listed
below, in order, with the cycles it adds. B is the beat time and m is 1 when a marker goes ahead of the flit.
The last synthesis (see the synthesis notes) had no register-to-register path with less than +1,494 ps of the
3,125 ps cycle at WC, so every stage of this path had about half the cycle to spare, and the release compare
had +792 ps to the ``m_axis_tvalid_o`` port. The merges below were made on that basis. They have not been
through ``make synth``. As a check of depth only, each changed unit was mapped alone to generic gates (Yosys
``synth``, ``abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX``, ``ltp -noff``, ports counted as path ends):

.. list-table:: Longest path in generic gates, unit alone
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Before the merges
     - After
   * - ``ag_lane_rx``
     - 29
     - 29
   * - ``ag_lane_deskew``
     - 31
     - 31
   * - ``ag_lane_destripe``
     - 24
     - 31
   * - ``ag_flit_extract``
     - 29
     - 35
   * - ``ag_time_release``
     - 59
     - 65

The release figure includes the path from the FIFO read pointer through the due-time compare to the ready
flop, which the last synthesis placed well inside the cycle.

.. list-table:: Sending die
   :header-rows: 1
   :widths: 26 12 62

   * - Register
     - Cycles
     - Why it is there
   * - ``ag_msg_fifo`` of the stream class in ``ag_stream``
     - 1
     - ``s_axis`` is registered before any logic, because the port has 40% of the cycle as input delay.
   * - kept slot of the packer image in ``ag_flit_pack``
     - S
     - The beat is picked from the queue head in the cycle after acceptance and waits in the image for the
       choice. With a share of S the first beat of a window is accepted S + 1 cycles before the choice.
   * - staged flit in ``ag_flit_send``
     - 1
     - Holds header, stamp and slots for the CRC trees and the replay store. CRC0 must be ready when beat 1
       is loaded.
   * - beat output register of ``ag_flit_send``
     - 1 + m
     - Beat 0 is loaded in the cycle after the choice and waits for the lane, and for a marker.
   * - beat register of ``ag_lane_tx``
     - 1
     - Holds the beat while its words are striped at x8 and x4.
   * - ``lane_tx_o`` register of ``ag_lane_tx``
     - 1
     - Output port register.

.. list-table:: Receiving die
   :header-rows: 1
   :widths: 26 12 62

   * - Register
     - Cycles
     - Why it is there
   * - input register of ``ag_lane_rx``
     - 1
     - Input port register, and the newer half of the 64-bit window.
   * - aligned word of ``ag_lane_rx``
     - 1
     - Deskew input register, loaded from the live window at the registered offset.
   * - unmap register of ``ag_lane_destripe``
     - 1
     - Logical lanes with their marker and nak flags, loaded from the deskew read. The vote needs registered
       flags.
   * - beat register of ``ag_lane_destripe``, arrival pulse
     - B
     - Beat assembly. The arrival pulse leaves with the first word of a flit.
   * - CRC tree register of ``ag_flit_recv``
     - 1
     - The CRC of the last beat, needed for the verdict. The whole flit is collected before its messages
       leave.
   * - ``rx_msg_o`` register of ``ag_flit_extract``
     - 1
     - Unit output register, loaded in the verdict cycle when no older flit is queued.
   * - receive buffer entry and class count in ``ag_rxbuf``
     - 1
     - The message is written in w and the stream read is picked from the registered counts in w + 1.
   * - RAM read and ``rd_msg_q`` of ``ag_rxbuf``
     - 2
     - The macro gives data in the cycle after the read, and the output register keeps every output of
       ``ag_arb`` on a flop.
   * - release FIFO of ``ag_time_release``
     - 0 to the due cycle
     - Holds the beat until its due cycle. A read that finds the FIFO empty drives ``m_axis`` at once.

The nak word (one cycle) and the marker (one cycle) are not registers but can each stall the lane once between
the choice and the launch. These stages were merged or bypassed, each for one cycle on the path:

* The flit is chosen 2B - 2 cycles later at x8 and x4 (2 and 6 cycles), so the choice is always two cycles
  ahead of the lane's take of beat 0, as it already was at x16. No logic moved, only the choice cycle.
* ``window_q`` of ``ag_lane_rx``. The aligned word is taken from the live window (a 32-way barrel shift, five
  levels of 2:1 multiplexers) behind the input register. The offset search stays registered.
* The deskew output register. The 8:1 read multiplexer (three levels) and the pass-through of an empty lane
  (one level) feed the unmap AND-OR tree (five levels) and the code compares (five levels).
* The deskew FIFO entry of the latest lane. The read starts in the cycle the last lane starts, so that lane
  passes straight through.
* The control register of ``ag_lane_destripe``. The vote (a 16-input count and a compare, about 15 levels),
  framing, lock, descrambler XOR and the beat write enable with its fan-out of 512 now run from the unmap
  register in one cycle.
* The extraction queue of ``ag_flit_extract`` for a flit that finds it empty. The message multiplexer reads only
  registers (buffer, slot map, lengths), and the CRC compare gates only the valid and the queue update.
* The release FIFO register for a read that finds it empty. The head select is the registered FIFO count, so
  the port paths from ``rd_msg_q`` gain one multiplexer level ahead of the due-time compare, which had +792 ps
  to the ``m_axis_tvalid_o`` port in the last synthesis.

These were left as they are:

* A kept pick could be written straight into the staged flit in the choice cycle, one cycle less. That puts
  the kept path from the ``ag_proto`` queue head through ``ag_arb`` in front of the choice multiplexer and
  ties the choice to the pick. The packer's answer to a kept pick comes from its registers, and the pick is
  placed in the cycle it is offered, so the handshake costs no cycle on this path.
* The beat register of ``ag_lane_tx``. Removing it would move the lane's take to the last word of a beat and
  break the launch prediction of ``ag_flit_send``.
* The marker term. A marker ahead of the flit is known only one flit ahead, after the acceptance window of the
  flit has opened at x16. Arming markers two flits ahead in ``ag_lane_tx`` would let the choice absorb it.
* ``rd_msg_q`` of ``ag_rxbuf`` and the pick in w + 1. Removing the first shortens every class's read and moves
  the macro's clock-to-output into ``ag_proto``. Picking in w needs a read of the entry being written.
* The verdict from the last beat's own CRC tree in its arrival cycle, one cycle less. It puts the 512-input
  tree (nine levels) in front of the compare and the extraction, and moves every verdict output.

Wrappers and ag_top
-------------------

``ag_ram_1r1w`` maps 128 x 640 to ten ``fakeregfile_128x64`` macros. The macro output is defined only in the
cycle after a read, so a hold register keeps the last read data until the next read. Sizes up to 4,096 bits
become flop arrays, and any other size stops elaboration with an error. A read of an address written in the
same cycle is undefined, and callers never do it (asserted).

``ag_ram_1p`` maps 128 x 512 to eight ``fakeram7_128x64`` macros and holds the replay buffer, 32 flits of 256
bytes.

The wrappers have no reset, so their assertions (known controls and addresses) run from time zero.

``ag_rst_sync`` is two flops with asynchronous assert and release after two clock edges. Its output resets every
unit and gates the assertions of every unit.

``ag_top`` takes ``time_o`` from ``ag_time``, which also feeds the stamps of ``ag_flit`` and the time
registers.
