Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and had only the requirements and
the plan. They worked concrete cases through it and reported faults they could show. A second reading of the
plan against the requirements added cases S1 to S6. Each row gives the failing case, its severity, the fix
taken into the design, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - A warm retrain loses a flit holding W3 of a four-beat write. Aborting AXI on any link loss answers
       SLVERR, then replay delivers W3 as the first beat of the next burst.
     - high
     - AXI traffic is aborted only at a cold link-up. A warm retrain keeps trackers, queues and replay
       contents. A die that gives up goes cold itself.
     - ``axi_retrain``: AXI bursts both ways across a warm retrain after corrupted flits complete OKAY with
       their data. ``axi_peer_reset``: a peer reset with 32 reads and 32 writes outstanding completes all with
       SLVERR in acceptance order, then new traffic completes.
   * - R2
     - Reservations rewritten on one die while a class holds 84 entries, then carried by a retrain: reloading
       gives 128 free with 84 held, and keeping counts gives a pool of -20.
     - high
     - Credit configuration takes effect only at a cold link-up. A write at any other time is held as pending
       and shown in status.
     - ``axi_credit``: head and data credit registers written on the far die while a class is stalled,
       shown pending and kept through a warm retrain with no overflow, then applied at a cold link-up.
   * - R3
     - At N equal to the trained minimum, a full-rate stream, credit link messages, control flits and markers
       push beats past the transmit figure, so latency is N+1 to N+16.
     - high
     - Latency bounds are true worst cases per width. A flagged beat is accepted only with a queue slot, a
       stream credit held in advance and a place in the window before the next flit choice, and it goes
       into slots that every flit keeps for the stream at its front. Link messages never take kept slots, and
       control flits wait until every accepted beat has launched. An assertion checks the transmit drain
       bound of every flagged beat in every top-level test.
     - ``det_min_x16``, ``det_min_x8`` and ``det_min_x4`` (pass): N equal to the trained minimum with a
       saturating stream and reverse traffic, every beat exact. ``det_x16``, ``det_x8`` and ``det_x4`` (use
       case one, 500 retrains, pass): every beat accepted while acceptance is open is exact.

   * - R4
     - In deterministic mode a saturating stream fills every flit, so AXI R, B and coherence responses never
       get a slot.
     - medium
     - The stream owns a guaranteed share per flit and the rest goes to the weighted arbiter (see S6 for its
       limit). The share's slots come at the front of each flit, so at least five slots and the message cap
       less the share remain for the other classes.
     - ``det_min_x16``, ``det_min_x8`` and ``det_min_x4`` check that reverse reads and coherence responses
       reach the far die in every window beside the deterministic stream.
   * - R5
     - A marker falls just before a sync, ping or echo flit. A stamp taken before marker insertion puts the
       slave one cycle behind.
     - high
     - Stamps are taken at lane boundaries, after control words on transmit and after deskew on receive.
       ``ag_lane`` announces each marker a flit ahead.
     - The launch-prediction assertion in the flit unit. ``time_marker``: markers forced right before and one
       flit before sync and acknowledge flits, and right before ping and echo flits, at x16 and x8, with
       equal counters and exact latency (pass). A marker inside a flit cannot occur, since flit-mode markers
       go only before a flit's first word.

   * - R6
     - A slave die resets and accepts stream beats before the sync, so their due times are in an unrelated
       time base, and a beat replayed 40,000 cycles late looks early in a 16-bit compare.
     - high
     - Acceptance stays closed after every link-up until the sync is acknowledged. Due times are 32 bits.
       Before a register retrain acceptance closes and in-flight beats drain. Late beats are delivered at
       once and counted.
     - ``time_die_reset``: die reset of slave and master in deterministic mode with the stream running, no
       beat early after the cold link-up (pass). ``time_lost_beat``: a
       lost stream flit, late beats counted exactly in ``CNT_LATE`` of the receiving die. ``make
       test-unit-release`` (``late``, ``stall``): no flagged beat early on the receive side and one late pulse
       for every beat shown after its due cycle.

   * - R7
     - N lowered from 64 to 24 while beats are in flight reorders them or breaks their latency. Mode was a
       per-die setting unknown to the far side.
     - high
     - N and mode belong to the sending die. Each stream message carries its due time and deterministic flag.
       A decrease closes acceptance for old minus new cycles.
     - ``det_change`` (pass): N lowered from 64 to the least allowed value and back, 40 random steps with
       the mode toggled every fourth, every beat exact and in order, and retrains onto longer wires until
       the trained minimum rises above N.

   * - R8
     - Four AR messages per flit at x16: the fourth is still being extracted when beat 0 of the flit after
       next overwrites its buffer.
     - high
     - Three receive flit buffers. The sequence verdict comes from the header as beat 0 arrives, and only the
       CRC verdict gates extraction.
     - ``msgmax_x16``, ``msgmax_x8`` and ``msgmax_x4``: back-to-back flits with the maximum message count,
       using one-slot coherence messages, checked by the reference model and the wire monitor.
   * - R9
     - At x4 the nak waits up to 15 cycles for a header and the sender up to 15 more for a flit to end,
       beyond the round trip plus 8 cycles.
     - high
     - The nak goes out at once as a one-cycle nak word on all active lanes. The reported round trip is the
       flit round trip at the current width. The stamp hold of a control flit, which a nak word must wait
       for, was cut to the cycles from the flit choice to its launch (6, 9 and 15 cycles at x16, x8 and
       x4).
     - Nak word insertion and detection in the lane testbench (``lane_nak``). ``replay_start_x16_short``,
       ``replay_start_x16_long``, ``replay_start_x8_short``, ``replay_start_x8_long``,
       ``replay_start_x4_short`` and ``replay_start_x4_long`` measure the nak decision to the first resent
       word against ``RTT.rtt`` + 8, and ``replay_hold_*`` the same with the nak word behind a sync flit.
   * - R10
     - Mixed traffic at x16 owes credits for several classes on most flits. A credit link message sent first
       cuts data beats per flit from three to two.
     - medium
     - The header carries one class per flit, the most owed first. A credit link message goes only into a
       spare slot, or when an owed count nears the far limit.
     - ``goodput_x16`` (stream alone) and ``axi_goodput`` (AXI writes and reads beside saturated streams)
       against the rate table.
   * - R11
     - A cap of four messages per flit at every width leaves flits of one-slot messages 27% full at x8 and x4.
     - medium
     - The cap is the flit's cycle count at its packing width (4, 8 or 15). A flit replayed at a wider width
       is followed by idle flits until as many cycles have passed as it holds messages.
     - One-slot message rate per width (``rate_x16``, ``rate_x8``, ``rate_x4``). ``replay_widen`` replays
       flits of 15 one-slot messages packed at x4 at x16 after a retrain, with the reference model checking
       every message.
   * - R12
     - N = 24 was claimed reachable on short wires from a no-load figure, but a 96 UI spread gives a
       three-word deskew wait on nearly every retrain.
     - medium
     - The claim is dropped. The trained minimum is computed at every link-up from the width and the
       measured one-way delay as a worst-case bound, given term by term in the microarchitecture document.
     - ``det_min_x16``, ``det_min_x8`` and ``det_min_x4`` run at N equal to the trained minimum on the
       shortest wire and check a refused N below it. ``det_x16``, ``det_x8`` and ``det_x4`` record it per
       retrain.
   * - R13
     - One-slot messages over three coherence classes at x4 with a 33-cycle wire. The credit loop is about 181
       cycles, so the 104 credits three classes can hold give 0.55 messages a cycle against 0.94. With the far
       response port stalled, the response class holds 96 of 128 entries and request and snoop fall to a
       seventh of their pace.
     - high
     - Heads (one slot) and data (four slots) are kept in a 256-entry head store and a 256-entry data store,
       with head and data credits. The specification sets the longest wire at 40 cycles one way, and the
       default caps give a class alone its full rate at x16 there and leave the other classes half their
       rate while one class is stalled.
     - ``rate_x16``, ``rate_x8``, ``rate_x4``, ``coh_stall`` and ``coh_stall_x4`` with the default
       configuration at the 40-cycle wire.
   * - R14
     - A first version of the change kept the coherence classes in one-slot entries, but a coherence message
       carries 64 bytes of data when its flag is set. A response with data must drop 512 bits or take five
       entries against one credit, and at 125 credits of such responses the store underflows.
     - high
     - Every message has a head in the head store, where the order per class lives, and a data message also
       takes a data entry pointed to from its head. Coherence classes owe and return data credits on their
       own (header credit codes 9 to 11).
     - ``coh_data_mix``: messages with and without data in every coherence class near the caps, checked by
       the reference model, with the RTL assertions that no credit counter goes negative and no store
       overflows.
   * - R15
     - A first version kept 128 data entries. A W class alone at x16 needs about 90 of them, so its cap must
       be about 85, and a stalled W then leaves R and stream about 35 entries, 40% of their rate, which
       misses the isolation rule.
     - medium
     - The data store has 256 entries, and the default shared data cap is 108.
     - ``stream_stall`` and ``stream_stall_x4``: the stream sink stalled at the far die while the other data
       classes run, each keeping at least half its rate. ``axi_w_stall`` and ``axi_w_stall_x4``: W held at
       the far manager port with reads, writes, streams and coherence traffic both ways, every class but W,
       its AW and the B back keeping at least half its rate in every window.
   * - S1
     - Write data accepted by the memory ahead of its address survives a cold link-up that flushes the
       address, so every later write pairs with the previous write's data.
     - high
     - The manager port presents a burst's W beats only after its AW has been presented, and keeps that
       AWVALID asserted through a cold link-up.
     - ``axi_s1``: the far memory holds AWREADY low while taking W early, and die A is reset mid-burst.
   * - S2
     - One lost link-up message leaves one die cold-started and the other with its old sequence state, and a
       warm link-up would not load credits.
     - high
     - A die keeps its cold flag until it commits, which needs the peer's link-up message and a good flit
       with the up flag. It sets the up flag only while holding the peer's message, and sends payload only
       after commit.
     - ``linkup_loss``: after a reset of die B every link-up message of die A is lost until a training
       fails, and both dies come up cold. The replay message model (``make model``, ``msg_old_linkup``).
   * - S3
     - A nak word inserted after a sync flit was stamped delays its launch by a cycle, so beats take N+1 one
       way and N-1 the other while counter agreement still passes.
     - high
     - Nak words are held from the stamping of a sync, ping or echo flit until its first word has launched.
     - ``replay_hold_*``: the nak word held behind a sync flit at every width on short and long wires, replay
       start within the round trip plus 8. ``time_retrain``: counters equal after every sync.

   * - S4
     - A lost sync acknowledge leaves the master's stream closed, because the slave's acceptance is open and
       control flits may be sent only while it is closed.
     - high
     - On a sync while acceptance is open, the slave closes acceptance, drains, acknowledges and reopens.
     - ``time_sync_crc``: the sync and, separately, the acknowledge corrupted while both streams run in
       deterministic mode, the retry completes and every beat is exact.

   * - S5
     - A cold link-up drops the tail of a stream packet, and the next packet with the same TID and TDEST is
       joined to its head on the output.
     - high
     - At a cold link-up an open output packet is ended by a TLAST beat with TKEEP zero, counted as aborted,
       and the input drops the rest of a cut packet through its TLAST.
     - ``reset_a`` and ``reset_b``: a die reset under stream traffic, with the packet checks of the reference
       model and ``CNT_ABORTED`` against the abort beats seen.
   * - S6
     - A stream share of three beats fills all 15 slots of a flit, so every other class in that direction
       waits while the stream runs.
     - medium
     - The share register accepts one or two beats. A write of three or more is refused with an error status.
     - ``det_change``: writes of 0 and 3 refused, 1 and 2 taken. ``det_min_*``: reverse traffic progresses at
       share two.

