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
instances, submodules included) and for the whole design, the slacks, the named paths below and the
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

The figures below are from ``make synth`` on commit ``10a4bb8``, run with ``SYN_CORES=2`` on a machine shared
with other builds (load average about 30 on eight cores).

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Make target
   * - Cells after mapping (macros included)
     - 524,424
     - ``make synth``
   * - Flops
     - 79,520
     - ``make synth``
   * - RAM macros
     - 28
     - ``make synth``
   * - Cell and macro area
     - 80,830 um\ :sup:`2`
     - ``make synth``
   * - Worst setup slack at WC
     - +300.1 ps (met, no failing endpoint)
     - ``make synth``
   * - Worst hold slack at BC
     - +18.2 ps
     - ``make synth``
   * - Run time
     - Yosys 72 min (1,876 s of CPU, 23 min of it in ABC) and 1.36 GB. OpenROAD timing about 20 min and
       2.8 GB (sampled during the run)
     - ``make synth``

The 28 macros are the eight replay RAM macros and the twenty of the two receive stores. The RTL of this run
holds every change made since the run before (commit ``2eb19c9``, 25 RTL files), so these are now mapped and
timed, among them:

- the shorter deterministic path, with the lane, deskew, vote, extraction and release stages merged,
- the end of the peer's words, a zero test over the active receive lanes,
- the credit mirror registers of ``ag_regs``,
- the smaller flit packer, which chooses each slot's new contents once (``ag_flit_pack``).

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
     - 176,649
     - 24,901
     - 32,500
     - 0
   * - ``u_lane`` (``ag_lane``)
     - 117,593
     - 15,297
     - 13,169
     - 0
   * - ``u_flit`` (``ag_flit``)
     - 115,916
     - 19,491
     - 17,349
     - 8
   * - ``u_arb`` (``ag_arb``)
     - 84,731
     - 17,066
     - 12,067
     - 20
   * - ``u_regs`` (``ag_regs``)
     - 13,540
     - 1,884
     - 2,062
     - 0
   * - ``u_train`` (``ag_train``)
     - 11,591
     - 1,599
     - 1,793
     - 0
   * - ``u_time`` (``ag_time``)
     - 4,265
     - 575
     - 568
     - 0
   * - ``u_det_bound``, ``u_rst_sync`` and the glue in ``ag_top``
     - 139
     - 17
     - 12
     - 0

The largest single modules are these:

- The twenty message FIFOs (``ag_msg_fifo``) of the protocol side hold 28,365 flops in 141,919 cells, 27% of
  the design, at about five cells per stored bit. Most of them carry 512-bit payloads four deep.
- ``ag_rxbuf`` has 54,719 cells of its own besides its 20 macros. Its two free lists and the two next-pointer
  arrays are 256 by 8 bits each, just under the 4,096-bit flop limit, so they are flops with a 256-way read
  multiplexer each.
- ``ag_flit_extract`` (34,263 cells), ``ag_flit_pack`` (29,261 cells for 3,930 flops), ``ag_lane_deskew``
  (28,283) and the 18 receive lanes (45,000 with their scrambler checkers) follow.

``ag_flit_pack`` is about half its size in the run before (56,631 cells), because the placement multiplexer is
no longer built once per flit image. The merged stages of the deterministic path took 558 flops out of
``ag_lane_deskew`` and 545 out of ``ag_lane_destripe``. ``ag_regs`` grew by 599 cells with the mirror
registers.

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
   * - Training mode decoded by the lane receive drain (through ``lane_mode``)
     - ``u_train.lane_mode_o`` to ``u_lane.quiet_q``
     - +2,847.6
     - 4
   * - APB write data compared with the trained minimum
     - ``pwdata_i[5]`` (port) to ``u_time.det_open_q``
     - +1,089.6
     - 18
   * - Pick handshake from ``ag_proto`` through ``ag_arb`` and ``ag_flit`` back to ``ag_proto`` (through
       ``class_tx_valid``, ``pick_ready`` and ``class_tx_ready``)
     - ``u_proto.u_stream.u_tx_fifo.count_o`` to ``u_proto.u_stream.s_axis_tready_o``
     - +1,063.7
     - 46
   * - Pick handshake, worst path through ``pick_ready``
     - ``u_train.cold_start_o`` to ``u_arb.u_data_credit.pool_free_o``
     - +300.1
     - 51
   * - ``m_axis_tvalid_o`` through the due-time compare
     - ``u_proto.u_stream.u_release.u_fifo.rd_ptr_q`` to ``m_axis_tvalid_o`` (port)
     - +1,043.0
     - 18

The worst path through ``pick_ready`` is also the worst path of the design. It leaves the cold-start flag
of ``ag_train``, whose inverter drives 96 loads with a 988 ps slew before placement (468 ps), passes the
credit checks of ``ag_arb`` into the packer's fit check and ``pick_ready``, and returns through the round
robin to the data credit pool of ``ag_arb``. The second worst path of the design runs from the packer's
open-flit flag to the owed credits of ``ag_credit_rx`` (+388.5 ps, 55 levels). The loop
that starts and ends in ``ag_proto`` leaves the stream FIFO's count at 171 ps, reaches the packer at 453 ps,
leaves it at 686 ps, spends 1,055 ps in ``ag_arb`` and its round robin, and arrives at ``s_axis_tready_o`` of
``ag_stream`` with 1,063.7 ps to spare.

