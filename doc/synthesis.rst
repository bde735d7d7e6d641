Synthesis and timing
====================

We synthesize the whole ``ag_top`` with the stock OpenROAD flow scripts on ASAP7 (RVT cells) and time the
netlist before placement, so that long paths show up while the RTL is still easy to change. The flow reads
``rtl/ag_top.f`` through the slang front end and maps it with ABC at the 3,125 ps period. Synthesis is
hierarchical and keeps every module's boundary (``SYNTH_HIERARCHICAL = 1`` and
``SYNTH_MINIMUM_KEEP_SIZE = 0``), so that the statistics give each unit's own cells and area. OpenROAD links
the netlist flat for timing. Setup is timed at the slow corner (WC, SS library at 0.63 V and 100 C) and hold
at the fast corner (BC, FF library at 0.77 V and 25 C).

Running it
----------

``make synth`` needs OpenROAD-flow-scripts in ``$FLOW_HOME``. It runs the flow's ``synth`` step with
``syn/config.mk`` and ``syn/constraint.sdc``, then ``syn/timing.tcl`` in OpenROAD, then ``syn/report.py``.
The report prints cells, area, flops and macros for every module of ``rtl/ag_top.f`` (summed over its
instances, submodules included) and for the whole design, the slacks, the four named paths below and the
worst paths. It fails when a report, a section, a module of the file list or a named path is missing, when
the module figures do not add up to the design total, and when setup or hold slack is negative. Everything
is written under ``build/syn``, and the timing report is
``build/syn/reports/asap7/ag_top/base/ag_timing.rpt``. The flow uses ``SYN_CORES`` cores (default 4),
although Yosys itself runs on one. ``syn/config.mk`` sets ``TMPDIR=/tmp`` because ABC can hang on a long
temporary path where ``TERM`` is unset.

The flow's rule for the Yosys netlist names two targets, the netlist and its SDC. Under the job server of our
Makefile, make starts that rule twice at once in the same work folder, and we saw two Yosys processes writing
one log. Each writes the memory report (``mem.json``) and then reads it, so one can read the file while the
other rewrites it. That explains an earlier run that stopped in the memory report step on a JSON file it
could not parse, after 72 minutes of two Yosys processes sharing the cores.
``syn/config.mk`` now declares ``.NOTPARALLEL``, so the flow runs one step at a time. The memory report then
passes: 21 inferred memories, the largest the AXI manager's W FIFO of 3,462 bits, all under the flow's
4,096-bit limit.

RAM macros
----------

Arrays over 4,096 bits sit behind ``ag_ram_1p`` and ``ag_ram_1r1w``, which instantiate the platform macros
and tile them by their ``Depth`` and ``Width`` parameters. The flow config lists the LEF and Liberty views
of ``fakeram7_128x64`` and ``fakeregfile_128x64`` once, so any number of either macro is accepted without a
change in ``syn/``. The Liberty views are also added to both corners' library lists. Note that the flow
black-boxes every cell of these Liberty files, so the simulation models in ``dv/models`` are never read by
synthesis.

Constraints
-----------

One clock (``core_clock``, 3,125 ps) is placed on ``clk_i``. Every other port has a minimum and a maximum
delay, given as a share of the period:

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Ports
     - Input max
     - Input min
     - Output max
     - Output min
   * - ``lane_rx_i``, ``lane_tx_o``
     - 20% (625 ps)
     - 5% (156 ps)
     - 20% (625 ps)
     - 0
   * - all others (APB, sideband, AXI4, AXI4-Stream, coherence, ``time_o``, ``rst_ni``)
     - 40% (1,250 ps)
     - 5% (156 ps)
     - 40% (1,250 ps)
     - 0

The lane ports face the PHY's own flops next to the adapter, so the PHY needs little of the cycle. The
protocol ports face logic in the neighbouring block, which is given 40% for its own gates and wiring. The
minimum input delay stands for a neighbouring flop's clock-to-output with little wire. Inputs are driven by a
``BUFx4`` and outputs carry 2 fF.

There are two exceptions, both for reset. The reset input is asynchronous and is false-pathed. The
synchronized reset reaches every flop without a buffer tree before placement, so recovery and removal checks
(the paths to asynchronous pins) are false-pathed as well, and only data pins are timed. Both must be lifted
once the reset tree is built in layout.

