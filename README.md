# Aragonite-D2D

Aragonite-D2D is a die-to-die adapter in SystemVerilog. Two identical `ag_top` instances, one per die, face
each other through 16 data lanes plus 2 spares of 32 bits each way and a 64-bit sideband, on one 320 MHz
clock. Traffic travels in 256-byte flits of fifteen 16-byte slots with a CRC-32 over each half, and payload
flits are protected by go-back-N replay.

```
 protocol ports                                                                  16+2 lanes
 AXI4-Stream   +----------+ class  +---------+ picks  +---------+ beats  +---------+ 32 bits
 coherence x3  | ag_proto |------->| ag_arb  |------->| ag_flit |------->| ag_lane |=========>
 AXI4 sub, mgr | release  |<-------| credits |<-------| CRC,    |<-------| deskew, |<=========
 <------------>+----------+ queues | rx buf  | msgs   | framing |        | repair  |
                    ^ due times    +---------+        +----+----+        +---------+
                    |                   ^ cold start       | ag_replay        ^ mode, maps, nak words
 APB4, irq     +----------+ config +----------+------------+------------------+
 sideband <--->| ag_regs  |<------>| ag_train |
               +----------+        +----------+
 time_o <------| ag_time  |<------ sync, ping and echo control flits through ag_flit
               +----------+
```

The specification is `doc/interface.rst`, the unit design is `doc/microarchitecture.rst`, the review of the
plan is `doc/design_review.rst`, the test plan is `doc/verification.rst`, the replay protocol models are
described in `doc/replay_model.rst` and the synthesis set-up in `doc/synthesis.rst`. The C register header is
`sw/ag_regs.h`.

## Features that work

- Link training over the sideband: cold flag handshake, per-lane pattern test with lane numbers, reversal
  detection, repair of up to two lanes at x16 and degrade to x8 or x4, width capped by either die, deskew
  lock, round trip by ping and echo, link-up handshake with the credit advertisement and the expected
  sequence, and the commit rule that keeps both dies' cold and warm decisions equal when a sideband message is
  lost. Retrain on CRC, marker and replay thresholds, register and peer request and a peer whose lanes stop,
  back-off and retry, cold after repeated failure.
- Lanes: striping at x16, x8 and x4, per-lane scramblers, markers with a flit's notice, nak words and the
  flit-mode bit of markers read by a majority of the active lanes, bit alignment 0 to 31, 8-word elastic deskew
  (96 UI), lane reversal, first-K-good lane map, marker error counts per lane. The receive lanes end at the
  peer's first all-zero word, so CRC and marker errors are counted only on words the peer sent.
- Flits: packing with the per-width message cap (4, 8, 15), both CRCs and the ack fields regenerated per
  send, control flits with exact launch stamps, idle flits, three receive flit buffers, CRC gate and one
  message per cycle extraction.
- Replay: go-back-N with 8-bit sequence numbers and a 32-flit replay buffer in one-port RAM, cumulative acks in
  every header, nak words and header naks, nak timer, replay timeout, stale-nak guard, pacing of flits resent
  at a wider width, the replay-limit retrain, and replay from the peer's expected sequence after a warm
  retrain, applied before the first flit with the up flag, so nothing is lost, duplicated or reordered at a CRC
  error or a warm retrain. At a cold link-up the surviving die counts the stream beats and coherence messages
  it drops.
- Classes and credits: head and data credits, each kind with reserved credits per class, a shared pool with
  caps and the bubble rule, header credit returns on twelve credit codes, credit link messages that leave out
  at most the header return on offer, which is then held until a payload flit takes it, weighted round robin in
  which a class waiting for room keeps its picks. The receive buffer keeps 256 message heads, with a linked
  list per class, apart from 256 data entries of 64 bytes, each store in its own register-file RAM with a free
  map, and the list links in a third.
- AXI4 subordinate and manager ports (512-bit data, 8-bit IDs, every burst type and size passed through) with
  32 reads and 32 writes tracked in acceptance and ID order. A warm retrain keeps every tracker. A cold
  link-up, or a link down for good, completes what is outstanding with SLVERR in acceptance order. The manager
  port shows W beats only after their AW, finishes owed bursts with zero strobes and drains stale responses.
- AXI4-Stream in and out, and the coherence request, snoop and response ports, with the cold link-up rules
  (cut stream packets are ended with an abort beat and never merged).
- APB registers for control, status, thresholds, weights, protocol enables, credits (held pending until a
  cold link-up), the sender's credit mirror of the peer's stores, error counters, interrupts, time snapshot and
  the sideband mailbox.
- Time: a 64-bit counter on `time_o`, synchronized after every link-up and on request by a sync control flit
  from the time master, with the slave stepping by the launch stamp plus the measured one-way delay minus its
  own arrival stamp, an acknowledge and a retry.
- Deterministic latency: stream beats of a die in deterministic mode carry a due time of acceptance plus
  `DET_N` (24 to 64) and are presented on the far `m_axis` in their due cycle. Acceptance is gated by sync,
  credits and a kept stream share of one or two beats per flit, closes for a lowered `DET_N`, before control
  flits and before a register retrain of either die, which waits for the peer's answer to a leave message,
  and a trained minimum computed at every link-up refuses any `DET_N` below it. Late beats are delivered at
  once and counted. Use case one passes at x16, x8 and x4.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, ccache for the Verilator builds, and zlib for