These figures are from the RTL before the packer answered the arbiter from its registers (see ``ag_flit`` in
the microarchitecture document). The path through ``pick_ready`` no longer passes the send path's take or the
fit check of the offered message, and the design has not been synthesized since.

Worst paths
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 36 12 12

   * - Start
     - End
     - Slack (ps)
     - Levels
   * - ``u_train.cold_start_o``
     - ``u_arb.u_data_credit.pool_free_o``
     - +300.1
     - 51
   * - ``u_flit.u_pack.open_q``
     - ``u_arb.u_credit_rx.owed_q``
     - +388.5
     - 55
   * - ``s_axi_bready_i`` (port)
     - ``u_proto.u_axi_sub.u_wr_track`` (age and list state)
     - +626.5
     - 30
   * - ``s_axi_rready_i`` (port)
     - ``u_proto.u_axi_sub.u_rd_track`` (age and list state)
     - +691.6
     - 24
   * - ``u_proto.u_axi_sub.u_wr_track.head_idx_o``
     - ``u_proto.u_axi_sub.u_wr_track.age_next_q``
     - +1,070.0
     - 44

The AXI trackers update their age and list state from the response ready ports directly, and those paths
carry the 40% input delay. Between registers, after the two paths through the pick handshake, the trackers'
own list walk is the longest.

Integration commit 0031836
--------------------------

``make synth`` was also run on commit ``0031836`` of the integration branch. It answers the pick handshake
from registers, takes ``det_next_o`` and ``det_cfg_o`` of ``ag_regs`` from flops, and replaces the pointer
arrays of ``ag_rxbuf`` by free maps and a link RAM.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Figure
     - ``10a4bb8``
     - ``0031836``
     - Make target
   * - Cells after mapping (macros included)
     - 524,424
     - 482,958
     - ``make synth``
   * - Flops
     - 79,520
     - 71,796
     - ``make synth``
   * - RAM macros
     - 28
     - 30
     - ``make synth``
   * - Cell and macro area (um\ :sup:`2`)
     - 80,830
     - 75,159
     - ``make synth``
   * - Worst setup slack at WC (ps)
     - +300.1
     - +653.6
     - ``make synth``
   * - Worst hold slack at BC (ps)
     - +18.2
     - +18.0
     - ``make synth``
   * - Yosys run time
     - 72 min
     - 32 min
     - ``make synth``

``ag_arb`` falls from 84,731 to 40,242 cells, because ``ag_rxbuf`` falls from 58,884 to 14,319 (now with 22
macros). ``ag_flit`` grows from 115,916 to 120,150 cells and ``ag_flit_pack`` from 29,261 to 32,619 with the
registered pick. The other units are within 1% of the figures above.

The worst path of ``0031836`` runs from ``s_axi_rready_i`` into the read tracker's age state (+653.6 ps, 26
levels). Between registers the cold-start flag of ``ag_train`` into the data credit pool of ``ag_arb`` is
the worst (+752.8 ps, 37 levels). The named paths of ``0031836``, timed with the
``syn/timing.tcl`` of this branch on the netlist of that run, are these:

.. list-table::
   :header-rows: 1
   :widths: 34 40 13 13

   * - Path
     - Worst start and end
     - Slack (ps)
     - Levels
   * - Training mode decoded by the lane receive drain
     - ``u_train.lane_mode_o`` to ``u_lane.quiet_q``
     - +2,847.6
     - 4
   * - APB write data compared with the trained minimum
     - ``pwdata_i[0]`` (port) to ``u_regs.det_n_q``
     - +1,375.9
     - 10
   * - Pick handshake from ``ag_proto`` back to ``ag_proto``
     - no combinational path, the handshake is answered from registers
     -
     -
   * - Pick handshake, worst path through ``pick_ready``
     - ``u_regs.det_mode_q`` to ``u_proto.u_stream.s_axis_tready_o``
     - +2,152.8
     - 23
   * - ``m_axis_tvalid_o`` through the due-time compare
     - ``u_proto.u_stream.u_release.u_fifo.rd_ptr_q`` to ``m_axis_tvalid_o`` (port)
     - +1,042.9
     - 18

``report.py`` accepts a missing loop through ``ag_proto`` for that reason, and still fails when the path
through ``pick_ready`` or any other named path is missing.

Commit bfca000
--------------

The run on commit ``bfca000`` held every RTL change of the previous release: the register retrain's leave
handshake and paced window in ``ag_time`` and ``ag_flit_send``, the format checks of ``ag_flit_recv``, the
survivor's ack gate in ``ag_flit`` and the packer's fallback rule. The tree that followed it differed in RTL
only by the two link operations (leave and ready) that the control flit format check accepts. The run took
30 min 35 s (Yosys 26 min, 1.30 GB peak) on two cores.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``bfca000``
     - Make target
   * - Cells after mapping (macros included)
     - 481,103
     - ``make synth``
   * - Flops
     - 71,825
     - ``make synth``
   * - RAM macros
     - 30
     - ``make synth``
   * - Cell and macro area (um\ :sup:`2`)
     - 75,049
     - ``make synth``
   * - Worst setup slack at WC (ps)
     - +613.2, from ``s_axi_rready_i`` into the read tracker of ``ag_axi_sub`` (25 levels)
     - ``make synth``
   * - Worst setup slack at WC between registers and macros (ps)
     - +865.3, from the cold-start flag of ``ag_train`` into the owed counts of ``ag_credit_rx`` (32 levels)
     - ``make synth``
   * - Worst hold slack at BC (ps)
     - +18.0
     - ``make synth``

