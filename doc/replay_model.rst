Replay protocol models
======================

The replay protocol of ``ag_replay`` and the link-up handshake of ``ag_train`` were model-checked with
rumur before the replay RTL was written. There are two Murphi models. ``dv/model/ag_replay_msg.m`` is the
protocol between two dies at the level of flits, nak words and sideband messages.
``dv/model/ag_replay_pipe.m`` is the transmit pipeline of ``ag_replay`` cycle by cycle, against an
abstract peer receiver. ``make model`` builds and runs both, together with variants that each drop one
rule and must find a known counterexample.

Protocol as modelled
--------------------

Each die has a sender and a receiver, and the protocol is the same in both directions.

- The sender numbers payload flits modulo the sequence space and keeps every unacked flit. The window
  is the number of unacked flits. It must stay below half the sequence space (32 of 256 in the RTL),
  so an ack behind the window can be told from one inside it.
- Every flit header carries the receiver's expected sequence as the ack sequence, with kind ack, or nak
  while the receiver is naking, or none before its receive side is open.
- The receiver accepts a payload flit with the expected sequence, drops a duplicate behind it, and on
  any good flit ahead of it starts naking. It then sends one nak word at once, naks in every header,
  and resends the nak word on its nak timer until the expected flit arrives.
- The sender restarts from a nak's sequence, ignores a repeated nak for the sequence it is already
  replaying from until a round trip has passed, and replays from the oldest unacked flit on
  ``REPLAY_TIMEOUT``.
- Credit returns ride in payload flits and are replayed with them. The receiver adds a return only
  when it accepts the flit, so a return counts once.
- A retrain clears the lanes. At link-up each die sends its expected sequence on the sideband, and the
  peer takes it as a cumulative ack and replays from it. At a cold link-up both dies drop their replay
  contents and sequence state, and each loads credits from the peer's advertisement.

Transmit pipeline of ag_replay
------------------------------

The pipeline below is the specification that ``ag_replay_pipe.m`` models. Beat counts are for a 4-beat
flit. At x8 and x4 the lane stage takes a beat every 2 or 4 cycles, which reaches this pipeline only as
``ready`` low.

.. list-table:: Replay state registers
   :header-rows: 1

   * - register
     - width
     - meaning
   * - ``next_q``
     - 8
     - sequence of the next new payload flit
   * - ``oldest_q``
     - 8
     - oldest unacked sequence
   * - ``rp_q``
     - 8
     - sequence of the next flit to send, equal to ``next_q`` when not replaying
   * - ``guard_q``, ``from_q``
     - 1, 8
     - naks for ``from_q`` are ignored while the guard is set (one round trip of link-up time from the
       restart)

.. list-table:: Stages
   :header-rows: 1

   * - stage
     - reads
     - writes
   * - IN
     - nak word from ``ag_lane`` (valid, sequence), ack fields of a flit that passed CRC from
       ``ag_flit`` (kind, sequence), replay timer expiry
     - one register per source
   * - K (apply)
     - IN registers, ``oldest_q``, ``next_q``, ``rp_q``, ``guard_q``, ``from_q``
     - ``oldest_q``, ``rp_q`` (merged with P, see below), ``guard_q``, ``from_q``
   * - P (pick)
     - ``rp_q``, ``next_q``, ``oldest_q`` as registered, packer flit valid
     - flit kind and sequence of the next flit, ``next_q``, ``rp_q`` increment
   * - A (RAM)
     - flit and beat from P, packer beat
     - replay RAM, one access: write of a new beat or read of a replayed beat at
       ``{seq[4:0], beat[1:0]}``
   * - R (out)
     - RAM read data or the new beat flop
     - beat, sequence, flit kind and start-of-flit to ``ag_flit``

K takes one event per cycle, in this order: nak word, timer expiry, header. A header registered in the
same cycle as a nak word or an expiry stays in its register and is taken in a later cycle, unless a newer
header replaces it. K classifies a sequence ``x`` against the registered pointers:

- ``x`` behind ``oldest_q`` by 1 to 32 is stale and ignored (rule 4 below);
- an ack needs ``x - oldest_q <= next_q - oldest_q``, and retires up to ``x``;
- a nak needs the same and ``x != next_q``, retires up to ``x`` and restarts from ``x`` unless the
  guard holds ``x``;
