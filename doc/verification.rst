Verification
============

We check the block with a top-level testbench of two dies and its transaction-level reference model, five
unit testbenches (``ag_lane``, ``ag_rxbuf``, ``ag_replay``, the stream release and the trained minimum),
SymbiYosys proofs, planted faults and two Murphi models of the replay protocol. The testbenches and the
reference model were written from the interface specification and the unit contracts, without reading the RTL
bodies. The exceptions are the stream release bench, the directed tests ``time_sync``, ``det_send_*`` and
``replay_hold_*``, and the tests added to kill planted faults, which were written from the specification's
rules with the RTL at hand. Expected values come from the reference model or from zlib, never from the
design. Every test runs from a random initial state on a fixed seed, with the RTL assertions on, and prints
one ``PASS`` or ``FAIL`` line with its figures.

Top-level testbench
-------------------

The top-level testbench puts two ``ag_top`` instances (die A and die B) back to back through a behavioural PHY
model and drives every port from the outside. Apart from the exceptions above, it was written from the
interface specification, the lane, training and flit contracts and the package ``ag_pkg``.

Structure
~~~~~~~~~

Everything is plain SystemVerilog (modules, classes and queues) built by Verilator 5.052 with ``--binary
--timing --assert`` and random initial state (``--x-assign unique --x-initial unique`` at build time,
``+verilator+rand+reset+2`` and a fixed ``+verilator+seed`` at run time).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Content
   * - ``dv/tb/ag_tb_top.sv``
     - clock, resets, the two dies in a generate loop with their agents, port checks, test dispatch
   * - ``dv/tb/ag_tb_tests.svh``
     - register fields, APB helpers, status poller, PHY draws, the tests and the watchdog
   * - ``dv/tb/ag_tb_pkg.sv``
     - DPI import, scrambler and sideband CRC-8 helpers, transfer class, reference model
   * - ``dv/tb/ag_tb_phy.sv``
     - PHY model for both directions, lanes and sideband
   * - ``dv/tb/ag_tb_mon.sv``
     - wire monitor, one per direction, on the sending die's ``lane_tx_o``
   * - ``dv/tb/ag_tb_stream_src.sv``, ``ag_tb_stream_sink.sv``
     - AXI4-Stream source and sink
   * - ``dv/tb/ag_tb_coh_src.sv``, ``ag_tb_coh_sink.sv``
     - coherence source and sink, one pair per class and die
   * - ``dv/tb/ag_tb_axi_mgr.sv``, ``ag_tb_axi_mem.sv``
     - AXI manager agent and AXI memory model, one of each per die
   * - ``dv/tb/ag_tb_axi_model.svh``
     - AXI reference model, included in the testbench package
   * - ``dv/tb/ag_tb_apb.sv``
     - APB4 driver tasks
   * - ``dv/tb/ag_dpi.c``
     - ``ag_tb_crc32``, zlib ``crc32()`` over a byte range of a flit
   * - ``dv/tb/tb.vlt``
     - lint waivers for the testbench, each with its reason
   * - ``dv/tb/tb.mk``
     - ``tb-build``, ``test-top`` and ``tb-lint``, and the one list of tests and seeds

PHY model. Each direction delays every lane's serial stream by its own skew of 0 to 96 UI (bit 0 of a word is
sent first, so a skew cuts words at any bit offset), then by a wire delay of 2 to 40 cycles plus one register
stage. Dead lanes drive zero. Lane reversal gives receive lane ``p`` the word of transmit lane ``17 - p``. Bit
errors are drawn per bit at a rate in parts per million per lane. Per test one set of skews, one wire delay
and one set of dead lanes is drawn and applied to both directions. The longest-wire tests set the common delay
to 40 cycles, the longest the specification allows, and the least skewed active lane to no skew, so that the
least delayed lane delivers each word exactly 40 cycles after it left ``lane_tx_o`` and the others come later
by their drawn skew. The sideband is a FIFO per direction with a delay of 8 to 40 cycles and one message per
cycle out. It drops messages at random at a rate, or the next ``n`` messages (or all) of one opcode, and it
checks the CRC-8 of every message it carries with its own implementation.

The PHY model follows the sender's flit framing from its markers, so it can also change whole flits on the
wire. It rewrites the next flit of a chosen kind to flit kind 3 and corrects CRC0 to match. Because CRC-32 is
affine, the new CRC0 is the sent one xor the zlib CRC of the change xor the zlib CRC of zeros over the same
124 bytes, so the correction comes from zlib and never from the design. It can also put a marker with the next
count in place of a data word after the first word of a flit, on every active lane. The receiver then
restarts its beat framing inside the open flit without leaving flit mode, and the model counts the data words
up to the next real marker, from which the CRC errors the receiver must count follow.

The model can also flip chosen bits of the next control words of one code on chosen logical lanes, with a mask
per lane, after its trackers have taken the word as sent. A nak word can be picked by the sequence it names.
Flipping the same bit in bits 15:8 and 7:0 of a nak word gives a lane that names another sequence with a right
check byte.

Until the PHY model counted corrupted flits, Verilator merged the 32 unrolled draws of a lane word into one,
because the loop body held nothing but the bit flip. A bit error then flipped a whole word, so a rate of
50 per million corrupted about one flit in 300 at x16 instead of one in ten, and the error tests of that
release ran at a flit error rate some 30 times lower than their rate says. The call that traces each error
to its flit now sits between the draws, which keeps them apart (``bit_errors`` is no longer a multiple of 32).

Agents. Stream sources send packets of 1 to 8 beats with random TID, TDEST, TKEEP (never all zero) and data,
keep their beat stable until it is taken, and finish the open packet before they stop. Coherence sources send
one-slot or five-slot messages at a chosen mix. Sinks draw TREADY at random each cycle and check that an
offered beat or message stays unchanged until it is taken (TDATA only on kept bytes), and that a coherence
message without data carries zero data. The agents of a die restart with that die's reset.

Wire monitor. The monitor decodes the sending die's lanes as the specification describes them: pattern
blocks per physical lane (pattern word, then 31 words of scrambler output), align markers every 16 cycles
with descrambled zeros between, and in flit mode the marker, nak and data words. It learns the lane map from
the markers (logical lane in each marker, rank among the marked lanes) and checks that unused lanes send zero,
that the marker count starts at 0 on entry to align and steps by one, and that a flit-mode marker only falls
at a flit boundary. Data words are
descrambled per logical lane and destriped into flits. Every flit's CRC0 and CRC1 are compared with zlib
through DPI-C. A die that leaves flit mode may cut its last flit short, so a flit with a bad CRC is an error
only when the lanes go on carrying flits after it. Otherwise it is counted as cut, and its sequence number
still counts when CRC0 is good. The header, slot map and message heads are then checked against the format rules, payload
sequence numbers must run without a gap within one flit-mode session, idle and control flits must carry the
next payload sequence, and a new flit may not carry more messages than its width allows. At a warm link-up the
monitor takes the peer's expected sequence from the last link-up message the PHY model handed to the sending
die. When that sequence lies in the replay window below the next new one, every idle and control flit with
the up flag must name it until the first payload flit, and that flit must carry it. Whether the link-up was
warm is judged from the cold bits of the link-up messages of both dies, at the first payload flit or at the
end of the session. The packer keeps its two images across a warm retrain, so the first two new flits after
each warm link-up may carry up to the largest cap of the sessions they may have been packed in. The closed image goes first and can be under the
new cap because its slots are full, while the open one behind it is over. Within those two flits the monitor
cannot tell an image packed at the old width from one packed over the cap at the new width. The monitor counts
flit kinds, messages per flit and per class, and the longest run of back-to-back flits at the message cap.

Ping tags. Each ping seen whole must carry the tag after that of the die's previous ping. The ping handed over
when a die leaves flit mode may be cut on the lanes or never launched, so every exit from flit mode since the
previous ping allows one more step, and a step of zero always fails. The specification gives no first tag, so
the first ping after a reset of its die is not judged. Every echo must carry the tag of a ping the other die
sent whole before the echo's first word and after the ping that the die's previous echo answered. An echo
answers the newest ping its die received and answers each one once, but a corrupted ping is dropped, so the
answer may be to an older ping than the last one sent. The pings of each direction are shared through
``tb_pings`` in the testbench package. Every PASS and FAIL line ends with the counts per direction: pings seen,
pings judged against the one before, steps above one, echoes judged and echoes of an older ping. A die sets
its up flag only after an echo of its own ping, so a direction that carried the up flag without a ping of its
own, or without an echo on the other direction, fails the test.

Port checks. Every cycle, on both dies:

* while ``rst_ni`` is low and in the release cycle and the two after it, every AXI valid and ready output is
  low and every other AXI output is zero;
* ``s_axi_awready_o`` and ``s_axi_arready_o`` are low while the die's own lanes have carried no flit for more
  than eight cycles, in the AXI tests, which never let the link go down for good except ``axi_link_down``
  and the cold restart of ``axi_credit``, where the check is off;
* while ``rst_ni`` is low and in the release cycle and the two after it, every valid and ready output is low,
  the lanes drive zero, the sideband is idle and ``irq_o`` is low;
* stream and coherence inputs are not ready while the die's own lanes have carried no flit for more than
  eight cycles, except for the tail of a packet cut by a cold link-up;
* ``time_o`` reads zero in reset and steps by one per cycle outside it, except for the step a slave takes
  after a sync (see Time sync tests).

Debug plusargs: ``+verbose`` prints every change of link state seen by the poller, ``+apb_trace`` and
``+axis_trace`` print APB transfers and offered stream beats, and ``+keep_going`` lets a test run on after
its first error (with ``+verilator+error+limit+N`` also after design assertions).

The power-on checks start one clock edge into the first reset, because a synchronized reset net that starts
low from random state never falls in simulation and its flops reset only at that edge.

APB. The driver changes its pins only at falling edges, so a status poller and a test body can share the bus
without racing on nonblocking updates. A transfer takes three cycles. The status poller reads ``STATUS`` of
both dies in the background and tells the reference model when a die has been seen not up after a reset.

Reference model
~~~~~~~~~~~~~~~

The model keeps one queue per direction and channel (stream, coherence request, snoop and response). A
source pushes every transfer it hands over, and a sink pops what it receives. The rules are:

* A transfer is delivered exactly once, in acceptance order within its direction and channel, with every
  field intact (stream TDATA on kept bytes, TKEEP, TLAST, TID, TDEST; coherence payload, has_data and data
  when present). Order between channels is free.
* A die reset opens a cold link-up. Every transfer still queued in the model becomes droppable, and so is
  every transfer a die accepts until the status poller has seen that die not up after the reset. A die
  accepts nothing while its link is down, so transfers accepted after that point must be delivered. The reset
  die accepts nothing before its own cold link-up.
* Droppable transfers may be lost, but what is delivered must still be an in-order subsequence without
  duplicates. A delivered transfer may skip only droppable transfers ahead of it.
* A stream packet whose first beat is droppable, or that is open at the reset, is droppable as a whole. Its
  remaining input beats are accepted and dropped.
* On the output, a packet is never joined to another. A packet that was open at the cold link-up must end
  with one beat of TLAST 1, TKEEP and TDATA zero and the same TID and TDEST, and no beat of another packet may
  come before it. A packet delivered from a beat other than its first is an error, and so is an abort beat
  outside a cold link-up.
* A warm retrain loses nothing, because replay resends the payload flits in flight. Every transfer must
  arrive once and in order across it, and no abort beat is allowed there.
* At the end every transfer that is not droppable must have been delivered and no output packet may be open.
  The number of abort beats each die's ``m_axis`` gave must equal its ``CNT_ABORTED``.

When a delivery does not match, the model reports whether the transfer was found later in the queue (with the
number lost before it), was a duplicate of one of the last 256 delivered, or matches nothing, and it
resynchronizes on a later match so that one fault does not cascade.

Tests
~~~~~