Per unit, ``ag_proto`` has 175,349 cells, ``ag_flit`` 119,734, ``ag_lane`` 116,786, ``ag_arb`` 39,332 (of
which ``ag_rxbuf`` 14,319 with 22 macros), ``ag_regs`` 13,586, ``ag_train`` 11,705 and ``ag_time`` 4,472.

.. list-table::
   :header-rows: 1
   :widths: 34 40 13 13

   * - Path
     - Worst start and end
     - Slack (ps)
     - Levels
   * - Training mode decoded by the lane receive drain
     - ``u_train.lane_mode_o`` to ``u_lane.quiet_q``
     - +2,847.6
     - 4
   * - APB write data compared with the trained minimum
     - ``pwdata_i[2]`` (port) to ``u_regs.det_n_q``
     - +1,408.5
     - 10
   * - Pick handshake from ``ag_proto`` back to ``ag_proto``
     - no combinational path
     -
     -
   * - Pick handshake, worst path through ``pick_ready``
     - ``u_train.u_map.width_o`` to ``u_proto.u_stream.s_axis_tready_o``
     - +2,226.0
     - 18
   * - ``m_axis_tvalid_o`` through the due-time compare
     - ``u_proto.u_stream.u_release.u_fifo.rd_ptr_q`` to ``m_axis_tvalid_o`` (port)
     - +1,079.3
     - 18


Commit bc3e4df
--------------

The run on commit ``bc3e4df`` holds every RTL change of this release: the nak and flit-mode majority of
``ag_lane_destripe`` and the held marker interval of ``ag_lane``, the send path's up flag from ``ag_replay``,
the chosen flag into ``ag_credit_rx`` and the round robin's open set. It took 48 min 32 s (Yosys 43 min,
1.30 GB peak) on two cores, beside two layout runs and the test suite.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``bc3e4df``
     - Make target
   * - Cells after mapping (macros included)
     - 483,757
     - ``make synth``
   * - Flops
     - 71,951
     - ``make synth``
   * - Cell and macro area (um\ :sup:`2`)
     - 75,422
     - ``make synth``
   * - Worst setup slack at WC (ps)
     - +613.2, from ``s_axi_rready_i`` into the read tracker of ``ag_axi_sub`` (25 levels)
     - ``make synth``
   * - Worst setup slack at WC between registers and macros (ps)
     - +790.9, from the cold-start flag of ``ag_train`` into the owed counts of ``ag_credit_rx`` (35 levels)
     - ``make synth``
   * - Worst hold slack at BC (ps)
     - +18.0
     - ``make synth``

The owed counts of ``ag_credit_rx`` lost 74 ps and three levels to the chosen flag, which now selects the
link counts. ``ag_flit_pack`` is 32,747 cells, ``ag_lane_destripe`` 19,053 with its scrambler (14,685 of its
own) and ``ag_wrr`` 595.

The new named path, ``kept_window``, is the worst path through ``det_slot``. It starts at the cold-start flag
of ``ag_train``, passes the kept pick of ``ag_arb`` into ``ag_flit_pack`` at 966.6 ps, leaves the packer's
``next_free_o`` at 1,755.1 ps (layout budget 2,400), leaves the window compare of ``ag_flit`` at 1,855.5 ps
(100.4 ps of its 300 ps budget) and reaches the stream ready flop of ``ag_stream`` with 1,083.7 ps of slack
(34 levels). The other named paths are +2,847.6 ps (lane drain), +1,351.3 ps (``pwdata_i[0]`` to
``u_regs.det_n_q``, 12 levels), no combinational pick loop, +2,193.8 ps through ``pick_ready`` (21 levels,
from ``u_regs.det_mode_q``) and +1,079.3 ps for ``m_axis_tvalid_o``.

Commit 094b978
--------------

The run on commit ``094b978`` holds the RTL changes of this release: the header offer of ``ag_credit_rx``,
which is kept over spare-room link messages and those beside a chosen flit and is not reloaded while a
spare-room message is staged, the spare-room flag from ``ag_arb``, and the receive path's handling of a flit
caught by a cold start in ``ag_flit_recv``. It took 12 min 7 s in Yosys (1.31 GB peak) and 24 s in OpenROAD
timing (2.04 GB) on two cores, beside a layout run and the test suite.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``094b978``
     - Make target
   * - Cells after mapping (macros included)
     - 483,541
     - ``make synth``
   * - Flops
     - 71,952
     - ``make synth``
   * - Cell and macro area (um\ :sup:`2`)
     - 75,392
     - ``make synth``
   * - Worst setup slack at WC (ps)
     - +613.2, from ``s_axi_rready_i`` into the read tracker of ``ag_axi_sub`` (25 levels)
     - ``make synth``
   * - Worst setup slack at WC between registers and macros (ps)
     - +938.0, from the cold-start flag of ``ag_train`` into the owed counts of ``ag_credit_rx`` (31 levels)
     - ``make synth``
   * - Worst hold slack at BC (ps)
     - +18.0
     - ``make synth``

