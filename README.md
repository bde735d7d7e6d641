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
- Lanes: striping at x16, x8 and x4, per-lane scramblers, markers with a flit's notice, nak words, bit
  alignment 0 to 31, 8-word elastic deskew (96 UI), lane reversal, first-K-good lane map, marker error counts
  per lane. The receive lanes end at the peer's first all-zero word, so CRC and marker errors are counted only
  on words the peer sent.
- Flits: packing with the per-width message cap (4, 8, 15), both CRCs and the ack fields regenerated per
  send, control flits with exact launch stamps, idle flits, three receive flit buffers, CRC gate and one
  message per cycle extraction.
- Replay: go-back-N with 8-bit sequence numbers and a 32-flit replay buffer in one-port RAM, cumulative acks
  in every header, nak words and header naks, nak timer, replay timeout, stale-nak guard, pacing of flits
  resent at a wider width, the replay-limit retrain, and replay from the peer's expected sequence after a
  warm retrain, so nothing is lost, duplicated or reordered at a CRC error or a warm retrain. At a cold
  link-up the surviving die counts the stream beats and coherence messages it drops.
- Classes and credits: head and data credits, each kind with reserved credits per class, a shared pool with
  caps and the bubble rule, header credit returns on twelve credit codes, credit link messages, weighted round
  robin. The receive buffer keeps 256 message heads, with a linked list per class, apart from 256 data entries
  of 64 bytes, each store in its own register-file RAM with its own free list.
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
  flits and before a register retrain, and a trained minimum computed at every link-up refuses any `DET_N`
  below it. Late beats are delivered at once and counted. Use case one passes at x16, x8 and x4.

## Build and test