the testbench's CRC expectations. The test command is `make ci`. Every target
runs under one make job server of `JOBS` slots, all processors unless given, so `make JOBS=2 ci` keeps to two.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/ag_top.f`), waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the whole design, fails on a latch, loop, undriven or multiply driven net |
| `make test-unit` | `ag_lane`, `ag_rxbuf`, `ag_replay`, stream release and trained minimum testbenches |
| `make test-top` | two dies through the PHY model, every top-level test on its fixed seed |
| `make tb-build` | the top-level testbench alone |
| `make coverage` | line, branch and cover-point coverage of every module of `rtl/ag_top.f` from the runs of `make test-unit` and `make test-top`, which are built with the counters |
| `make mutants-ci` | the planted faults of every unit whose rows are all killed or waived |
| `make mutants` | every planted fault in `dv/mutants/table.tsv` |
| `make formal` | every SymbiYosys proof in `dv/formal`, each in its own job slot, fails unless every one passes |
| `make drain-check` | a launch one flit time late planted in a copy, which must fail `det_min_x16` on the drain assertion (outside CI) |
| `make model` | the Murphi replay models (outside CI, needs rumur) |
| `make synth` | synthesis of `ag_top` on ASAP7 at 320 MHz, cells and area per module, and timing before placement (outside CI, needs OpenROAD-flow-scripts in `FLOW_HOME`) |
| `make netlist-x` | the netlist of the last `make synth` reset from X in Icarus, every control output checked for X and Z after the release (outside CI) |
| `make netlist-sim` | one top-level test (`NETLIST_TEST`, default `lanes:11`) with the netlist of the last `make synth` as die A and the RTL as die B, the netlist verilated in blocks of `NETLIST_BLOCK_CELLS` cells or more (outside CI) |
| `make pnr` | layout of every cut on ASAP7 at 320 MHz, placed, routed and timed at both corners (outside CI, needs OpenROAD-flow-scripts in `FLOW_HOME`, about 9 GB per cut); `make pnr PNR_UNITS="ag_train"` runs chosen cuts, `make pnr-report` reads their reports again |
| `make ci` | lint, elab, test, mutants-ci, coverage and formal in one run, each test and fault a target of its own, longest first |
| `make ci-times` | writes `.ci/times.tsv`, the run times of the last `make ci` that order the next one |

## Measured results

Figures from the runs named in the last column, on fixed seeds with the PHY model's random skew (up to 96 UI),
wire delay and lane faults. A 40-cycle wire is the longest the specification allows: 40 cycles to the least
delayed lane, with the other lanes' skew on top.

| Figure | Target or bound | Measured | Make target |
| --- | --- | --- | --- |
| Stream goodput at x16 | 3 beats per flit, 122.88 Gb/s | 0.750 beats per cycle, 122.86 Gb/s | `make test-top` (goodput_x16) |
| Five-slot messages per cycle at x16, AXI writes and reads beside saturated streams | 0.75 (95% asked) | A to B 0.738, B to A 0.744 | `make test-top` (axi_goodput) |
| One-slot messages per cycle, the three coherence classes together, 40-cycle wire, default credits, at x16, x8, x4 | 1.0, 1.0, 0.9375 | 1.000, 1.000, 0.937 | `make test-top` (rate_x16, rate_x8, rate_x4) |
| One class alone at x16, 40-cycle wire, default credits: one-slot request, five-slot snoop with data, stream | 1.0, 0.75, 0.75 | 1.000, 0.750, 0.750 | `make test-top` (rate_x16) |
| One-slot request class alone at x8, x4, 40-cycle wire | none set | 1.000, 0.841 | `make test-top` (rate_x8, rate_x4) |
| Coherence classes (30% with data) at x16 with one class stalled at the far die, 40-cycle wire | at least half the rate before the stall | response stalled: request 0.331 to 0.339, snoop 0.329 to 0.342 per cycle; request stalled: snoop 0.329 to 0.305, response 0.339 to 0.381 | `make test-top` (coh_stall) |
| One-slot coherence classes at x4 with one class stalled at the far die | at least half the rate before the stall | response stalled: request and snoop 0.312 to 0.234; request stalled: snoop 0.312 to 0.214, response 0.312 to 0.244 | `make test-top` (coh_stall_x4) |
| Coherence classes beside a stalled stream | at least half the rate before the stall | x16: 0.188 to 0.210 or more per class; x4: 0.047 to 0.055 or more | `make test-top` (stream_stall, stream_stall_x4) |
| Share of the one-slot coherence classes at full rate at x16, weights 7, 3, 0 and then 1, 15, 4 (request, snoop, response) | weight over the sum of weights with 0 counting as 1, within two rounds' picks of the class over 8,000 cycles, a wait of at most two rounds of the others' picks | 0.6365, 0.2726, 0.0909 against 0.6364, 0.2727, 0.0909, then 0.0500, 0.7500, 0.2000 exactly. Longest wait of the weight-1 class 10 and 19 messages of the others (bounds 26 and 44) | `make test-top` (wrr_share) |
| Picks per class at x16 with W (256-beat bursts), R, stream and the three one-slot coherence classes all waiting, weights 3, 6, 0, 12, 0, 11, 4, 13, 0 and then 1, 9, 0, 2, 0, 5, 3, 0, 7 (AW, W, AR, R, B, stream, request, snoop, response) | weight over the sum of the waiting classes' weights, within two rounds' picks of the class over 8,000 cycles | W, R, stream, request, snoop, response 921, 1,843, 1,692, 615, 1,993, 154 of 7,218 picks against 921, 1,843, 1,689, 614, 1,996, 154, then 2,400, 534, 1,332, 801, 267, 1,864 of 7,198 against 2,399, 533, 1,333, 800, 267, 1,866. About 0.90 picks per cycle, because a flit tail goes out empty while the classes that fit have used their picks | `make test-top` (wrr_mixed) |
| Credit link messages against the counts owed for the messages the far ports delivered, deterministic streams both ways and coherence traffic at x16 and x4, shared caps 0 so that link messages turn urgent, and at x4 with the reset credits | every link message carries every owed count, less at most the header return on offer, which goes out no later than the link message's own flit | no short link message in 1,102 and 1,118 (x16, 550 and 593 urgent), 398 and 403 (x4, 273 and 311 urgent) and 194 and 204 (x4, reset credits) link messages | `make test-top` (link_credit_x16, link_credit_x4, link_credit_x4_reset) |
| Header credit returns against the counts owed for the messages the far ports delivered, every port busy at 60% both ways at x16 | every new payload flit's header returns the counter owed most, at least the largest count the deliveries show owed | 4,993 headers judged each way, 4,749 and 4,781 against a bound above zero, 378 and 405 of them at the bound, none below | `make test-top` (hdr_credit_x16) |
| Nak words with a consistent wrong sequence on some lanes (lane 0, the lower half, or all but one), x16, x8, x4 | replay from the lost flit, by round trip + 8 when more than half of the lanes are right and `NAK_TIMER` later otherwise, nothing lost | replay from the lost flit every time. Worst resend after the nak decision with lane 0 wrong, half wrong and one lane right: 29, 37, 37 cycles at x16 (round trip 30), 64, 88, 80 at x8 (113), 37, 53, 53 at x4 (54) | `make test-top` (nak_lanes_x16, nak_lanes_x8, nak_lanes_x4) |
| Marker error counts after `AM_INTERVAL` is lowered from 4096 to 128 while both dies are disabled, wires of 2 to 40 cycles | zero | zero on every lane of both dies | `make test-top` (marker_drain, marker_drain_wires, marker_drain_late) |
| Warm link-ups after register retrains under traffic at 0.8 and after a lane dies during a resend, wires of 12 and 17 cycles | every flit with the up flag names the restart sequence, no nak without a lost flit | 14 warm link-ups per direction at x16 and at x8, each with a restart and checked by the wire monitor, no nak after the register retrains, every nak of die B after a corrupted flit | `make test-top` (linkup_restart_x16, linkup_restart_x8) |
| Stream, coherence and AXI classes with the far coherence response port, then the far request port, stalled | at least half the rate before the stall | every class in both directions, checked per 4,000-cycle window | `make test-top` (axi_isolation) |
| AXI reads and writes, streams and coherence classes (30% with data) both ways with W held at the far manager port, 40-cycle wire, default credits | at least half the rate before the stall, per window (2,000 cycles at x16, 4,000 at x4) | every class at 62% or more of its rate before the stall in its worst window at x16 (A>B AR), 68% at x4 (A>B AR). Die B holds at most 113 data entries | `make test-top` (axi_w_stall, axi_w_stall_x4) |
| Goodput with one corrupted flit in about 2,000 and the acks they carried, against the same run without errors | at least 90% | 98.7% (1.921 against 1.947 transfers per cycle, x16, 40-cycle wire) | `make test-top` (replay_goodput) |
| Nak decision to the first resent word on the sender's lanes, x16, x8, x4, short wire | round trip + 8: 38, 46, 61 cycles | 29, 29, 38 cycles (worst of 24) | `make test-top` (replay_start_*_short) |
| Nak decision to the first resent word on the sender's lanes, x16, x8, x4, long wire | round trip + 8: 114, 122, 137 cycles | 67, 71, 65 cycles (worst of 24) | `make test-top` (replay_start_*_long) |
| Nak decision to the first resent word with the nak word held behind a sync flit, x16, x8, x4, short wire | round trip + 8: 38, 46, 62 cycles | 33, 38, 37 cycles (worst of 26, 26, 19 held samples) | `make test-top` (replay_hold_*_short) |
| Nak decision to the first resent word with the nak word held behind a sync flit, x16, x8, x4, long wire | round trip + 8: 114, 122, 136 cycles | 71, 79, 81 cycles (worst of 24, 25, 23 held samples) | `make test-top` (replay_hold_*_long) |
| Transfers lost, duplicated or reordered under bit errors, across warm retrains and through replay, with stream, coherence and AXI traffic | none | none | `make test-top` (replay_*, retrain, axi_retrain) |
| Marker errors on three receive lanes, three each, then a fourth on one of them, `MARKER_THRESH` at its reset value of 4, 40-cycle wire | a retrain of the receiving die at the threshold of one lane only, warm, nothing lost | no retrain at three per lane. One warm retrain of die B, seen down by the status poll 58 cycles after the fourth marker left die A, `CNT_MARKERp` 4, 3 and 3, `CNT_RETRAIN` 1 on both dies, link back after 1,284 cycles, nothing lost or duplicated. Seeds 1 to 8 also pass | `make test-top` (marker_retrain) |
| Every payload flit from die A corrupted, `REPLAY_TIMEOUT.limit` at its reset value of 8, 40-cycle wire | a retrain after more than 8 restarts without ack progress, warm, nothing lost | `CNT_REPLAY_RETRAIN` 1 on die A and 0 on die B, die A's `CNT_REPLAY` 10 with the restart at the link-up, link seen down 1,951 cycles after the first error, the first flit after the link-up is the first one lost, die B's `CNT_CRC` 288 equal to the corrupted flits, nothing lost or duplicated. Seeds 1 to 8 also pass | `make test-top` (replay_limit) |
| AXI transactions per direction on clean lanes, then under 2 bit errors per million on every lane both ways (about one flit in 250 at x16), CRC retrain trigger off, 10,000 cycles each | at least 200 clean. Under errors, 200 scaled by the cycles left once each corrupted flit holds the link up for the Replay start bound (`RTT.one_way + RTT.rtt + 2W + 10`) | seed 143: clean 499 and 498, under errors 424 and 431 against a floor of 138, 21 corrupted flits, no retrain. Seeds 143 to 162, built without the coverage counters: under errors 396 to 502 against floors of 122 to 179, 11 to 27 corrupted flits | `make test-top` (replay_axi) |
| Messages in back-to-back full flits at x16, x8, x4 | 4, 8, 15 | 4 (2,246 in a row), 8 (1,122 in a row), 15 | `make test-top` (msgmax_*) |
| AXI transactions outstanding at a peer reset, completed with SLVERR in acceptance order | 32 reads and 32 writes | 32 and 32 | `make test-top` (axi_peer_reset) |
| Cold link-up from reset | none set | 1,272 to 1,410 cycles | `make test-top` (link_*, lanes) |
| Lane deskew | 96 UI | 224 UI of lane-to-lane skew taken in the lane testbench, 0 to 96 UI at the top level | `make test-unit` (lane_skew, lane_skew_wide), `make test-top` (lanes) |
| Lane lock in align mode | 256 cycles | 93 cycles | `make test-unit` (lane_*) |
| Receive store drain of 256 entries with every class ready | one read per cycle | 257 cycles | `make test-unit` (rxbuf_fill) |
| Every flagged stream beat presented exactly `DET_N` cycles after its acceptance, at `DET_N` equal to the trained minimum on the shortest wire, full-rate stream, reverse AXI and coherence responses, x16, x8, x4 | every beat exact, at most the share per flit time, reverse R, B and coherence responses progress | N = 26, 30, 38: 12,865, 6,742 and 3,750 beats, all exact, 2.00 beats per flit, reverse traffic in every 2,000-cycle window | `make test-top` (det_min_x16, det_min_x8, det_min_x4) |
| Use case one: 500 retrains with skew, wire delay (2 to 40 cycles) and lane repair drawn once per retrain for both directions, N drawn from the trained minimum to 64, saturating stream one way and AXI and a deterministic stream the other | every latency equal to N, N below the minimum refused | x16: trained minimum 26 to 64, all 501 link-ups in deterministic mode, 126,203 beats of the saturating stream and 38,927 reverse beats all exact, `CNT_LATE` zero on both dies. x8: 30 to 68, 438 in deterministic mode and 63 refused every N, 55,609 and 26,827 reverse beats all exact. x4: 36 to 76, 325 and 176, 20,610 and 12,826 reverse beats all exact. `CNT_LATE` zero on both dies at every width | `make test-top` (det_x16, det_x8, det_x4) |
| Register retrains of one die with flagged beats both ways, 24 per run | every latency equal to N, `CNT_LATE` zero on both dies | x16: 9,012 and 8,131 beats exact, x4: 2,594 and 2,421, `CNT_LATE` zero through the 24 retrains. A retrain whose leave flit is corrupted starts 1,030 cycles after the request, and its 22 and 5 late reverse beats equal `CNT_LATE` | `make test-top` (det_retrain_x16, det_retrain_x4) |
| Trained minimum, D the one-way delay and r bit 0 of the round trip | at x16 on the shortest wire at most 24, at x4 with a 64-cycle round trip at most 64 | D + r + 17, 21 and 29 at x16, x8 and x4, so 61 at x4 with a 64-cycle round trip. At x16, 24 on a one-cycle wire with lane skews up to 64 UI, with `DET_N` of 24 exact, and 26 on a 2-cycle wire with up to 96 UI (see the known issues). At most 64 up to the 40-cycle wire at x16 (64 measured there), about 36 at x8 and 28 at x4. Worst acceptance-to-far-message time within 1 to 2 cycles of the bound | `make test-top` (det_send_x16, det_send_x8, det_send_x4, det_min_x16, det_min_low_x16, det_change) |
| Flagged beats with nak words between their acceptance and their flit's first word, `DET_N` at the trained minimum of each die, flagged streams both ways, 120 corrupted payload flits per direction in turn | every beat of the die sending the nak words exact and its peer's `CNT_LATE` zero | N = 26, 30, 37 at x16, x8, x4. Nak words in a flagged window per direction: 120, 105 and 51 to 52 of 120, of them within 4 cycles of the launch 120, 60 and 28 to 31. Every such beat exact (14,045 and 13,175 beats checked at x16), the resent beats of the other direction late and counted in `CNT_LATE` | `make test-top` (det_nak_x16, det_nak_x8, det_nak_x4) |
| Both time counters after sync and after every retrain, equal delays both ways, x16, x8 and x4 | within one cycle | equal (worst difference 0) over 100 retrains, counters 1,276 cycles apart before the first sync | `make test-top` (time_retrain) |
| Counter difference with unequal delays | half the asymmetry | as predicted, for example 2 cycles at 10 and 7 cycles | `make test-top` (time_asym) |
| Sync after a corrupted sync flit | retry 1,024 cycles after the launch | resent 1,032 cycles after the corruption, one slave step, every flagged beat exact afterwards | `make test-top` (time_sync_crc) |
| Receive buffer proof, 8 entries per store, 3 classes: counts, drops and their flag, class order of a tracked message, nothing lost or read twice, entries handed out once, read pick within 3 cycles | unbounded (k-induction) | proved in 377 s inside `make ci` on six cores | `make formal` (rxbuf) |
| Credit proof, 3 classes, far store of 4 entries, 3-bit counts: credits never negative and within the advertisement, sender plus returns in flight plus far store equal to the advertisement, bubble rule, a link message leaving an amount out only while the header offer of that code holds it, unchanged until a header take returns it or a later link message carries it, an urgent link message beside no chosen flit leaving nothing out and withdrawing the offer | unbounded (k-induction) | proved by k-induction of depth 1 in 5 s inside `make ci`, and outside the target in 25 s at 8 entries and in 698 s at 16 entries (depth 1) | `make formal` (credit) |
| Weighted round robin proof, 3 requesters, 2-bit weights: a waiting requester is granted within 7 takes by the others, at most its weight of picks per round and its whole weight in a round it waited through | unbounded (PDR) | proved in 1 s inside `make ci`, and the bound of 7 is reached (6 fails) | `make formal` (wrr) |
| Replay message model, pipeline model | under five minutes each | 2.4 M states in 79 s and 4.6 M states in 175 s on four threads, every variant finds its counterexample | `make model` |
| Replay proof, two `ag_replay` units at a 4-bit sequence and a window of 4 over a channel that drops flits, headers and nak words: every flit accepted exactly once and in order across the sequence wrap, a resent flit whole, no unacknowledged slot overwritten | unbounded (k-induction) | proved in 15 s (depth 8) inside `make ci` | `make formal` (replay) |
| Replay progress proof, the same pair at a 3-bit sequence and a window of 2, a flit every 4 cycles, a guard of 16, a nak timer of 16 and a replay timeout of 32 cycles: after the last drop the oldest unacknowledged flit is acknowledged within a bound | a stated bound, unbounded (k-induction) | 40 cycles, proved in 256 s (depth 42) inside `make ci`. A bound of 16 fails | `make formal` (replay_progress) |
| AXI tracker proof, depth 4, 2-bit IDs, bursts of 1 to 4 beats: responses in acceptance order per ID, the cold link-up drain completing every tracker once in acceptance order, no more than the depth accepted | unbounded (k-induction) | proved in 8 s (depth 3) | `make formal` (axi_track) |
| Stream release proof, the product's FIFO depth of 4: a flagged beat never shown before its due cycle, shown in it, shown at once when late, and a read that reaches an empty FIFO presented in its arrival cycle | unbounded (PDR) | proved in 125 s | `make formal` (time_release) |
| Top-level testbench build on 8 cores | at most 4 minutes | not met with the coverage counters: 6 min 37 s on six cores inside `make ci` (137 s before the counters) | `make ci` (tb-build) |
| Line and branch coverage, every module and the whole design | 90% of lines and 90% of branches | design 99.1% of lines (1,178 of 1,189) and 98.4% of branches (1,383 of 1,406). Every module at 93.3% or more of both (per module in the verification document), commit 82f0a1e | `make coverage` |
| Cover points (`AG_COVER`) hit | all 119 | 118 of 119 (same run). `KeptFallback` is in the known issues. Five points of an earlier list were found unreachable and became assertions, with the reason for each in the verification document | `make coverage` |
| Top-level test run time with the coverage counters | none set | 1.65 to 1.76 times the processor time of the build without counters (three tests side by side) | `make test-top` |
| Worst setup slack at the slow corner (WC), before placement | 0 ps or more at 3,125 ps | +613.2 ps, no failing endpoint (from `s_axi_rready_i` into the read tracker of `ag_axi_sub`, 25 levels, commit 094b978) | `make synth` |
| Worst hold slack at the fast corner (BC), before placement | 0 ps or more | +18.0 ps (same run) | `make synth` |
| Cells and area after synthesis | none set | 483,541 cells with 30 RAM macros, 71,952 flops, 75,392 um² (same run, per unit below and in `doc/synthesis.rst`) | `make synth` |
| `make synth` run time | none set | 12 min 38 s (Yosys 12 min 7 s, 1.31 GB peak) on two cores beside a layout run and the test suite (same run) | `make synth` |
| Control outputs known after reset from X, netlist in Icarus | every valid, ready, irq, pready, pslverr, sb_valid and lane output bit | all known in the 1,000 cycles after the release (run 2,350 s and 2.3 GB, build 353 s and 6.1 GB, netlist of commit 10a4bb8) | `make netlist-x` |
| One top-level test with die A from the netlist and die B from RTL, stream and coherence traffic both ways | passes with the reference model's checks | not run: the build on commit 10a4bb8's netlist had verilated 21 of its 27 blocks (the largest at 1.7 GB, 3.0 GB for the build) and compiled one after 67 minutes on two jobs of a loaded machine | `make netlist-sim` |
| `make ci` on 8 cores | aim half an hour | 25 min 25 s for `make ci` inside `bash .ci/run` in a fresh clone of commit 82f0a1e with an empty HOME, on all eight processors at the lowest priority with no other load: every check passed, with `det_widen_x4` a known failure and `KeptFallback` a known miss | `make ci` |
| `make ci` on 2 cores | under 90 minutes | 61 min 40 s for `make ci` inside `bash .ci/run` in a fresh clone of commit 82f0a1e with an empty HOME, held to two processors (`taskset -c 6,7`) with no other load: every check passed, with `det_widen_x4` a known failure and `KeptFallback` a known miss | `make ci` |

`make test-top` runs 143 tests and `make test-unit` 61. In `bash .ci/run` on a fresh clone of commit 82f0a1e every unit test and every top-level test passed but `det_widen_x4`, a known failure, every proof was proved, `make coverage` passed with the figures above and `make mutants-ci` gave 31 killed, 3 proved and 2 waived. The commits after it change only the README, the documents and `.ci/times.tsv`.

### Synthesis

`make synth` on commit 094b978 maps the whole design to ASAP7 RVT cells and times it before placement at
3,125 ps (setup at WC, hold at BC). That commit holds every RTL change of this release. Each row is one unit
of `ag_top` with its submodules.

| Unit | Cells | Area (um²) | Flops | Macros |
| --- | --- | --- | --- | --- |
| `ag_proto` | 175,349 | 24,779 | 32,500 | 0 |
| `ag_flit` | 119,550 | 19,618 | 17,354 | 8 |
| `ag_lane` | 118,618 | 15,541 | 13,294 | 0 |
| `ag_arb` | 40,466 | 11,366 | 4,326 | 22 |
| `ag_regs` | 13,459 | 1,881 | 2,080 | 0 |
| `ag_train` | 11,488 | 1,585 | 1,793 | 0 |
| `ag_time` | 4,472 | 605 | 593 | 0 |
| `ag_det_bound`, `ag_rst_sync` and glue | 139 | 17 | 12 | 0 |
| Whole design | 483,541 | 75,392 | 71,952 | 30 |

These paths cross a unit boundary without a register. Each figure is the worst path of the named nets at WC.

| Path | Worst start and end | Slack (ps) | Cell levels |
| --- | --- | --- | --- |
| Training mode decoded by the lane receive drain | `u_train.lane_mode_o` to `u_lane.quiet_q` | +2,847.6 | 4 |
| APB write data compared with the trained minimum | `pwdata_i[0]` to `u_regs.det_n_q` | +1,351.3 | 12 |
| Pick handshake from `ag_proto` through `ag_arb` and `ag_flit` back to `ag_proto` | no combinational path | | |
| Pick handshake, worst path through `pick_ready` | `u_regs.det_mode_q` to `u_proto.u_stream.s_axis_tready_o` | +2,208.4 | 21 |
| Kept-slot window from the packer through `ag_flit` into the stream ready (`kept_window`) | `u_train.cold_start_o` to `u_proto.u_stream.s_axis_tready_o`, leaving `ag_flit_pack` at 1,665.8 ps and `ag_flit` at 1,766.2 ps | +1,172.9 | 33 |
| `m_axis_tvalid_o` through the due-time compare | `u_proto.u_stream.u_release.u_fifo.rd_ptr_q` to `m_axis_tvalid_o` | +1,079.3 | 18 |

The runs on commits bfca000, 10a4bb8 and bc3e4df are in `doc/synthesis.rst`.

### Layout

`make pnr` lays the design out on ASAP7 in cuts of one unit each, because the whole design is over 500,000
cells. The layout section of `doc/synthesis.rst` lists the cuts, the constraints, the die sizing and the
units that no cut holds, and gives both corners, recovery and removal for every run. Four small cuts have
finished with every net routed, no router DRC violation and no negative slack. The other runs were stopped,
and their figures are from the last step they finished (`make pnr-report PNR_STAGE=grt`), so their DRC count
is not known. A cut that is not in the table did not reach global routing or was not run, as the known issues
say. `ag_wrr` and `ag_flit_pack` were laid out on the RTL of commit bc3e4df and the other rows on earlier RTL.
This release ran `ag_arb` on the RTL of commit 094b978 and stopped it in clock tree synthesis with negative
setup slack at its ports (known issues).

| Unit | Cells | Macros | Area (um²) | Worst setup slack, WC (ps) | Worst hold slack, BC (ps) | Router DRC | Step reached | RTL | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ag_det_bound` | 162 | 0 | 17.4 | +1,505.5 | +36.1 | 0 | final | 10a4bb8 | `make pnr PNR_UNITS=ag_det_bound` |
| `ag_wrr` | 673 | 0 | 74.9 | +113.1 | +46.5 | 0 | final | bc3e4df | `make pnr PNR_UNITS=ag_wrr` |
| `ag_flit_pack` | 37,759 | 0 | 4,687.3 | +0.3 | +48.1 | not known | global routing | bc3e4df | `make pnr PNR_UNITS=ag_flit_pack` |
| `ag_time` | 4,593 | 0 | 585.9 | +140.7 | +33.5 | 0 | final | 10a4bb8 | `make pnr PNR_UNITS=ag_time` |
| `ag_sideband` | 2,123 | 0 | 273.1 | +438.0 | +38.0 | 0 | final | 10a4bb8 | `make pnr PNR_UNITS=ag_sideband` |
| `ag_regs` | 16,734 | 0 | 2,107.8 | +678.3 | +25.9 | not known | global routing | 0974543 | `make pnr PNR_UNITS=ag_regs` |
| `ag_train` | 13,783 | 0 | 1,735.3 | +864.3 | +31.1 | not known | global routing (last release) | 51119af | `make pnr PNR_UNITS=ag_train` |