Each test runs with a fixed seed, prints one ``PASS`` or ``FAIL`` line with its figures, and fails on any
model, monitor or port error, on a design assertion (the run then has no ``PASS`` line or a non-zero exit), or
on the watchdog (400,000 cycles by default, ``+watchdog=N``). ``make test-top`` builds once into
``build/tb`` and runs the list in ``dv/tb/tb.mk`` in parallel, then prints the lines in list order and
``N passed, N failed``. A test listed in ``TB_KNOWN_FAIL`` runs every time. Its failure prints
``KNOWN-FAIL`` and does not fail the target, and each such test stands in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 18 8 50 24

   * - Test
     - Seeds
     - Checks
     - Figures
   * - ``link_x16``, ``link_x8``, ``link_x4``
     - 1, 2, 3
     - link-up, width, lane sets, reversal flag, round trip fields, stream end to end both ways with random
       backpressure. The x8 test narrows through ``CTRL.max_width`` and x4 through 12 dead lanes
     - link-up cycles, width, PHY draw, beats, flits by kind, CRC checks
   * - ``lanes``
     - 11 to 16
     - random skew, reversal and 0 to 14 dead lanes (repair at x16, degrade to x8 or x4), stream and
       coherence both ways
     - as above
   * - ``pattern_error``
     - 21
     - one lane with a bit error rate of 5% in both directions must be left out by the pattern test, then traffic
     - noisy lane, injected bit errors
   * - ``lanes_oneway``
     - 138
     - six trainings with bad lanes in one direction only, 15, 7 and 3 good lanes each way in turn (one bad lane
       noisy, the rest dead) and up to two dead lanes the other way: both dies train to the width of the
       narrower direction, each direction keeps its own lane set in ``LANE_TX``, ``LANE_RX`` and on the wire,
       the reversal flag is right, and traffic both ways is checked by the model. With 3 good lanes neither die
       comes up and both count failed trainings.
     - per training: narrow direction, good lanes each way, width, wire delay
   * - ``lanes_edge``
     - 135
     - three trainings with exactly 15, 7 and 3 good lanes, the same lanes dead both ways: x8 on 15 lanes and
       x4 on 7, with lane sets and width checked, and with 3 neither die comes up within 60,000 cycles and both
       count failed trainings
     - good lanes and width per training, failed trainings
   * - ``cold_after``
     - 806
     - lanes killed on a live link until three good lanes are left, so every training fails, and restored in
       a back-off. After each failure both dies are read in back-off: ``STATUS.cold`` is set once the die's
       own run reaches its ``COLD_AFTER`` (non-zero), or from the next training when the peer was cold in its
       train request, and ``STATUS.axi_down`` follows it. Two failures under traffic with ``COLD_AFTER`` 3 on
       die A and 0 on die B, then a warm link-up with no transfer lost. Four more failures: A must turn cold
       at the third only, so the commit restarted its count, and B at the fourth. Then ``COLD_AFTER`` 0 on A
       and 2 on B for three failures. Each link-up after a die went cold is cold, with sequence 0 both ways
       after the last, and every commit clears both flags
     - cold flags per failure, relink cycles, link-up messages with the cold bit
   * - ``pattern_window``
     - 136
     - two trainings with ``PATTERN_WORDS`` of 63 cycles, in which every scrambled word of one A>B lane has
       a bit flipped and the pattern words are left intact, so a window holds exactly 62 wrong words: the lane
       must be used with an error limit of 62 and left out with 61, and die B counts no failed training
     - noisy lane, lane good at each limit
   * - ``align_wait``
     - 131
     - one active A>B lane inverted from die B's entry to align, so that B's receiver cannot lock: for 3,000
       cycles neither die may reach ping, link-up or up, and once the lane is clean the link comes up without
       a failed training and carries traffic
     - link-up cycles, inverted lane
   * - ``locked_ping``
     - 137
     - every locked message of die A lost on the sideband until A's lanes carry flits, so B learns of A's
       lock only from A's ping burst: the link must come up without a failed training, then traffic
     - locked messages dropped, cycle of A's first flits
   * - ``msgmax_x16``, ``_x8``, ``_x4``
     - 31 to 33
     - saturating one-slot coherence messages: the monitor must see flits with exactly 4, 8 or 15 messages,
       never more, at least two of them back to back
     - messages per flit histogram, longest run
   * - ``rate_x16``, ``_x8``, ``_x4``
     - 41 to 43
     - at the longest wire with the default credits, A to B over windows of 6,000 cycles with both directions
       loaded: the three coherence classes with one-slot messages at least 95% of the rate table (1.0, 1.0 and
       0.9375 messages per cycle), and at x16 the request class alone at least 0.95, the snoop class alone with
       data and the stream alone at least 95% of 0.75. The default credit registers read back on both dies
     - rate of each traffic, peak store use
   * - ``goodput_x16``
     - 51
     - stream goodput with full TKEEP at least 95% of 0.75 beats per cycle (122.88 Gb/s)
     - beats per cycle, Gb/s
   * - ``reset_a``, ``reset_b``
     - 61 and 6101, 62 and 6209
     - reset of one die under stream and coherence traffic, APB read started with the reset release (two wait
       states, reset values), peer seen down, both up again, cold start (payload sequence 0 both ways), traffic
       resumes (500 transfers per direction), loss rules and ``CNT_ABORTED``
     - lost transfers, abort beats, ``CNT_DROPPED``, ``CNT_COH_LOST``
   * - ``retrain``
     - 71
     - ``CTRL.retrain`` under traffic: losses only among transfers outstanding at the retrain, nothing
       duplicated or reordered, everything accepted after it delivered, ``CNT_RETRAIN`` counts, a new
       flit-mode session whose first payload sequence follows the last one sent before it
     - relink cycles, lost transfers, first sequence after
   * - ``sideband_loss``
     - 81
     - 30% random sideband loss both ways during the first training, then traffic
     - messages sent and dropped, training failures
   * - ``linkup_loss``
     - 91
     - after a reset of die B, every link-up message from A is dropped until a training fails. Both dies must
       then come up cold (payload sequence 0 both ways) and traffic must work
     - link-up messages dropped, training failures
   * - ``coh_stall``, ``coh_stall_x4``
     - 101, 102
     - at the longest wire, the three coherence classes (x16 with 30% data, x4 with one-slot messages): the
       response sink of die B and then the request sink are held not ready, each other class must keep half of
       the rate measured in the 4,000 cycles before, in two windows of 4,000 cycles from 1,000 cycles into the
       stall, and the stalled class delivers nothing
     - rate per class before and in each window, peak store use
   * - ``coh_data_mix``
     - 111
     - at the longest wire, coherence messages with and without data both ways with slow and stalled sinks,
       every message checked by the model. Both stores of both dies sampled against the advertised limits.
       With every coherence sink stalled the stores settle at exactly the coherence reservations plus the pool
       (messages all with data, then all without). The same after a cold link-up with small credits (head 2,
       cap 16, pool 40, data 1, cap 6, pool 10, the response class capped at the pool), whose active
       registers must read back
     - peak store use, messages, relink cycles
   * - ``stream_stall``, ``stream_stall_x4``
     - 121, 122
     - at x16 and x4 and the longest wire, the stream with full TKEEP and the three coherence classes with data: the stream
       sink of die B is held not ready, and each coherence class must keep half of its rate measured before, in
       two windows of the stall
     - rate per channel before and in each window, peak store use
   * - ``det_send_x16``, ``_x8``, ``_x4``, ``det_send_share1``
     - 501 to 504
     - die A in deterministic mode at ``DET_N`` equal to ``TRAINED_MIN`` (x16 at a 28-cycle wire, x8 at 20,
       x4 at 1, and x16 at 10 with ``STREAM_SHARE`` 1), saturating stream and one-slot coherence traffic both
       ways: ``TRAINED_MIN`` equal to the formula of the specification (Trained minimum), at most
       ``STREAM_SHARE`` beats accepted in any flit time, the flag and due time (acceptance time plus
       ``DET_N``) of every beat as die B's flit unit extracts it, no beat later there than ``TRAINED_MIN``
       less ``DetReleaseLat``, the stream at least 90% of its share and coherence at least 80% of the
       messages the kept slots leave (written with the RTL at hand, it reads die B's ``rx_msg_o``)
     - worst time from acceptance to die B's ``rx_msg_o``, rates, most beats per flit time
   * - ``replay_ber_x16``, ``replay_ber_x4``
     - 141, 142
     - random bit errors on the lanes under stream and coherence traffic both ways. Nothing lost, duplicated or
       reordered, and the wire monitor checks every resent flit against its first copy
     - CRC errors, naks, replays, timeouts per die
   * - ``replay_axi``
     - 143
     - random AXI both ways beside stream and coherence traffic as in ``axi_random``, 10,000 cycles on clean
       lanes and then 10,000 cycles with 2 bit errors per million on every lane both ways (about one flit in
       250 at x16), the CRC retrain trigger off on both dies. At least 200 transactions per direction in the
       clean window, and in the noisy window 200 scaled by the cycles that the corrupted flits of both
       directions leave, each taken to hold up the link for ``RTT.one_way + RTT.rtt + 2W + 10`` cycles (the
       next flit, the nak decision and the resend of the Replay start rule). The test fails when the corrupted
       flits could hold up half the window, or when either die retrains. Both dies must replay, and every
       transaction ends OKAY with its data
     - corrupted flits, CRC errors, naks, replays, retrains, completions per window and the floor
   * - ``replay_goodput``
     - 301
     - use case three at x16 and the longest wire: the same traffic without errors and then with one payload
       flit in about 2,000 corrupted in each direction, acks and credit returns inside them lost with it.
       Nothing lost, duplicated or reordered, and the noisy goodput at least 90% of the clean one
     - transfers per cycle clean and noisy, their ratio, flits corrupted and replayed
   * - ``replay_start_x16_short``, ``_x16_long``, ``_x8_short``, ``_x8_long``, ``_x4_short``, ``_x4_long``
     - 311 to 316
     - x16, x8 and x4, each on a 3-cycle and a 41-cycle wire: 24 corrupted payload flits, and from the nak
       decision to the first resent word, both read on the sender's lanes as the specification's Replay start
       section sets out, at most ``RTT.rtt`` plus 8 cycles
     - worst case, the bound, the arrival of that word at the receiver
   * - ``replay_hold_x16_short``, ``_x16_long``, ``_x8_short``, ``_x8_long``, ``_x4_short``, ``_x4_long``
     - 331 to 336
     - the same widths and wires, with the receiving die time master: 48 corrupted payload flits, each with a
       ``CTRL.sync`` write timed so that the sync flit is between its stamp and its launch at the nak decision.
       A sample counts as held when the wire shows the sync flit starting at or after the decision and the nak
       word after it, later than in every sample without a control flit nearby. At least one held sample, and
       every sample within ``RTT.rtt`` plus 8 cycles
     - worst case of the held samples and of all, the bound, held and free samples, decision to nak word
   * - ``replay_wrap``
     - 321
     - corrupted flits placed so that the replay crosses sequence 255 to 0
     - replays across the wrap
   * - ``replay_lane_kill``
     - 322
     - a lane dies in the middle of a replay and the link falls to x8. Nothing lost
     - killed lane, relink, width
   * - ``replay_credit``
     - 323
     - eight corrupted payload flits that carried credit returns, then the far response port stalled: the far
       stores must fill to exactly the reservation plus the cap of the kind that runs out first, so every
       returned credit counted once. The sending die's ``HEAD_MIRROR8``, ``DATA_MIRROR8`` and ``POOL_MIRROR``
       must show the same fill, and every mirror of both dies its rest value after the drain. The wire
       monitor counts returns per credit code against messages
     - returns per code, store use
   * - ``replay_retrain``
     - 324
     - three register retrains while replays run. Nothing lost
     - retrains, replays
   * - ``replay_widen``
     - 325
     - 15-message flits packed at x4 are resent after a retrain to x16. The receiver never extracts more than
       one message a cycle (pacing) and nothing is lost
     - resent flits over the x16 cap
   * - ``replay_idle``
     - 326
     - corrupted idle and control flits cause no nak and no replay
     - flits corrupted, counters
   * - ``replay_window``
     - 327
     - the far die's acks are lost until 32 flits are unacked. New payload stops, idle flits keep flowing, the
       replay timeout resends
     - most unacked, idle flits during the stall, timeouts
   * - ``linkup_restart_x16``, ``linkup_restart_x8``
     - 341, 342
     - wires of 12 cycles A>B and 17 B>A, stream, coherence and AXI traffic. Eight register retrains of either
       die at a load of 0.8, with the sideband delays set so that either die links up first, then six rounds
       in which a payload flit A>B is corrupted, die B naks it and one active A>B lane dies up to 30 cycles
       after the nak word, so die B retrains on CRC errors. The monitor's warm link-up rule judges every
       link-up and at least one of each direction restarts. ``CNT_NAK`` and the wire show no nak after the
       register retrains, die A never naks, and every nak word or nak header of die B follows a payload flit
       corrupted towards it after its last link-up. The width is kept, at least one exit of die A falls in a
       resend, and the model sees every transfer once and in order
     - warm link-ups judged and with a restart, exits while resending, relink, counters, traffic
   * - ``nak_lanes_x16``, ``_x8``, ``_x4``
     - 741 to 743
     - x16 and x4 on a 3-cycle wire, x8 on a 41-cycle wire, stream and coherence traffic both ways. Nine
       payload flits A>B corrupted one at a time, and the first nak word that die B sends for each flipped in
       bit 10 and 2 (x16), 9 and 1 (x8) or 8 and 0 (x4) on some lanes, so those lanes name a later flit of the
       window with a right check byte. Three flits each with logical lane 0 flipped, with the lower half of the
       lanes flipped, and with lane 0 flipped and every other lane but the last given a wrong check byte. The
       first replay on A's lanes must start from the lost flit, by ``RTT.rtt`` plus 8 cycles after the nak
       decision of the Replay start section when more than half of the lanes are right and by ``NAK_TIMER``
       more otherwise. No replay from another sequence, die B acknowledges the lost flit, nothing lost,
       duplicated or reordered, no replay timeout or retrain, and ``CNT_CRC`` of B equal to the corrupted flits
     - worst resend time per lane pattern, counters, transfers
   * - ``mailbox_training``
     - 801
     - both dies send mailbox messages one after another from reset until the link is up, so that messages
       wait behind training messages. Each arrives once with its payload, without an overrun, and
       ``tx_busy`` is clear once it has arrived. Training loses no sideband message
     - link-up cycles, messages each way, messages before link-up
   * - ``bubble_stop``
     - 802
     - die B advertises no reservations, response classes capped at zero and a head pool of 16, and holds its
       stream port. Die A's stream fills B's head store to exactly 15 entries (bubble rule) and stops there,
       then every held beat is delivered after the release and the store empties
     - entries held, store peaks, beats
   * - ``marker_count``
     - 111
     - CRC and marker retrain triggers off, bit errors on one active A>B lane for about forty marker intervals
       of 512 cycles: only that physical lane's ``CNT_MARKERp`` of die B counts, every other marker counter of
       both dies stays zero, the count survives reads and writes of other registers, a write clears it, and
       the link stays up without a retrain
     - noisy lane, bit errors, marker errors
   * - ``replay_axi``
     - 143
     - random AXI both ways beside stream and coherence traffic, with 50 bit errors per million on every lane
       for 10,000 cycles: both directions replay, every AXI transaction completes OKAY with its data, at least
       200 per direction, and nothing is lost, duplicated or reordered. It fails on too few completions and is
       listed in ``TB_KNOWN_FAIL`` and in the README's known issues
     - naks, replays, AXI completions per direction
   * - ``bad_form``
     - 803
     - under traffic, four payload flits per direction rewritten to flit kind 3 with a good CRC0, then four
       idle flits per direction on a quiet link: each die counts exactly one ``CNT_CRC`` per rewritten flit
       sent whole towards it, with no retrain and no marker error, each die naks and the other replays, and
       the model sees every transfer once and in order
     - flits rewritten, CRC errors, naks and replays per die
   * - ``link_back``
     - 804, 1804, 3804
     - both dies advertise two reserved head and data credits and no cap for the coherence request class.
       Requests run at full rate both ways, snoops and responses at 40% with half of them carrying data, for
       30,000 cycles: the advertisement reads back, at least 1,000 coherence messages each way, every transfer
       checked by the model, and after the drain each die's credit mirror shows the peer's full
       advertisement, so the counts of dropped spare link messages came back. An urgent link message in the
       cycle a spare one is dropped (``LinkBackWithTake``) is rare, because a spare-room message is picked
       only while no urgent message is due and is dropped within a few cycles, so the test runs on three seeds
     - link-up cycles, messages
   * - ``flit_restart``
     - 805
     - ``AM_INTERVAL`` of 64 and the CRC and marker triggers off, traffic both ways, three markers per
       direction put into flits: ``CNT_CRC`` of each die equal to the cut flits plus the misframed flits up
       to each next real marker, no retrain and no exit from the flit states, and the model sees every
       transfer once and in order. The receiver's marker count runs on from the extra marker, so every later
       marker is wrong: ``CNT_MARKERp`` must lie between the wrong markers sent 100 cycles before the read and
       those sent by its end on each active lane, and read zero on the others
     - markers put in, CRC errors and wrong markers per direction

Every test starts from a reset of both dies, in which the first APB read of each die is started with the
release of ``rst_ni`` and must complete after exactly two wait states with ``CTRL`` at 0x709. At its end every
test reads ``ERR_STATUS`` (no receive buffer overflow) and ``CNT_SB_DROP`` (zero) on both dies. Tests without
a reset, a retrain or sideband loss also require ``CNT_CRC``, ``CNT_RETRAIN``, ``CNT_TRAIN_FAIL`` and every
``CNT_MARKERp`` to read zero. The ``link`` tests enable the link-up interrupt on die A and check that ``irq_o``
rises with it and falls when it is disabled, and ``marker_retrain`` and ``replay_limit`` do the same with the
retrain interrupt of the die that retrains. Everywhere else ``irq_o`` must stay low, as no interrupt is
enabled.

AXI agents and model
~~~~~~~~~~~~~~~~~~~~

Each die has an AXI manager agent on its subordinate port and a memory model behind its manager port. We
number an AXI direction by the die whose manager issues the requests, so direction A>B holds die A's requests
to die B's memory and the responses back.

The manager agent (``ag_tb_axi_mgr.sv``) issues reads and writes of every burst type and size, narrow and
unaligned transfers, INCR bursts inside one 4 KB page and up to 64 beats, WRAP bursts of 2 to 16 beats, many
IDs, lock, cache, prot, QoS and region at random, and a few addresses in a region that the memory answers
with DECERR. It keeps up to 36 reads and 36 writes live, so the bridge's 32 trackers are the limit, and shows
W beats ahead of their AW when asked. A write never overlaps a live read or write, and a read never overlaps
a live write, so every read has one right answer. Valid, ready and payload stability are checked on R and B.
After a reset, with traffic on, it shows one read and one write in the first cycle in which AXI lets a manager
drive a valid.

The memory model (``ag_tb_axi_mem.sv``) keeps a byte image that survives its die's reset, draws every ready
and the response delay at random, answers IDs out of order and interleaves read beats of different IDs, and
keeps AXI order within an ID. It can hold AWREADY low and take W beats ahead of their AW. It pairs W bursts
with AWs in order and checks their length, strobes inside the beat lanes, stability on AW, W and AR, that no W
beat is shown before the cycle after its AW first appeared, and that at most eight bursts have their AW shown
and W still owed.

The reference model (``ag_tb_axi_model.svh``, included in the testbench package) follows the specification:

* Every AW, W beat and AR accepted must appear on the far manager port once, in acceptance order per class,
  with every field intact. A W beat is accepted only after its AW was accepted in an earlier cycle.
* Read data is predicted from a shadow image, updated when a write ends OKAY, for every lane of every beat.
  RRESP and BRESP must be what the memory gives (OKAY, or DECERR in the error region), RLAST on the last
  beat, and every response in request order within an ID.
* A die reset, or a cleared link enable, marks the transactions then open, and those taken before the status
  poller sees the link down, as cold. Only a cold transaction may end with SLVERR. SLVERR completions must
  come in acceptance order, the beats of one read back to back with RDATA zero, and a write's B only after all
  its W beats. After a cold link-up no new request may be accepted before the last response of every tracked
  one has appeared on the port.
  On the manager port a cold burst may be finished with fill beats of WSTRB and WDATA zero.
* A write cut by a reset or a cold link-up may have reached the memory in part, so its bytes are left out of
  later read checks until written again.
* At the end every transaction must have completed, and ``CNT_AXI_SLVERR`` and ``CNT_AXI_WFILL`` must equal
  the SLVERR completions and fill beats seen.

``+axi_trace`` prints every accepted and shown request.

.. list-table::
   :header-rows: 1
   :widths: 18 8 50 24

   * - Test
     - Seeds
     - Checks
     - Figures
   * - ``axi_random``
     - 111, 112
     - random AXI both ways with stream and coherence, random readiness and delays on every channel, two dead
       lanes at most. At least 200 transactions per direction
     - completions, DECERR, R and W beats, open trackers
   * - ``axi_isolation``
     - 121
     - use case four: all traffic both ways, then die B's coherence response port stalled, then its request
       port stalled, for eight windows of 500 cycles each. Every other class must deliver in every window and
       keep at least half its unstalled rate over the stall (Isolation in the interface specification)
     - per-class counts per 4,000 cycles, free and stalled
   * - ``axi_retrain``
     - 131
     - R1: twelve cycles of bit errors on one lane, then ``CTRL.retrain``. Every AXI transaction must end OKAY
       with its data
     - CRC errors, retrains
   * - ``axi_peer_reset``
     - 132
     - R1: die B's memory holds every response, die A fills 32 read and 32 write trackers, die B is reset. All
       64 end with SLVERR in order, ``CNT_AXI_SLVERR`` 64, ``ERR_STATUS.axi_abort``, then new traffic
     - open trackers, SLVERR counts
   * - ``axi_s1``
     - 133, 233
     - S1: die B's memory holds AWREADY low and takes W early, die A is reset with a burst cut, the owed beats
       are filled, then later writes pair with their own data and read back right
     - early W beats, fill beats, ``CNT_AXI_WFILL``
   * - ``axi_credit``
     - 141
     - R2: die B's class 8 head and data credits and pools written under a stalled class 8, pending shown and
       the advertised copy kept through a warm retrain, no overflow, applied at a cold link-up by link enable.
       A stalled class 8 then holds exactly its new reservation plus cap of the scarcer kind
     - heads and data entries held
   * - ``axi_goodput``
     - 151
     - R10: both streams saturated at x16 while die A writes and reads 64-beat bursts. Five-slot messages per
       cycle each way at least 95% of three per flit
     - five-slot rate per direction, link messages, flits
   * - ``axi_reset_a``, ``axi_reset_b``
     - 161, 162
     - reset of one die under all traffic, a read and a write shown in the first cycle after reset, SLVERR and
       fill counters against the model, at least 100 transactions per direction after the cold link-up
     - lost transactions, SLVERR, fills
   * - ``axi_link_down``
     - 163
     - ``CTRL.link_en`` cleared with 64 transactions open: ``STATUS.axi_down`` at once, open and new requests
       end with SLVERR, no response first shown after the entry completes normally, then a cold link-up and
       normal traffic
     - normal completions before and after the entry, SLVERR answers while down
   * - ``axi_resp_drop``
     - 164
     - die B's memory answers die A's 32 reads and 32 writes only after the cold link-up that die A's reset
       causes, so die B's ``CNT_AXI_RESP_DROP`` must equal the R beats and B responses the memory gave
     - responses drained
   * - ``regs``
     - 171
     - reset value of every register, PSLVERR for unmapped and unaligned addresses, read-only fields, reserved
       bits, W1C status, RC counters cleared by a write, interrupts of a retrain and a failed training, the
       mailbox with an overrun, and ``TIME_LO`` against ``time_o``
     - registers checked
   * - ``regs_mirror``
     - 173
     - the credit mirror registers of both dies: zero after reset and through writes of all ones, the
       peer's advertised reservations and pools after the first link-up, unchanged by a warm retrain while
       die B's new random advertisement is pending, loaded with it at the cold link-up of a cleared and set
       ``CTRL.link_en``, then die A's coherence responses with data into die B's stalled port until a credit
       kind runs out: the responses sent, the free and shared fields of class 8 and both free pools as the
       credit rules give them, and rest values on both dies after the drain
     - responses into the stall, shared use, free pools
   * - ``regs_saturate``
     - 172
     - a 16-bit marker counter saturates at 0xFFFF under one inverted lane with markers at every flit, and a
       write clears it
     - cycles to saturate

AXI isolation and reset counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A W class stalled at the far manager port keeps its reservation and cap of the far data store filled while
the other data classes run, which tests the isolation rule (Classes, credits and ordering in the interface
specification) on the store. ``axi_w_stall`` runs AXI reads and writes in both directions beside saturated streams and
coherence traffic (30% with data) on a 40-cycle wire, then holds WREADY of die B's memory low.

* The rate of every class before the stall is the mean of two windows (2,000 cycles at x16, 4,000 at x4).
  After half a window of settling, each of four stall windows must give every class at least half that rate.
* Three classes are left out of the rate check because the stall holds them by the rules of the manager
  port: A>B W itself, A>B AW (a ninth burst with W owed waits) and the B responses to die A's writes. The
  memory must take no W beat during the stall, and die A must end it with all 32 write trackers busy.
* Once W is taken again every class, those three included, must move within one window. The AXI and stream
  models then check that every transfer arrived once and in order, and the clean-link counters stay zero.

``reset_overtake_a`` and ``reset_overtake_b`` reset one die for 20 cycles under stream, coherence and AXI
traffic with the wire drawn from 34 to 40 cycles and the sideband at 8 cycles in both directions. The reset
die's first training message then reaches the survivor some 30 cycles ahead of the last flits it sent. Those
flits arrive whole before the cold link-up, so their acks count by the reset table of the specification.
``CNT_DROPPED`` and ``CNT_COH_LOST`` of the survivor must equal the transfers accepted before its cold
link-up less those acknowledged in the last ack on the reset die's lanes (the header of its last whole flit,
or a nak word sent after that flit began), and both stay zero on the reset
die. ``CNT_ABORTED`` must match the abort beats seen, ``CNT_LATE`` must be zero, and ``CNT_AXI_SLVERR`` and
``CNT_AXI_WFILL`` must match the AXI model. The plusarg ``+sb_delay=N`` runs the same stimulus with a slower
sideband for comparison.