Results
-------

The figures below are from ``make synth`` on commit ``2eb19c9`` (the RTL of this release), run with
``SYN_CORES=2`` on a machine shared with other builds.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Make target
   * - Cells after mapping (macros included)
     - 550,998
     - ``make synth``
   * - Flops
     - 80,619
     - ``make synth``
   * - RAM macros
     - 28
     - ``make synth``
   * - Cell and macro area
     - 83,428 um\ :sup:`2`
     - ``make synth``
   * - Worst setup slack at WC
     - +308.8 ps (met, no failing endpoint)
     - ``make synth``
   * - Worst hold slack at BC
     - +15.2 ps
     - ``make synth``
   * - Run time
     - 89 min in all, of which 79 min of Yosys (27 min in ABC, 25 min in the two coarse passes) and 10 min
       of OpenROAD. Peak memory 3.0 GB (Yosys) and 3.3 GB (OpenROAD)
     - ``make synth``

The 28 macros are the eight replay RAM macros and the twenty of the two receive stores. Yosys takes
about as long as in the last flat run (80 min). Hierarchical synthesis runs the coarse passes twice, and ABC
is faster on the separate modules.

Cells per unit
--------------

Each row is one instance of ``ag_top`` with its submodules. ``make synth`` prints the same figures for every
module of the file list.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Flops
     - Macros
   * - ``u_proto`` (``ag_proto``)
     - 175,685
     - 24,820
     - 32,500
     - 0
   * - ``u_flit`` (``ag_flit``)
     - 142,609
     - 21,817
     - 17,341
     - 8
   * - ``u_lane`` (``ag_lane``)
     - 116,976
     - 15,542
     - 14,272
     - 0
   * - ``u_arb`` (``ag_arb``)
     - 86,397
     - 17,211
     - 12,067
     - 20
   * - ``u_regs`` (``ag_regs``)
     - 12,941
     - 1,827
     - 2,062
     - 0
   * - ``u_train`` (``ag_train``)
     - 12,009
     - 1,621
     - 1,793
     - 0
   * - ``u_time`` (``ag_time``)
     - 4,228
     - 571
     - 568
     - 0
   * - ``u_det_bound``, ``u_rst_sync`` and the glue in ``ag_top``
     - 153
     - 19
     - 16
     - 0

The largest single modules are these:

- The twenty message FIFOs (``ag_msg_fifo``) of the protocol side hold 28,365 flops in 141,919 cells, a
  quarter of the design, at about five cells per stored bit. Most of them carry 512-bit payloads four deep.
- ``ag_rxbuf`` has 54,520 cells of its own besides its 20 macros. Its two free lists and the two next-pointer
  arrays are 256 by 8 bits each, just under the 4,096-bit flop limit, so they are flops with a 256-way read
  multiplexer each.
- ``ag_flit_pack`` has 56,631 cells for 3,930 flops. Its two flit images of fifteen 128-bit slots are written
  through a dynamic image index, so the placement multiplexer, which picks one of five message slots for each
  flit slot, is built once per image.
- ``ag_flit_extract`` (35,382 cells), ``ag_lane_deskew`` (27,805) and the 18 receive lanes (44,585 with their
  scrambler checkers) follow.

After this run ``ag_flit_pack`` was changed to choose each slot's new contents once and write them into the
image that takes the pick. ``make synth`` has not been rerun since, so the figures above are from before the
change. ``ag_rxbuf``'s pointer arrays are still flops and are listed in the README's known issues.

Paths across unit boundaries
----------------------------

These paths cross a unit boundary without a register, and the report names each with its worst path at WC.