Review of the release
---------------------

The known issues and notes of the release before this one were read again against the RTL. Each case below
was fixed with a test that fails without the fix, except the pick handshake (V5). That fix changes timing
only, so its tests show that the rates and the deterministic figures stayed as they were.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - V1
     - The receive lanes stay in flit mode for 64 cycles after the flit states, so words that arrive after the
       peer stopped count as CRC and marker errors at every retrain and peer reset, and feed the retrain
       thresholds.
     - medium
     - The first word cycle with zero on every active lane ends the peer's words. A flit cut there is dropped
       without a count, and a die in up retrains when its peer stops. The transmit side leaves flit mode with
       the incoming mode, so no idle beat completes a cut flit.
     - ``counts_clean``: every error counter of both dies zero after retrains of every cause and resets.
       ``counts_crc``: ``CNT_CRC`` equal to the corrupted flits the PHY model sent whole. Lane bench
       ``peer_stop``.
   * - V2
     - A header or nak word still in ``ag_replay``'s input register at the cold start is dropped, so the
       survivor of a peer reset counts a flit's transfers as dropped that the peer had received.
     - low
     - The cold start's drop walk begins at the furthest ack in the window still in the input stage or
       arriving with it.
     - Replay bench test ``replay_cold_ack`` places the ack in exactly that cycle. ``reset_a`` (seeds 61 and
       6101) and ``reset_b`` (62 and 6209, the last with the survivor's unacked flits across the sequence wrap)
       check the drop counts exactly.
   * - V3
     - Software cannot read the sender's head and data credits per class.
     - low
     - Read-only registers ``HEAD_MIRRORc``, ``DATA_MIRRORc`` and ``POOL_MIRROR`` show the sender's mirror.
     - ``regs_mirror``, and ``replay_credit`` reads the mirror beside the far stores.
   * - V4
     - ``ag_det_bound`` matched launches to accepted beats by count, so a beat left from before a retrain could
       hide a late launch.
     - low
     - Each launch is matched to its own entry by its due time.
     - ``make drain-check`` plants a launch one flit time late in a copy and passes only when ``det_min_x16``
       fails on the drain assertion.
   * - V5
     - The pick handshake from ``ag_proto`` through ``ag_arb`` into ``ag_flit`` is combinational across three
       units and is the worst path of ``make synth`` (+308.8 ps at WC before placement, 59 cell levels).
     - medium
     - The packer answers the arbiter from its registers: ``pick_ready_o`` only for kept picks, from the kept
       room under both outcomes of a take that may come in the cycle, and ``pack_link_ok_o`` from the send
       path's due choice instead of its take. The arbiter applies the packer's placement rule to its own
       stage, and ``pick_spare_o`` marks the link message it would drop. No path runs from ``ag_flit``
       through ``ag_arb`` and back. The packer reports its own transfer on ``pick_placed_o``, and
       ``ag_arb`` asserts in every cycle that it equals the arbiter's transfer and that a dropped spare
       message is never placed. Mapped to generic gates alone, the packer's outputs to the arbiter are at most 13 levels
       from the packer's registers and the new arbiter path from ``pick_ready_i`` is 6 levels. These counts
       leave out ``choice_due``, which ``ag_flit_send`` decodes from its own registers in front of the
       packer, so the path starts in ``ag_flit_send``.
     - ``rate_x16``, ``rate_x8``, ``rate_x4``, ``msgmax_*``, ``goodput_x16``, ``axi_goodput``,
       ``coh_stall``, ``det_min_*``, ``det_send_*`` and ``det_change`` print the same result lines as before
       the fix, and every test of ``make test-top`` passes except ``replay_axi`` (known issue).
       ``PlacedMatchesTransfer`` and ``DroppedNeverPlaced`` in ``ag_arb`` compare the two copies of the
       transfer rule in every test. ``KeptReadyHolds``, ``LinkNotIntoLeavingFlit`` and
       ``KeptPlacedWhenReady`` restate one side only and cannot catch a difference between them. With the
       packer's spare refusal removed in a copy of the tree, ``link_back`` (seed 804) fails on
       ``DroppedNeverPlaced`` at 4,481 ns and ``link_x16`` (seed 1) still passes. ``make synth`` has not run
       on it.

Review of the shorter deterministic path
----------------------------------------

The shortened stream path (merged lane and extraction stages, the later flit choice at x8 and x4, the release
pass-through) and its trained minimum of D + r + 4B + 13 were given, with the requirements, the plan and the
stage budget of the microarchitecture document, to a reviewer who had no part in the change. The reviewer
recomputed the formula per width from the stage table, checked markers, nak words, full flits, message
position, the deskew wait, control flits, changes of ``DET_N`` and replay against it, and found the faults
below. D1 and D2 are older than the change.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - D1
     - A register retrain on one die closes only its own acceptance. The peer keeps accepting flagged beats,
       which are lost at the link drop, resent after the link-up and delivered late (counted in ``CNT_LATE``),
       while use case one asks for every latency equal to N.
     - high
     - A register retrain in up sends a leave control flit behind the requester's beats. The peer closes its
       acceptance and answers with a ready control flit once its own beats are due, and the retrain starts
       only after the answer and the requester's own wait.
     - ``det_retrain_x16`` and ``det_retrain_x4``: flagged beats both ways, 24 register retrains of die A,
       ``CNT_LATE`` zero on both dies and every beat exact. A last retrain whose leave flit the PHY model
       corrupts starts after 1,030 cycles, and its late reverse beats (22 and 5) must equal ``CNT_LATE``.
       Built on the RTL without the handshake, ``det_retrain_x16`` fails on late reverse beats. ``det_x16``, ``det_x8`` and
       ``det_x4`` now fail on any late beat in either direction.
   * - D2
     - A flit packed at x8 with seven messages survives a warm retrain to x16. Its pacing holds the choice two
       flits after it leaves, while the acceptance window does not look at pacing, so a beat accepted for that
       choice launches four cycles late and reaches ``m_axis`` up to three cycles after its due time.
     - medium
     - The window stays shut for a choice that the pacing will hold back.
     - ``det_widen_x8`` and ``det_widen_x4``: 16 register retrains from x8 or x4 to x16 and back under full
       flagged and one-slot coherence traffic from the time slave. Every beat exact, and the run must see the
       window shut by the pacing while acceptance is open. ``det_widen_x8`` sees it in every widening, while
       ``det_widen_x4`` never does and is a known failure. The test was not run on the RTL without the fix.
   * - D3
     - The specification called ``TRAINED_MIN`` the least ``DET_N`` that works on a link without errors, but
       the formula also holds one nak word, a share of two and the r term on either time role, so one less
       often works.
     - low
     - The specification now calls it a worst-case bound that allows for one nak word, a share of two and
       either time role, and no longer the least working value.
     - ``det_nak_x16``, ``det_nak_x8`` and ``det_nak_x4`` run flagged streams both ways at ``DET_N`` equal to
       ``TRAINED_MIN`` while corrupted flits in one direction make the other die send nak words among its
       flagged launches. They count the nak words that fall between a beat's acceptance and its flit's first
       word, and those within 4 cycles of that word, and require every beat exact. The bound has one to three
       cycles of slack on a given link, so the tests show that such a nak word keeps beats exact, not that the
       term is needed. ``det_send_*`` print the worst acceptance-to-far-message time against the bound.
   * - D4
     - The documents said ``DET_N`` of 24 and 25 is reached on no link, but D counts the latest lane's skew, so a
       short wire with little skew gives a trained minimum of 24 at x16.
     - low
     - The claim was dropped, and the minimum is stated with its wire and skew.
     - ``det_min_low_x16``: a one-cycle wire with skews up to 64 UI gives ``TRAINED_MIN`` of 24 or less, and
       ``DET_N`` of 24 is exact.

Review of the integration
-------------------------

We read the RTL that changed between main and the integration branch against the microarchitecture notes
(``ag_arb``, ``ag_flit`` and the receive buffer) and the interface specification (Acceptance). Only
``ag_flit_pack`` and ``ag_rxbuf`` were read in full. Of ``ag_arb``, ``ag_flit``, ``ag_flit_send``, ``ag_regs``,
``ag_time``, ``ag_stream`` and ``ag_top`` we read the changed lines with the logic around them (the output
stage and drop of ``ag_arb``, the choice and take of ``ag_flit_send``, the acceptance and retrain wait of
``ag_time`` and the deterministic settings of ``ag_regs``).

In the receive buffer we found no fault. The link RAM is read at the second entry of a list of three or more,
which is never the tail being linked in the same cycle, and an entry returned to its free map is handed out
again only from the next cycle. The shadow checks of the unit cover both rules. A write of the deterministic
settings reaches the stream units from the second cycle after its access cycle, as the specification states.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - I1
     - The transfer rule is written twice, as ``stage_accept`` in ``ag_arb`` and as ``plain_take`` in
       ``ag_flit_pack``, and no check compares the two. The assertions named in V5 cannot fail in the
       assembled design. ``KeptPlacedWhenReady`` restates the definition of ``pick_placed`` for a kept pick,
       ``LinkOnlyWhenOk`` and ``StageNotBesideKept`` restate ``stage_accept``, and ``KeptReadyHolds`` and
       ``LinkNotIntoLeavingFlit`` follow from ``TakeOnlyWhenDue``, which holds because the take is derived
       from ``decide`` and ``decide`` implies ``choice_due_o``. An edit to one copy shows only as a lost or
       duplicated link credit message.
     - medium
     - ``ag_flit`` passes the packer's ``pick_placed`` to ``ag_arb``, which asserts in every cycle that it
       equals its own transfer (``PlacedMatchesTransfer``) and that a dropped spare message is never placed
       beside no kept pick (``DroppedNeverPlaced``).
     - Before the fix, a copy with the packer's spare refusal removed and the arbiter unchanged failed
       ``link_back`` (seed 804) at cycle 1,481 only on the testbench's wire monitor, which saw 15 credits of
       class 10 returned for 13 messages. With the fix, the same copy stops on ``DroppedNeverPlaced``. The
       final form of the assertion runs in every test of ``make test-top``.
   * - I2
     - A flagged beat whose target image has no kept slots is placed at the open image's first free slot.
       If the open image has kept slots, a later flagged beat goes ahead of it in slot order, so stream
       beats leave out of order. The acceptance window keeps beats away from an image without kept slots,
       so only a beat accepted before a link drop can arrive there, as for ``KeptFallback``.
     - low
     - A flagged beat that finds no kept slots in the closed image now waits while the open image has or
       takes up kept slots, and ``FallbackOnlyWithoutKeep`` checks it.
     - None. Found by reasoning on the unhit ``KeptFallback`` path and not shown reachable.
   * - I3
     - After a write lowers ``DET_N`` in access cycle A, a ``CTRL.retrain`` written in the next access cycle
       fires the new ``DET_N`` cycles after its pulse. That is the drop less two cycles before the beats
       accepted in A + 1 are due. The specification says the retrain starts only when every beat
       accepted so far is due. The fault is older than the change, which lets a drop one cycle smaller show it. Those
       beats have reached the peer by then, because the new value is at least ``TRAINED_MIN``, and we did
       not trace whether the peer keeps them across the retrain.
     - low
     - The register retrain's wait now loads ``DET_N`` plus the rest of the lowering closure (``due_wait`` in
       ``ag_time``), so it ends when the beats accepted before the write are due.
     - None. No test lowers ``DET_N`` and retrains at once. ``det_retrain_x16`` and ``det_retrain_x4`` draw a
       new ``DET_N`` after each link-up and retrain with every beat exact.
   * - I4
     - The microarchitecture notes call ``pick_ready_i`` and ``pack_link_ok_i`` registered outputs of the
       packer. Both are decoded from ``choice_due_o`` of ``ag_flit_send`` and the width, so the path runs
       from the send path through the packer and the arbiter to the ``ag_proto`` pop. V5 gives 13 levels from
       the packer's registers, which leaves out the send path's decode.
     - low
     - The microarchitecture notes name the path from ``ag_flit_send`` through the packer and the arbiter
       to the ``ag_proto`` pop.
     - ``make synth`` (worst path through ``pick_ready`` in ``doc/synthesis.rst``).
   * - I5
     - The ``ag_pkg`` comment on ``n_lower`` still says it flags a write of the same cycle. It is registered
       from the access cycle in ``det_next_o`` and held at zero in ``det_cfg_o``.
     - low
     - Comment corrected.
     - None needed.