## Planted faults

The faults in `dv/mutants/table.tsv` are deliberate test bugs. They are drawn by `dv/mutants/draw.sh` and
committed before any run. `dv/mutants/run.sh` applies each one to its own copy of the tree, all copies taken
from one snapshot, and runs the make target or the single top-level test named in its row
(`test-top:NAME:SEED`). The old text of a row is searched in its file, blanks compared loosely, and the
occurrence nearest the recorded line is taken, so rows survive moved lines and reformatting. A row whose text
is gone, or found twice at the same distance, is reported as such and fails the target. M36 and M37 were
not drawn: they are one-line faults that passed every test in CI, added with the check that kills each.

- A kill is a FAIL line from the test, the testbench's cycle watchdog included. A failed build or a wall-clock
  time-out is not a kill, and neither passes silently.
- Every test a row names must pass on the copy without a fault first.
- The fault builds share a compiler cache (ccache) and compile each generated C++ file on its own, so a copy
  recompiles only the files its fault changed (78 to 81 percent of the compiles came from the cache).
- A survivor is either killed by a new or sharper test or proved equivalent with `dv/mutants/prove.sh`, by
  eqy or, for a changed reset value, by a SymbiYosys miter that starts both versions in reset. A proved row
  names `prove` as its test. At most two rows are waived in `dv/mutants/waivers.tsv`, each with its reason.
