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
| `make mutants-ci` | the planted faults of the units whose own tests pass |
| `make model` | the Murphi replay models (outside CI, needs rumur) |
| `make ci` | the test command: lint, elab, test and mutants-ci |

## Measured results

Figures from the runs named in the last column, on fixed seeds with the PHY model's random skew (up to 96 UI),
wire delay and lane faults.

| Figure | Target or bound | Measured | Make target |
| --- | --- | --- | --- |
| Stream goodput at x16 | 3 beats per flit, 122.88 Gb/s | 0.750 beats per cycle, 122.86 Gb/s | `make test-top` (goodput_x16) |
| One-slot messages per cycle at x16, x8, x4, the three coherence classes together, 40-cycle wire, default credits | 1.0, 1.0, 0.9375 | 1.000, 1.000, 0.938 | `make test-top` (rate_x16, rate_x8, rate_x4) |
| One class alone at x16, 40-cycle wire, default credits: one-slot request, five-slot snoop with data, stream | 1.0, 0.75, 0.75 | 1.000, 0.750, 0.750 | `make test-top` (rate_x16) |
| One-slot request class alone at x8, x4, 40-cycle wire, default credits | none set | 0.900, 0.710 | `make test-top` (rate_x8, rate_x4) |
| Coherence classes (30% with data) at x16 with one class stalled at the far die, 40-cycle wire | at least half the rate before the stall | response stalled: request 0.329 to 0.371, snoop 0.327 to 0.374 per cycle; request stalled: snoop 0.330 to 0.352, response 0.342 to 0.397 (lowest window) | `make test-top` (coh_stall) |
| Coherence classes (all with data) beside a stalled stream at x16, 40-cycle wire | at least half the rate before the stall | request 0.188 to 0.247, snoop 0.188 to 0.228, response 0.187 to 0.251 per cycle (lowest window) | `make test-top` (stream_stall) |
| Far stores with every coherence port stalled, default credits | three coherence reservations plus the pool | 232 heads and 232 data entries (all with data), 232 and 0 (none with data), on both dies | `make test-top` (coh_data_mix) |
| Messages in back-to-back full flits at x16, x8, x4 | 4, 8, 15 | 4 (2,246 in a row), 8 (1,121 in a row), 15 | `make test-top` (msgmax_*) |
| Cold link-up from reset | none set | 1,210 to 1,384 cycles | `make test-top` (link_*) |
| Relink after one die's reset | none set | 1,269 to 1,314 cycles | `make test-top` (reset_a, reset_b) |
| Lane deskew | 96 UI | 224 UI by construction, 0 to 96 UI run | `make test-unit` (lane_skew), `make test-top` (lanes) |
| Lane lock in align mode | 256 cycles | 97 to 98 cycles | `make test-unit` (lane_*) |
| Receive store drain of 256 entries with every class ready | one read per cycle | 257 cycles | `make test-unit` (rxbuf_fill) |
| Planted faults of ag_lane and ag_rxbuf | all killed or proved equivalent | 5 killed, 1 waived as equivalent | `make mutants-ci` |
| Replay message model, pipeline model | under five minutes each | 2.4 M states in 60 s, 3.1 M states in 93 s | `make model` |

`make test-top` runs 39 tests: 36 pass and the 3 listed below fail. `make test-unit` runs 21 tests, which all
pass. Synthesis and timing have not been run yet.

## Known issues

Each line is a test that fails, a target that is missed, a feature not built yet or a weakness found.

| Item | Reason |
| --- | --- |
| `coh_data_mix` fails (known failure in `make test-top`): after a cold link-up into small credits (head reserved 2, cap 16, pool 40, data reserved 1, cap 6, pool 10) the wire monitor sees payload flits with no message and no header credit, 9 in 30,000 cycles | The specification has payload flits carry messages, a credit return or both. None appear with the default credits. Not fixed yet. |
| Replay is not built | A flit that fails its CRC is dropped and its messages and credit return are lost. A warm retrain also loses the flits in flight, which the `retrain` test allows for until replay lands. The Murphi models of the replay protocol and pipeline are done (`make model`). |
| Deterministic latency and time sync are not built | `time_o` counts cycles from reset. The sync, the release FIFO and N are later work. The packer's second flit image lengthens the worst pick-to-launch time to 10B + 2 + m cycles, which the latency bounds must include. |
| `axi_retrain` fails (known failure in `make test-top`): a warm retrain after a few corrupted flits stops on a tracker assertion of the AXI ports | Until replay is built, the AXI messages in lost flits are lost and the outcome at the ports is not specified, so the test waits for replay. |
| `axi_goodput` fails (known failure in `make test-top`): mixed AXI and stream traffic at x16 reaches 0.681 five-slot messages per cycle A to B against 0.75 in the rate table | About one payload flit in four carries a credit link message in place of a third data message, although the spare-room and urgency rules should rarely send one. Not decided yet. |
| The pick handshake between `ag_proto`, `ag_arb` and `ag_flit` is combinational across the unit boundaries | The rest of the boundaries are registered. A pre-layout estimate gave 860 ps of slack on it. Synthesis of the whole design has not been run. |
| Planted faults of the units tested only at the top level are drawn but not run | Each needs a testbench build, so they run in `make mutants`, outside CI. |
| CI takes longer than its ten-minute aim | A full `bash .ci/run` took 29 minutes on 8 cores, about 15 of them compiling one large generated C++ function of the top-level testbench. |
| Transfers lost in flight at a die reset are counted by neither die | `CNT_DROPPED` and `CNT_COH_LOST` count only what the sender's queues drop. |
| The replay models read the nak request to `ag_lane` as a level sampled at insertion | `ag_lane` takes a one-cycle request and keeps the newest sequence. The two are reconciled when replay lands. |