``axi_link_down`` takes the entry to link down for good as the second cycle after the clock edge that
completes the write of ``CTRL.link_en``, because ``CTRL`` takes the write at that edge and the link state
follows one edge later. From the entry on, die A may complete a response without SLVERR only if it was
already on ``s_axi_rvalid_o`` or ``s_axi_bvalid_o`` in the entry cycle, so at most one read and one write.
A watcher samples the port at every falling edge and notes the cycle in which each beat first appeared.

.. list-table::
   :header-rows: 1
   :widths: 18 14 44 24

   * - Test
     - Seeds
     - Checks
     - Figures
   * - ``axi_w_stall``, ``axi_w_stall_x4``
     - 181, 182
     - every class but A>B W, AW and B>A B at least half its rate in every stall window, no W taken while
       stalled, 32 write trackers busy, all classes moving after the stall, AXI and stream models clean
     - per class: mean before, least stalled window, window after. Most data entries used at die B
   * - ``reset_overtake_a``, ``reset_overtake_b``
     - 191 to 193, 194 to 196
     - drop counts of the survivor exactly, zero on the reset die, aborted, late, SLVERR and fill counters
     - counts and their expected values, wire and sideband delays

Error counters
~~~~~~~~~~~~~~

The PHY model numbers every flit on the sending side of each direction and traces every bit error it injects
back through the skew stage to the word it hit. A flit counts as corrupted when a bit of one of its words on
an active lane was flipped, by a random bit error or by the targeted corruption, and it is kept apart when
its sender cut it short at a link exit. With ``errors_flit_mode_only`` set for a direction, the model flips
bits there only while the receiving die's own lanes have carried flits for more than 64 cycles. Every flit it
corrupts then reaches that die after it entered the flit states, and, on a wire of at most 8 cycles, before
its receive lanes stop taking flits, because the peer stops within a wire delay and a receive path of the end
of its words. ``CNT_CRC`` must then equal the corrupted flits sent whole towards the die, as the error counter
rules of the specification give it. Flits that arrive after the receive lanes stopped (a longer wire) are not
corrupted by this setting, so their exclusion from the count is not tested.

.. list-table::
   :header-rows: 1
   :widths: 16 8 54 22

   * - Test
     - Seed
     - Stimulus and checks
     - Figures
   * - ``counts_clean``
     - 701
     - drawn wire with reversal and up to two repaired lanes, stream, coherence and AXI traffic both ways, no
       bit errors. A register retrain of each die (a peer retrain for the other), ``CTRL.link_en`` of die B
       cleared and set, and a reset of each die, each after the traffic has drained: afterwards every error
       counter of both dies reads zero except ``CNT_RETRAIN``, which counts one per retrain from up on each die
       (none on the die that was disabled, and a reset die starts from zero). Then the retrains and resets
       twice more under traffic, where ``CNT_CRC``, every ``CNT_MARKERp``, ``CNT_TRAIN_FAIL``, ``CNT_TIMEOUT``,
       ``CNT_LATE``, ``CNT_SB_DROP`` and ``CNT_REPLAY_RETRAIN`` must read zero
     - counters, transfers
   * - ``counts_crc``
     - 702
     - wire of 2 to 8 cycles, bit errors of 20 per million on every lane both ways with
       ``errors_flit_mode_only``, CRC, marker and replay retrain triggers off, stream and coherence traffic.
       After 8,000 cycles of a steady link (no flit-mode session may end), and after each register retrain and
       reset under errors, ``CNT_CRC`` of each die equals the corrupted flits sent whole towards it, counted
       from its own reset on. Errors stay on for 5,000 cycles after each event. ``CNT_RETRAIN`` as in
       ``counts_clean``, nothing lost, at least 20 corrupted flits each way in every phase
     - corrupted flits whole and cut per direction, bit errors
   * - ``marker_drain``, ``marker_drain_wires``, ``marker_drain_late``
     - 751 to 753
     - x16 at ``AM_INTERVAL`` 4096 without traffic. Once the last marker on both wires is 512 cycles old,
       ``CTRL.link_en`` is cleared on both dies, ``AM_INTERVAL`` 128 is written on both some cycles later and
       ``link_en`` is set again. ``CNT_CRC`` and every ``CNT_MARKERp`` of both dies read zero at the link-up
       and 20 marker intervals later. The PHY wire delay and the write delay are 30 and 10 cycles, then 2, 16
       and 40 with 10, then 30 with 25 and 40 and 40 with 40 and 60
     - wire, write delay, relink cycles per case

Retrain triggers and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The marker and replay-limit triggers are driven from the PHY model. For markers it flips bit 16 of the next
flit-mode markers on chosen sending lanes, so the code is wrong on those lanes and the cycle is still a marker
cycle on the others. For the replay limit it corrupts every payload flit in one direction, so the receiver keeps
naking one sequence and the sender keeps restarting from it. Both tests run on the longest wire (40 cycles) with
the shortest sideband (8 cycles), so the peer hears the retrain message before the lanes stop and starts no
retrain of its own. That makes the retrain messages on the sideband exact: one from the die that saw the
trigger and none from its peer.

After the link-up each test checks the retrain as the specification gives it:

* one warm retrain, so no link-up message with the cold bit, a new flit-mode session both ways, both cold flags
  clear, ``CNT_RETRAIN`` 1 on both dies and ``CNT_DROPPED``, ``CNT_COH_LOST``, ``CNT_ABORTED`` and
  ``CNT_TRAIN_FAIL`` 0;
* ``INT_STATUS`` exactly link_up, link_down and retrain on both dies, and ``irq_o`` high on the triggering die,
  whose retrain interrupt alone was enabled before the trigger, and low again once it is disabled;
* stream and coherence traffic both ways through the retrain, each transfer delivered once and in order by the
  reference model, with nothing allowed to be lost.

``replay_limit`` reads ``CNT_REPLAY`` as a range. The retrain comes with restart number limit plus 1 since the
oldest unacked flit last moved, and the link-up adds one restart from the peer's expected sequence. The nak
that moves the oldest unacked flit to the lost one is usually preceded by an ack of the same sequence, but the
specification does not say whether a restart in the cycle that moves it counts, so limit plus 2 and limit plus
3 both pass.

``wrr_share`` sends one-slot messages of the three coherence classes from die A at full rate into die B's
ready sinks on a 4-cycle wire, so every class always waits with its credits and room. With weight ``w`` of a
class (1 for a weight of 0) and ``S`` the sum over the three classes, every round gives the class ``w`` of
``S`` picks. Over a window, the messages in the whole flits on die A's lanes are consecutive picks: ``k`` whole
rounds and two part rounds. The class count ``n`` and the total ``N`` must therefore obey
``|n S - N w| <= 2 w S``. A waiting class is picked before its round ends, so between two of its messages the
others take at most ``2 (S - w)`` picks. The wire adds up to the message cap less one at each end, because the
specification does not fix the slot order of different classes within one flit.

``wrr_mixed`` applies the same bound to one- and five-slot classes together. Die A keeps W, R, the stream and
the three coherence classes without data waiting, and ``S`` is the sum over those six. A five-slot message
that does not fit the room left keeps its picks for the next flit, so the rounds are unchanged. AW waits now
and then and takes picks of its own, which leave the others' picks per round alone, so it is counted in
neither ``n`` nor ``N``. The test does not check the rate, because a flit of four messages holds at most two
five-slot ones and its tail can go out empty.

The wire monitors check every credit link message against the credits owed by its sender (``owed_check``).
The testbench counts the messages each die's ports deliver by credit code. Two rules follow from Returns:

* Timing. The returns of the earlier payload flits and the header and link messages of the flit must cover
  every message delivered at least four flit times and 16 cycles before the flit's first word, which bounds
  the pick of the link message to its launch. The flit's own header counts, because a header return that a
  link message leaves out stays on offer until a payload flit takes it, and that can be the link message's
  own flit.
* Pairs. A coherence message with data owes on its class code and on that code plus 3, and a class is read
  out in delivery order. The returns on the two codes up to a link message must fit one prefix of the class's
  messages, with the flit's own header and the headers of the two flits before as slack. This rule needs no
  timing bound.

A count of 255 is exempt from both. ``link_credit_x16`` and ``link_credit_x4`` set the shared caps of every
class but the stream to zero on both dies, so that two credits owed make a link message urgent.
``link_credit_x4_reset`` keeps the reset credits, with which link messages go out for spare room only.

The same monitors check the header return of every new payload flit (``header_check``). The header carries
the counter owed most as it stood when the return was formed, so its count must reach the largest lower
bound the monitor holds for any code, capped at 255. The bound on code ``k`` is the number of
messages of that code the sending die delivered up to a cutoff, less the returns on ``k`` in the headers of
the die's earlier payload flits and in its link messages up to and including the second payload flit after
this one. A link message made before the return can open the flit after next, so those link messages are
taken off as well. The cutoff is the later of two cycles:

* the first word of the previous new payload flit less 16 cycles. A header return is formed only after the
  previous one was taken, so this flit's return was formed after the previous flit took its header, and the
  16 cycles cover the steps from that take to the first word, as in the Timing rule.
* the first word of the flit less four flit times and 16 cycles, the make-time allowance of the Timing rule.
  A waiting header return makes a payload flit ready at the next choice, and Returns gives no closer bound.

The second cutoff holds only while the sender may choose a new payload flit at every choice. A flit is
therefore judged only when a new payload flit of the same flit-mode session went before it with no resent
flit in between, and the check is switched on only on clean lanes with a wire short enough that the replay
window never fills. Like ``owed_check`` it is switched on per test after the cold link-up, because across a
cold link-up, and for the responses and W beats the bridge makes itself, the messages delivered no longer
match the credits owed.

.. list-table::
   :header-rows: 1
   :widths: 16 8 54 22

   * - Test
     - Seed
     - Stimulus and checks
     - Figures
   * - ``marker_retrain``
     - 711
     - ``AM_INTERVAL`` 128, a CRC and marker window of 65,535 cycles and ``MARKER_THRESH`` at its reset
       value of 4. Markers A>B corrupted three times on each of three active lanes must leave the link up with
       no retrain. One more on one of the lanes must retrain die B. Afterwards die B's ``CNT_MARKERp`` equals
       the markers corrupted on the receive lane each arrives on (4, 3 and 3), every other marker counter of
       both dies reads zero, ``CNT_CRC`` and ``CNT_REPLAY_RETRAIN`` are zero, and the retrain checks above
     - lanes, cycles from the last corrupted marker to the link down, relink cycles
   * - ``replay_limit``
     - 712
     - CRC triggers off, ``REPLAY_TIMEOUT`` at its reset value (limit 8). Every payload flit A>B corrupted
       until die A leaves up. ``CNT_REPLAY_RETRAIN`` 1 on die A and 0 on die B, die A's ``CNT_REPLAY`` 10 or
       11, die B's ``CNT_CRC`` equal to the corrupted flits sent whole towards it, die A's zero, nak words on
       the wire equal to ``CNT_NAK``, the first payload flit after the link-up is the first one lost, and the
       retrain checks above
     - corrupted flits, cycles from the first error to the link down, replay counters
   * - ``wrr_share``
     - 713
     - class weights 7, 3 and 0 (request, snoop, response), then 1, 15 and 4, written to ``WEIGHT0`` and
       ``WEIGHT1`` of die A and read back. Per set, a window of 8,000 cycles after 1,000 to settle: at least
       0.95 messages per cycle in all (the rate table), each class's share within the bound above and its
       longest wait within ``2 (S - w) + 6`` messages of the others, then every message delivered
     - messages, share and weight share, longest wait and bound per class
   * - ``wrr_mixed``
     - 721
     - x16, 4-cycle wire, reset credits, every far port ready. Die A writes 256-beat bursts of 16 bytes,
       die B reads 64-beat bursts from die A's memory at 2 cycles of latency, die A's stream and coherence
       (without data) at full rate. Weights 3, 6, 0, 12, 0, 11, 4, 13, 0 (classes 0 to 8), then 1, 9, 0,
       2, 0, 5, 3, 0, 7, written to die A and read back. Per set, a window of 8,000 cycles after 2,000 to
       settle: each waiting class's picks within the bound above, then every transfer delivered
     - picks and expected picks per class, cycles each source was held at its port, AW picks
   * - ``link_credit_x16``, ``link_credit_x4``
     - 722, 723
     - 4-cycle wire, deterministic mode on both dies at the lowest allowed ``DET_N``, flagged streams both
       ways, coherence at half rate with data half of the time, AXI at 3% both ways, shared caps zero but
       for the stream, 20,000 cycles. Every link message passes both rules above, at least 100 link messages
       and 100 pair checks each way, at least one urgent link message each way, no late flagged beat, clean
       lanes
     - link messages, pair checks and urgent link messages per direction, largest count per code
   * - ``link_credit_x4_reset``
     - 724
     - as ``link_credit_x4`` with the reset credits, 40,000 cycles and no urgency required
     - as above
   * - ``hdr_credit_x16``
     - 725
     - x16, 4-cycle wire, reset registers. Stream, the three coherence classes (data half of the time) and AXI
       both ways at 60% valid, far sinks, AXI ready and memory handshakes at 60%, 20,000 cycles. Every header
       return and every link message passes the checks above, at least 4,000 headers judged each way of which
       1,000 against a bound above zero, at least 20 flits with link messages each way, then every transfer
       delivered on clean lanes
     - headers judged, judged against a bound above zero and at the bound, largest bound, flits with link
       messages per direction

Deterministic latency
~~~~~~~~~~~~~~~~~~~~~

Each direction has a latency checker (``dv/tb/ag_tb_det_check.sv``, instances ``u_det_ab`` and ``u_det_ba``)
that belongs to the reference model. It watches the sending die's APB pins and keeps ``CTRL.det_mode``,
``DET_N`` and ``STREAM_SHARE`` as the specification says they must be, so tests set them with ordinary register
writes. A ``DET_N`` write is taken when it lies in 24 to 64 and is not below the ``TRAINED_MIN`` last read from
that die, so a test reads ``TRAINED_MIN`` after each link-up before it writes ``DET_N``. A read of ``DET_N`` or
``STREAM_SHARE`` that differs from the kept value is an error.

For every beat accepted on the sending die's ``s_axis`` the checker stores its fields, the acceptance cycle, the
mode and the ``DET_N`` in force, and the due time. A write whose access cycle is A applies to beats accepted
from A + 2, so the checker holds it back for one edge. On the far ``m_axis`` the first cycle in which a beat
shows ``TVALID`` must carry the next outstanding beat, flagged or not, with TDATA on kept bytes, TKEEP, TLAST,
TID and TDEST intact. Abort beats are skipped. A flagged beat must first show exactly ``DET_N`` cycles after its acceptance. The checker also
fails:

* a flagged beat that shows early, in every case;
* a late one, unless the test allowed late beats when it was accepted (``time_lost_beat`` allows the beats of
  a replay and of a retrain on errors);
* a flagged beat accepted in the ``old - new`` cycles from A + 2 after a write lowered ``DET_N``;
* more flagged beats in any window of one flit time (4, 8 or 16 cycles) than the share in force.

After a reset of either die, beats still outstanding may be lost, and a flagged one among them is judged by
the receiving die's own counter rather than by cycles, because the slave may step its counter. At the end of
every test ``CNT_LATE`` of each die must equal the late flagged beats seen on its ``m_axis``.

Die A is time master in these tests. The PHY draw of skews, wire, reversal and dead lanes changes only while
both dies send nothing, between leaving up for a register retrain and the pattern step, which waits for the
sideband.

