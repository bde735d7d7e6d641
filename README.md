# Aragonite-D2D

Aragonite-D2D is a die-to-die adapter in SystemVerilog. Two identical `ag_top` instances, one per die, face
each other through 16 data lanes plus 2 spares of 32 bits each way and a 64-bit sideband, on one 320 MHz
clock. Traffic travels in 256-byte flits of fifteen 16-byte slots with a CRC-32 over each half.

```
 protocol ports                                                                  16+2 lanes
 AXI4-Stream   +----------+ class  +---------+ picks  +---------+ beats  +---------+ 32 bits
 coherence x3  | ag_proto |------->| ag_arb  |------->| ag_flit |------->| ag_lane |=========>
 AXI4 x2       |          |<-------| credits |<-------| CRC,    |<-------| deskew, |<=========
 <------------>+----------+ queues | rx buf  | msgs   | framing |        | repair  |
                                   +---------+        +---------+        +---------+
                                        ^ cold start      ^ control flits     ^ mode, maps
 APB4, irq     +----------+ config +----------+-----------+-------------------+
 sideband <--->| ag_regs  |<------>| ag_train |
               +----------+        +----------+
```

The specification is `doc/interface.rst`, the unit design is `doc/microarchitecture.rst`, the review of the
plan is `doc/design_review.rst`, and the replay protocol models are described in `doc/replay_model.rst`.
The C register header is `sw/ag_regs.h`.

## Features that work

- Link training over the sideband: cold flag handshake, per-lane pattern test with lane numbers, reversal
  detection, repair of up to two lanes at x16 and degrade to x8 or x4, width capped by either die, deskew
  lock, round trip by ping and echo, link-up handshake with the credit advertisement, and the commit rule that
  keeps both dies' cold and warm decisions equal when a sideband message is lost. Retrain on CRC and marker
  thresholds, register and peer request, back-off and retry, cold after repeated failure.
- Lanes: striping at x16, x8 and x4, per-lane scramblers, markers with a flit's notice, nak words with a
  hold, bit alignment 0 to 31, 8-word elastic deskew (96 UI), lane reversal, first-K-good lane map, marker
  error counts per lane.
- Flits: packing with the per-width message cap (4, 8, 15), both CRCs and the ack fields regenerated per
  send, control flits with exact launch stamps, idle flits, three receive flit buffers, CRC gate and one
  message per cycle extraction. Payload flits carry sequence numbers. A flit that fails its CRC is counted
  and dropped.
- Classes and credits: head and data credits, each kind with reserved credits per class, a shared pool with
  caps and the bubble rule, header credit returns and credit link messages, weighted round robin. The receive
  buffer keeps 256 message heads, with a linked list per class, apart from 256 data entries of 64 bytes, each
  store in its own register-file RAM with its own free list.
  message per cycle extraction. A flit that fails its CRC is counted and dropped.
- Replay: go-back-N with 8-bit sequence numbers and a 32-flit replay buffer in one-port RAM, cumulative acks
  in every header, nak words and header naks, nak timer, replay timeout, stale-nak guard, pacing of flits
  resent at a wider width, the replay limit retrain, and replay from the peer's expected sequence after a
  warm retrain. At a cold link-up the messages of unacked flits are counted in `CNT_DROPPED` and
  `CNT_COH_LOST`.
- Classes and credits: reserved credits per class, the shared pool with caps and the bubble rule, header
  credit returns and credit link messages, weighted round robin, the 128-entry shared receive buffer with a
  linked list per class.
- AXI4-Stream in and out, and the coherence request, snoop and response ports, with the cold link-up rules
  (cut stream packets are ended with an abort beat and never merged).
- AXI4 subordinate and manager ports (512-bit data, 8-bit IDs, every burst type and size passed through) with
  32 reads and 32 writes tracked in acceptance and ID order. A warm retrain keeps every tracker. A cold
  link-up, or a link down for good, completes what is outstanding with SLVERR in acceptance order. The manager
  port shows W beats only after their AW, finishes owed bursts with zero strobes and drains stale responses.
- APB registers for control, status, thresholds, weights, protocol enables, credits (held pending until a
  cold link-up), counters including the AXI abort counts, interrupts, time snapshot and the sideband mailbox.
- The time output counts cycles from reset.

The AXI4 subordinate and manager ports hold every valid and ready output low and drive zero. Deterministic
latency and time sync are not built yet (see the known issues).
Replay, deterministic latency and time sync are not built yet (see the known issues).

## Build and test

The tools are those of the rtl-flow machine: Verilator 5.052, slang, Yosys with `read_slang`, and zlib for the
testbench's CRC expectations.