``ag_credit_rx`` is 7,536 cells. An earlier run of this release, on commit ``cfbaebf``, formed one set of link
counts after the kept-offer flag and gave 6,863 cells and +858.4 ps into the owed counts. Forming both sets
from registers and letting the flag select costs 673 cells and gains 79.6 ps there, and 147.1 ps on
``bc3e4df``.
``ag_flit_recv`` is 7,476 cells with its CRC tree (3,227 of its own). ``kept_window`` leaves ``ag_flit_pack``
at 1,665.8 ps and ``ag_flit`` at 1,766.2 ps and reaches the stream ready with 1,172.9 ps of slack (33 levels).
The other named paths are +2,847.6 ps (lane drain), +1,351.3 ps (``pwdata_i[0]`` to ``u_regs.det_n_q``, 12
levels), no combinational pick loop, +2,208.4 ps through ``pick_ready`` (21 levels, from
``u_regs.det_mode_q``) and +1,079.3 ps for ``m_axis_tvalid_o``.

Netlist tests
-------------

Two targets outside CI take the netlist of the last ``make synth`` (``build/syn/results/.../1_2_yosys.v``)
with the platform's ASAP7 RVT cell models, ``empty.v`` and our RAM models in ``dv/models``.

- ``make netlist-x`` resets one die in Icarus from unknown state with every input known and at rest (the
  response readies high), releases reset, makes three APB accesses and checks every valid, ready, ``irq_o``,
  ``pready_o``, ``pslverr_o``, ``sb_tx_valid_o`` and lane output bit for X and Z on each falling edge for
  ``NETLIST_X_CYCLES`` cycles after the release. The die trains from reset without a peer, so the sideband
  and lane outputs move during the check. Any unknown bit fails the run.
- ``make netlist-sim`` runs one top-level test (``NETLIST_TEST``, default ``lanes:11``, stream and coherence
  traffic both ways with random skew, reversal and dead lanes) with the netlist as die A and the RTL as die
  B. The testbench, its reference model and its checks are those of ``make test-top``.

Die A is chosen by the testbench define ``AG_TB_NETLIST_A``, which names the module to place for die A.
``dv/netlist/prefix.py`` writes each netlist module to a file of its own and renames it with the prefix
``agn_``, so the netlist and the RTL of die B can be verilated together (``ag_top`` becomes ``agn_ag_top``).
Without the define the testbench is unchanged.

Verilator needs about 30 KB per cell to verilate a netlist in one run, so the 524,424 cells would need some
16 GB. We measured the usual options on the ``ag_regs`` netlist (12,921 cells) before choosing a build:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Verilator run
     - Peak memory
     - CPU
     - C++ written
   * - default options
     - 417 MB
     - 23 s
     - 16 MB
   * - ``-fno-inline``
     - 479 MB
     - 24 s
     - 20 MB
   * - ``-O0``
     - 787 MB
     - 41 s
     - 112 MB
   * - ``-fno-dfg``
     - 400 MB
     - 25 s
     - 21 MB

None of them saves much. Verilator's own ``--hierarchical`` mode does not help either, because every child
run parses the whole file list: on the ``ag_lane`` netlist (111,244 cells) the parent held 1.2 GB and each
child of a 2,400-cell receive lane 750 MB.

``make netlist-sim`` therefore builds the netlist in blocks. Every module that holds at least
``NETLIST_BLOCK_CELLS`` cells (default 8,000) together with the modules below it that are not blocks is
verilated alone with ``--lib-create`` into a library and a wrapper module of the same name and ports. A block
reads the wrappers of the blocks below it, and takes the other modules from the module folder (``-y``), so no
Verilator run parses more than its own block. The testbench is verilated with the top of the netlist, the
wrappers of the blocks below it and the RTL of die B, and links every library. The wrappers evaluate a block
through DPI calls when its inputs change and at each clock edge. The whole netlist gives 27 blocks and 4,404
cells outside them. The largest block verilation (``ag_rxbuf``, 58,884 cells) allocated 1.7 GB, and every
C++ file is compiled at ``-O0``.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Make target
   * - Icarus build of the netlist bench
     - 353 s, 6.1 GB (commit ``10a4bb8``)
     - ``make netlist-x``
   * - Reset from X, 1,000 cycles after the release
     - passed, every control output known, 2,350 s and 2.3 GB on a machine at a load of about 25
     - ``make netlist-x``
   * - Block libraries and testbench build, ``JOBS=2``
     - not finished. After 67 min 21 of the 27 blocks were verilated and one was compiled
       (``ag_flit_extract``, 22 min of compiling), at 3.0 GB for the whole build
     - ``make netlist-tb-build``
   * - ``lanes:11`` with die A from the netlist
     - not run, because the build had not finished
     - ``make netlist-sim``

The reset-from-X run also passed on the netlist of the run before (commit ``2eb19c9``). No planted fault has
shown that either netlist test can fail.

Limits
------

These are pre-placement figures with ideal clocks and no wire load, so they are optimistic. The reset and
clock trees do not exist yet, and layout is described below. Hold slack before the clock tree tells little and is
printed only to show that the minimum delays are read.

Layout
------