.. list-table::
   :header-rows: 1
   :widths: 18 8 50 24

   * - Test
     - Seeds
     - Checks
     - Figures
   * - ``det_x16``, ``det_x8``, ``det_x4``
     - 401 to 403
     - use case one: 500 register retrains from die A under traffic, each with a new draw of per-lane skew (0
       to 96 UI), wire delay (2 to 40 cycles), reversal and dead lanes that keep the width (x8 and x4 through
       ``CTRL.max_width``). After each link-up and sync, ``TRAINED_MIN`` is read on both dies,
       ``ERR_STATUS.det_min`` must match ``TRAINED_MIN > DET_N``, and writes of 23, 65 and, where it lies in 24
       to 64, ``TRAINED_MIN - 1`` must be refused with ``det_refused`` and the old value kept. N is then drawn from ``max(24,
       TRAINED_MIN)`` to 64, or with a minimum above 64 every value from 24 to 64 must be refused. Die A
       streams at full rate, die B streams at 15% in deterministic mode and issues AXI reads and writes. Every
       flagged beat of both dies must be exact, and while its acceptance was open die A must stay in flit mode
       for ``DET_N`` cycles after its retrain request (two cycles of slack for the monitor). Each retrain carries 400 cycles of traffic
       after the sync (``+det_window=N``), and ``+verbose`` prints one line per retrain
     - trained minimum range and histogram, retrains that allowed deterministic mode and those above 64, wire
       range, retrains with an odd lane round trip, refusals, least retrain delay over ``DET_N``, latency
       histogram, AXI results, wall time
   * - ``det_min_x16``, ``det_min_x8``, ``det_min_x4``
     - 411 to 413
     - review findings R3 and R4: the shortest wire, ``TRAINED_MIN`` of both dies equal to the formula of
       the specification, ``DET_N`` at ``max(24, TRAINED_MIN)``, die A's stream at
       full rate beside its coherence responses and the R and B responses to die B's AXI reads and writes,
       for six marker intervals of 4,096 cycles. In every window of 2,000 cycles at least one AXI R beat, one
       B response and one coherence response must reach die B, at least four flit-mode markers must pass, and
       every flagged beat must be exact within the share per flit time
     - least R, B and coherence responses per window, markers, latency histogram, share peak
   * - ``det_min_low_x16``
     - 414
     - as ``det_min_x16`` on a one-cycle wire with lane skews drawn up to 64 UI. ``TRAINED_MIN`` must be 24 or
       less, so that ``DET_N`` of 24 is taken and every flagged beat is exact at it
     - as ``det_min_x16``
   * - ``det_change``
     - 421
     - review finding R7 at x16: ``DET_N`` from 64 to the least allowed value and back, then 40 random steps
       with the mode toggled every fourth step, all under traffic. ``STREAM_SHARE`` writes of 0 and 3 are
       refused, 1 and 2 taken, and share 1 is held to one beat per flit time. Then retrains onto longer wires
       (40, 30, 20, 12 cycles, first that fits) must raise ``TRAINED_MIN`` above ``DET_N``, set ``det_min``,
       and keep ``STATUS.det_open`` low and nothing accepted for 2,000 cycles, until ``DET_N`` is written
       with the new minimum and traffic is exact again
     - least N, steps, toggles, lifting wire, trained minimum before and after, latency histogram
   * - ``det_nak_x16``, ``det_nak_x8``, ``det_nak_x4``
     - 531 to 533
     - review finding D3: the shortest wire, both dies in deterministic mode at ``DET_N`` equal to their own
       ``TRAINED_MIN``, saturating flagged streams both ways beside coherence responses and die B's AXI
       traffic, the CRC retrain trigger off. In two phases the PHY model corrupts 120 single payload flits of
       one direction, 120 to 280 cycles apart, so the die receiving them sends nak words among its own flagged
       launches. A nak word counts as in a window when it lies on the wire after the acceptance of a flagged
       beat and before the first word of the new flit that carries it (beats matched by due time). At least
       25 nak words per phase must fall in a window, and at least 10 of them at most 4 cycles before that
       first word, which puts them after the flit's choice. Every flagged beat of the sending die must be exact,
       with ``CNT_LATE`` of its peer zero. The resent beats of the other direction may be late and must equal
       that receiver's ``CNT_LATE``
     - nak words, those in a window, beats with one or two nak words in their window, longest acceptance to
       launch, beats checked, late resent beats per direction
   * - ``det_retrain_x16``, ``det_retrain_x4``
     - 431, 432
     - review finding D1: one wire of 2 to 24 cycles, both dies in deterministic mode, die A at full rate and
       die B at 60%, 24 register retrains of die A with a new N drawn on both dies after each link-up. Every
       flagged beat of both dies must be exact and ``CNT_LATE`` zero on both dies. At least 40 beats per
       retrain from die A and 20 from die B must be checked. A last retrain has its leave flit corrupted by
       the PHY model. It must leave flit mode 1,024 to 1,088 cycles after the request, die B's beats may
       then come late, and ``CNT_LATE`` of die A must equal them
     - rounds that found die B open, least retrain delay over ``DET_N``, wait and late beats after the lost
       leave flit, latency figures
   * - ``det_widen_x8``, ``det_widen_x4``
     - 441, 442
     - review finding D2: one wire of 8 to 20 cycles, both dies in deterministic mode, die B at full rate with
       one-slot coherence messages at full rate on all three classes, so its flits at the narrow width carry
       more than four messages. 16 register retrains of die A to x16 and back. Every flagged beat exact,
       ``CNT_LATE`` zero on both dies, and the run must count at least one cycle in which die B's acceptance
       is open and its stream window would be open but for the pacing
     - paced window cycles, rounds with one, largest message count, latency figures

Acceptance under register writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests make the register writes that the specification allows under a deterministic stream and read
back after each one whether acceptance closed. The APB driver leaves an idle cycle between transfers, so the
test drives die A's APB pins itself: the write is followed at once by back-to-back reads of ``STATUS``. A read
returns the value of its setup cycle, so one write shows every second cycle after it. Half of the writes of a
kind start the reads one cycle later, and together they show every cycle from the first after the write's
access cycle on. Each cycle's ``s_axis_tready_o`` and ``TVALID`` are recorded beside it.

We check, for every write:

* ``STATUS.det_open`` is set in the first cycle after a write that lowers ``DET_N``, clear in the
  ``old - new`` cycles that follow and set in every read cycle after them, and ``s_axis_tready_o`` stays low
  in the closed cycles;
* ``STATUS.det_open`` is set in every read cycle after any other write except ``CTRL.sync``, because no
  closure of the specification applies to it;
* after ``CTRL.sync`` on the time master, ``STATUS.synced`` must clear and be set again within 4,000 cycles.
  Acceptance must be closed while synced is clear and open in every read after it is set again;
* in every read cycle that shows acceptance closed, ``s_axis_tready_o`` is low.

The latency checker holds every flagged beat to the ``DET_N`` in force at its acceptance, the order and the
share per flit time, as for the other deterministic tests.

.. list-table::
   :header-rows: 1
   :widths: 18 8 50 24

   * - Test
     - Seeds
     - Stimulus and checks
     - Figures
   * - ``det_writes_x16``, ``det_writes_x4``
     - 521, 522
     - the shortest wire, die A at full rate in deterministic mode from ``DET_N`` 64, die B at 15% in
       reliable mode with AXI reads and writes. Four writes of each kind in a shuffled order, 300 to 600
       cycles apart: ``CTRL`` with its own value, ``CTRL.sync``, ``CTRL.coh_en`` cleared and set again,
       ``DET_N`` raised (once to 64), lowered (once to the least allowed value), lowered by one and written
       with its own value, and ``STREAM_SHARE`` written with its own value and changed between 1 and 2.
       Every flagged beat exact, ``CNT_LATE`` zero and acceptance open after the last write
     - per kind: writes, latest cycle after a write read closed, beats accepted in the watched cycles,
       failed writes. Longest time to synced again

Time sync tests
~~~~~~~~~~~~~~~

The time checker (``dv/tb/ag_tb_time.sv``, instance ``u_time``) samples ``time_o`` of both dies at the same
falling clock edge, so both values belong to one cycle. It checks in every cycle:

* Counting. A die reads zero in reset and counts by one per cycle from the fourth cycle after ``rst_ni``
  rises. Any other change is a step. A step is allowed only on the die that receives syncs, and each step
  must be matched by its own sync flit that the other die launched at most 400 cycles before it, as decoded
  by the wire monitor. A step on the master, or one without a sync, is an error.
* Agreement. Once a test has seen ``STATUS.synced`` on both dies it arms the checker, and from then on the
  slave's counter minus the master's must equal the value the test predicts, in every cycle, through
  retrains, until a die is reset.
* Launch stamps. In the time tests, the stamp of every ping, echo, sync and acknowledge flit must equal the
  sending die's counter in the cycle in which the flit's first word is on ``lane_tx_o``. The checker also
  records where the last flit-mode marker fell (right before the first word, or one flit time earlier), per
  die and per width, and the spacing of flit-mode markers within a flit-mode session.
* Acceptance. On a die in deterministic mode, ``s_axis_tready_o`` must stay low from the time the die's own
  lanes stop carrying flits until the slave's acknowledge has launched, and on the master from the launch of
  a sync until that acknowledge. A die whose peer has already left may still accept while it is up.
  A ready seen high is judged once the acknowledge is decoded, and two cycles of slack are allowed.

The specification promises equal counters when the delays of both directions are equal, so the time tests
build a symmetric PHY: one wire delay, one skew per sending lane and one set of dead lanes for both
directions. The tests predict zero there, which is stricter than the requirement of one cycle. With unequal
wire delays ``d_ms`` (master to slave) and ``d_sm``, the receive stage adds the same amount ``c`` to both
one-way delays, and ``RTT.one_way`` is half the lane round trip rounded down, so the slave lands at
``floor((d_ms + d_sm) / 2) - d_ms`` from the master whatever ``c`` is. Each test resets the two dies 100 to
2,100 cycles apart, so the counters differ until the first sync. The latency of flagged stream beats is
checked by the deterministic latency checker (``ag_tb_det_check``), and the tests compare its late count
with ``CNT_LATE`` of the receiving die. The PHY can corrupt the next control flit of one link operation, or
the next payload flit whose slot 0 holds a given class. It reads both from logical lane 2 of the flit's
first word.

.. list-table::
   :header-rows: 1
   :widths: 16 6 56 22

   * - Test
     - Seed
     - Stimulus and checks
     - Figures
   * - ``time_sync``
     - 401
     - the dies leave reset about 200 to 3,200 cycles apart and die A is master: counters within one cycle
       after the first sync, ``CTRL.sync`` on the master clears and sets ``STATUS.synced`` again while the slave stays
       synced, refused and accepted writes of ``DET_N`` and ``STREAM_SHARE`` as in the deterministic tests,
       ``STATUS.det_open`` with the mode set and cleared and closed by ``CTRL.sync`` on the master,
       ``CTRL.sync`` on the slave without effect, and after a reset of the master the slave steps back and
       the counters agree again
     - link-up cycles, counter gap before the first sync, ``TRAINED_MIN`` of both dies
   * - ``lane_delay_x16``, ``_x8``, ``_x4``
     - 601 to 606
     - three link-ups per test at the named width, with reversal, dead lanes and a new wire and skew draw each,
       the skews differing by direction but holding back the latest active lane by the same whole cycles, on a
       word boundary or inside the last word: ``RTT.one_way`` equal on both dies, the lane round trip
       (``RTT.rtt`` less 2 x (W + 2)) even, its half the same offset above the PHY delay in every round, and the
       two counters equal in the same cycle after each sync
     - offset, per round wire, PHY delay, reversal, dead lanes and lane round trip
   * - ``time_retrain``
     - 411
     - use case two: 100 register retrains, each with a new wire delay of 8 to 40 cycles, new skews and 0
       to 14 dead lanes, and the widest width drawn, so that lanes are repaired and the width falls to x8
       and x4. Counters equal in every cycle from the first sync on, width as expected after each training
     - worst difference, trainings per width, counter difference before the first sync, longest wait for
       synced
   * - ``time_asym``
     - 412
     - seven trainings with the two wire delays 0 to 3 cycles apart, the offset after each sync as
       predicted above
     - delays and offsets per training
   * - ``time_sync_crc``
     - 413
     - the first sync flit of the master corrupted: the slave must not step until the retry, launched 1,024
       to 1,088 cycles after the first with the next tag, ``CNT_CRC`` of the slave is 1 and ``CNT_NAK`` 0.
       Then, with
       both streams in deterministic mode, ``CTRL.sync`` with the acknowledge corrupted: the master stays
       unsynced until the retry completes, the slave does not step again, ``CNT_CRC`` of the master is 1,
       every flagged beat on time
     - retry distance, unsynced cycles, beats on time
   * - ``time_marker``
     - 414
     - R5 at x16 and then x8 with both streams in deterministic mode, in four trainings (the first from
       reset, the others register retrains of the master with ``AM_INTERVAL`` changed while the lanes are
       off). At each width first ``AM_INTERVAL`` 1 on both dies, so every flit, and with it every ping, echo,
       sync and acknowledge, has a marker right before it. Then k flit times on each die (k = 2 on the
       master and 3 on the slave at x16, the other way round at x8) and a sync sweep on a quiet link
       (below). Six ``CTRL.sync`` under traffic per training. At each width at least one ping, echo, sync
       and acknowledge with a marker right before it and one sync and acknowledge with a marker one flit
       before, every stamp exact, counters equal, every flagged beat of the master on time and none of the
       slave's early (its beats in flight at the master's retrain may come late)
     - requests of each sweep, flits per marker position and width, intervals used
   * - ``time_die_reset``
     - 415
     - R6: the slave and then the master reset with both streams in deterministic mode. Acceptance closed
       until the acknowledge after each cold link-up, no beat early or late, at least 200 beats on time
       after each link-up, ``CNT_LATE`` zero
     - the slave's steps, cycles with acceptance closed
   * - ``time_lost_beat``
     - 416
     - R6: at the lowest ``DET_N`` of die A, one payload flit with stream beats lost and resent by replay,
       then one lost with a CRC threshold of one on die B, so that die B retrains. Every beat once and in
       order, none early, at least one late, ``CNT_LATE`` equal to the late beats
     - late beats per event, replays, retrains
   * - ``time_ctrl_sync``
     - 417
     - ten ``CTRL.sync`` writes on the master with both streams in deterministic mode: synced falls and
       rises again, one sync flit each, the slave never steps, every flagged beat on time. The same write on
       the slave sends nothing and leaves it synced
     - longest time from the write to synced again

The R5 placements are made by construction. An ``AM_INTERVAL`` of k flit times W gives exactly one marker
every k flits (a period of kW + 1 cycles), whether the cycles since a marker are counted with the marker word
or without it, and the checker measures every spacing on the wire during the sweep. The sweep writes
``CTRL.sync`` on the master at a fixed spacing that is one more than a multiple of both periods (469 cycles at
x16 with periods 9 and 13, 426 at x8 with 25 and 17). On a quiet link the time from the write to the sync,
and from the sync to the acknowledge, is taken to be fixed, so each request falls one cycle later in the
marker cycle of either die than the one before. The two periods are coprime, so every pairing of the two
phases, and with it every flit slot of the sync and of the acknowledge, comes within their product of
requests (117 at x16, 425 at x8). The sweep stops once all four placements are seen and fails at the bound.
Pings and echoes go out at times set by the training handshake over the sideband, which the test cannot
place to a cycle, so they are claimed only with a marker right before them.

A marker inside a control flit cannot be placed. The specification (Lanes) sends flit-mode markers only
immediately before the first word of a flit, and the wire monitor fails any marker that falls after a word
of a flit. The test therefore places the marker right before the flit and one flit before it, both between
the stamping of the flit and its launch.

Limits
~~~~~~

* The time tests make the two directions differ only in wire delay. Unequal skews change the one-way delays
  by an amount that the testbench cannot predict to the cycle, so they are not tested.
* The monitor decodes the sending side only, so it sees no skew. Receive-side effects are seen through the
  model and the status registers.
* At a warm retrain the model cannot tell queued transfers, which must not be lost, from those in flight, so
  it lets any transfer outstanding at the retrain be lost.
* A transfer accepted between a die's cold link-up and the next status poll that sees it not up is treated
  as droppable, so the model is lenient by at most one poll period (about ten cycles) after a reset.
* ``CNT_DROPPED`` and ``CNT_COH_LOST`` are checked exactly only in ``reset_a``, ``reset_b`` and the
  ``reset_overtake`` tests, which work out the last ack the reset die sent on its lanes. Elsewhere they are
  printed, because flits lost on the wire at a reset are not counted by either die and the model cannot
  separate them. ``CNT_AXI_RESP_DROP`` is checked exactly only in ``axi_resp_drop``, where no response is on
  the wire at the reset, for the same reason.
* The 32-bit counters cannot reach all ones in simulation time, so only a 16-bit marker counter is driven to
  saturation. The APB driver always writes all four byte strobes, so byte-strobe writes are not tested.
* The AXI first-cycle access comes one cycle after the release of ``rst_ni``, the earliest cycle in which AXI
  lets a manager drive a valid. The stream and coherence sources may already show a transfer in reset.
* ``wrr_share`` and ``wrr_mixed`` weigh the classes at x16 only, and no test weighs AR and B or classes
  short of credits. The narrower widths are not tested at the top level.
* The timing rule for link messages rests on a bound of four flit times and 16 cycles from the pick to the
  launch, which the specification does not give. The pair rule covers only the coherence codes.
* No test shows that an echo of an older tag is ignored. Within the supported wire delay an echo comes back
  before its ping is replaced after 256 cycles: we work out at most 223 cycles from the ping's hand-over to
  its echo at x4 with a 40-cycle wire and 96 UI of skew, with one control message queued ahead on each die.
  The wait printed by a scratch copy of the RTL was at most 201 cycles over 4,978 echoes (x4, 40-cycle wire,
  pings and echoes dropped by CRC errors, retrains, ``AM_INTERVAL`` of 1, 16 and 4096). The monitor checks
  the tags on the lanes instead.
* ``cold_after`` fails at most four trainings in a row and changes ``COLD_AFTER`` only between rows. A row
  broken by a restart without a failure (``CTRL.retrain``, a new train request or ``CTRL.link_en``), the
  saturation of the count and ``STATUS.cold`` outside back-off are not tested.
* ``replay_limit`` runs at the reset limit of 8 with the replay timeout never reached, so the restarts come from
  naks alone. A limit of 0 (trigger off) and restarts by timeout are not tested against the limit.


Unit testbenches
----------------