Review of the nak vote, link-up restart and round robin changes
---------------------------------------------------------------

These faults were found in the design after the integration review, each with a failing case, and fixed in
the RTL. The specification's Lanes, Replay, Flit format, Returns and Arbitration sections changed with them.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - L1
     - Two bit errors on logical lane 0 of a nak word, at the same position of the sequence and check bytes,
       give a consistent wrong pair. The sender took the sequence from the lowest lane with a right check
       byte, so one lane outvoted fifteen, freed flits that never arrived and stalled the link for good.
     - high
     - A nak word names a sequence only when more than half of the active lanes carry it with a right check
       byte, and is ignored otherwise. The flit-mode bit of a marker, which the per-lane check does not
       cover and which was also read from one lane, is taken by the same majority.
     - ``nak_lanes_x16``, ``nak_lanes_x8``, ``nak_lanes_x4`` (lane 0 wrong, half the lanes wrong, one lane
       right), the lane testbench's ``vote`` and ``nak`` cases
   * - L2
     - At a warm link-up the restart from the peer's expected sequence reached the send pointer two cycles
       after the up flag rose, so the first flits with the up flag named the old send pointer and a resent
       flit staged before the drop could go out ahead of the restart. The peer saw a gap and naked, or naked
       an idle flit's sequence although nothing was lost.
     - medium
     - ``ag_replay`` gives the send path its own up flag, set from the second cycle after the die's up flag
       rises. Flits carry the up flag, a non-zero ack kind and payload only under it.
     - ``linkup_restart_x16``, ``linkup_restart_x8``, the wire monitor's warm link-up rule in every top-level
       test, the replay testbench's ``linkup_restart``
   * - L3
     - ``AM_INTERVAL`` lowered while the link is disabled ended the missing-marker timer of the receive lanes
       still draining the peer's words, so every active lane counted a marker error.
     - low
     - The receive lanes keep their own copy of ``AM_INTERVAL``, loaded and held with the lane maps.
     - ``marker_drain``, ``marker_drain_wires``, ``marker_drain_late``, the lane testbench's
       ``drain_interval``
   * - L4
     - A credit link message left out the header return on offer even when no payload flit took it. The
       owed amount then waited for a later header, and an urgent link message could leave out the very
       counter that made it urgent.
     - medium
     - An amount is left out only in the cycle a payload flit is chosen, whose header returns it. Returns
       says that the header takes its amount first.
     - ``link_credit_x16``, ``link_credit_x4``, the wire monitor's check of every credit link message
   * - L5
     - When the one-slot classes had used their picks and one to four slots were left, a new round started
       and reset the picks of the five-slot classes, so W, R and the stream got far less than their weights.
     - medium
     - A class with a message and its credits that does not fit keeps its picks for the next flit, and a
       round ends only when no such class has picks left.
     - ``wrr_mixed`` (two weight sets), ``wrr_share``, the round robin proof
   * - L6
     - The layout budgets of the kept-slot window loop, from the stream queue head through ``ag_arb``,
       ``ag_flit_pack`` and ``ag_flit`` back into ``ag_stream``, added up to 3,750 ps against the 3,125 ps
       period, so every cut could pass while the assembled path failed.
     - medium
     - ``next_free_o`` of ``ag_flit_pack`` and ``det_slot_i`` of ``ag_stream`` are chain ports whose crossing
       times sum to the period with ``ag_flit``'s compare, and ``make synth`` times the assembled path.
     - ``make synth`` (``kept_window``, +1,083.7 ps before placement). ``make pnr`` of ``ag_flit_pack``
       (+98.5 ps at ``next_free_o`` from ``pick_kept_i`` after global routing). ``ag_stream`` and ``ag_arb``
       have not finished layout (README, known issues).
   * - L7
     - A spare-room credit link message picked while no payload flit was chosen took the header amount on
       offer with every other count. The header registers were then loaded from what was left, and the flit
       chosen next returned nothing or a smaller counter, while ``ag_arb`` dropped the link message because its
       flit had gone, so its counts were owed again. The case was x16 with every port active at 0.6, and it
       happened in most tests with traffic.
     - medium
     - A spare-room link message, and one picked beside a chosen payload flit, leaves a valid offer out, and
       that offer is held until a payload flit takes it. Any other urgent message carries every count and
       withdraws the offer, as in L4. No header return is formed while a spare-room message is staged, and a
       spare-room message is flagged only where an offer will be valid and not taken in its cycle.
     - ``hdr_credit_x16``, the wire monitor's header return check, the credit proof