- A row whose line was renamed or rewritten keeps its fault on the same logic: the old and new text of M04,
  M07, M13, M17, M24 and M33 follow the renamed signals and the merged stages of the shorter deterministic
  path and the parameters of the formal sizes. Their five runnable rows were run again on their new text and
  killed, and M17 still survives as the waiver describes (its loop bound is unchanged, only renamed).

| Row | Unit | Result | Test |
| --- | --- | --- | --- |
| M01 | ag_regs | killed | marker_count |
| M02 | ag_train | killed | retrain |
| M03 | ag_wrr | killed (grant assertion) | link_x16 and every other test |
| M04, M07, M12, M14 | ag_lane | killed | lane testbench |
| M06, M13, M15, M21, M22 | ag_flit | killed | link_x16 and every other test |
| M08 | ag_proto | killed | link_x16 and every other test |
| M09 | ag_train | killed | pattern_window |
| M10 | ag_train | killed | align_wait |
| M11 | ag_train | killed (it survived link_x8 once the pattern test became two cycles longer) | locked_ping |
| M16 | ag_wrr | killed | lanes and the message rate tests |
| M17 | ag_credit | waived, proved equivalent with eqy | |
| M18 | ag_lane | waived as equivalent | |
| M19 | ag_train | killed on seed 138 (lane count assertion). The fault adds the bit just past a lane mask to a lane count, and Verilator gives that bit a random value fixed per run. Where it is 0 the fault changes nothing, so the kill needs a seed on which it is 1 for at least one of the four counts (two per die), as it is on 138 | lanes_oneway |
| M20 | ag_train | killed | link_x16 and every other test |
| M23 | ag_replay | proved equivalent from reset | `prove.sh M23` |
| M24 | ag_replay | killed | ag_replay testbench |
| M25 | ag_replay | proved equivalent with eqy | `prove.sh M25` |
| M26 | ag_replay | killed | link_x16 |
| M27 | ag_axi | killed | axi_peer_reset |
| M28 | ag_axi | proved equivalent from reset, every other output of `ag_axi_sub` compared and the flag checked through the receive buffer that reads it | `prove.sh M28` |
| M29 | ag_axi | killed | axi_resp_drop |
| M30 | ag_axi | killed | axi_random |
| M31 | ag_rxbuf | killed | ag_rxbuf testbench |
| M32 | ag_time | killed | det_min_x16 |
| M33 | ag_time | killed | reset_b |
| M34 | ag_time | killed | time_ctrl_sync |
| M35 | ag_time | killed | link_x16 |
| M36 | ag_train | killed (it passed every test until `cold_after` was added) | cold_after |
| M37 | ag_train | killed by the wire monitor's ping tag rule (it passed every test until the rule was added) | link_x16 and every other test |