Six units have a self-checking testbench of their own: ``ag_rxbuf``, ``ag_lane``, ``ag_replay``, the stream
release (``ag_time_release`` behind a real ``ag_rxbuf``), the trained minimum (``ag_det_bound``) and the
receive path (``ag_flit_recv`` with ``ag_flit_extract``). Each is one
SystemVerilog module with its stimulus, a reference model written from the unit contract and its checks, and
observes the design at its ports, except where a test below says otherwise. The benches run under Verilator
5.052 with assertions on and a random initial state, and every test prints one ``PASS`` or ``FAIL`` line with
its figures.

Receive buffer bench
~~~~~~~~~~~~~~~~~~~~

``dv/unit/rxbuf/ag_rxbuf_tb.sv`` drives one ``ag_rxbuf`` as the message extractor and the protocol layer would.
Messages follow the class table of the specification: classes 1, 3 and 5 always carry data, the coherence
classes carry data at a rate set per phase, and the others never do. Every message has a random body and a
serial number, placed both in the head and at the start of the data, so a data entry that comes back with the
wrong head names the message it belongs to.

The reference model is written from the unit contract and is exact to the cycle. It keeps a queue per class,
makes the read pick of each cycle from the counts at its start (``rd_first_i`` first, then round robin from
the class above the last pick), and checks in every cycle:

* ``class_heads_o``, ``class_data_o``, ``head_used_o`` and ``data_used_o`` against the model counts;
* ``freed_head_o`` and ``freed_data_o`` one cycle after each pick, for the picked class only;
* ``rd_valid_o`` two cycles after each pick and never otherwise, with the oldest message of the picked class,
  its data for a data message and zero in bits 639:128 otherwise;
* ``overflow_o`` one cycle after each write that found a store full, such a write being lost.

The writer sees the model after each cycle's pick, so it writes into an entry in the cycle after the read
that freed it, the earliest the contract allows. It never writes into a full store except in the overflow
test. Flushes and resets are placed at random, and the write of a flush cycle carries a message that must be
ignored. In reset every output must be idle and every count zero, and the first cycle after release carries a
write in the reset test.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Stimulus
     - Figures printed
   * - ``rxbuf_random``
     - 1, 7
     - ten phases of random write rate, class mix, data rate, readiness, ``rd_first_i`` and a stalled class,
       then a drain
     - writes, data writes, reads, peak use of each store, picks decided by ``rd_first_i``
   * - ``rxbuf_lists``
     - 10
     - six rounds: 200 to 256 messages of all classes interleaved, then each class read alone in a random
       class order while the others are written
     - writes, reads, peak use
   * - ``rxbuf_fill``
     - 2
     - random traffic, then fills of the head store with data messages, one-slot messages and a mix, each
       followed by a drain with every class ready (at most 260 cycles)
     - cycles to fill and to drain
   * - ``rxbuf_overflow``
     - 9
     - four fills, then writes into the full stores, first with no read and then with reads in the same cycles
     - writes dropped
   * - ``rxbuf_stall``
     - 3
     - class 8 stalled with 200 entries while the other classes run 20,000 cycles
     - entries held by the stalled class, reads of the others (at least 5,000)
   * - ``rxbuf_same_cycle``
     - 4
     - near-full traffic with every freed entry written again in the next cycle, then one coherence class
       holding zero to two entries
     - same-cycle read and write of a class, on its last entry (at least 100), writes in the cycle after a
       read freed a full store (at least 100)
   * - ``rxbuf_flush``
     - 5
     - 60 flushes under random traffic, some right after a pick and some back to back, then a fill
     - flushes, flushes above 200 entries, flushes in the cycle after a pick (at least 20)
   * - ``rxbuf_free_list``
     - 6
     - three rounds of 20 random phases, each followed by a fill with data messages and one with one-slot
       messages, which need every entry of each free map back
     - fill cycles per round
   * - ``rxbuf_reset``
     - 8
     - 30 resets of 4 cycles under random traffic, each with a write in the first cycle after release, then a
       fill
     - resets, writes in a first cycle (at least 30)

Lane bench
~~~~~~~~~~

``dv/unit/lane/ag_lane_tb.sv`` connects two instances. The transmit side of instance A feeds the receive side
of instance B through a bit-level link model, and B's transmit side feeds A's receiver directly so that both
instances see a normal link (that direction is not checked). A framer stand-in presents a random beat in every
cycle of flit mode, with the start-of-flit flag on every fourth accepted beat. A nak requester pulses
``tx_nak_req_i`` for one cycle with a random sequence and waits for ``tx_nak_sent_o`` before the next. Hold
windows of 1 to 12 cycles are raised at random on ``tx_nak_hold_i``.

The link model delays each physical lane by its own skew of 0 to 96 UI, or 224 UI in ``lane_skew_wide`` (bit 0
of a word goes first), maps lane ``p`` to ``17 - p`` when reversed, and puts random words on dead lanes. It can
flip bits in pattern words, markers and nak words as the test asks. A corrupted nak word always carries another
sequence with a right check byte on logical lane 0, and a minority, exactly half or a majority of the active
lanes is hit, each with a wrong sequence and, at random, a check byte that matches it. The flit-mode bit of a
marker is flipped on logical lane 0 and other lanes while more than half still carry it as sent.

The wire decoder reads A's ``lane_tx_o`` with its own model of striping, the per-lane scrambler and the control
words from the contract, so the transmit side is checked without the receiver's help. It checks:

* zero on every lane in reset and in off mode, and on unused lanes in align and flit mode, with every valid,
  ready and pulse output of the pair low in reset;
* pattern mode: on each of the 18 lanes, blocks of the pattern word and 31 scrambler words from the lane seed;
* align mode: a marker every 16 cycles with the flit-mode bit clear and scrambled zeros between;
* markers: logical lane number on each lane, equal check bytes, a count that goes up by one per marker;
* flit mode: after the first flit-mode marker every cycle is a marker, a nak word or a data word, the word after
  a marker starts a flit, and descrambled and destriped data equal the accepted beats in order;
* a start-of-flit beat leaves its first word exactly ``LaneTxLat`` cycles after acceptance, with
  ``tx_flit_launch_o`` in that cycle and in no other;
* ``tx_beat_ready_o`` comes no faster than once per beat time and only with a beat presented;
* markers are at least ``am_interval_i`` cycles apart, and no flit starts without a marker more than
  ``am_interval_i`` cycles after the last one;
* ``tx_marker_notice_o`` is high for at least one flit time (``width_cycles``) before each flit-mode marker,
  and whenever it is high a marker is on the wire or goes before the next flit start accepted;
* a nak word is equal on all active lanes with the inverted check byte and the requested sequence, never follows
  a flit marker directly, never goes out after ``tx_nak_hold_i`` was high for ``LaneTxLat + 2`` cycles, comes
  with ``tx_nak_sent_o``, and leaves within ``LaneTxLat + 2`` cycles of an unobstructed request.

The receive check compares every beat of B with the accepted beats, in order and with the right start flag. It
checks that ``rx_flit_arrive_o`` follows ``tx_flit_launch_o`` by a constant delay and that the first beat of
each flit follows its arrival by a constant offset, that ``rx_nak_valid_o`` reports at a constant delay each
nak word whose sequence more than half of the active lanes carry with a right check byte, once and with that
sequence, and no other nak word, that ``rx_marker_err_o`` pulses once for each corrupted marker on exactly that
physical lane, that ``rx_flit_mode_o`` stays low while A sends align markers, and that ``rx_locked_o`` and
``rx_flit_mode_o`` stay high once set.

Each link test trains the pair as ``ag_train`` would: off, align until ``rx_locked_o`` (at most 3,000 cycles),
100 more cycles, then flit mode with B one cycle ahead of A. The maps are the first K good lanes in order.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Set-up
   * - ``lane_pattern``
     - 11
     - all 18 lanes reversed, random skew, one dead lane, one lane with 4 wrong words and one with 3 (limit 3),
       then a second clear
   * - ``lane_x16``
     - 12
     - two dead lanes repaired, random skew, marker interval 100 to 299, 2 % naks, 16,000 cycles
   * - ``lane_x8``
     - 13
     - reversed, three dead lanes, random skew, 16,000 cycles
   * - ``lane_x4``
     - 14
     - reversed, six dead lanes, random skew, 16,000 cycles
   * - ``lane_skew``
     - 15
     - three trainings: skews alternating 0 and 96 UI, one lane at 96 UI, all lanes near 96 UI (x16, x16
       reversed, x8)
   * - ``lane_skew_wide``
     - 26
     - two trainings with 224 UI of lane-to-lane skew, the most the deskew buffers take: one lane at 224 UI
       and the rest at none (x16), then alternating 224 UI and none (x8 reversed)
   * - ``lane_marker_err``
     - 16
     - x16 reversed, 40 % of markers corrupted on one lane, 10 % of control words with a code bit flipped on a
       minority lane, marker interval 64
   * - ``lane_nak``
     - 17
     - x8 reversed, 25 % naks, 15 % hold windows, 40 % of nak words corrupted, 20 % of control words with a
       code bit flipped on a minority lane. Some corrupted nak words must be ignored and some taken
   * - ``lane_vote``
     - 27, 28
     - x16 with two dead lanes, then x4 reversed with six, marker interval 64, 25 % naks, half of the nak words
       corrupted and the flit-mode bit flipped in half of the markers, align markers included
   * - ``lane_drain_interval``
     - 29
     - x16, marker interval 4096. B leaves flit mode, its own interval is lowered to 128 ten cycles later and
       at least 300 cycles after A's last marker, and A stops 30 cycles after that. No marker error
   * - ``lane_relock``
     - 18
     - three trainings without reset: x16, x8 reversed with five dead lanes, x4 with twelve dead lanes
   * - ``lane_reset``
     - 19
     - x16 reversed, then a reset of both instances under flit traffic, align mode from the first cycle after
       release and a second x16 training
   * - ``lane_marker_loss``
     - 20
     - x16 reversed, the sender's marker interval raised from 64 to 1000 for 3,000 cycles while the receiver
       keeps 64. Every active lane must report marker errors, unused lanes none, and none once markers return
   * - ``lane_lock_restart``
     - 21
     - three trainings (x16 reversed, x16, x8 reversed) with 8 to 12 wrong align markers from the third marker
       on and at most two right markers between them, first in the count on one lane, then in the count, the
       lane field or the whole word on one or both of two lanes. ``rx_locked_o`` must stay low until three
       right markers have passed the wire and rise within 112 cycles of the last wrong one
   * - ``lane_peer_stop``
     - 24, 25
     - three trainings, marker interval 64, each ending differently: A stops while B stays in flit mode for 400
       cycles (x16), B starts its 64-cycle drain 8 to 37 cycles before A stops (x8), and B's drain ends 136
       cycles before A stops (x4). The receive check stays on through the drain. Every beat must be one that A
       sent, apart from beats already in A's transmit pipeline when it stopped, which may arrive until the
       first of A's zero words would. No marker error, the drain must take beats in the second case, and B's
       flit mode and lock must fall in the first
   * - ``lane_delay``
     - 22, 23
     - twelve trainings at x16, x8 and x4 in turn, random reversal and dead lanes, the latest active lane's skew
       set to 0, 1, 31, 32, 33, 63, 64, 65, 95, 96, 96 and 32 UI and the other lanes below it: the delay from
       ``tx_flit_launch_o`` to ``rx_flit_arrive_o`` must be one fixed base plus ceil(s / 32) cycles for the
       latest skew s in every training

Link tests print the lock time, beats and flits received, markers, naks (requested, sent, received), nak
latency, launch-to-arrival delay, beat latency, the shortest notice lead and the marker gaps.

Replay bench
~~~~~~~~~~~~

``dv/unit/replay/ag_replay_tb.sv`` drives one ``ag_replay`` through a stand-in of the send path, which
chooses a flit every 4, 8 or 16 cycles, a staged resent flit first, takes payload only while the link is up
and ``tx_up_o`` is set, and stores each new flit beat by beat in the four cycles after its take. In every cycle the stand-in checks that a resent flit was stored, equals its
stored copy and is unacked, that ``tx_next_seq_o`` follows the new flits taken, that no new flit is allowed
with 32 unacked, and that the idle sequence lies between O and N. ``replay_timeout_header`` also reads two
K-stage registers of the design (``ev_hdr_q``, ``expire_q``), only to show that the header met the expiry.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and check
   * - ``replay_nak``
     - 201
     - ten flits, then a nak word: the resent flit staged within the bound and flits O to N - 1 resent in order
       with one replay pulse. The same nak within two round trips only acknowledges, and after two round trips
       restarts. A header nak restarts, and a nak naming N acknowledges everything and resends nothing
   * - ``replay_stale``
     - 202
     - naks and acks 1 to 32 behind O, as nak words and in headers, start no replay and leave O and the idle
       sequence, and a later nak from O resends from there
   * - ``replay_timeout``
     - 203
     - a replay timeout of 100 and a limit of 2: the first timeout after 100 cycles with the link up resends from
       flit 0, the third timeout without progress gives one retrain pulse, and no timeout follows once every
       flit is acked
   * - ``replay_window``
     - 204
     - 32 new flits without an ack, then none while ``tx_new_ok_o`` is low and idle flits carry N, and exactly
       five more after an ack of five
   * - ``replay_wrap``
     - 205
     - 24 rounds of 20 new flits and a nak word for one of the ten oldest unacked flits, each resending in
       order, with at least one replay across sequence 255 to 0
   * - ``replay_receive``
     - 206
     - 300 received flits: the expected flit advances E, a duplicate 1 to 32 behind leaves it, a payload or idle
       flit 1 to 32 ahead starts naking with E in the ack fields, and the ack sequence is always E. Ack kind 0
       while the up flag is clear
   * - ``replay_outside``
     - 212
     - received flits 33 or more ahead or behind E, and acks and naks beyond N, change nothing: no naking, no
       replay, E unchanged
   * - ``replay_nak_timer``
     - 207
     - a gap requests one nak word within two cycles with E as its sequence, a second gap while naking requests
       none, the nak timer of 50 requests the next 50 to 52 cycles later, the expected flit ends naking, a
       request still waiting is withdrawn when the expected flit comes first, and a link-up ends naking
   * - ``replay_cold``
     - 208
     - twelve flits, five acked, then a cold start: the drop counts of the seven unacked flits come out one flit
       per cycle and add up to their stream and coherence messages, N, the idle sequence and E read zero, and
       new flits after it are never resent
   * - ``replay_warm``
     - 209
     - a warm link-up naming a sequence inside the window acknowledges up to it and resends from it once, in
       order, and a link-up naming N resends nothing
   * - ``replay_random``
     - 210, 211
     - 3,000 random steps of header acks and naks, nak words, stale naks and waits, with the flit time switched
       between 4 and 16 cycles and a replay timeout of 300, under the stand-in's checks
   * - ``replay_timeout_header``
     - 213
     - eight flits unacked with a replay timeout of 100. A first run finds the cycle of the timeout, and
       three more runs put a header acking three flits in the IN stage together with the expiry: an ack, an
       ack with a nak word for the oldest flit, and a nak. The resend must start at the acked flit, and a cold
       start must then count exactly the messages of the five flits left
   * - ``replay_back_to_back``
     - 214
     - 24 flits resent after a nak word with a flit chosen every 4, 8 and 16 cycles. Every resent flit must
       be taken at the next choice after the one before
   * - ``replay_nak_after_down``
     - 215
     - 14 flits sent and three acked, then the up flag drops and a nak word for sequence 9 arrives, followed
       by a stale one for 5. No replay may start, and a cold start must count exactly the messages of flits 9
       to 13. A second run takes a warm link-up naming sequence 9 and repeats the nak word within two round
       trips. Flits 9 to 13 must be resent once, in order, with one replay pulse
   * - ``replay_cold_ack``
     - 216
     - 14 flits sent and three acked, the up flag dropped, then the last acks reach the unit in the cycle before
       the cold start (in the IN stage when it comes) and in the cycle of the cold start itself: a header for
       9, a header for 11 with a nak word for 6, a nak word for 8 with a header for 5 in the cold start cycle,
       and a header for 12 in that cycle. Each cold start must count exactly the messages from the furthest of
       those acks to flit 13. Without the walk's start at those acks every case counted from flit 3
   * - ``replay_linkup_restart``
     - 217
     - link-ups with the peer already up, so the link is up one cycle after the up flag: four warm ones with
       the link dropped during a replay from flit 4 while flit 7 is staged and the link-up naming 4, four warm
       ones without a replay and the link-up naming 7, one naming N and a cold one. The up flag rises 0 to 3
       cycles before a stand-in choice in the first eight. ``tx_up_o`` must rise exactly two cycles after
       ``up_flag_i`` and stay up, every cycle with it set and no flit taken yet must show the named sequence as
       idle sequence and as any staged flit, and the first flit taken must be that one

Stream release bench
~~~~~~~~~~~~~~~~~~~~

``dv/unit/release/ag_release_tb.sv`` connects ``ag_time_release`` to a real ``ag_rxbuf``. A one-slot and a
five-slot class fill the buffer beside the stream and are read in 90% of cycles, and the time counter starts
near the 32-bit wrap, so due times wrap in every run. A stream beat written in cycle w gets the due time w +
``DetReleaseLat`` plus a random slack, and never less than one more than the due time before it, as the
sender's acceptance of one beat per cycle gives. Every test writes 4,000 stream beats and checks:

* beats leave in write order with TDATA, TID, TDEST and TLAST intact, and all are delivered;
* a flagged beat is never shown before its due cycle, and shown exactly in it where the test asks for exact
  release;
* ``late_o`` pulses once for every beat first shown after its due cycle, and never otherwise;
* no abort beat, no receive buffer overflow, and no stream read ahead of the round robin without a flagged
  beat.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Test
     - Seed
     - Traffic
   * - ``release_tight``
     - 401, 402
     - every beat flagged, slack 0, stream writes in 40% of cycles in bursts of up to 4, every beat exact
   * - ``release_wait``
     - 403
     - slack 0 to 60, so that beats wait in the FIFO and in the buffer, every beat exact
   * - ``release_burst``
     - 404
     - bursts of up to 24 back-to-back beats, slack 0 to 2, every beat exact
   * - ``release_mix``
     - 405
     - 70% of beats flagged, slack 0 to 20, every flagged beat exact
   * - ``release_late``
     - 406
     - 10% of flagged beats given a due time that has passed or is too near to meet
   * - ``release_stall``
     - 407
     - sink ready in 70% of cycles, so beats behind a held beat come late
   * - ``release_reliable``
     - 408
     - no flagged beat, sink ready in 80% and the other classes in 60% of cycles