The whole design is far too large for one run of the stock flow, so ``make pnr`` lays it out in cuts, one
module of ``rtl/ag_top.f`` at a time, each from RTL to a routed and filled layout. Every cut uses the same
``syn/pnr/config.mk`` and ``syn/pnr/constraint.sdc``, which take the cut's module, its port groups and, for a
reduced build, its parameters from the ``Makefile``. The flow settings are those of ``make synth`` (slang front
end, ``-noabc``, the two RAM macros in both corners' libraries, WC and BC), with a placement density of 0.55,
a 2 um halo around each macro and the flow's own routing layers (M2 to M7). The flow's final report step
extracts the routed wires with OpenRCX, and ``syn/pnr/report.tcl`` then times the layout at both corners with
propagated clocks. ``syn/pnr/report.py`` reads that report, the synthesis statistics and the router log,
prints one line per cut, and fails on a missing report, section or figure, on an unrouted net, on a router
DRC violation and on negative setup, hold, recovery or removal slack at either corner.
``make pnr PNR_UNITS="ag_time ag_wrr"`` runs chosen cuts on two threads each (``PNR_CORES``), and
``make pnr-report`` reads the reports again without running the flow.

Die size and run time
~~~~~~~~~~~~~~~~~~~~~

A cut has many more ports for its cells than a whole chip. ``ag_train`` has 1,720 port bits for 10,811 cells
and ``ag_flit_send`` 5,358 for about 27,500. With the die sized by a core utilization of 40% alone, the pin placer puts the ports two routing tracks apart on M4 and M5. That filled
41% of the slots on the edge of the last release's 69 um die of ``ag_regs`` and 66% on the 64 um die of ``ag_train``, and
``ag_flit_send`` would need more slots than its die has. ``syn/pnr/floorplan.tcl`` therefore runs before the
floorplan. It keeps 40% where the cells need the larger die, and otherwise lowers the utilization until the
ports fill at most two thirds of the slots four tracks apart (``PLACE_PINS_ARGS``), with a 10 um core at the
least. This gives ``ag_regs`` a 107 um core at 16% and ``ag_flit_pack`` a 188 um core at 12%, and leaves
small cuts such as ``ag_wrr`` at 40%.

The spread ports are not what made detailed routing slow, though. We ran ``ag_time`` both ways, and the
router's first pass took 7 min 53 s of CPU with 955 violations on the 43 um core against 8 min 10 s with 778
on the 36 um one. Almost all of those violations lie on M2 and M3 around the cells (end-of-line keep-out,
shorts and spacing), and fewer than 40 on M4 and M5 where the ports are. What we found instead:

* Every step got 11% to 39% of a core per thread in the last release's runs and 25% to 35% in this
  release's, because several other builds shared the machine (72 s of CPU took 9.5 minutes of detailed
  placement). Each cut now runs on two threads, at most two cuts at once.
* The pin access analysis of the cells runs twice, in global and in detailed routing. It took 7 to 10
  minutes each time for the 3,700-cell ``ag_time``, and 23 minutes (10 minutes of CPU) in detailed routing
  for ``ag_regs``.
* The first pass settles the M2 and M3 conflicts of ASAP7's dense cells. A lower placement density on the
  larger dies (0.55 now) would leave more room there, but it was not tried.

The router's iteration limit and its DRC check are the flow's defaults and were not changed.

Cuts
~~~~

We chose the cuts from synthesis figures of each unit. Each cut is one module at its default parameters,
which are those of its instance (the request class for ``ag_coh_class``, a 640-bit FIFO of four entries
for ``ag_msg_fifo``). A unit over about 40,000 cells is laid out by its parts, and ``ag_axi_sub``, which is
still larger, is built for 16 outstanding transfers instead of 32. Its index fields and selection trees are then shallower than the full unit's, so its setup slack is
optimistic. The cells are from the layout flow's own synthesis where it was run (flow), and otherwise the
instance's count in ``make synth`` of commit 51119af (synth).

.. list-table::
   :header-rows: 1
   :widths: 20 12 10 58

   * - Cut
     - Cells
     - From
     - Holds
   * - ``ag_rst_sync``
     - 5
     - flow
     - itself
   * - ``ag_det_bound``
     - 127
     - flow
     - itself
   * - ``ag_wrr``
     - 600
     - flow
     - itself
   * - ``ag_sideband``
     - 1,592
     - synth
     - itself
   * - ``ag_time``
     - 3,681
     - flow
     - ``ag_time_count``, ``ag_time_sync``
   * - ``ag_lane_rx``
     - 2,381
     - flow
     - one of the 18 receive lanes, with its ``ag_scrambler``
   * - ``ag_credit_tx``
     - 4,950
     - flow
     - itself
   * - ``ag_credit_rx``
     - 7,222
     - flow
     - itself
   * - ``ag_flit_recv``
     - 7,509
     - synth
     - ``ag_crc32_part``, two ``ag_crc32_shift``
   * - ``ag_msg_fifo``
     - 13,064
     - flow
     - itself
   * - ``ag_axi_track``
     - 10,434
     - flow
     - itself
   * - ``ag_train``
     - 10,811
     - flow
     - ``ag_train_sb``, ``ag_train_map``, ``ag_train_rtt``, ``ag_train_err``
   * - ``ag_regs``
     - 13,214
     - flow
     - ``ag_sideband``
   * - ``ag_rxbuf``
     - 13,525
     - flow
     - two ``ag_ram_1r1w`` and their macros
   * - ``ag_time_release``
     - 14,134
     - synth
     - its ``ag_msg_fifo``
   * - ``ag_replay``
     - 14,911
     - synth
     - ``ag_replay_rx``, ``ag_ram_1p`` and its 8 macros
   * - ``ag_lane_destripe``
     - 16,044
     - flow
     - its ``ag_scrambler``
   * - ``ag_coh_class``
     - 19,803
     - flow
     - two ``ag_msg_fifo``
   * - ``ag_lane_tx``
     - 20,243
     - flow
     - its ``ag_scrambler``
   * - ``ag_stream``
     - 27,566
     - synth
     - ``ag_time_release``, two ``ag_msg_fifo``
   * - ``ag_flit_send``
     - 27,456
     - synth
     - two ``ag_crc32_part``, ``ag_crc32_shift``
   * - ``ag_lane_deskew``
     - 27,732
     - flow
     - itself
   * - ``ag_flit_pack``
     - 29,785
     - flow
     - itself
   * - ``ag_flit_extract``
     - 35,382
     - synth
     - itself
   * - ``ag_axi_sub_o16``
     - 36,517
     - flow
     - ``ag_axi_sub`` at ``Outstanding`` 16, two ``ag_axi_track``, six ``ag_msg_fifo``
   * - ``ag_axi_mgr``
     - 37,056
     - synth
     - six ``ag_msg_fifo``
   * - ``ag_arb``
     - 37,969
     - flow
     - ``ag_rxbuf``, ``ag_credit_rx``, two ``ag_credit_tx``, ``ag_wrr``