- anything else is a protocol error, counted and asserted.

P picks at a flit boundary, which is when P is empty or issuing the last beat of its flit, and the
pipeline is not stalled. Replay comes first (``rp_q != next_q``). A new flit is picked only if
``next_q - oldest_q < 32``. Otherwise the flit is idle and carries ``rp_q`` as its sequence.

The replay pointer has one writer. With ``base`` equal to ``rp_q + 1`` after a replay pick, to
``next_q + 1`` after a new pick and to ``rp_q`` otherwise:

- a restart in K sets ``rp_q`` to the restart sequence, even when P picked in the same cycle;
- otherwise an ack beyond ``base`` (counted from ``oldest_q``) sets ``rp_q`` to the ack;
- otherwise ``rp_q`` takes ``base``.

Stalls and bypasses are only these:

- R holds a beat while ``ready`` is low, and P, A and R then hold together. IN and K never stall.
- P reads the pointers as registered. There is no bypass from K to P.
- A new beat is written to the RAM and passed to R in the same cycle, so new data bypasses the RAM.
- The RAM output is used as the R register for replayed beats. The read data must therefore hold until
  the next read, as the ``fakeram7`` macro does.

Pacing is also decided in P. After it picks a replayed flit that was packed with m messages, P picks
only idle flits until m cycles have passed since that pick. The pipeline model has one width and
leaves pacing out.

At a retrain the lanes drop the flit in progress, and the output of R is discarded. P and A still
finish the RAM writes of a new flit that P has numbered (rule 8), and then P, A and R clear. At a warm
link-up the peer's expected sequence enters K as an ack followed by a restart. A cold link-up clears
every pointer.

Each stage's logic is a few 8-bit subtracts and compares, the pointer merge and a 512-bit 2:1 data
mux, which fit the 3.125 ns cycle without further splitting.

A nak word that reaches the ``ag_replay`` input in cycle c gives the first replayed beat at the output
by cycle c + 7 at x16 (IN 1, K to the pick at most 4, A 1, R 1), counting only cycles without a stall.

Decisions
---------

Rules 1 to 3 are the link-up rules adopted after the design review. The others came out of writing
the models or out of their counterexamples. Each rule whose removal breaks a model is kept as a
``make model`` variant (see the test cases).

1. The train request carries the cold flag, and a link-up is cold if either die's flag was set at the
   train request. Both dies flush at that point, before they send their link-up message.
2. A die sets the up flag (slot map bit ``up``) only in flits it sends while it holds the peer's link-up
   message. The flag is regenerated on every send, like the ack fields.
3. A die keeps its cold flag, and accepts no flit and no ack, until a good flit with the up flag
   arrives after the handshake. Flits without the flag are dropped unread and cause no nak.
4. The sender ignores an ack or nak whose sequence is 1 to 32 behind ``oldest_q``. A nak word can pass
   the flit being serialized, whose ack fields count only after its CRC, so older acks arrive late.
5. A nak word request sets a pending flag in ``ag_lane`` (the model's ``nakword``). The receiver
   withdraws it when the expected flit arrives, and ``ag_lane`` takes the sequence in the cycle it plans
   the word. A nak word therefore never carries a sequence that the sender has not sent. The first
   lane RTL kept the sequence of the newest request instead and could not withdraw it, so a word could
   leave after the flit it named had arrived. It was changed to the model's rule (a one-cycle request
   and a one-cycle withdrawal, the sequence read at planning), and the models were run again on it.
6. A restart (nak or timeout) overrides the pointer increment of a pick in the same cycle.
7. An ack beyond the replay pointer moves the pointer to the ack.
8. Once P has numbered a new flit, its four RAM writes complete even if a retrain drops it from the
   lanes. The flit is replayed after link-up, and its messages are not lost.
9. The ack sequence in a header is the receiver's expected sequence, for an ack and for a nak alike.
   The link-up message carries the same value, so one compare serves all three.
10. Any sideband link-up message received outside the link-up wait is dropped. The model assumes that
    the lane steps between the train request and link-up take longer than the sideband delay bound, so
    no link-up message of an older attempt can arrive in a later wait.