Trained minimum bench
~~~~~~~~~~~~~~~~~~~~~

``dv/unit/detbound`` drives ``ag_det_bound`` alone through link-ups at every width, with both values of the
round trip's low bit. On ``RTT.one_way`` of 255, 300, 4095 and 65535 the bound must read 255, because every
other term of the formula only adds to D. On 1, 40 and 120 it must lie between D + r and 254. After each
link-up the link drops and the delay input changes, and the bound must keep its value until the next link-up.
The top-level testbench cannot reach the saturation, since its wire delay stops at 63 cycles and the
interface supports 40.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Seed
     - What it checks
   * - ``detbound_saturate``
     - 451
     - 42 link-ups, bound zero before the first one

Receive path bench
~~~~~~~~~~~~~~~~~~

``dv/unit/flitrecv`` feeds ``ag_flit_recv`` and ``ag_flit_extract`` with whole flits at x16, one beat per
cycle and twelve idle cycles after each flit, with the die's up flag set and the peer's up flag in every
flit. Every flit carries CRCs from zlib, so every flit it calls bad fails only the format rules of the
specification's error table. A payload flit holds one to four messages of random classes, lengths the class
uses and random bytes, with an empty slot between messages at random. A bad payload flit has one message with
a length its class never uses, or a link message of more than one slot or with an operation other than
credit. A bad control flit has a slot 0 of another class, of another length than one, or with an operation
other than ping, echo, sync and sync acknowledge. The bench keeps the expected sequence as the replay receiver
would, so a payload flit after a bad one carries the same sequence.

Every message of a good payload flit must come out once and in order on the message or link output, equal
to what was sent, and every good control flit must give its slot 0 on the control output. A bad flit must
give no message, control message or credit return, must leave the sequence where it was, and must be counted
once as a CRC error. Run against the receive path from before the length and control checks, the bad-length,
bad-control and mixed tests fail.

The cold-start test drives the cold start of both units into every cycle from the one before a flit's first
beat to its verdict, for one flit with the beat spacing of x16, x8 and x4 and for two flits back to back at
x16. The flit is good, bad in format or has one flipped bit, payload or control, between a normal flit before
and after it. A flit the cold start catches must be counted once as a CRC error when it is bad and must give
nothing else: no message, control message, credit return, up flag or taken header, and no buffer write or
claim in the cold-start cycle or for its later beats. The flits after it come out as usual. Every test also
counts the up flags and taken headers. Run against the receive path that dropped a caught flit uncounted, the
cold-start test fails for every bad flit whose last beat or verdict falls in the cold-start cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Test
     - Seed
     - What it checks
   * - ``flitrecv_good``
     - 501
     - 400 flits, a quarter of them control flits, none bad
   * - ``flitrecv_bad_length``
     - 502
     - 400 payload flits, half of them bad
   * - ``flitrecv_bad_control``
     - 503
     - 400 control flits, half of them bad
   * - ``flitrecv_mixed``
     - 504, 505
     - 1,000 flits, 30 % control and 30 % bad
   * - ``flitrecv_cold_start``
     - 506
     - every cold-start position at three beat spacings and for two flits back to back, each kind of flit, three
       rounds

Running
~~~~~~~

``make test-unit`` (from the top Makefile, which includes ``dv/unit/unit.mk``) builds the six benches under
``build/unit`` and runs every test with its fixed seed. ``test-unit-rxbuf``, ``test-unit-lane``,
``test-unit-replay``, ``test-unit-release``, ``test-unit-detbound`` and ``test-unit-flitrecv`` run one bench
each. A run that ends without its own ``PASS`` line, for example because a design assertion stopped it,
counts as failed. The target prints ``N passed, N failed`` last and fails if any test failed. Logs are kept as
``build/unit/<bench>/<test>-<seed>.log``. A test also takes ``+test=``, ``+seed=`` and, in the receive buffer
bench, ``+trace=N`` for a port trace of the first N cycles.

Mutant scripts
~~~~~~~~~~~~~~

``dv/mutants/draw.sh SEED UNIT[:TARGET]...`` draws 30 faults (``-n`` for another count) from
``rtl/UNIT.sv`` and ``rtl/UNIT_*.sv``. Comments, declarations, reset branches and assertion macros are left
out. Each candidate line must admit one operator from a fixed list: ``==`` and ``!=`` swapped, ``&&`` and
``||`` swapped, ``<`` to ``<=``, ``>=`` to ``>``, ``+ 1`` to ``+ 2``, ``- 1`` to ``- 2``, ``~`` or ``!``
removed, ``1'b1`` and ``1'b0`` swapped, ``&`` and ``|`` swapped. Lines holding ``if``, ``case``, a state, a
valid, ready or enable name, or a conditional operator count as control logic, and half the rows are drawn
from them. The order comes from ``shuf --random-source`` over a byte stream derived from the seed with
``openssl enc``, so a draw repeats exactly, and lines already in the table are never drawn again. Rows are
appended to ``dv/mutants/table.tsv`` (id, unit, file, line, old text, new text, test target).

``make mutants`` (every row, or the rows of ``MUTANT_SELECT``, units or ids) and ``make mutants-ci`` make each
row a target of its own. A row runs only after the tests it names have passed on the unchanged tree, because a
failing test kills nothing, and such a row is reported as ``base-failed``. Each row is then applied to its own
copy of the repository (without ``build`` and ``.git``), all copies taken from one snapshot, and its target
runs under a wall-clock limit (``MUTANT_TIMEOUT``, 900 s, and 300 s per simulation). The result is ``killed``
when the target fails with a ``FAIL`` line (the testbench watchdog included), ``survived`` when it passes,
``build-error`` when it fails without one, ``timeout``, ``line-gone`` or ``ambiguous``. A row whose test column
is ``prove`` runs ``dv/mutants/prove.sh`` instead and gives ``proved`` or ``not-proved``. The last line counts
each result, and the target fails on anything but a kill, a proof or a waiver. ``dv/mutants/run.sh UNIT...``
is a short form of ``make mutants``.

Readings of the contracts
~~~~~~~~~~~~~~~~~~~~~~~~~

Where the contracts leave a cycle open, the benches take the reading below.

* A write that finds a store full is dropped even when a read frees an entry in the same cycle, because a
  freed entry can be written only from the next cycle.
* Every count output reads zero while ``rst_ni`` is low, since the stores are empty after reset and the
  reset is asynchronous.
* ``tx_nak_req_i`` is a one-cycle request that the lane keeps while hold or a marker is in the way.
* The marker notice lead is counted in ``lane_tx_o`` cycles, so ``width_cycles`` is needed. The design gives
  one more. If the marker cycle is meant as the accepting cycle whose ready is withheld, the lead would have to
  be ``width_cycles + 2``.
* Nak words do not count towards the marker interval: a flit-mode marker comes at the first flit start at
  which at least ``am_interval_i`` cycles, counting the previous marker's own cycle and not counting nak
  words, have passed, and no flit starts later than that without one.
* The first beat of a flit follows ``rx_flit_arrive_o`` by a fixed number of cycles plus one for each nak word
  inside that beat.
* A flipped flit-mode bit is not a wrong marker (the contract lists code, lane and count), so the link model
  does not flip it.

Not covered
~~~~~~~~~~~

* The number of marker errors that a long marker gap gives (the contract does not fix it, so the bench only
  asks for at least one per active lane).
* Mode changes other than through off, and a reset of one instance alone.
* The return direction (B to A) is used but not checked.
* ``slang -Weverything`` reports sign-compare warnings on loop indices in the receive buffer and lane benches. Verilator ``-Wall``
  and slang's default warnings are clean, apart from warnings that belong to the design and package.


Planted faults
--------------

``dv/mutants/table.tsv`` holds one-line faults planted on purpose to test the testbenches. They are deliberate
test bugs and never part of the design. ``dv/mutants/draw.sh`` drew the lines with ``shuf`` from a fixed seed
across the built units, half of them in control logic, and picked each fault from a fixed operator list. The
table was committed before any run. A row leaves it only if it does not build or its line is gone, and later
draws only add rows. M36 and M37 were not drawn. They are one-line faults that passed every test in CI, and
each was added together with the check that kills it. ``dv/mutants/run.sh`` applies each row to a copy of the
tree and runs the make target named in its row. A fault is killed when the test prints a ``FAIL`` line, which
includes the testbench's cycle watchdog and a design assertion that stops the run. A build error or a
wall-clock time-out is no kill.

A fault that survives gets a sharper test or a proof that it changes no output. ``dv/mutants/prove.sh ID``
applies the fault to its own copy of the RTL and compares the module with and without it. By default eqy
matches every net by name and proves each module as one partition. A net that the fault changes on purpose
while the outputs stay the same is left unmatched in ``dv/mutants/proofs/ID.eqy``. A changed reset value fails
any proof that starts from matched states, so such a row has a miter in ``dv/mutants/proofs/ID.sv`` instead.
The miter holds both copies (the faulty one renamed from ``ag_`` to ``gt_``), starts them in reset, drives them
alike and compares their outputs, and SymbiYosys proves it by k-induction with the lemmas written in the miter.
The RAM macros are cut in both kinds of proof, so the two copies must make the same RAM requests and then read
the same free data. A proved row names ``prove`` as its test and counts as caught. It is not one of the two
waivers.

The survivors of the first runs were handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Row
     - Fault
     - Outcome
   * - M09
     - pattern test window one cycle longer
     - ``pattern_window`` flips every scrambled word of one lane during the pattern test and checks that a
       window of 64 cycles tolerates exactly 62 wrong words. It found that the lane checkers covered two
       words less than specified, which ``ag_train`` now corrects, and it kills the fault.
   * - M11
     - locked message in ping sent only after a flit-mode marker
     - ``locked_ping`` loses every locked message of die A until A sends flits, so the peer learns of A's lock
       only from A's ping burst, and A must send one before its lanes carry flits. The link must come up
       without a failed training. The earlier kill by ``link_x8`` depended on training timing and was lost
       when the pattern test became two cycles longer.
   * - M19
     - lane count loop runs one lane past the end
     - The extra iteration adds the bit just past each mask to the die's transmit and receive lane counts.
       Verilator gives such an out-of-range read a random value fixed per run and per instance, so each of the
       four counts (two per die) grows by 0 or 1. A bit of 0 changes nothing, and the fault then behaves as the
       design. ``lanes_edge`` has the same bad lanes both ways, so the width changes only where both bits of
       one die are 1, which they are not on seed 135. ``lanes_oneway`` narrows one direction at a time, so one
       bit of 1 in that direction's count, on either die, gives that die alone the next wider link and the
       dies disagree. On seed 138 the bit of die A's transmit count is 1, and in the first training die A
       takes x16 on the 15 good lanes A to B, which stops the run at the lane count assertion of
       ``ag_train_map``. With assertions off, the wire monitor fails the test at the same training. The kill
       depends on these bits: on a seed where all four are 0 no test can see the fault, which is why the seed is
       fixed.
   * - M23
     - replay read stage valid out of reset
     - proved from reset. Beat 0 of the stage takes unknown data in reset and is rewritten by the fetch before
       any flit is offered, and the stage is read only while a flit is offered.
   * - M25
     - restart request set by default
     - proved with eqy. The default stands only when no event is valid, where no restart is taken.
   * - M28
     - R class ready flag high out of reset
     - proved from reset. The miter drives both copies of ``ag_axi_sub`` with the same free inputs and checks
       every output in every cycle, the flag apart. The flag differs only in reset and the first cycle after,
       when ``ag_rxbuf`` holds no R message and so does not read it. Lemmas that every other register holds
       the same value in both copies make an induction of depth 1 enough.
   * - M36
     - count of failed trainings never advances
     - It shows only in ``STATUS.cold`` and ``STATUS.axi_down`` after ``COLD_AFTER`` failures in a row and in
       the kind of the link-up that follows, which no test checked. ``cold_after`` reads both dies' flags in
       every back-off and kills it at the third failure of die A.
   * - M37
     - every ping carries the same tag
     - The echo takes both halves of the round trip from its own stamps, and within the supported wire delay
       an echo always comes back before its ping is replaced (see Limits), so the measurement is unchanged.
       The tags are seen only on the lanes. The wire monitor's ping tag rule kills it in ``link_x16`` and
       every other test that trains.

Coverage
--------

``make coverage`` measures the line, branch and cover-point coverage of every module of ``rtl/ag_top.f``
from the runs of ``make test-unit`` and ``make test-top`` on their fixed seeds, with the assertions on. The
unit benches and the top-level testbench are always built with Verilator's counters (``--coverage-line
--coverage-user``), which ``dv/coverage/coverage.vlt`` keeps off the testbench code, so the tests and the
coverage share one build and one set of runs. A run that ends normally writes its counts beside its result
(``build/tb/NAME.SEED.dat``, ``build/unit/BENCH/TEST-SEED.dat``), and a run that stops on an error writes
none. ``dv/coverage/report.py`` merges the counts with ``verilator_coverage`` into
``build/coverage/merged.dat``, takes out the exclusions and prints the figures below. Annotated sources are
written to ``build/coverage/annotated``. The target fails when

* the counts of a run are missing,
* a module or the whole design is under 90% of its lines or of its branches,
* a cover point listed below has a count of zero, or the design holds a cover point that is not listed,
* an exclusion matches no point, or a point excluded as unreachable has been hit.

A miss of the design as it stands is listed in ``COV_KNOWN_MISS`` in ``dv/coverage/coverage.mk`` and in the
README's known issues, like a known test failure. It prints ``KNOWN-MISS`` and does not fail the target, and a
listed miss that is met again fails it, so that the list only shrinks.

Figures
~~~~~~~

These are the figures of ``make coverage`` on the 143 top-level and 61 unit runs of ``bash .ci/run`` at
commit 82f0a1e. Every module reaches 90% of its lines and of its branches. ``ag_proto``, ``ag_ram_1p`` and ``ag_pkg`` have no counters,
because they hold only instances, plain assignments and functions of constants, and the only counters of the
two CRC modules are in the excluded functions.

.. list-table::
   :header-rows: 1
   :widths: 28 26 26 20

   * - Module
     - Lines
     - Branches
     - Excluded points
   * - ``ag_arb``
     - 100.0% (30 of 30)
     - 100.0% (34 of 34)
     - 0
   * - ``ag_axi_mgr``
     - 100.0% (32 of 32)
     - 100.0% (31 of 31)
     - 0
   * - ``ag_axi_sub``
     - 100.0% (28 of 28)
     - 100.0% (32 of 32)
     - 0
   * - ``ag_axi_track``
     - 100.0% (24 of 24)
     - 100.0% (24 of 24)
     - 10
   * - ``ag_coh_class``
     - 100.0% (9 of 9)
     - 100.0% (12 of 12)
     - 0
   * - ``ag_crc32_part``
     - none
     - none
     - 0
   * - ``ag_crc32_shift``
     - none
     - none
     - 0
   * - ``ag_credit_rx``
     - 100.0% (28 of 28)
     - 97.3% (36 of 37)
     - 4
   * - ``ag_credit_tx``
     - 100.0% (21 of 21)
     - 100.0% (30 of 30)
     - 2
   * - ``ag_det_bound``
     - 100.0% (8 of 8)
     - 100.0% (9 of 9)
     - 30
   * - ``ag_flit``
     - 100.0% (7 of 7)
     - 100.0% (9 of 9)
     - 0
   * - ``ag_flit_extract``
     - 100.0% (19 of 19)
     - 100.0% (25 of 25)
     - 0
   * - ``ag_flit_pack``
     - 100.0% (35 of 35)
     - 100.0% (49 of 49)
     - 0
   * - ``ag_flit_recv``
     - 100.0% (82 of 82)
     - 100.0% (97 of 97)
     - 0
   * - ``ag_flit_send``
     - 96.5% (83 of 86)
     - 96.8% (92 of 95)
     - 15
   * - ``ag_lane``
     - 100.0% (22 of 22)
     - 100.0% (26 of 26)
     - 0
   * - ``ag_lane_deskew``
     - 100.0% (39 of 39)
     - 100.0% (35 of 35)
     - 0
   * - ``ag_lane_destripe``
     - 100.0% (58 of 58)
     - 97.8% (45 of 46)
     - 0
   * - ``ag_lane_rx``
     - 100.0% (34 of 34)
     - 100.0% (47 of 47)
     - 0
   * - ``ag_lane_tx``
     - 100.0% (44 of 44)
     - 98.5% (64 of 65)
     - 10
   * - ``ag_msg_fifo``
     - 100.0% (13 of 13)
     - 100.0% (18 of 18)
     - 0
   * - ``ag_pkg``
     - none
     - none
     - 0
   * - ``ag_proto``
     - none
     - none
     - 0
   * - ``ag_ram_1p``
     - none
     - none
     - 0
   * - ``ag_ram_1r1w``
     - 100.0% (3 of 3)
     - 100.0% (6 of 6)
     - 0
   * - ``ag_regs``
     - 97.0% (130 of 134)
     - 95.9% (140 of 146)
     - 0
   * - ``ag_replay``
     - 100.0% (50 of 50)
     - 100.0% (60 of 60)
     - 0
   * - ``ag_replay_rx``
     - 100.0% (11 of 11)
     - 100.0% (17 of 17)
     - 0
   * - ``ag_rst_sync``
     - 100.0% (3 of 3)
     - 100.0% (2 of 2)
     - 0
   * - ``ag_rxbuf``
     - 100.0% (38 of 38)
     - 100.0% (36 of 36)
     - 21
   * - ``ag_scrambler``
     - 100.0% (7 of 7)
     - 100.0% (5 of 5)
     - 0
   * - ``ag_sideband``
     - 100.0% (18 of 18)
     - 94.4% (17 of 18)
     - 0
   * - ``ag_stream``
     - 100.0% (10 of 10)
     - 100.0% (12 of 12)
     - 0
   * - ``ag_time``
     - 100.0% (33 of 33)
     - 97.9% (47 of 48)
     - 0
   * - ``ag_time_count``
     - 100.0% (8 of 8)
     - 100.0% (7 of 7)
     - 0
   * - ``ag_time_release``
     - 100.0% (16 of 16)
     - 100.0% (27 of 27)
     - 0
   * - ``ag_time_sync``
     - 100.0% (39 of 39)
     - 98.1% (52 of 53)
     - 0
   * - ``ag_top``
     - 100.0% (1 of 1)
     - 100.0% (2 of 2)
     - 0
   * - ``ag_train``
     - 97.0% (97 of 100)
     - 95.9% (139 of 145)
     - 0
   * - ``ag_train_err``
     - 100.0% (17 of 17)
     - 100.0% (9 of 9)
     - 0
   * - ``ag_train_map``
     - 100.0% (30 of 30)
     - 100.0% (32 of 32)
     - 0
   * - ``ag_train_rtt``
     - 100.0% (22 of 22)
     - 96.9% (31 of 32)
     - 0
   * - ``ag_train_sb``
     - 93.8% (15 of 16)
     - 93.3% (14 of 15)
     - 0
   * - ``ag_wrr``
     - 100.0% (14 of 14)
     - 100.0% (13 of 13)
     - 7
   * - whole design
     - 99.1% (1178 of 1189)
     - 98.4% (1383 of 1406)
     - 115