``ag_arb`` and ``ag_rxbuf`` are counted on the RTL of integration commit 0974543, where the receive buffer
keeps its free lists as maps and its next pointers in a register file (about 10,000 cells of its own against
55,000 before). On the RTL of this branch's base ``ag_rxbuf`` is about 58,700 cells and ``ag_arb`` about
86,400, so both cuts need that change. Four modules have own logic that is in no cut, because they have no
parameter to reduce them by and their parts already fill a cut: ``ag_proto`` (250 cells of its own),
``ag_flit`` (720), ``ag_lane`` (4,464) and the glue of ``ag_top`` (7). They are timed only by ``make synth``.

Constraints
~~~~~~~~~~~

The clock is the 3,125 ps ``core_clock`` of ``make synth``. A port between units faces a register or a few
gates of the neighbouring unit, so each side gets 40% of the period, as the whole-design constraints give the
fabric. Ports that face the PHY (``PNR_PHY_PORTS``) get 20%. Every input has a minimum delay of 5% (156 ps),
every output a minimum of 0, inputs are driven by a ``BUFx4`` and outputs carry 2 fF.

The cold-start and link-up flags of ``ag_arb`` (``cold_start_i``, ``link_up_i``) come straight from flops of
``ag_train`` and reach ``pick_valid_o``, ``pick_msg_o`` and ``pick_kept_o`` within the cycle. Those outputs are
due at ``PNR_PICK_2`` (1,250 ps), which is also the default arrival of an input, so the cut would leave those
paths no time at all. The two flags therefore arrive at ``PNR_FLOP_IN`` (300 ps), a flop's clock-to-output and
the wire, given through the same ``PNR_CHAIN_PORTS`` form as the pick handshake.

Recovery and removal are timed in layout. A unit's ``rst_ni`` comes from the synchronizer flop in
``ag_top``, so it is an input with the same delays as any other, and the flow builds and repairs the reset
tree with the checks in place. Only ``ag_rst_sync`` takes the external reset, and its ``rst_ni`` is the one
timing exception: a false path, because the reset is asserted at any time and released through the
synchronizer's two flops.

Pick handshake
~~~~~~~~~~~~~~

The pick handshake is combinational across three units. The stream valid and message leave ``ag_proto``,
pass ``ag_arb`` to ``ag_flit_pack`` inside ``ag_flit``, and the ready comes back through ``ag_arb`` to
``ag_proto`` in the same cycle. Its ports are given as ``PNR_CHAIN_PORTS`` entries of a pattern and the time
after the clock edge at which the handshake crosses that boundary, so an input arrives then and an output
must be there by then. The four crossing times (``PNR_PICK_1`` to ``PNR_PICK_4`` in the ``Makefile``) are
625, 1,250, 1,875 and 2,500 ps, an equal share of the cycle for each of the five legs. We meant to set them in
proportion to each unit's own delay on the loop, taken from the whole-design timing of ``make synth``, but
that run did not exist yet.

The kept-slot window closes a second loop in the same cycle. A flagged beat at the stream queue head leaves
``ag_stream`` at ``PNR_PICK_1`` and ``ag_arb`` as ``pick_kept_o`` at ``PNR_PICK_2``. The packer's free kept
slots (``next_free_o`` of ``ag_flit_pack``) follow from the image update, ``ag_flit`` compares them with the
time to the next flit choice, and the result reaches ``det_slot_i`` of ``ag_stream``, which sets the
registered stream ready. With the default 40% delays at both ends the cut budgets along this loop added up
to 3,750 ps, so every cut could pass while the assembled path failed. The two ends are now chain ports:

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 46

   * - Leg
     - Ports
     - Budget (ps)
     - Timed by
   * - stream queue head to ``tx_msg_o``
     - ``PNR_PICK_1`` at 625
     - 625
     - ``ag_stream`` cut
   * - through ``ag_arb`` to ``pick_kept_o``
     - ``PNR_PICK_2`` at 1,250
     - 625
     - ``ag_arb`` cut
   * - ``pick_kept_i`` to ``next_free_o``
     - ``PNR_KEPT_1`` at 2,400
     - 1,150
     - ``ag_flit_pack`` cut
   * - window compare in ``ag_flit``
     - ``PNR_KEPT_2`` at 2,700
     - 300
     - ``make synth`` only (``kept_window``)
   * - ``det_slot_i`` to the stream ready flop
     - rest of the cycle
     - 425
     - ``ag_stream`` cut