The tools are those of the rtl-flow machine: Verilator 5.052, slang, Yosys with `read_slang`, ccache for the
Verilator builds, and zlib for the testbench's CRC expectations. The test command is `make ci`. Every target
runs under one make job server of `JOBS` slots, all processors unless given, so `make JOBS=2 ci` keeps to two.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/ag_top.f`), waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the whole design, fails on a latch, loop, undriven or multiply driven net |
| `make test-unit` | `ag_lane`, `ag_rxbuf`, `ag_replay` and stream release testbenches |
| `make test-top` | two dies through the PHY model, every top-level test on its fixed seed |
| `make tb-build` | the top-level testbench alone |
| `make mutants-ci` | the planted faults of every unit whose rows are all killed or waived |
| `make mutants` | every planted fault in `dv/mutants/table.tsv` |
| `make drain-check` | a launch one flit time late planted in a copy, which must fail `det_min_x16` on the drain assertion (outside CI) |
| `make model` | the Murphi replay models (outside CI, needs rumur) |
| `make synth` | synthesis of `ag_top` on ASAP7 at 320 MHz and timing before placement (outside CI, needs OpenROAD-flow-scripts in `FLOW_HOME`) |
| `make ci` | lint, elab, test and mutants-ci in one run, each test and fault a target of its own, longest first |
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
| One-slot request class alone at x8, x4, 40-cycle wire | none set | 0.937, 0.763 | `make test-top` (rate_x8, rate_x4) |
| Coherence classes (30% with data) at x16 with one class stalled at the far die, 40-cycle wire | at least half the rate before the stall | response stalled: request 0.328 to 0.318, snoop 0.329 to 0.318 per cycle; request stalled: snoop 0.330 to 0.278, response 0.341 to 0.360 | `make test-top` (coh_stall) |
| One-slot coherence classes at x4 with one class stalled at the far die | at least half the rate before the stall | response stalled: request and snoop 0.312 to 0.234; request stalled: snoop 0.312 to 0.214, response 0.312 to 0.244 | `make test-top` (coh_stall_x4) |
| Coherence classes beside a stalled stream | at least half the rate before the stall | x16: 0.188 to 0.210 or more per class; x4: 0.047 to 0.055 or more | `make test-top` (stream_stall, stream_stall_x4) |
| Stream, coherence and AXI classes with the far coherence response port, then the far request port, stalled | at least half the rate before the stall | every class in both directions, checked per 4,000-cycle window | `make test-top` (axi_isolation) |
| AXI reads and writes, streams and coherence classes (30% with data) both ways with W held at the far manager port, 40-cycle wire, default credits | at least half the rate before the stall, per window (2,000 cycles at x16, 4,000 at x4) | every class at 62% or more of its rate before the stall in its worst window at x16 (A>B AR), 68% at x4 (A>B AR). Die B holds at most 113 data entries | `make test-top` (axi_w_stall, axi_w_stall_x4) |
| Goodput with one corrupted flit in about 2,000 and the acks they carried, against the same run without errors | at least 90% | 98.0% (1.911 against 1.950 transfers per cycle, x16, 40-cycle wire), 95.1% while resent flits left at every second flit time | `make test-top` (replay_goodput) |
| Nak decision to the first resent word on the sender's lanes, x16, x8, x4, short wire | round trip + 8: 44, 52, 68 cycles | 34, 34, 35 cycles (worst of 24) | `make test-top` (replay_start_*_short) |
| Nak decision to the first resent word on the sender's lanes, x16, x8, x4, long wire | round trip + 8: 120, 128, 143 cycles | 72, 76, 77 cycles (worst of 24) | `make test-top` (replay_start_*_long) |
| Nak decision to the first resent word with the nak word held behind a sync flit, x16, x8, x4, short wire | round trip + 8: 44, 52, 68 cycles | 38, 42, 51 cycles (worst of 21, 26, 23 held samples) | `make test-top` (replay_hold_*_short) |
| Nak decision to the first resent word with the nak word held behind a sync flit, x16, x8, x4, long wire | round trip + 8: 120, 128, 142 cycles | 76, 84, 93 cycles (worst of 22, 22, 19 held samples) | `make test-top` (replay_hold_*_long) |
| Transfers lost, duplicated or reordered under bit errors, across warm retrains and through replay, with stream, coherence and AXI traffic | none | none | `make test-top` (replay_*, retrain, axi_retrain) |
| Messages in back-to-back full flits at x16, x8, x4 | 4, 8, 15 | 4 (2,246 in a row), 8 (1,122 in a row), 15 | `make test-top` (msgmax_*) |
| AXI transactions outstanding at a peer reset, completed with SLVERR in acceptance order | 32 reads and 32 writes | 32 and 32 | `make test-top` (axi_peer_reset) |
| Cold link-up from reset | none set | 1,290 to 1,426 cycles | `make test-top` (link_*, lanes) |
| Lane deskew | 96 UI | 224 UI by construction, 0 to 96 UI run | `make test-unit` (lane_skew), `make test-top` (lanes) |
| Lane lock in align mode | 256 cycles | 97 to 98 cycles | `make test-unit` (lane_*) |
| Receive store drain of 256 entries with every class ready | one read per cycle | 257 cycles | `make test-unit` (rxbuf_fill) |
| Every flagged stream beat presented exactly `DET_N` cycles after its acceptance, at `DET_N` equal to the trained minimum on the shortest wire, full-rate stream, reverse AXI and coherence responses, x16, x8, x4 | every beat exact, at most the share per flit time, reverse R, B and coherence responses progress | N = 32, 38, 50: 12,799, 6,746 and 3,817 beats, all exact, 2.00 beats per flit, reverse traffic in every 2,000-cycle window | `make test-top` (det_min_x16, det_min_x8, det_min_x4) |
| Use case one: 500 retrains with skew, wire delay (2 to 40 cycles) and lane repair drawn once per retrain for both directions, N drawn from the trained minimum to 64, saturating stream one way and AXI and stream the other | every latency equal to N, N below the minimum refused | x16: trained minimum 32 to 70, 427 of the 501 link-ups in deterministic mode, 74 refused every N, 107,982 beats of the saturating stream all exact. x8: 37 to 76, 340 and 161, 43,546 beats all exact. x4: 49 to 88, 202 and 299, 13,296 beats all exact. The reverse stream's beats still in flight when the far die starts a register retrain arrive late and are counted in `CNT_LATE`, as the specification allows (x16: 4,055 of 35,028), and every other reverse beat is exact | `make test-top` (det_x16, det_x8, det_x4) |
| Trained minimum, D the one-way delay and r bit 0 of the round trip | none set (`DET_N` 24 to 64) | D + r + 20, 26 and 38 at x16, x8 and x4. At most 64 up to about a 34-cycle wire at x16, 28 at x8 and 16 at x4. Worst acceptance-to-far-message time within 1 to 3 cycles of the bound | `make test-top` (det_send_x16, det_send_x8, det_send_x4) |
| Both time counters after sync and after every retrain, equal delays both ways, x16, x8 and x4 | within one cycle | equal (worst difference 0) over 100 retrains, counters 1,276 cycles apart before the first sync | `make test-top` (time_retrain) |
| Counter difference with unequal delays | half the asymmetry | as predicted, for example 2 cycles at 10 and 7 cycles | `make test-top` (time_asym) |
| Sync after a corrupted sync flit | retry 1,024 cycles after the launch | resent 1,032 cycles after the corruption, one slave step, every flagged beat exact afterwards | `make test-top` (time_sync_crc) |
| Replay message model, pipeline model | under five minutes each | 2.4 M states in 79 s and 4.6 M states in 175 s on four threads, every variant finds its counterexample | `make model` |
| Worst setup slack at the slow corner (WC), before placement | 0 ps or more at 3,125 ps | +391.2 ps, no failing endpoint (whole design with the time unit, before the fixes of the last two releases, see the known issues) | `make synth` |
| Cells and area after synthesis | none set | 515,311 cells with 28 RAM macros, 78,272 um² (same design) | `make synth` |
| Top-level testbench build on 8 cores | at most 4 minutes | 137 s inside `make ci`, beside the unit benches, elaboration and a synthesis run | `make ci` (tb-build) |
| `make ci` on 8 cores | aim 10 minutes, at most 15 | 14 min 21 s for `bash .ci/run` in a fresh clone on an otherwise idle machine (15 min 1 s in the run before, with the older run-time order and a synthesis run beside it) | `make ci` |
| `make ci` on 2 cores | well inside 120 minutes | 45 min 25 s, all passing, for `bash .ci/run` held to two cores in a fresh clone of the tree before the last replay fix (the other six cores ran a synthesis run and other builds) | `make ci` |

`make test-top` runs 106 tests and `make test-unit` 46, which all passed in the last `bash .ci/run`, with no known failures. `make mutants-ci` now holds the rows of every unit and gave 29 killed, 3 proved and 2 waived.

## Planted faults

The faults in `dv/mutants/table.tsv` are deliberate test bugs. They are drawn by `dv/mutants/draw.sh` and
committed before any run. `dv/mutants/run.sh` applies each one to its own copy of the tree, all copies taken
from one snapshot, and runs the make target or the single top-level test named in its row
(`test-top:NAME:SEED`). The old text of a row is searched in its file, blanks compared loosely, and the
occurrence nearest the recorded line is taken, so rows survive moved lines and reformatting. A row whose text
is gone, or found twice at the same distance, is reported as such and fails the target.

- A kill is a FAIL line from the test, the testbench's cycle watchdog included. A failed build or a wall-clock
  time-out is not a kill, and neither passes silently.
- Every test a row names must pass on the copy without a fault first.
- The fault builds share a compiler cache (ccache) and compile each generated C++ file on its own, so a copy
  recompiles only the files its fault changed (78 to 81 percent of the compiles came from the cache).
- A survivor is either killed by a new or sharper test or proved equivalent with `dv/mutants/prove.sh`, by
  eqy or, for a changed reset value, by a SymbiYosys miter that starts both versions in reset. A proved row
  names `prove` as its test. At most two rows are waived in `dv/mutants/waivers.tsv`, each with its reason.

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

## Known issues

Each line is a test that fails, a target that is missed, a feature not built yet or a weakness found.

| Item | Reason |
| --- | --- |
| Deterministic mode is refused on long wires | The trained minimum is D + r + 20, 26 and 38 cycles at x16, x8 and x4, so `DET_N` of at most 64 is possible only up to about a 34-cycle wire at x16, 28 at x8 and 16 at x4. Above that every write of `DET_N` is refused, as the specification requires. |
| Coverage and formal targets are not built | Once every unit runs at the top level the requirements add a coverage target (90% of lines and branches, every exclusion with a reason, and the test plan's cover points) and a formal target (SymbiYosys proofs of ordering, nothing lost or duplicated and progress, each property also as SVA). Neither exists. The only formal runs are the equivalence proofs of three planted faults. |
| Layout has not been run and the synthesized netlist has not been simulated | There is no `make pnr` yet (placement and routing at both corners with port delays), and no top-level test or reset-from-X run of the netlist. |
| A payload word equal to the scrambler output on every active lane ends the receive lanes early | The receive lanes take the first cycle after lock with zero on every active lane, before descrambling, as the end of the peer's words, so error counts stop at the peer's last word. A payload that matches the scrambler output on all active lanes in one word cycle (64 bytes at x16, 16 at x4) looks the same. The lanes then drop their lock and the flit, and the die retrains warm, so replay resends the flit and nothing is lost. The resent flit meets a scrambler position set by the timing after the link-up, not by the payload. Found by reasoning, not by a test. |
| An ack that reaches `ag_replay` in the cycle before the cold start is not counted | A header or nak word still in the replay unit's input register when the cold start comes is dropped, and the drop walk uses the oldest sequence from before it, so the survivor of a peer reset can count one flit's transfers as dropped that the peer had received. Found by reading, not by a test. |
| Synthesis is before placement and misses the fixes of the last two releases | The last complete `make synth` run (+391.2 ps at WC) is of the whole design before the lane receive offset, the acceptance closures after a retrain, the pattern-test window, the receive lanes' flit-mode drain, the early reads of resent flits (1,024 more flops), the register-write acceptance logic and the new default data cap. A run of this release stopped after 72 minutes in the flow's memory report step, which failed to parse the JSON file it reads, and there was no time to repeat it. The drain adds a decode of `ag_train`'s mode output before its register in `ag_lane`, and the acceptance logic a compare of the APB write data against the trained minimum, neither timed yet. The same holds for the zero test of the end of the peer's words in `ag_lane_destripe` (16 compares of 32 bits ahead of the control stage's data flag) and the transmit mode decode in `ag_lane`. Synthesis times with ideal wires and clocks, so its slack is optimistic. Recovery and removal at the asynchronous resets are not timed until the reset tree exists. |
| The pick handshake between `ag_proto`, `ag_arb` and `ag_flit` is combinational across the unit boundaries | The rest of the boundaries are registered. In the last `make synth` run it was not among the ten worst paths between registers, so its slack at WC before placement is above +1,604 ps. |
| `make ci` takes about 14 minutes on 8 cores against the ten-minute aim | With the planted faults of `ag_train` and `ag_axi` added to `make mutants-ci`, each fault of those units rebuilds most of the top-level testbench (the compiler cache helps little there), and the longest rows (M06, M02, M19) take 5 to 7 minutes each. The figure stays under the 15-minute limit. |