## Known issues

Each line is a test that fails, a target that is missed, a feature not built yet or a weakness found. The last
column says whether the item can corrupt or lose data or hang the link, as far as it was worked out.

| Item | Reason | Data or hang |
| --- | --- | --- |
| The wire monitor lets the first two new flits after a warm link-up exceed the cap | The packer keeps both its images across a warm retrain and sends them as the first two new flits after the link-up, so the monitor lets those two carry up to the largest cap of the sessions they may have been packed in. Its old rule ended the allowance at the first new flit within the cap and failed `replay_axi` at 50 bit errors per million (seeds 145, 156 and 162) after CRC retrains from x16 to x8 and back, because the closed image can be within the cap when its slots are full while the open image behind it holds up to 8 messages. The old stimulus, rerun on the current PHY model, failed the old rule on seeds 153 and 154 of 143 to 162 (die B sent a closed image of 4 messages and then an open one of 7 packed at x8) and passes with the new one. A probe in a copy of `ag_flit_pack` saw no message placed into an image already at the cap of the current width in those runs. A flit packed over the new cap would go unseen if it were one of those two flits, and no test in `TB_TESTS` takes the link from x8 back to x16 under this traffic. | No. The pacing rule, which the monitor checks, keeps the receiver at one message per cycle. A test gap. |
| `det_widen_x4` never reaches its case, so it is in `TB_KNOWN_FAIL` | The test widens from x4 to x16 sixteen times under full flagged and one-slot traffic from die B and fails because die B's stream window was never seen shut by the pacing of a flit from x4 while its acceptance was open, so it does not show the fix of D2 at x4. `det_widen_x8` reaches the case (48 cycles in 16 widenings) with every beat exact. Why the x4 run misses it (die B's replay after the widening may end before it is synced) was not worked out. | No. A test gap. |
| `DET_N` of 24 needs a well-matched link at x16 | The trained minimum is D + r + 17 at x16. On a one-cycle wire it is 24 when the latest lane has at most 64 UI of skew (`det_min_low_x16`), but 25 with 96 UI, and `det_min_x16` measures 26 on a 2-cycle wire with up to 96 UI. The stage budget in the microarchitecture document lists what could still be merged. | No. A refused `DET_N` keeps its old value. |
| Deterministic mode is refused on long wires at x8 and x4 | With D + r + 21 at x8 and D + r + 29 at x4, `DET_N` of at most 64 is possible up to about a 36-cycle wire at x8 and 28 at x4 (up to the 40-cycle wire at x16). Above that every write of `DET_N` is refused, as the specification requires. | No. |
| One cover point is never hit | `make coverage` lists `ag_flit_pack.KeptFallback` in `COV_KNOWN_MISS` (`dv/coverage/coverage.mk`), so it prints KNOWN-MISS and does not fail the target, and fails it once hit. A flagged stream beat is accepted only for a flit with a free kept slot and is picked before that flit is chosen, so it can meet a flit without kept slots only when the link drops between its acceptance and its pick, deterministic mode is switched off before the link comes back, no flit is left to resend, and the open flit is chosen in the cycle the beat is picked. No test arranges this, and it was not shown to be unreachable. Five former cover points are now assertions, argued in the verification document. | No. A coverage gap, not a fault seen. |
| The stream's acceptance window still depends on the kept pick of the same cycle | The window that `ag_stream` registers as its acceptance for the next cycle (`det_slot_o` of `ag_flit`) counts the flagged beat placed in the same cycle, so one path runs from the stream queue head through the kept pick of `ag_arb`, the packer's free kept slots and `ag_flit`'s compare back into `ag_stream`. Computing the window a cycle ahead would open it a cycle earlier and lengthen the deterministic path by a cycle. The layout cuts now budget the loop to the period (`PNR_KEPT_1` and `PNR_KEPT_2`, layout section of the synthesis notes). Measured: `make synth` of commit 094b978 gives the whole path +1,172.9 ps at WC before placement (33 levels), leaving the packer at 1,665.8 ps and `ag_flit` at 1,766.2 ps. After global routing `ag_flit_pack` meets `next_free_o` at 2,400 ps with +98.5 ps from `pick_kept_i` and +0.3 ps worst (from `keep_i`). `ag_stream` had +239.2 ps from `det_slot_i` after placement and stopped in clock tree synthesis, and `ag_arb` was still in global placement (next row), so no cut of the loop has finished layout and `ag_flit`'s compare is timed by `make synth` only. | Not before placement. A setup failure after layout could accept a beat that finds no kept slot. |
| Layout has finished on four small cuts only | `make pnr` finished `ag_det_bound`, `ag_sideband` and `ag_time` (RTL 10a4bb8) and `ag_wrr` (RTL bc3e4df, +113.1 ps at WC, +46.5 ps hold at BC) with every net routed, no DRC violation and no negative slack. This release's `ag_flit_pack` run reached global routing with +0.3 ps at WC and +48.1 ps hold at BC and was stopped in the first detailed routing pass at 19.6 GB, so that the test suite had memory. `ag_stream` stopped in clock tree synthesis: its hold repair reached the flow's buffer limit with 5,112 endpoints in violation and setup was −431.1 ps at `tx_msg_o`, because the port delays are taken from the ideal clock edge while the tree is propagated (found on this cut, which is larger than any that finished; the constraint method was not changed). `ag_arb` (RTL 094b978, 37,905 cells in the flow's synthesis) was stopped in clock tree synthesis: after detailed placement, with ideal clocks, its worst setup was −803.4 ps from `tx_valid_i[5]` to `pick_msg_o[630]` (625 ps budget, 1,428 ps of it buffers and wire across the 680 µm die that its 9,489 ports need) with 1,419 failing endpoints, every one with a port at one end (+242.5 ps between registers, +38.0 ps hold and +231.0 ps removal at BC). Clock tree synthesis then left setup at −1,284.9 ps at `tx_ready_o[4]` (680 endpoints) and its hold repair had grown the area by 21% when it was stopped, the port delay problem of `ag_stream`. So the pick handshake budgets of a cut cannot be met on a die sized for its ports, and the port delays ignore the clock tree; neither method was changed in this release. `ag_regs` (with `det_next_o` from flops) was stopped in detailed routing in the last release, and `ag_rst_sync` stopped in detailed placement on a die too small for it, before the lower bound of the die was added. The 20 other cuts of the list were not run. `ag_train` was not run again, and its best figure is still +864.3 ps at WC after global routing. The own logic of `ag_proto`, `ag_flit`, `ag_lane` and the glue of `ag_top` is in no cut. | Unknown until laid out. |
| `ag_regs` has not finished layout since its deterministic settings were registered | With `det_next_o` leaving from flops (integration commit 0974543), this release's run has +678.3 ps of setup slack at WC and +25.9 ps of hold slack at BC after global routing, and was stopped in detailed routing before it finished. The worst path is now `paddr_i[6]` to a counter flop (18 levels). The last release's run missed setup by 19.9 ps after global routing on the path from `pstrb_i[0]` to `det_next_o[10]`. | Unknown until routed. |
| The survivor of a peer reset could take the reset peer's first acks as its own (fixed) | It can happen. A die cold-starts on entering link-up when it already holds the peer's credit and link-up messages. When the reset die enters link-up later than the survivor by more than the survivor's link-up burst and the sideband delay (a ping lost to a bit error alone delays it by 256 cycles), or when one of its own link-up messages is lost and resent 256 cycles later, its first flits with the up flag, which ack sequence 0, reach the survivor before the survivor's cold start. The survivor took header acks with its own up flag clear, so with its unacked flits spanning the wrap through 0 the drop counts of its cold start came out too low. `ag_flit` now takes such headers only while the receive lanes still take the flits of the lost link, as the specification's Replay section now says. A debug copy that printed every header the gate holds back showed such headers in `reset_b:6209` (14 headers acking sequence 0 on the survivor before its cold start, with its unacked flits across the wrap), `reset_a:6101`, `reset_b:62`, `time_die_reset:415`, `sideband_loss:81` and `linkup_loss:91`, and all of them pass with the gate. `reset_b:6209` also passes without the gate, with the same drop counts, so the held-back acks changed nothing there and no test shows the failure or checks the gate directly. | No. Counters only. |
| A flit tail can go out empty under the round robin | A class that has used its picks is not served while another class with a message and its credits still has picks, even when only the first fits the room left, so the rest of the flit goes out empty and the round continues in the next flit. This is the Arbitration rule that gives shares in proportion to the weights. `wrr_mixed` moves about 0.90 messages per cycle at x16 where the classes alone would fill every slot. A credit link message waits for a flit in which no class with a message and its credits fits, so it is also kept out of such a tail. | No. A rate cost for classes of mixed message lengths. |
| The header return check runs at x16 only | `hdr_credit_x16` judges every new payload flit's header against a lower bound of what its die owes, from the messages the far ports delivered. At x4 the same check never fired on the design before the header offer was kept (seeds 726 and 1 to 6, up to 200,000 cycles, other traffic mixes), so no x4 test was added. The check is switched on only on clean lanes with a short wire, where the sender may choose a payload flit at every choice. | No. A wrong header return delays credits, nothing is lost. |
| An urgent link message in the cycle a spare-room one is dropped is rare | `LinkBackWithTake` of `ag_credit_rx` is hit about once per `link_back` run (none at seed 804), because a spare-room message is picked only while no urgent message is due and is dropped within a few cycles. `link_back` runs on seeds 804, 1804 and 3804 to hit it, so a change of timing can turn it into a miss. | No. |
| An urgent link message beside a chosen flit can carry nothing | When a link message is urgent in the cycle a payload flit is chosen and the header return on offer holds every count owed, the message leaves that return out and carries zeros, and the flit's header returns it. This is the Returns rule, kept from earlier releases. | No. One message place is lost. |
| The receive path's cold-start cases are tested without truncation or a lane cut | The unit bench's `cold_start` test puts a cold start at every cycle around a good, malformed or corrupted flit, but not next to a flit cut short by the next start of flit or by the lanes stopping. These were worked through by reading only. | Unknown. A miss would be one CRC count. |
| `make tb-lint` fails in slang | slang reports 19 identifiers used before their declaration in the testbench, 6 in `dv/tb/ag_tb_mon.sv` and 13 in `dv/tb/ag_tb_phy.sv`, which Verilator accepts. The target is not part of `make ci`. | No. |
| Nak words with wrong lanes are tested in one direction only | `nak_lanes_*` flips bits only in die B's nak words towards die A. The receive lanes of both dies are the same RTL, and the lane testbench checks the vote on its own. The flit-mode bit of markers, now read by the same majority, is checked by the lane testbench (`vote`) and not by a top-level test. | No. A test gap. |
| The wire monitor judges warm link-ups only | The monitor's rule that every flit with the up flag names the restart sequence runs at warm link-ups. After a cold link-up the first flit with the up flag must name 0, and only the replay testbench (`linkup_restart`) checks that. | No. A test gap. |
| The Cold link-up sentence of the AXI4 ports may be one cycle off | Reading `ag_axi_sub` while the specification was corrected suggested that `arready` rises only in the cycle after the last SLVERR beat first appears, where the specification says a new request may be accepted in the cycle that response is taken. This was found by reading and not simulated. | No. |
| Three faults of a broken peer stop a simulation at a design assertion | A payload flit that finds every receive flit buffer busy (the peer broke the pacing rule) fires `ag_flit_recv.PacingKeepsBuffers`, a message that finds its receive store full (the peer broke its credits, or the own credit registers overfill a store) fires `ag_arb.RxNoOverflow`, and a W message whose WLAST disagrees with its burst length fires `ag_axi_mgr.WLastMatches`. The specification gives the outcome of each (dropped and counted as a CRC error, dropped with `ERR_STATUS.rxbuf_overflow`, carried to the far memory), and the hardware behaves so, but a simulation with a faulty peer model stops there. Moving these checks to the sending die was not done. Found by reading. | The first is recovered by replay. The second loses the message. The third gives the far memory a wrong WLAST. |
| `make synth` times the design before placement only | The timing has ideal wires and clocks and no reset tree, recovery and removal are timed only in layout, and high-fanout nets are not buffered yet (an inverter of the cold-start flag of `ag_train` drives 90 loads with a 969 ps slew on the `kept_window` path of commit bc3e4df). Layout has finished four small cuts only. | Unknown until laid out. |
| The synthesized netlist has not passed a top-level test | `make netlist-sim` now places the netlist on die A only and verilates every block of 8,000 cells or more into a library of its own, so no Verilator run needs more than 1.7 GB. Its build on the netlist of commit 10a4bb8 had not finished, so the test was not run. A trial build with only `ag_time` of die A from an older unit netlist, verilated as libraries, stopped on the `CtrlOneSlot` assertion of `ag_flit_send` about 114 cycles after reset, and whether the older netlist or the library wrappers caused it was not found. The reset-from-X run (`make netlist-x`) passed on the netlist of commit 10a4bb8, and no planted fault has shown that either test can fail. | Unknown. |
| A payload word equal to the scrambler output on every active lane ends the receive lanes early | The receive lanes take the first cycle after lock with zero on every active lane, before descrambling, as the end of the peer's words. A payload that matches the scrambler output on all active lanes in one word cycle (64 bytes at x16, 16 at x4) looks the same, so the lanes drop the flit and the die retrains warm. Found by reasoning. | No. Replay resends the flit, and the resent flit meets another scrambler position. |
| The proofs run at small sizes | The round robin is proved with 3 requesters and 2-bit weights (9 and 4 in the product), the credits with 3 classes, a far store of 4 entries and only the head kind. The round robin's bound at the product's sizes (127 takes) and the receive buffer's order and pick bound at 256 entries and 9 classes are checked in simulation only. The sum of credits across the link has no simulation check, because no module sees all of its terms. | No. |