11. K applies one event per cycle (nak word, then timer expiry, then header). A header registered in
    the same cycle as a nak word or an expiry waits for the next cycle. The models first dropped it,
    which is safe while the link stays up because the next header repeats the ack. Before a peer reset
    that header can carry the last ack, and the survivor then counts the transfers of a flit the peer had
    received as dropped. The pipeline model now keeps the header for one cycle, and a newer header
    replaces it. A header blocked a second time is dropped as a lost item. The model lets the untimed
    expiry fire in every cycle, and a header held for longer then aliases into the window of the six
    sequences. In the RTL events do not follow one another for more than a few cycles, and a held ack
    cannot alias into a window of 32 in 256 sequences.
12. A link-up message received while up, a sequence outside the window in a good flit, and an ack or nak
    outside rule 4 and the window are errors. The models show none is reachable.

The RTL added these choices, which the models leave out:

13. The link-up ack enters K ahead of the other events. A nak word cannot meet it, because the peer
    stops naking at its own link-up.
14. A repeated nak is ignored for two flit round trips (2 x ``RTT.rtt``) after the restart it repeats.
    The naks the receiver puts in headers until the resent flit arrives come back up to about a round
    trip plus two flit times after the restart, so one round trip would replay twice. The guard counts
    only cycles with the link up, and the restart at a warm link-up sets it like any other. Both models
    were changed to match, so the link-up restart now sets the guard, and in the message model the round
    trip can pass only while the link is up. A retrain still clears the guard in the models, where the
    RTL keeps it. This differs only when the link-up resends nothing, and the guard then names a sequence
    that no nak can carry before it runs out.
15. The replay timer runs only while the link is up, and the replay limit counts restarts while the
    oldest unacked flit stays the same.
16. At a cold start the unacked flits are walked one per cycle to count their stream and coherence
    messages, and no new flit is numbered until the walk ends.
17. The link-up ack reaches K one cycle after the up flag rises, and ``send_q`` and the stage change in
    the cycle after that. The send path sets the up flag in its flits and picks payload only from then
    (``tx_up_o``), so no flagged flit names the old pointer and no resent flit staged before the retrain
    goes ahead of the restart. The pipeline model applies the link-up restart in one step before any
    pick, which this hold makes true of the RTL.

Link-up after a die reset
-------------------------

The case from the design review is die A reset while die B holds state. A takes B's link-up message and
comes up. A's own message is lost, B times out, and the next training is warm because A cleared its cold
flag. B then expects an old sequence while A sends from 0.

With rules 1 and 3 removed (``ColdAtTrain`` and ``ColdUntilUp`` false), the message model finds this
within a few thousand states. The trace below is from one run. A is die 0, and it goes cold after
repeated training failures, which takes the same path as a reset. Other runs find the reset itself.

#. Both dies train cold and A comes up. A sends payload flit 0.
#. A retrains and goes cold. B takes A's link-up message, comes up and accepts flit 0 (expects 1).
#. B retrains. The training is cold for A only. A flushes and sends (expected 0, cold), B sends
   (expected 1, warm).
#. B times out before A's message arrives. A takes B's message, comes up and clears its cold flag.
#. A retrains. Both flags are clear, so the training is warm. A takes B's expected sequence 1 against
   an empty window at 0, which is the error.

With all three rules in place the model passes in full. Two ablations show which rule carries the fix
in this model:

- Without rule 1 (cold decided from the link-up message), the model still passes, because A stays cold
  until B proves it holds A's message.
- Without rule 3 (A clears its cold flag at its own link-up), credit conservation fails at once. B
  flushed at the cold training but never loaded A's advertisement, and the next training is warm, so B
  comes up with no credits.

We keep all three, because rule 1 also makes both dies agree on coldness before either flushes.

Results
-------

The models run at the sizes below, which were chosen to keep each run under five minutes.

.. list-table:: Model sizes
   :header-rows: 1

   * - model
     - size
   * - message
     - 3-bit sequence (8) with window 3, one credit per die, messages from die 0 only (die 1 sends
       credit returns), one flit in flight each way plus a nak word that can pass it, message tags
       modulo 3 (prime to the sequence space)
   * - pipeline
     - sequence space 6, window 2 equal to 2 RAM slots, 2 beats per flit, flit tags modulo 4, return
       path of two items where a nak word can pass one header

Runs are not bounded in length, so the sequence wraps many times, also in the middle of a replay.