Counting lines and branches
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator 5.052 places one counter on each block of statements and one on each arm of a decision. We count a
source location once, whatever the instance, die, parameter set or test that reached it, and it is covered
when its merged count is not zero.

* A line point is a block: the body of a process, continuous assignment or function, a loop body, a case item,
  or an if, else-if or else arm that holds statements.
* A branch point is an arm: every arm of an if and else-if chain (an if without an else has an empty else arm,
  which must be taken as well), every case item including the default, and both arms of every ``?:``.

Verilator counts the arms of a ``?:`` only where the ``?:`` is the whole value assigned (nested ``?:``
included). A ``?:`` that is an operand of a larger expression, a function argument, a member of an assignment
pattern or a port connection gets no counter. We count the arms of each such ``?:`` that carries logic with a
pair of cover points, one on its condition and one on the negation, in a small module per unit under
``dv/coverage/arms`` that is bound into the unit (``bind``) in the top-level testbench. Where the ``?:`` sits in
a loop that ORs the selected elements together, the then arm counts when any element is selected and the else
arm when none is. Where it sits inside an if arm, the cover point includes the condition of that arm. A
``?:`` whose condition is a parameter, or that is evaluated only for a constant (in ``ag_pkg::slot_byte``, the
CRC matrix functions and every ``localparam``), carries no logic and is not counted. Verilator counts an ``if``
or ``?:`` inside a loop once for all iterations, and so do the bound cover points. A point in a generate loop
is one point for every copy.