.. list-table::
   :header-rows: 1
   :widths: 34 40 13 13

   * - Path
     - Worst start and end
     - Slack (ps)
     - Levels
   * - Training mode into the lane receive drain (through ``lane_mode``)
     - ``u_train.lane_mode_o`` to ``u_lane.quiet_q``
     - +2,855.7
     - 4
   * - APB write data compared with the trained minimum
     - ``pwdata_i`` (port) to ``u_time.det_open_q``
     - +1,115.0
     - 19
   * - Pick handshake across ``ag_proto``, ``ag_arb`` and ``ag_flit`` (through ``pick_ready``)
     - ``u_flit.u_pack.closed_q`` to ``u_arb.u_credit_rx.owed_q``
     - +308.8
     - 59
   * - ``m_axis_tvalid_o`` through the due-time compare
     - ``u_proto.u_stream.u_release.u_fifo.rd_ptr_q`` to ``m_axis_tvalid_o`` (port)
     - +1,032.8
     - 19

The pick handshake is the worst path of the design. It leaves the packer's closed-flit flag, passes the send
path's take and the packer's fit check to ``pick_ready_o``, and ends in the credit receiver's owed-credit state, with
1,339 ps spent in ``ag_flit`` and 1,443 ps in ``ag_arb``.

Worst paths
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 36 12 12

   * - Start
     - End
     - Slack (ps)
     - Levels
   * - ``u_flit.u_pack.closed_q``
     - ``u_arb.u_credit_rx.owed_q``
     - +308.8
     - 59
   * - ``s_axi_bready_i`` (port)
     - ``u_proto.u_axi_sub.u_wr_track`` (age and list state)
     - +647.1
     - 27
   * - ``s_axi_rready_i`` (port)
     - ``u_proto.u_axi_sub.u_rd_track`` (age and list state)
     - +666.0
     - 25
   * - ``u_proto.u_axi_sub.u_wr_track.head_idx_o``
     - ``u_proto.u_axi_sub.u_wr_track.id_next_q``
     - +1,148.1
     - 39
   * - ``u_train.cold_start_o``
     - ``u_arb.u_rxbuf.data_free_q``
     - +1,186.0
     - 20

The AXI trackers update their age and list state from the response ready ports directly, and those paths
carry the 40% input delay. Between registers, after the pick handshake, the trackers' own list walk and the
cold-start reset of the receive buffer's free list are the longest.

Netlist tests
-------------

Two targets outside CI take the netlist of the last ``make synth`` (``build/syn/results/.../1_2_yosys.v``)
with the platform's ASAP7 RVT cell models, ``empty.v`` and our RAM models in ``dv/models``.

- ``make netlist-x`` resets one die in Icarus from unknown state with every input known and at rest (the
  response readies high), releases reset, makes three APB accesses and checks every valid, ready, ``irq_o``,
  ``pready_o``, ``pslverr_o``, ``sb_tx_valid_o`` and lane output bit for X and Z on each falling edge for
  ``NETLIST_X_CYCLES`` cycles after the release. The die trains from reset without a peer, so the sideband
  and lane outputs move during the check. Any unknown bit fails the run.
- ``make netlist-sim`` builds the top-level testbench with the netlist as both dies. The netlist keeps the
  hierarchy and port names of the RTL, so the testbench and its reference model are used unchanged, and only
  ``ag_pkg`` is read from the RTL. It runs one test (``NETLIST_TEST``, default ``lanes:11``, stream and
  coherence traffic both ways with random skew, reversal and dead lanes).

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Make target
   * - Icarus build of the netlist bench
     - 133 s, 6.4 GB
     - ``make netlist-x``
   * - Reset from X, 200 cycles after the release
     - passed, every control output known, 371 s and 2.4 GB
     - ``make netlist-x NETLIST_X_CYCLES=200``
   * - Reset from X, 1,000 cycles after the release
     - passed, every control output known, 1,604 s and 2.4 GB on a loaded machine
     - ``make netlist-x``

``make netlist-sim`` was not run. Verilator was measured on unit netlists of the same flow with the same
cell models: 4,261 cells took 8 s of CPU and 156 MB, and 12,921 cells took 29 s and 417 MB, to verilate
alone, with 17 MB of C++ for the larger one. At about 30 KB per cell the 551,000-cell netlist needs some
16 GB and 20 minutes to verilate, before about 700 MB of C++ is compiled. That did not fit the shared
23 GB machine of this session.

Limits
------

These are pre-placement figures with ideal clocks and no wire load, so they are optimistic. Layout has not
been run, and the reset and clock trees do not exist yet. Hold slack before the clock tree tells little and is
printed only to show that the minimum delays are read.