.. list-table:: Runs of ``make model``
   :header-rows: 1

   * - run
     - rule changed
     - result
     - states
     - rules fired
     - time
   * - ``msg``
     - none
     - no error, liveness holds
     - 2,416,764
     - 21,965,426
     - 572 s
   * - ``pipe``
     - none
     - no error, liveness holds
     - 4,636,368
     - 57,368,400
     - 737 s
   * - ``msg_old_linkup``
     - rules 1 and 3 off
     - link-up expected sequence outside the replay window
     - 7,362
     - 36,315
     - below 1 s
   * - ``msg_cold_cleared``
     - rule 3 off
     - credit conservation fails
     - 470
     - 1,961
     - below 1 s
   * - ``msg_nak_kept``
     - rule 5 off
     - nak for a flit not yet sent
     - 4,646
     - 22,351
     - 1 s
   * - ``msg_stale_ack``
     - rule 4 off, two credits
     - ack outside the replay window
     - 25,021
     - 124,756
     - 1 s
   * - ``pipe_restart_lost``
     - rule 6 off
     - replay not picked in time after a restart
     - 404
     - 2,050
     - below 1 s
   * - ``pipe_pointer_behind``
     - rule 7 off
     - replay pointer behind the oldest unacked flit
     - 774
     - 4,178
     - below 1 s
   * - ``pipe_retrain_cut``
     - rule 8 off
     - accepted flit read from an unwritten slot
     - 984
     - 5,257
     - below 1 s
   * - ``pipe_bound_tight``
     - ``NakBound`` 0
     - replay not picked in time after a restart
     - 93
     - 475
     - below 1 s

These figures are from one run of ``make model RUMUR="rumur --threads 2" MODEL_TIMEOUT=1500`` on six cores
shared with other builds at a load average of about 25 (14 minutes in all, 0.25 GB at most). State counts of
the variant runs vary from run to run, because the threads race to the first error. On two threads of a
loaded machine both full runs take longer than the five-minute aim. The README's results give the run on four
threads that stays under it.

The full runs must also hit these coverage points, and an unhit point fails the run:

.. list-table::
   :header-rows: 1

   * - model
     - coverage point
     - hits
   * - message
     - replay across the sequence wrap
     - 55,236
   * - message
     - retrain in the middle of a replay
     - 417,491
   * - message
     - nak word ahead of a flit
     - 316,803
   * - message
     - credit return replayed
     - 223,428
   * - pipeline
     - replay across the sequence wrap
     - 468,560
   * - pipeline
     - nak word registered in the same cycle as a header
     - 1,727,712
   * - pipeline
     - window full
     - 3,251,616

Properties checked:

- message model: every message delivered once and in order, within one link epoch (tag check at
  delivery); credits conserved in both directions while both dies are open (credits held, plus messages
  not yet accepted, plus entries owed, plus returns not yet accepted, equals the advertisement); the
  replay pointers ordered within the window; the receiver's expected sequence inside the sender's
  window; an error on every unexpected message; no deadlock (rumur's stuttering check) and the liveness
  property that from every state both dies can reach a state with the link open, all credits home and
  nothing unacked.
- pipeline model: every accepted flit carries the data of its sequence with no torn beats and no read
  of a retired or unwritten slot; beats of two flits never interleave; pointers ordered; the replay
  pick within ``NakBound`` unstalled cycles of a restart (the bound is exact, as ``NakBound = 0`` fails);
  the liveness property that every flit can be acked.

Counterexamples as test cases
-----------------------------

Each counterexample below is kept as a ``make model`` variant. The last column names the tests that make
the case in the RTL, and says where a test makes it only at random. Sequences use the RTL's 8-bit space.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus
     - expected
     - tests
   * - die reset, link-up message lost (``msg_old_linkup``)
     - Run traffic A to B until B expects 117. Reset A. Let the first training complete on the lanes,
       deliver B's link-up message to A and drop A's link-up message on the sideband. Let B time out
       and retrain.
     - A keeps its cold flag and sends no up flag. The second training is cold on both dies. B drops its
       replay contents, expects 0 and loads A's credits. No payload is accepted before the up flag. The
       reference model sees the pre-reset traffic aborted, nothing duplicated, and new traffic in order.
     - ``linkup_loss`` makes the mirror case (die B reset, the survivor's link-up messages lost), in which
       both dies must come up cold and traffic runs both ways. No test loses the reset die's own link-up
       message
   * - cold flag cleared too early (``msg_cold_cleared``)
     - The stimulus of the previous case.
     - Once B is up, B's credit counters equal A's advertisement and every class of B can send.
     - only the mirror case of ``linkup_loss``, through traffic in every class after the cold link-up. No
       test reads the credit mirror there
   * - nak word kept after the flit arrived (``msg_nak_kept``)
     - Corrupt flit k. Hold the nak word (``tx_nak_hold``) until the replayed flit k is accepted.
     - No nak word is sent after flit k is accepted. The sender never sees a nak equal to its next
       sequence.
     - replay bench ``replay_nak_timer`` (a waiting request withdrawn when the expected flit comes first) and
       lane bench ``lane_nak`` (hold windows)
   * - stale ack after a passing nak word (``msg_stale_ack``)
     - At x4, where a flit takes 16 cycles, B starts a flit whose header acks a. Before it ends, B
       accepts A's flit a, A's flit a+1 is corrupted and A's next flit shows the gap, so B's nak word
       (a+1) passes the flit that acks a.
     - A retires to a+1 and replays from it. The ack a that arrives after it is ignored. No window
       error, no pointer moves backwards.
     - replay bench ``replay_stale``. The nak word overtaking at x4 arises only at random, in
       ``replay_ber_x4``
   * - restart in the cycle of a pick (``pipe_restart_lost``)
     - With unacked flits, present the nak word (or timer expiry) so that K applies it in each of the 4
       cycles of a flit in turn, including the boundary cycle.
     - The replay from the nak's sequence is picked at the next boundary. The first replayed beat leaves
       ``ag_replay`` within 7 unstalled cycles of the nak word.
     - replay bench ``replay_nak`` and ``replay_random``, where the phase of the nak word is random and not
       swept
   * - ack overtakes the replay pointer (``pipe_pointer_behind``)
     - With flits unacked, expire the replay timer, then deliver an ack covering all of them before the
       first replayed flit is picked. Repeat with the ack one cycle later each time, up to the end of
       the replay.
     - The replay pointer jumps to the ack. No flit behind the ack is picked, and no retired slot is read.
     - replay bench ``replay_timeout_header`` (an ack meeting the timer expiry in K) and ``replay_random``.
       The ack is not stepped cycle by cycle
   * - retrain while a new flit is written (``pipe_retrain_cut``)
     - Request a retrain in the cycle ``ag_replay`` picks a new payload flit, and again at each of its
       4 beats.
     - The flit is replayed after the warm link-up with the data it was packed with. Every message is
       delivered once.
     - ``replay_retrain`` (register retrains while replays run). The retrain is not placed on each beat of a
       store
   * - restart latency (``pipe_bound_tight``)
     - Nak word arriving in each cycle of a flit, with and without downstream stalls.
     - First replayed beat within 7 unstalled cycles of the nak word, and no faster bound holds.
     - replay bench ``replay_nak`` (resent flit staged within 7 cycles of the nak word) and ``replay_start_*``
       at the top level

Left out
--------

- Lane training, the pattern test, deskew and the round-trip ping are one atomic step in the message
  model. The train request exchange is also inside that step, so its loss only retries it.
- Timers are untimed events. The replay timeout, nak timer, nak guard and link-up timeout may fire at
  any moment. This covers every order but says nothing about their values.
- Widths and replay pacing are left out. No model replays a flit packed at a narrow width at a wider
  one. ``replay_widen`` (retrain from x4 to x16 during replay of 15-message flits) is the only check of
  pacing.
- The message model sends messages in one direction only, with one credit, and keeps one flit in
  flight each way. With two credits the adopted model ran for 26 minutes and 115 million states
  without an error and was then stopped, so it is not part of ``make model``, and credit returns above
  one are not checked in full. The stale-ack case needs two credits and is found by the two-credit
  variant, which stops at its first error.
- A die waiting for the peer's link-up message sends idle flits without the up flag. The model does
  not send them, because rule 3 drops them unread.
- The receive flit buffers, message extraction, class credits and the bubble rule are not modelled.
  Credits are one pool.
- The pipeline model abstracts the peer as one receiver with a two-item return path, and it has no
  cold link-up.