The packer gets the largest share because its image update is the deepest leg. The flow's synthesis of
``ag_flit_pack`` alone, before placement, gives 818 ps from ``pick_kept_i`` and 852 ps from ``pick_msg_i``
to ``next_free_o``. The compare in ``ag_flit`` is a two-bit minimum and a five-bit compare, and no cut holds
it, so its 300 ps are checked only on the whole design before placement, as the ``kept_window`` path of
``make synth``.

``make pnr-chain`` measures each leg on the flow's synthesis of one unit before placement, at WC, with the
input's own delay taken off and a capturing register's setup time added (``syn/pnr/chain.tcl``). These are
the legs measured so far:

.. list-table::
   :header-rows: 1
   :widths: 18 50 16

   * - Unit
     - Leg
     - Delay (ps)
   * - ``ag_proto``
     - registers to ``tx_msg_o`` (``tx_valid_o``)
     - 360.5 (199.3)
   * - ``ag_arb``
     - ``tx_valid_i`` to ``pick_msg_o`` (``pick_valid_o``, ``pick_kept_o``)
     - 303.4 (254.1, 209.6)
   * - ``ag_arb``
     - ``tx_valid_i`` to ``tx_ready_o``
     - 892.6
   * - ``ag_arb``
     - registers to ``tx_ready_o``
     - 1,041.8
   * - ``ag_arb``
     - ``tx_valid_i`` and ``tx_msg_i`` to registers
     - 1,584.5
   * - ``ag_proto``
     - ``tx_ready_i`` to registers
     - 370.4

The leg through ``ag_flit_pack`` (``pick_msg_i`` to ``pick_ready_o``) and the leg through ``ag_arb`` from
``pick_ready_i`` to ``tx_ready_o`` were not measured, because the synthesis of ``ag_flit_pack`` and the timing
of ``ag_arb`` had not finished. The part of the loop measured so far, from an ``ag_proto`` register through
``ag_arb``'s ready and back to an ``ag_proto`` register, adds up to 1,624 ps of the 3,125 ps period before
placement.

``ag_proto``'s own logic is in no cut, so its budgets are given to the units that drive its ports: the
stream, coherence, subordinate and manager units (``ag_stream``, ``ag_coh_class``, ``ag_axi_sub_o16`` and
``ag_axi_mgr``). Each has its valid and message due at ``PNR_PICK_1`` and its ready arriving at
``PNR_PICK_4``. The layout slack at these ports is known only for ``ag_flit_pack`` after global routing and
``ag_stream`` after placement (see Results).

Results
~~~~~~~

This release laid out again the cuts on the kept-slot window loop and ``ag_wrr``, whose RTL changed, with
the RTL of commit bc3e4df (``ag_wrr`` and ``ag_arb`` from its merge of the round robin and link message
changes, the same RTL for those units). A run that was stopped is timed at the last step it finished with
``make pnr-report PNR_STAGE=grt`` (wires estimated from the routing guides), and its DRC count is not known.

.. list-table::
   :header-rows: 1
   :widths: 14 8 9 9 9 9 9 9 9 15

   * - Cut
     - Cells
     - Area (um²)
     - Setup WC (ps)
     - Hold BC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Recovery WC (ps)
     - Removal BC (ps)
     - Step reached, DRC
   * - ``ag_wrr``
     - 673
     - 74.9
     - +113.1
     - +46.5
     - +388.3
     - +81.6
     - +1,808.2
     - +117.8
     - final, 0
   * - ``ag_flit_pack``
     - 37,759
     - 4,687.3
     - +0.3
     - +48.1
     - +353.6
     - +43.6
     - +1,325.0
     - +68.9
     - global routing, not known

``ag_flit_pack`` meets its kept-window port after global routing. The slack at ``next_free_o`` (due at
``PNR_KEPT_1``, 2,400 ps) is +98.5 ps from ``pick_kept_i``, +51.0 ps from ``pick_msg_i`` and +208.6 ps from
``pick_valid_i``, and its worst path is the +0.3 ps from ``keep_i[1]`` (25 levels), which the cut takes at
the default 40% of the period although it leaves flops of ``ag_regs``. ``pick_ready_o`` has +140.3 ps. The
run was stopped in the first pass of detailed routing (90% done after 66 minutes, 10,048 violations left,
19.6 GB on three threads), because its memory left no room for the test suite on the 24 GB machine.

``ag_stream`` (28,378 cells in ``make synth``) stopped in clock tree synthesis. Its hold repair reached the
flow's buffer limit (6,632 buffers for 5,112 endpoints) and setup was −431.1 ps at ``tx_msg_o``. Both follow
from the port delays being taken from the ideal clock edge while the clock tree is propagated. The inputs
arrive at 5% of the period, while the clock reaches the capture flops through five or six buffers of the
tree, which breaks hold on every input that reaches a flop through little logic (the stream FIFO's data,
worst −302.5 ps before repair), and the outputs due at ``PNR_PICK_1`` (625 ps) lose the same insertion delay
at launch. We did not measure the insertion delay itself. After detailed placement, with ideal clocks, the
kept-window leg from ``det_slot_i`` (``PNR_KEPT_2``, 2,700 ps) into the stream ready flop had +239.2 ps, the
path from the FIFO's read pointer to ``tx_msg_o`` −18.3 ps, and the worst path −185.3 ps from ``time_i[0]`` to
``late_o``, port to port through the two default 40% delays.