| Command | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/ag_top.f`), waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the whole design, fails on a latch, loop, undriven or multiply driven net |
| `make test-unit` | `ag_lane` and `ag_rxbuf` testbenches |
| `make test-top` | two dies through the PHY model, every top-level test on its fixed seed |
| `make tb-build` | the top-level testbench alone |
| `make mutants-ci` | the planted faults of every unit whose rows are all killed or waived |
| `make mutants` | every planted fault in `dv/mutants/table.tsv` |
| `make model` | the Murphi replay models (outside CI, needs rumur) |
| `make synth` | synthesis of `ag_top` on ASAP7 at 320 MHz and timing before placement (outside CI, needs OpenROAD-flow-scripts in `FLOW_HOME`), see `doc/synthesis.rst` |
| `make ci` | the test command: lint, elab, test and mutants-ci |

## Measured results

Figures from the runs named in the last column, on fixed seeds with the PHY model's random skew (up to 96 UI),
wire delay and lane faults. A 40-cycle wire is the longest the specification allows: 40 cycles to the least
delayed lane, with the other lanes' skew on top.

| Figure | Target or bound | Measured | Make target |
| --- | --- | --- | --- |
| Stream goodput at x16 | 3 beats per flit, 122.88 Gb/s | 0.750 beats per cycle, 122.86 Gb/s | `make test-top` (goodput_x16) |
| One-slot messages per cycle at x16, x8, x4, the three coherence classes together, 40-cycle wire, default credits | 1.0, 1.0, 0.9375 | 1.000, 1.000, 0.937 | `make test-top` (rate_x16, rate_x8, rate_x4) |
| One class alone at x16, 40-cycle wire, default credits: one-slot request, five-slot snoop with data, stream | 1.0, 0.75, 0.75 | 1.000, 0.750, 0.750 | `make test-top` (rate_x16) |
| One-slot request class alone at x8, x4, 40-cycle wire, default credits | none set | 0.937, 0.763 | `make test-top` (rate_x8, rate_x4) |
| Coherence classes (30% with data) at x16 with one class stalled at the far die, 40-cycle wire | at least half the rate before the stall | response stalled: request 0.328 to 0.318, snoop 0.329 to 0.318 per cycle; request stalled: snoop 0.330 to 0.278, response 0.341 to 0.360 (lowest window) | `make test-top` (coh_stall) |
| One-slot coherence classes at x4 with one class stalled at the far die, 40-cycle wire | at least half the rate before the stall | response stalled: request and snoop 0.312 to 0.228; request stalled: snoop 0.312 to 0.214, response 0.312 to 0.244 (lowest window) | `make test-top` (coh_stall_x4) |
| Coherence classes (all with data) beside a stalled stream, 40-cycle wire | at least half the rate before the stall | x16: request 0.187 to 0.237, snoop 0.188 to 0.212, response 0.188 to 0.251 per cycle; x4: each 0.047 to 0.055 (lowest window) | `make test-top` (stream_stall, stream_stall_x4) |
| Far stores with every coherence port stalled, default credits | three coherence reservations plus the pool | 232 heads and 232 data entries (all with data), 232 and 0 (none with data), on both dies | `make test-top` (coh_data_mix) |
| Messages in back-to-back full flits at x16, x8, x4 | 4, 8, 15 | 4 (2,246 in a row), 8 (1,121 in a row), 15 | `make test-top` (msgmax_*) |
| Cold link-up from reset | none set | 1,210 to 1,384 cycles | `make test-top` (link_*) |
| Relink after one die's reset | none set | 1,269 to 1,314 cycles | `make test-top` (reset_a, reset_b) |
| Lane deskew | 96 UI | 224 UI by construction, 0 to 96 UI run | `make test-unit` (lane_skew), `make test-top` (lanes) |
| Lane lock in align mode | 256 cycles | 97 to 98 cycles | `make test-unit` (lane_*) |
| Receive store drain of 256 entries with every class ready | one read per cycle | 257 cycles | `make test-unit` (rxbuf_fill) |
| Top-level testbench build on 8 cores | at most 4 minutes | 95 s (load average 7 to 11 from other builds) | `make JOBS=8 tb-build` |
| CI on 8 cores | aim 10 minutes, at most 15 | 12.8 minutes with load average 5 to 10 from other builds (aim missed, see known issues) | `make JOBS=8 ci` |
| Planted faults of ag_lane | all killed or proved equivalent | 4 killed, 1 waived as equivalent | `make mutants-ci` |
| Planted faults of ag_flit, ag_arb (ag_wrr, ag_credit), ag_proto and ag_regs | all killed or proved equivalent | 9 killed, 1 waived as equivalent | `make mutants-ci` |
| Planted faults of ag_train | all killed or proved equivalent | 4 killed, 2 survived (M09, M19, see known issues) | `make mutants` |
| Replay message model, pipeline model | under five minutes each | 2.4 M states in 60 s, 3.1 M states in 93 s | `make model` |
| Worst setup slack at the slow corner (WC), before placement | 0 ps or more at 3,125 ps | +525.5 ps, no failing endpoint | `make synth` |
| Cells and area after synthesis | none set | 350,329 cells with 10 RAM macros, 50,424 um² | `make synth` |

`make test-top` runs 27 tests, which all pass. `make test-unit` runs 21 tests, which all
| Planted faults of ag_lane and ag_rxbuf | all killed or proved equivalent | 5 killed, 1 waived as equivalent | `make mutants-ci` |
| Transfers lost, duplicated or reordered under bit errors and across a warm retrain | none | none (40 and 6 CRC errors, 27 and 6 replays at x16 and x4; one retrain) | `make test-top` (replay_ber_x16, replay_ber_x4, retrain) |
| Replay message model, pipeline model | under five minutes each | 2.4 M states in 60 s, 3.1 M states in 93 s (all threads); 353 s and 330 s with `--threads 2` at a load of 13 | `make model` |

`make test-top` runs 27 tests: 26 pass and the 1 listed below fails. `make test-unit` runs 21 tests, which all
`make test-top` runs 39 tests: 36 pass and the 3 listed below fail. `make test-unit` runs 21 tests, which all
pass. Synthesis and timing have not been run yet.
`make test-top` runs 25 tests: 24 pass and the 1 listed below fails. `make test-unit` runs 21 tests, which all
pass. The synthesis figures are from the design before the receive buffer was split into head and data
stores (see the known issues).

## Planted faults

The faults in `dv/mutants/table.tsv` are drawn by `dv/mutants/draw.sh` and committed before any run.
`dv/mutants/run.sh` applies each one to its own copy of the tree, all copies taken from one snapshot, and runs
the make target or the single top-level test named in its row (`test-top:NAME:SEED`). The old text of a row is
searched in its file and the occurrence nearest the recorded line is taken, so rows survive moved lines. A row
whose text is gone, or found twice at the same distance, is reported as such and fails the target.

- A kill is a FAIL line from the test, the testbench's cycle watchdog included. A failed build or a wall-clock
  time-out is not a kill, and neither fails silently.
- Every test a row names must pass on the copy without a fault first.
- The fault builds share a compiler cache (ccache) and compile each generated C++ file on its own, so a copy
  recompiles only the files its fault changed. In a run of the 16 top-level rows 81 percent of the compiles
  came from the cache.
- A survivor is either killed by a new or sharper test or proved equivalent with `dv/mutants/prove.sh` (eqy)
  and listed in `dv/mutants/waivers.tsv` with its reason, two at most.

| Row | Unit | Result | Test |
| --- | --- | --- | --- |
| M01 | ag_regs | killed | marker_count |
| M02 | ag_train | killed | retrain |
| M03 | ag_wrr | killed (grant assertion) | link_x16 and every other test |
| M06 | ag_flit | killed | link_x16 and every other test |
| M08 | ag_proto | killed | link_x16 and every other test |
| M09 | ag_train | survived | none (known issues) |
| M10 | ag_train | killed | align_wait |
| M11 | ag_train | killed | link_x8, lanes seed 15, linkup_loss, marker_count |
| M13 | ag_flit | killed | link_x16 and every other test |
| M15 | ag_flit | killed | link_x16 and every other test |
| M16 | ag_wrr | killed | lanes and the message rate tests |
| M17 | ag_credit | waived, proved equivalent with eqy | |
| M19 | ag_train | survived | none (known issues) |
| M20 | ag_train | killed | link_x16 and every other test |
| M21 | ag_flit | killed | link_x16 and every other test |
| M22 | ag_flit | killed | link_x16 and every other test |

## Known issues

Each line is a test that fails, a target that is missed, a feature not built yet or a weakness found.

| Item | Reason |
| --- | --- |
| Replay is not built | A flit that fails its CRC is dropped and its messages and credit return are lost. A warm retrain also loses the flits in flight, which the `retrain` test allows for until replay lands. The Murphi models of the replay protocol and pipeline are done (`make model`). |
| `coh_data_mix` fails (known failure in `make test-top`): after a cold link-up into small credits (head reserved 2, cap 16, pool 40, data reserved 1, cap 6, pool 10) the wire monitor sees payload flits with no message and no header credit, 9 in 30,000 cycles | The specification has payload flits carry messages, a credit return or both. None appear with the default credits. Not fixed yet. |
| Resent flits leave at every second flit time at x16 | The replay buffer has one port, and a flit is staged in four reads plus one cycle, one cycle more than a flit time at x16. At x8 and x4 they leave back to back. Replays are rare, so goodput is hardly affected. |
| `reset_b` fails (known failure in `make test-top`): die A counts 86 coherence messages in `CNT_COH_LOST` where the counting rule of the reset table gives 87 | One message fewer than the rule, which fits a message left in `ag_arb`'s output stage (next line). `reset_a` matches the rule on its seed. |
| A message in `ag_arb`'s output stage at a cold link-up is dropped without a count | The specification counts every stream beat and coherence message that left the transmit queue and was not acknowledged. `ag_flit` counts the packer images and the unacked flits, but sees the arbiter's stage only through `pick_valid`, which is low while the link is down. An output of the stage's valid bit from `ag_arb` is needed. |
| The nak word wait behind a control flit's stamp hold is not reachable at the top level | While up a die sends control flits only as echoes, and no die pings while up. The hold was cut to the cycles from the flit choice to its launch and is covered by assertions in `ag_flit_send`. |
| Deterministic latency and time sync are not built | `time_o` counts cycles from reset. The sync, the release FIFO and N are later work. The packer's second flit image lengthens the worst pick-to-launch time to 10B + 2 + m cycles, which the latency bounds must include. |
| `axi_retrain` fails (known failure in `make test-top`): a warm retrain after a few corrupted flits stops on a tracker assertion of the AXI ports | Until replay is built, the AXI messages in lost flits are lost and the outcome at the ports is not specified, so the test waits for replay. |
| `axi_goodput` fails (known failure in `make test-top`): mixed AXI and stream traffic at x16 reaches 0.681 five-slot messages per cycle A to B against 0.75 in the rate table | About one payload flit in four carries a credit link message in place of a third data message, although the spare-room and urgency rules should rarely send one. Not decided yet. |
| The pick handshake between `ag_proto`, `ag_arb` and `ag_flit` is combinational across the unit boundaries | The rest of the boundaries are registered. A pre-layout estimate gave 860 ps of slack on it. Synthesis of the whole design has not been run. |
| Planted fault M05 of `ag_rxbuf` no longer applies (`make mutants-ci` reports it as line-gone) | Its line went with the rewrite of the receive buffer into head and data stores. `ag_rxbuf` has no planted fault in CI until new rows are drawn. |
| The pick handshake between `ag_proto`, `ag_arb` and `ag_flit` is combinational across the unit boundaries | The rest of the boundaries are registered. `make synth` gives it +2,009 ps of slack at WC before placement. |
| Timing is known only before placement | `make synth` times with ideal wires and clocks, so its slack is optimistic. Recovery and removal at the asynchronous resets are not timed until the reset tree exists, and the worst hold slack at BC (-1.9 ps, a flop straight into a RAM macro's data pin) waits for the flow's hold repair. The figures were taken before the head and data store merge. A run on the merged design was stopped unfinished because Yosys alone takes over an hour on the shared machine. Layout has not been run. |
| Planted faults of the units tested only at the top level are drawn but not run | Each needs a testbench build, so they run in `make mutants`, outside CI. |
| CI takes longer than its ten-minute aim | A full `bash .ci/run` took 29 minutes on 8 cores, about 15 of them compiling one large generated C++ function of the top-level testbench. |
| Two planted faults of ag_train survive, so its rows stay out of `make mutants-ci` | M09 lengthens the pattern test window by one cycle. The window opens at a point inside the die that the testbench cannot see, and a wrong word just before it can also fail a lane through its alignment, so no test measures the window length yet. M19 adds an iteration past the last lane to the lane-count loop, which only reads beyond the mask and leaves the counts unchanged in simulation. It is not waived because the two waivers are taken by M17 and M18. |
| `make ci` misses its ten-minute aim: 12.8 minutes on 8 cores | Lint and elaboration took 2.4 minutes, the unit benches and the top-level build 2.6, the top-level tests 14 s and the planted faults 7.6, of which the fault-free build that seeds the compiler cache and checks each named test is about half. The run shared the machine with other builds (load average 5 to 10). An earlier run at load average 9 to 22 took 27.7 minutes. |
| Transfers lost in flight at a die reset are counted by neither die | `CNT_DROPPED` and `CNT_COH_LOST` count only what the sender's queues drop. |
| The replay models read the nak request to `ag_lane` as a level sampled at insertion | `ag_lane` takes a one-cycle request and keeps the newest sequence. The two are reconciled when replay lands. |