The report checks every source line of the design that holds a ``?`` against the counters in the data. A
``?:`` that Verilator left without a counter must have a ``cond`` line in the exclusions file, which says
whether its arms are counted by a bound cover point or why it carries no logic, and the target fails on one
that has neither. The bound cover points themselves are written by hand, so a new ``?:`` of that kind needs a
new pair in ``dv/coverage/arms``.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.tsv`` with the file, the text of the source line, the
points it takes, a claim and the reason. A line is found by its text with blanks squeezed, so exclusions
survive moved lines, and an exclusion that matches no point fails the target. A point excluded with the claim
``unreachable`` must keep a count of zero. No module was brought over 90% by an exclusion.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Exclusion
     - Points
     - Reason
   * - every ```ifndef SYNTHESIS`` region (``ag_arb``, ``ag_credit_rx``, ``ag_credit_tx``, ``ag_det_bound``,
       ``ag_lane``, ``ag_lane_deskew``, ``ag_lane_rx``, ``ag_lane_tx``, ``ag_rxbuf``, ``ag_wrr``)
     - 30
     - assertion and cover code and the logic that feeds it, left out of synthesis. The cover points in these
       regions are counted as cover points.
   * - ``column_masks`` in ``ag_crc32_part``, ``advance``, ``rewind`` and ``row_masks`` in ``ag_crc32_shift``
     - 16
     - evaluated only for a ``localparam``, so their counters never run
   * - 20 ``?:`` lines in ``ag_arb``, ``ag_rxbuf``, ``ag_regs``, ``ag_lane_rx``, ``ag_train_map``,
       ``ag_flit_send``, ``ag_credit_tx``, ``ag_credit_rx`` and ``ag_top``
     - none
     - arms counted by the bound cover points instead
   * - the ``?:`` of ``slot_byte`` in ``ag_pkg``, two ``localparam`` widths and a class parameter in
       ``ag_credit_tx``
     - none
     - constant, no logic

Build and run cost
~~~~~~~~~~~~~~~~~~

The counters slow the top-level testbench down. We ran three tests with the build without counters and the
build with them side by side on the same machine, and the tests took 1.65 to 1.76 times the processor time
(replay_goodput 23.1 s against 38.0 s, time_retrain 26.0 s against 44.5 s, coh_data_mix 9.7 s against 17.1 s).
The build took 8.9 minutes of processor time without counters and 16.6 minutes with them, both at ``JOBS=2``
without the compiler cache on a loaded machine, so this ratio is rough. A second build without counters for
``make test-top`` would cost one more build and a second run of every test, which is more than the counters
cost, so one build serves both. The planted-fault copies build with the same flags and take the unchanged
objects from the compiler cache as before. The copy of row M08 took 259 of its 295 compiles (88 percent) from
the cache and was killed by ``link_x16`` as before.

Cover points
~~~~~~~~~~~~

These are the ``AG_COVER`` properties of the design, the test plan's cover points. There are no
covergroups. A point inside a generate loop is one point for all its copies. Every point must be hit in
``make coverage``, and the design may hold no point that is not listed here. The points that no test hits
yet are given in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Cover point
   * - ``ag_axi_track``
     - ``Full``
   * - ``ag_axi_track``
     - ``FreeInMiddle``
   * - ``ag_axi_track``
     - ``AllocAndFreeTail``
   * - ``ag_axi_sub``
     - ``ColdWithReads``
   * - ``ag_axi_sub``
     - ``ColdWithWrites``
   * - ``ag_axi_sub``
     - ``ReadsFull``
   * - ``ag_axi_sub``
     - ``SlvErrRead``
   * - ``ag_axi_sub``
     - ``DroppedOwedW``
   * - ``ag_axi_mgr``
     - ``ColdWithAwHeld``
   * - ``ag_axi_mgr``
     - ``ZeroStrobeBeat``
   * - ``ag_axi_mgr``
     - ``DrainDrop``
   * - ``ag_time_release``
     - ``FlaggedWaits``
   * - ``ag_time_release``
     - ``FlaggedLate``
   * - ``ag_time_release``
     - ``FifoFullOfFlagged``
   * - ``ag_time_release``
     - ``AbortBeat``
   * - ``ag_time_release``
     - ``FlaggedPassedAtOnce``
   * - ``ag_stream``
     - ``ColdWithOpenInput``
   * - ``ag_coh_class``
     - ``LostAtCold``
   * - ``ag_sideband``
     - ``MailboxWaits``
   * - ``ag_regs``
     - ``CreditPending``
   * - ``ag_time_count``
     - ``StepBackwards``
   * - ``ag_time_count``
     - ``StepForwards``
   * - ``ag_time_count``
     - ``StepLowCarry``
   * - ``ag_time_sync``
     - ``MasterRetry``
   * - ``ag_time_sync``
     - ``SyncOnRequest``
   * - ``ag_time``
     - ``ControlWaitsForDrain``
   * - ``ag_time``
     - ``RetrainDelayed``
   * - ``ag_time``
     - ``LowerCloses``
   * - ``ag_time``
     - ``OpenAcrossWrite``
   * - ``ag_time``
     - ``RetrainAnswered``
   * - ``ag_time``
     - ``RetrainNoAnswer``
   * - ``ag_time``
     - ``PeerRetrainHeld``
   * - ``ag_flit``
     - ``WindowPaced``
   * - ``ag_lane_tx``
     - ``TxNakWaitsForMarker``
   * - ``ag_lane_deskew``
     - ``DeskewLateLane``
   * - ``ag_lane_deskew``
     - ``DeskewRestart``
   * - ``ag_lane_deskew``
     - ``DeskewPassThrough``
   * - ``ag_lane_destripe``
     - ``DestripeNakMidBeat``
   * - ``ag_lane_destripe``
     - ``DestripeMarkerError``
   * - ``ag_lane_destripe``
     - ``DestripeNakIgnored``
   * - ``ag_lane_destripe``
     - ``DestripeFlitOutvoted``
   * - ``ag_train_rtt``
     - ``PingRetried``
   * - ``ag_train``
     - ``ColdLinkUp``
   * - ``ag_train``
     - ``WarmLinkUp``
   * - ``ag_train``
     - ``TrainFail``
   * - ``ag_train``
     - ``ColdAfterFails``
   * - ``ag_train``
     - ``PeerRestart``
   * - ``ag_train``
     - ``LinkupResent``
   * - ``ag_flit_pack``
     - ``PickWhileClosedWaits``
   * - ``ag_flit_pack``
     - ``LinkHeldAtTake``
   * - ``ag_flit_pack``
     - ``LinkHeldWithoutTake``
   * - ``ag_flit_pack``
     - ``SpareRefused``
   * - ``ag_flit_pack``
     - ``FullBehindClosed``
   * - ``ag_flit_pack``
     - ``TakeClosedAndClose``
   * - ``ag_flit_pack``
     - ``KeptIntoClosed``
   * - ``ag_flit_pack``
     - ``KeptFallback``
   * - ``ag_flit_send``
     - ``ControlWithMarker``
   * - ``ag_flit_send``
     - ``PacedPayload``
   * - ``ag_flit_send``
     - ``PacedReplay``
   * - ``ag_flit_send``
     - ``ReplayBeforeControl``
   * - ``ag_flit_send``
     - ``StoreCutByRefresh``
   * - ``ag_flit_recv``
     - ``TruncateSeen``
   * - ``ag_flit_recv``
     - ``BadCrc``
   * - ``ag_flit_recv``
     - ``BadForm``
   * - ``ag_flit_recv``
     - ``FlushedBadCrc``
   * - ``ag_flit_recv``
     - ``ColdStartVerdict``
   * - ``ag_flit_recv``
     - ``OutOfSequence``
   * - ``ag_flit_recv``
     - ``CutSeen``
   * - ``ag_flit_extract``
     - ``DirectFromVerdict``
   * - ``ag_replay_rx``
     - ``HeaderOutsideWindow``
   * - ``ag_replay_rx``
     - ``NakTimerResend``
   * - ``ag_replay_rx``
     - ``CancelSent``
   * - ``ag_replay``
     - ``ReplayAcrossWrap``
   * - ``ag_replay``
     - ``WindowFull``
   * - ``ag_replay``
     - ``RestartWhileStoring``
   * - ``ag_replay``
     - ``AckPassesSend``
   * - ``ag_replay``
     - ``GuardedNak``
   * - ``ag_replay``
     - ``StaleAck``
   * - ``ag_replay``
     - ``AckOutsideWindow``
   * - ``ag_replay``
     - ``NakWordAckWhileDown``
   * - ``ag_replay``
     - ``HeaderHeld``
   * - ``ag_replay``
     - ``HeaderHeldAtTimeout``
   * - ``ag_replay``
     - ``TakeWithNextBeats``
   * - ``ag_replay``
     - ``TimeoutRestart``
   * - ``ag_replay``
     - ``DropWalk``
   * - ``ag_rxbuf``
     - ``HeadStoreFull``
   * - ``ag_rxbuf``
     - ``DataStoreFull``
   * - ``ag_rxbuf``
     - ``LastEntryReadAndAppend``
   * - ``ag_rxbuf``
     - ``UrgentRead``
   * - ``ag_rxbuf``
     - ``FlushWithReadInFlight``
   * - ``ag_rxbuf``
     - ``WriteDropped``
   * - ``ag_rxbuf``
     - ``ReadFromLinkRam``
   * - ``ag_rxbuf``
     - ``AppendAsSecondWithRead``
   * - ``ag_credit_tx``
     - ``RequestStoppedByBubble``
   * - ``ag_credit_tx``
     - ``SharedTakeBackToBack``
   * - ``ag_credit_rx``
     - ``HdrAndLinkSameCycle``
   * - ``ag_credit_rx``
     - ``TakeWhileInvalid``
   * - ``ag_credit_rx``
     - ``HdrTakeWithFree``
   * - ``ag_credit_rx``
     - ``UrgentRaised``
   * - ``ag_credit_rx``
     - ``LinkWhileOffered``
   * - ``ag_credit_rx``
     - ``LinkBesideChosen``
   * - ``ag_credit_rx``
     - ``LinkBackWithTake``
   * - ``ag_credit_rx``
     - ``UrgentOverKept``
   * - ``ag_credit_rx``
     - ``OfferHeldPending``
   * - ``ag_credit_rx``
     - ``TakeWhilePending``
   * - ``ag_wrr``
     - ``RoundRestart``
   * - ``ag_wrr``
     - ``RoundHeldForRoom``
   * - ``ag_arb``
     - ``SharedHeadInUse``
   * - ``ag_arb``
     - ``SharedDataInUse``
   * - ``ag_arb``
     - ``LinkSpare``
   * - ``ag_arb``
     - ``LinkUrgent``
   * - ``ag_arb``
     - ``SpareLinkDropped``
   * - ``ag_arb``
     - ``PickForNextFlit``
   * - ``ag_arb``
     - ``BackToBackSameClass``
   * - ``ag_arb``
     - ``HeadCreditWithoutData``
   * - ``ag_arb``
     - ``DirectBesideStage``
   * - ``ag_arb``
     - ``LinkWaitsForChoice``
   * - ``ag_arb``
     - ``BankFlushed``
   * - ``ag_det_bound``
     - ``FlaggedLaunchForgiven``

Cover points replaced by assertions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five former cover points describe states that the specification's own rules keep the pair of dies out of,
whatever the peer's resets, retrains, lane faults and corrupted flits. We replaced each with an assertion of
its negation, so that a reach fails the test in which it happens rather than passing unseen.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Former cover point
     - Assertion
     - Why the state cannot be reached
   * - ``ag_flit_extract.FullQueue``
     - ``QueueNeverFull``
     - A payload flit of ``m`` messages is followed by the next payload flit no earlier than ``m`` cycles after
       its choice, and resent flits follow the same pacing. Nak words and markers only delay later words, so
       the verdicts of two payload flits are at least ``m`` cycles apart. Extraction starts in the verdict
       cycle and takes one message per cycle, so a flit is done before the next verdict and the queue holds
       at most one flit.
   * - ``ag_flit_recv.OverrunSeen``
     - ``PacingKeepsBuffers`` (now without the condition on the up flag and ``flit_en_i``)
     - At a start of flit the busy buffers are at most the flit being extracted (the queue holds one) and
       either the flit under verdict or the flit being truncated, never all three. Without the up flag no flit
       is drained, and every buffer is released at its verdict.
   * - ``ag_time_sync.SlaveBusyDrop``
     - ``SlaveFreeAtSync``
     - The master builds a sync only 64 cycles or more after its last launch, and its timer is cleared by
       nothing but a reset of its die, which takes the link down for a full training. Control flits arrive a
       fixed time after their launch, and a take keeps the slave busy for five cycles.
   * - ``ag_train_rtt.EchoReplaced``
     - ``EchoGoneBeforePing``
     - A die pings once on entering the ping state and again only when no echo came back within 256 cycles
       of handing the ping over, and it leaves the ping state only through link-up or a training with flits
       off, which clears the echo. While the peer pings, the own die is not up, so it sends no sync or
       acknowledge, and its deterministic acceptance closed with the last link, longer ago than any drain. An
       echo therefore waits at most behind the own ping, about two flit times, while two pings arrive at least
       200 cycles apart.
   * - ``ag_replay.HeldHeaderReplaced``
     - ``HeldHeaderTaken``
     - A beat and a nak word leave the lanes in the same stage, and a header reaches the replay unit two
       cycles after the last beat of its flit. A header held until the next one arrives must meet an event in
       every cycle that matches a data word of the next flit after its first word, at least three cycles, and
       no nak word falls in those. Only the link-up event and timeouts can fill them. The link-up event comes
       before the first timeout of its link-up, and it and every timeout restart the sender or retire flits,
       so the next timeout comes three cycles later at the earliest, even at ``REPLAY_TIMEOUT`` 1. The cycles
       between them would need two pairs of back-to-back nak words. The peer requests a nak word at most every
       second cycle (``NAK_TIMER`` 1), and a request left waiting, the only source of a pair, needs a marker
       or a control flit before it, whose own cycle would need an event as well.

A misbehaving peer that broke the message cap or the pacing could still reach the first two. The error table
of the specification keeps the flit without a buffer as a CRC error for that reason, and no test makes such a
peer.

Formal proofs
-------------

SymbiYosys proves, at small sizes, the properties that simulation reaches least often: order and loss in the
receive buffer, credit accounting across the link, the bounds of the two round robins, replay order and
progress over a lossy channel, the order of the AXI trackers and the release of flagged stream beats. ``make formal`` runs
every ``dv/formal/NAME.sby`` as a target of its own under the job server and passes only when every proof
returns ``PASS``. A failed, undecided or timed-out proof, an error and a missing status file all fail the
target, and so does a proof file without its own time limit.

Each proof file gives its sizes on the ``read_slang`` line (``-G``), its engine, its depth and its wall-clock
limit (``timeout``). The harness ``dv/formal/ag_fv_NAME.sv`` instantiates the module, drives it from free
inputs under the stated assumptions and keeps its own model of what the module should hold. The RTL is read
with ``-DSYNTHESIS``, because ``read_slang`` does not take the modules' concurrent SVA (``$onehot0``,
``|->``, ``disable iff``), so the harness restates every property as an immediate assertion. The invariants
that k-induction needs are written in the harness against the module's registers (hierarchical references)
and are proved along with the properties. Every property that one module can see also has a concurrent SVA
counterpart in that module, which runs in every unit and top-level test.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 10

   * - Proof
     - Sizes
     - Engine and bound
     - Product sizes
     - Run time
   * - ``rxbuf``
     - 8 entries per store, 3 classes
     - smtbmc with bitwuzla, k-induction of depth 1, unbounded
     - 256 entries, 9 classes
     - 1,300 s
   * - ``credit``
     - 3 classes, far store of 4 entries, 3-bit counts
     - smtbmc with bitwuzla, k-induction of depth 1, unbounded
     - 9 classes, 256 entries, 9-bit counts
     - 4 s
   * - ``wrr``
     - 3 requesters, 2-bit weights
     - ABC ``pdr``, unbounded
     - 9 requesters, 4-bit weights
     - 4 s
   * - ``replay``
     - 4-bit sequence, window of 4
     - smtbmc with yices, k-induction of depth 8, unbounded
     - 8-bit sequence, window of 32
     - 66 s
   * - ``replay_progress``
     - 3-bit sequence, window of 2, bound of 40 cycles
     - smtbmc with yices, k-induction of depth 42, unbounded
     - 8-bit sequence, window of 32
     - 352 s
   * - ``axi_track``
     - depth 4, 2-bit IDs, 1 to 4 beats
     - smtbmc with yices, k-induction of depth 3, unbounded
     - depth 32, 8-bit IDs, 1 to 256 beats
     - 36 s
   * - ``time_release``
     - FIFO depth 4
     - ABC ``pdr``, unbounded
     - the same
     - 263 s

The run times are wall-clock times on 8 cores shared with other jobs at a load average of about 30, from one
``make formal`` (``wrr``) and from a single run of ``make build/formal/rxbuf.result``. The times of
``replay``, ``replay_progress``, ``axi_track`` and ``time_release`` are from a ``make JOBS=4 formal`` at the
same load. Under a lighter load ``replay`` took 15 s, ``axi_track`` 12 s and ``time_release`` 79 to 106 s.
The time of ``credit`` is from a ``make JOBS=2 formal`` at a load average of 5 to 9.

Receive buffer
~~~~~~~~~~~~~~

``ag_rxbuf`` has the parameters ``Entries`` (per store) and ``Classes``, with the product's 256 and 9 as
defaults. The proof reads it at 8 entries and 3 classes, where both stores and the link RAM map to flops in
``ag_ram_1r1w``. The same harness at 4 entries passed in 73 s. Writes carry any class below ``Classes`` and
any length of 1 to 5 slots, with flushes, reads ahead of the round robin and class
ready flags all free. The harness counts the messages of each class written with room and not yet freed, and
it picks one write of the run as the tracked message, which alone carries a marker bit in its head slot and in
its data. The proof shows that:

* the class counts, the used counts of both stores and their sums equal the harness's counts,
* a write without room is dropped and ``overflow_o`` rises in the next cycle, and only then,
* every read returns the message of the class freed in the cycle before,
* the tracked message is read out once, in the pick of its class that follows every message written before it
  in that class, with its data, and no other read carries a marker (a pick in the cycle before a flush still
  reads out, a flushed message never does),
* neither free map hands out an entry that is in use, and every read returns an entry in use,
* a class that asks for a read and takes part in the pick (it reads ahead, or no class does) is granted
  within ``Classes`` cycles, so it waits at most 2 cycles at 3 classes.

For the induction the harness walks each class list from its first entry through the link RAM and checks the
links, the data pointers, the stored class and length, the free maps and the read pipeline against its model.
It also checks that the second entry of each list, from the flops or from the link RAM output, is the link of
the first, and that the link RAM never reads the word being written. The proof
leaves out the payload beyond the marker bits (every other bit is written as zero), the RAM macros of the
product's 256 entries and their simulation model, class numbers of ``Classes`` or more (the module asserts that
none arrives), and progress of a class whose ready flag stays low.
A planted change to the append rule (an append to a list whose last entry is read in the same cycle) makes the
proof fail, which was checked at 4 entries. So does leaving out the rule that makes an append the new second
entry when the first of two entries is read in the same cycle, and a bounded run at 4 entries finds a
counterexample to that change in 4 steps.

Credits
~~~~~~~

``ag_credit_tx`` and ``ag_credit_rx`` are proved together with one kind of credit (the head credits). Both
modules take their sizes as parameters, with the product's values as defaults:

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Parameter
     - Module
     - Product
     - Proof
   * - ``Classes``
     - both
     - 9
     - 3
   * - ``Responses``
     - ``ag_credit_tx``
     - classes 3, 4 and 8
     - class 1
   * - ``CountW`` (counts and owed counts)
     - both
     - 9
     - 3
   * - ``ReturnW``, ``MsgCountW`` (a return, a header or link count)
     - both
     - 9, 8
     - 3, 2
   * - ``Codes``, ``FirstDataCode``, ``FirstDataClass``
     - ``ag_credit_rx``
     - 12, 9, 6
     - 4, 3, 2
   * - ``Depth`` (far store)
     - ``ag_credit_rx``
     - 256
     - 4

The harness derives the widths from the far store's size (``Entries``) as the product does, so a header or
link count saturates one below a full store. Class 0 stands for a request class, class 1 for a response class
and class 2 for a coherence request class with a data code.

The harness adds the far store as a count per class, the header returns, a staged link credit message that is
either sent or, if it was taken for spare room, dropped and owed again, and returns in flight that reach the
sender at any later cycle in any split. A link message is taken only while a count is owed and no staged
message stays in that cycle. It is taken for spare room (``link_spare_i``) only while ``link_multi_o`` is
high, and any other take is urgent, whatever ``link_urgent_o`` shows. The staged spare-room flag drives
``link_pending_i``. A payload flit may be chosen in any cycle, and its header take follows in the next. A cold
start may come at any time. It loads any advertisement whose reservations and pool add up to at most
``Entries`` and clears the far side. The sender takes only eligible credits, one message per cycle, and a
message counts in the far store from the cycle it is taken. The proof shows that:

* per class, the credits in use at the sender (reserved credits taken plus shared entries held) equal the
  far store's messages plus the credits owed, staged, in flight and in the sender's return register, so
  credits never go negative,
* reserved and pool credits never exceed what was advertised, and the pool plus the shared entries held equals
  the advertised pool,
* the sender's free credits, the returns in flight and the far store's occupancy add up to the advertised
  total, so the far store never overflows,
* ``eligible_o`` equals the eligibility computed directly from the counts, and a request class takes a
  shared credit only while at least one further pool credit stays free (the bubble rule),
* owed counts stay within the far store and a header return never offers more than is owed,
* an amount left out of a link credit message, counted up to the count field's limit, stays on the code of
  the valid header offer, with an offered count at least as large, until a header take returns it or a later
  link message carries it,
* after a link take for spare room or beside a chosen payload flit, an offer that was valid and not taken in
  that cycle stays valid and unchanged until a header take, or until an urgent take without a chosen flit,
* an urgent take without a chosen flit leaves nothing out of its message, and no offer is valid in the next
  cycle,
* while a spare-room message is staged, the offer's code and count hold and no new offer is formed, and a
  valid offer lapses only on a header take or an urgent take without a chosen flit,
* ``link_multi_o`` is high only while an offer is valid and not taken in the same cycle.

Planted faults in scratch copies of ``ag_credit_rx`` fail bounded runs of 14 steps. Keeping the offer over
every link take fails the urgent take's check at step 5. Dropping the kept offer after one cycle fails the
match with ``kept_q`` at step 8, and without the two invariants named below, the left-out amount's check and
the held offer's code and count at step 9. Loading the header registers while a spare-room message is
staged fails the staged-message check at step 8.

The per-class equations carry the induction. Without the total across the link and the bound of the far store's
sum, the step still passes at 4 entries, so both follow from them. For the offer checks the harness also
asserts that its held offer matches ``kept_q`` of ``ag_credit_rx`` and that an amount is left out only while
an offer is held. The proof passes by k-induction of depth 1 in 4 s against a limit of 60 s. Outside the
target, the same harness passed at 8 entries (4-bit counts) in 25 s at depth 1 and at depth 2, and at 16
entries (5-bit counts) in 698 s at depth 1. Neither size is part of the target. An earlier harness
at the product's widths (9 classes with traffic in three, 256 entries) did not finish the step within
1,500 s.

The proof leaves out the data credits, the mapping of classes 1, 3 and 5 onto their head returns and of the
coherence classes onto codes 9 to 11, which is done in ``ag_arb``, and the stream credit bank. The data mirror
is the same module as the head mirror and is not proved separately. The link message's urgency flags are not
checked. A planted fault in a scratch copy of ``ag_credit_tx``, where a return to the reservation adds one
credit too many, makes the proof fail (the step is no longer inductive). Bounded model checking of the same
copy breaks the per-class equation and the total across the link in a trace of 9 cycles.

Weighted round robin
~~~~~~~~~~~~~~~~~~~~

``ag_wrr`` is proved with 3 requesters and 2-bit weights, weights, waiting classes and requests changing
freely, with every requester among the waiting classes. Once a requester asks, it is granted within
(``Num`` - 1) x 2^``WeightW`` - 1 takes by the others, counted from its request or the last clear. That is 7
takes here. The bound is reached: the same proof with a bound of 6 fails with a trace of 9 cycles. Grants are
one-hot and go only to open requesters. They are never empty while an open requester asks, or while every
waiting class asks. In every round a class gets at most its weight of picks (0 counting as 1), and a class
that waited in every cycle of a round got exactly its weight by the time the next round starts. With the
round ending once no requester has picks left instead, the last property fails in a trace of 3 cycles. The product's arbiter (9 requesters,
4-bit weights, a bound of 127 takes) runs the same check in simulation. The proof with 3 requesters and 4-bit
weights passed in 345 s on the loaded machine and is left out of the target to keep it short.

Counterparts in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Module assertions
   * - counts of the receive buffer
     - ``HeadUsedIsSum``, ``DataUsedIsSum``, ``HeadRingCount``, ``DataRingCount``, ``DataWithinHeads``
   * - drop and flag
     - ``DropFlagged``, ``FlagOnlyOnDrop``, ``DropNotWritten``
   * - order, nothing lost or duplicated
     - ``ReadInClassOrder`` (each entry keeps its place in its class, checked at the pick), ``ReadDataOfEntry``
   * - entries handed out once
     - ``HeadEntryIdle``, ``DataEntryIdle``, ``HeadEntryBusy``, ``DataEntryBusy``
   * - read pick bound
     - ``PickWithinBound``, ``RoundRobinMask``
   * - credits within the advertisement, conservation at the sender, bubble rule
     - ``ResBound``, ``CapBound``, ``PoolBound``, ``PoolConserved``, ``ReturnWithinOutstanding``, ``BubbleKept``,
       ``EligibleExact`` (``ag_credit_tx``), ``OwedWithinStore``, ``HdrWithinOwed`` (``ag_credit_rx``)
   * - round robin bound
     - ``GrantWithinBound``, ``GrantOneHot``, ``GrantRequested``, ``GrantOpen``, ``GrantWhenRequest``,
       ``RequesterWaits``

The sum across the link (sender, returns in flight and far store) spans both dies and is proved only. No single
module sees all of its terms, and the top-level testbench does not add them up.

Replay, AXI trackers and stream release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These proofs follow the same rules as those above. ``ag_replay`` and ``ag_replay_rx`` have the parameters
``SeqWidth`` and ``Window``, and ``ag_replay`` also ``BeatWidth``, with the product's 8, 32 and 512 as defaults.
``ag_axi_track`` and ``ag_time_release`` already had their depth as a parameter.

``replay`` (``dv/formal/ag_fv_replay.sv``) joins a sending and a receiving ``ag_replay`` at a 4-bit sequence
and a window of 4 flits, so the sequence wraps every 16 flits. The sender chooses a flit every 4 to 8 cycles:
a staged resent flit first, else a new flit when one waits and the unit allows it, else an idle flit that
carries ``tx_idle_seq_o``. A new flit is stored in the four cycles after its take. Every beat holds its index
and a tag that counts new flits one bit beyond the sequence, so a flit from the previous pass of the sequence
numbers has another tag. The receiver sends a header with its ack fields every 4 to 8 cycles, and a
requested nak word is planned within 2 cycles unless it is withdrawn first. The channel has a one-cycle delay
and may drop any flit, header or nak word. A corrupted one counts as dropped, because its CRC or check field
catches it. The proof shows that:

* every flit the receiver accepts carries the tag of the next flit in sending order, so each flit is accepted
  exactly once and in order, across the wrap,
* a resent flit leaves the fetch whole, all four beats of one flit,
* a new flit never takes a slot whose previous flit is unacknowledged, and each store writes the slot of the
  flit just taken.

It is unbounded, by k-induction of depth 8. Its invariants cover the replay buffer image of every
unacknowledged flit, the read in flight, the stage and early registers, the flit on the channel, the acks in
flight (none ahead of the receiver's expected sequence) and the guard and nak timers within their loads.

``replay_progress`` runs the same harness at a 3-bit sequence and a window of 2, with a flit choice every 4
cycles on both sides, a round trip of 8 cycles for the guard, a nak timer of 16 and a replay timeout of 32
cycles. The channel may drop until some cycle and never after it. The proof shows, with all the checks of
``replay``, that after the last drop and after every move of O the oldest unacknowledged flit is acknowledged
within 40 cycles. It is unbounded, by k-induction of depth 42, which starts the induction step from any state
that meets the invariants, whatever the timers hold within their loads.

``axi_track`` (``dv/formal/ag_fv_axi_track.sv``) drives one ``ag_axi_track`` of depth 4 with 2-bit IDs and
bursts of 1 to 4 beats. The port allocates only with ``room_o`` and answers only the IDs it tracks, one beat
at a time, with the last beat on the burst's last. From any cycle on, the drain answers the head with its ID
and gives the last beat when nothing is left, as ``ag_axi_sub`` does after a cold link-up, while new requests
may still arrive. The reference keeps the acceptance order. The proof shows that a free tracker is handed
out, that every response frees the oldest tracker of its ID, that the head is the oldest tracker with its
beats left, so the drain completes every tracker once in acceptance order, and that a drain answered every
cycle with nothing accepted ends within one cycle per beat owed. Count, room and empty flags agree with the
reference, so no more than the depth is accepted. It is unbounded, by k-induction of depth 3.

``time_release`` (``dv/formal/ag_fv_time_release.sv``) drives ``ag_time_release`` at the product's FIFO depth
of 4. Reads are picked with ``ready_o`` and return ``RxBufRdLat`` cycles later, each with a free flag, a
due time from 4 cycles before to 27 after its arrival, and a tag in ``tid``. The time counter counts by one
and may be stepped to any value, as a slave step does. The proof shows that beats leave in arrival order,
that a flagged beat is never shown before its due cycle unless a step moved the time back under a beat
already shown, and that it is shown in its due cycle, or at once when it reaches the port late. A read
that reaches an empty FIFO is the head in its arrival cycle, as the release presents it at once, and is kept
only if it is not taken then. It is unbounded, by PDR, and took 125 s on a quiet machine. A copy whose
pass-through ignores the due time fails it at step 4.

The module assertions that restate these properties:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Module assertions
   * - replay: accepted once and in order, no unacknowledged slot overwritten, a resent flit the right one
     - ``SlotFreeAtTake``, ``ResentFlitIsNext``, ``WindowBound``, ``SendInWindow``, ``ReadOnlyReplaying``
       (``ag_replay``), ``ExpectedMovesOnAccept`` (``ag_replay_rx``)
   * - replay progress
     - ``ExpiryRestarts`` (``ag_replay``)
   * - tracker order per ID, drain in acceptance order, depth
     - ``FreedOldestOfId``, ``HeadOldest``, ``RoomMatchesCount``, ``AllocOnlyWithRoom``, ``CountMatches``
   * - release never early, on time, late at once
     - ``NotEarly``, ``OnTime``, ``LateShownAtOnce``

The order checks in ``ag_axi_track`` keep an acceptance stamp per tracker in simulation only. The end-to-end
replay properties span two units and the channel, so in simulation they are checked by the replay bench and
the top-level scoreboard, not by one module.

What these proofs leave out:

* ``replay``: warm and cold link-ups, the replay limit and its retrain, the drop walk and its counts, payload
  from the receiving unit, channel delays longer than one cycle, and the product's 8-bit sequence and window
  of 32. The channel keeps order, as the lanes do.
* ``replay_progress``: flit times other than 4 cycles and the two sides' choices in other phases. The bound
  of 40 cycles holds for these timer values only. The product takes its guard from the measured round trip
  and its nak timer and replay timeout from registers, and no bound was proved for those values.
* ``axi_track``: IDs wider than 2 bits, bursts longer than 4 beats, and the port logic of ``ag_axi_sub`` and
  ``ag_axi_mgr`` around the trackers, including the start of the drain.
* ``time_release``: the abort beat and the count of reads in flight (``first_o``) are driven but not checked.


CI
--

``make ci`` runs lint, elaboration, the unit and top-level tests, ``make mutants-ci``, ``make coverage`` and
``make formal`` in one make run under one job server of ``JOBS`` slots (all processors unless given). Coverage
reads the counts of the same test runs, so it adds only the merge and the report. Every test run, planted
fault and proof is a target of its own, so the steps overlap and Verilator's C++ builds take their compile
slots from the same server. Elaboration starts first, being the longest step that cannot be split. The runs
follow in the order
of ``.ci/times.tsv`` (``make ci-times`` writes it from the last runs), longest first, with runs that have no
record ahead of them. The faults wait for the top-level testbench, because its build starts the longest chain
and would otherwise share the compile slots with the unit-bench faults. A failed step does not stop the
others, and the summaries print the same lines and apply the same pass rules as the targets run alone.

The Verilator builds share a compiler cache (ccache) under ``build/ccache``. The top-level testbench compiles
each generated C++ file on its own, which lets the fault copies reuse the objects of the fault-free build
instead of building a base copy first. A fault then recompiles only the files it changes (77 percent of the
compiles of a ``make ci`` came from the cache). The unit benches are compiled at ``-O0``, because their tests
run for seconds and the compile time dominates.

``make mutants-ci`` runs the rows of every unit whose rows are all killed, proved or waived (``MUTANT_CI_UNITS``
in the Makefile), which is every unit of the table. The README gives the results of the runs that were made.