``ag_arb`` was laid out on the RTL of commit 094b978 (37,905 cells and 10,987 um\ :sup:`2` in the flow's
synthesis, 22 macros), with ``cold_start_i`` and ``link_up_i`` at ``PNR_FLOP_IN``. Its 9,489 ports set the die
to 680 um a side at 2.4% utilization. Global placement took 39 minutes on six threads, most of it in 16
routability passes. After detailed placement, with ideal clocks, the worst setup path at WC was -803.4 ps
from ``tx_valid_i[5]`` (due at ``PNR_PICK_1``) to ``pick_msg_o[630]`` (due at ``PNR_PICK_2``): 625 ps of
budget against 1,428 ps, of which about 1,000 ps are the buffers and wire between ports on opposite sides of
the die. Of the 1,419 failing endpoints every one has a port at one end. Between registers the worst setup
slack was +242.5 ps (into the staged link message), and hold at BC was +38.0 ps, removal +231.0 ps. In clock
tree synthesis the setup repair stopped at -1,284.9 ps at ``tx_ready_o[4]`` with 680 failing endpoints, and
the hold repair had grown the area by 21% (setup -1,236.8 ps) when we stopped the run, 32 minutes into the
step. The hold failures are those of ``ag_stream``: the inputs arrive 156 ps after the ideal clock edge while
the capture flops see the propagated tree.

The pick handshake budgets therefore cannot be met by a cut whose die is sized for its ports, and the port
delays do not account for the clock tree. Both are limits of the cut method, and neither was changed in this
release.

The runs of the release before this one follow, with the settings of their branch unless said otherwise.

.. list-table::
   :header-rows: 1
   :widths: 14 8 6 9 9 9 9 9 9 9 8 10 8

   * - Cut
     - Cells
     - Macros
     - Area (um²)
     - Setup WC (ps)
     - Hold BC (ps)
     - Setup BC (ps)
     - Hold WC (ps)
     - Recovery WC (ps)
     - Removal BC (ps)
     - Router DRC
     - Step reached
     - RTL
   * - ``ag_det_bound``
     - 162
     - 0
     - 17.4
     - +1,505.5
     - +36.1
     - +1,706.7
     - +80.7
     - +1,906.4
     - +128.1
     - 0
     - final
     - 10a4bb8
   * - ``ag_wrr``
     - 663
     - 0
     - 73.4
     - +100.0
     - +46.4
     - +392.7
     - +94.4
     - +1,764.0
     - +121.8
     - 0
     - final
     - 10a4bb8
   * - ``ag_time``
     - 4,593
     - 0
     - 585.9
     - +140.7
     - +33.5
     - +401.8
     - +56.5
     - +1,588.9
     - +102.5
     - 0
     - final
     - 10a4bb8
   * - ``ag_sideband``
     - 2,123
     - 0
     - 273.1
     - +438.0
     - +38.0
     - +543.1
     - +36.4
     - +1,672.7
     - +93.8
     - 0
     - final
     - 10a4bb8
   * - ``ag_regs``
     - 16,734
     - 0
     - 2,107.8
     - +678.3
     - +25.9
     - +1,319.6
     - +30.4
     - +1,279.1
     - +91.5
     - not known
     - global routing
     - 0974543

``ag_det_bound``, ``ag_wrr``, ``ag_sideband`` and ``ag_time`` used the RTL of this branch's base (10a4bb8), and
``ag_det_bound`` ran with the settings of that commit, before the die change. ``ag_regs`` used the RTL of
integration commit 0974543, in which ``det_next_o`` leaves from flops, and its worst setup path is now
``paddr_i[6]`` to a counter flop (18 levels). The worst setup paths of ``ag_wrr`` (``req_i[2]`` to
``grant_o[8]``, 9 levels) and ``ag_time`` (``tx_drain_i[0]`` to ``ctrl_tx_valid_o``, 12 levels) run from port
to port, so they have only the 20% of the period that the two 40% port delays leave. ``ag_time`` took 71
minutes on two threads, of which 36 were detailed routing (four passes and 20 minutes of CPU), and used at
most 2.3 GB.

The other cuts of that release did not finish:

* ``ag_regs`` was stopped in detailed routing before it finished.
* ``ag_rst_sync`` stopped in detailed placement with the settings of 10a4bb8, because its 3.5 um die had no
  room for two flops between the tap cells. The 10 um lower bound of the die was added for it, and it was
  not run again.
* ``ag_flit_pack`` was stopped in global placement.
* Every other cut of the list was not run.

The last release's runs of ``ag_train`` and ``ag_regs`` (RTL of commit 51119af, settings of commit 145edf8)
were stopped in detailed routing. Timed again after global routing, ``ag_train`` (13,783 cells) has +864.3 ps
of setup slack at WC and +31.1 ps of hold slack at BC, and ``ag_regs`` (15,722 cells) −19.9 ps and +32.7 ps,
on the path from ``pstrb_i[0]`` to ``det_next_o[10]`` that has since been cut by a register.
