Synthesis and timing
====================

We synthesize the whole ``ag_top`` with the stock OpenROAD flow scripts on ASAP7 (RVT cells) and time the
netlist before placement, so that long paths show up while the RTL is still easy to change. The flow reads
``rtl/ag_top.f`` through the slang front end, flattens the design and maps it with ABC at the 3,125 ps period.
Setup is timed at the slow corner (WC, SS library at 0.63 V and 100 C) and hold at the fast corner (BC, FF
library at 0.77 V and 25 C).

Running it
----------

``make synth`` needs OpenROAD-flow-scripts in ``$FLOW_HOME``. It runs the flow's ``synth`` step with
``syn/config.mk`` and ``syn/constraint.sdc``, then ``syn/timing.tcl`` in OpenROAD, then ``syn/report.py``,
which prints the figures below and fails when a report or one of its sections is missing. Everything is
written under ``build/syn``, and the timing report is ``build/syn/reports/asap7/ag_top/base/ag_timing.rpt``.
The flow uses ``SYN_CORES`` cores (default 4), although Yosys itself runs on one.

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

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Value
     - Make target
   * - Cells after mapping (macros included)
     - 515,311
     - ``make synth``
   * - RAM macros
     - 28
     - ``make synth``
   * - Cell and macro area
     - 78,272 um\ :sup:`2`
     - ``make synth``
   * - Worst setup slack at WC
     - +391.2 ps (met, no failing endpoint)
     - ``make synth``
   * - Worst hold slack at BC
     - +1.5 ps
     - ``make synth``
   * - Run time (Yosys on one core, machine shared with other builds)
     - 80 min synthesis, of which about 40 min in ABC
     - ``make synth``

These figures are from the whole design with the time unit, the deterministic stream path and its release,
as merged before the lane receive offset, the acceptance closures after a retrain and the pattern-test
window were fixed. The later changes were not synthesized: the receive lanes' flit-mode drain, the early reads
of resent flits (1,024 more flops), the acceptance logic that works on the settings a register write leaves
and the new default data cap. A run of the later design stopped after 72 minutes of Yosys in the flow's
memory report step, which failed to parse the JSON file it reads, and it was not repeated. The design before
the time unit gave
500,921 cells, 76,933 um\ :sup:`2` and +442.2 ps. The 28 macros are the eight replay RAM macros and the
twenty of the two receive stores. The worst paths at WC were these:

.. list-table::
   :header-rows: 1
   :widths: 40 36 12 12

   * - Start
     - End
     - Slack (ps)
     - Levels
   * - ``paddr_i`` (port)
     - ``u_regs.cnt_q`` (event counter)
     - +391.2
     - 29
   * - ``s_axis_tvalid_i`` (port)
     - ``u_regs.cnt_q``
     - +461.6
     - 25
   * - ``s_axi_rready_i`` (port)
     - ``u_proto.u_axi_sub.u_rd_track`` (age and list state)
     - +495.8
     - 28
   * - ``u_proto.u_stream.u_release.u_fifo.rd_ptr_q``
     - ``m_axis_tvalid_o`` (port, through the due-time compare)
     - +792.0
     - 20
   * - ``u_proto.u_axi_sub.u_owed_fifo.rd_ptr_q``
     - ``u_proto.u_axi_sub.u_wr_track.age_next_q``
     - +1,494.4
     - 32
   * - ``u_arb.u_credit_rx.hdr_count_o``
     - ``u_arb.u_credit_rx.owed_q``
     - +1,534.5
     - 29

The port paths lead because of the 40% input delay. The register block forms an event from a port handshake
and adds it into a counter in the same cycle, and the AXI read tracker updates its age and list state from
``s_axi_rready_i`` directly. The release's due-time compare reaches ``m_axis_tvalid_o`` with a quarter of the
period to spare after the output delay. Between registers the worst path runs from the owed-W FIFO of the AXI
subordinate into the write tracker, with about half the period to spare. No RTL change was made for timing.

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
end, ``-noabc``, the two RAM macros in both corners' libraries, WC and BC), with 40% core utilization, a
placement density of 0.55 and a 2 um halo around each macro. The flow's final report step extracts the
routed wires with OpenRCX, and ``syn/pnr/report.tcl`` then times the layout at both corners with propagated
clocks. ``syn/pnr/report.py`` reads that report, the synthesis statistics and the router log, prints one line
per cut, and fails on a missing report, section or figure, on an unrouted net, on a router DRC violation and
on negative setup, hold, recovery or removal slack at either corner. ``make pnr PNR_UNITS="ag_train ag_regs"``
runs chosen cuts, and ``make pnr-report`` reads the reports again without running the flow. On three cores
of a machine shared with other builds, a cut of about 13,000 cells took over 90 minutes to reach detailed
routing.

Cuts
~~~~

We chose the cuts from the flow's own synthesis of each unit (``SYNTH_HIERARCHICAL = 1``), which gives these
sizes. A unit over about 40,000 cells is cut at its submodules.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Unit
     - Cells
     - Largest parts (cells)
   * - ``ag_rst_sync``
     - 5
     - none
   * - ``ag_det_bound``
     - 141
     - none
   * - ``ag_time``
     - 4,261
     - ``ag_time_sync`` 1,803, ``ag_time_count`` 1,350
   * - ``ag_train``
     - 10,811
     - the layout run's own synthesis, flat
   * - ``ag_regs``
     - 12,921
     - ``ag_sideband`` 1,592
   * - ``ag_arb``
     - 87,917
     - ``ag_rxbuf`` 55,329 (with 20 macros), own logic 11,351, ``ag_credit_rx`` 7,222, two ``ag_credit_tx``
       4,950 and 4,900
   * - ``ag_lane``
     - 111,244
     - ``ag_lane_deskew`` 27,732, ``ag_lane_tx`` 20,243, ``ag_lane_destripe`` 16,044, 18 ``ag_lane_rx`` of
       about 2,381 each, own logic 4,464
   * - ``ag_proto``
     - 175,238
     - ``ag_stream`` about 27,500 (two message FIFOs of 13,206 and 12,917), three ``ag_coh_class`` of about
       19,800, ``ag_axi_sub`` about 51,400 (two ``ag_axi_track`` of about 10,300), ``ag_axi_mgr`` about 36,900
   * - ``ag_flit``
     - not finished
     - the flow's synthesis of ``ag_flit`` alone was stopped after 35 minutes, before mapping

Constraints
~~~~~~~~~~~

The clock is the 3,125 ps ``core_clock`` of ``make synth``. A port between units faces a register or a few
gates of the neighbouring unit, so each side gets 40% of the period, as the whole-design constraints give the
fabric. Ports that face the PHY (``PNR_PHY_PORTS``) get 20%. Every input has a minimum delay of 5% (156 ps),
every output a minimum of 0, inputs are driven by a ``BUFx4`` and outputs carry 2 fF.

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
placement. The layout slack at these ports is not known, because neither ``ag_proto``, ``ag_arb`` nor
``ag_flit_pack`` (nor the ``ag_stream`` cut, which carries ``ag_proto``'s stream leg) was laid out.

Planned cuts
~~~~~~~~~~~~

``PNR_CUTS`` in the ``Makefile`` lists the cuts of ``make pnr``, each under 40,000 cells: ``ag_rst_sync``,
``ag_det_bound``, ``ag_time``, ``ag_train``, ``ag_regs``, one receive lane (``ag_lane_rx``), ``ag_lane_tx``,
``ag_lane_deskew``, ``ag_lane_destripe``, ``ag_credit_rx``, ``ag_credit_tx``, ``ag_stream``, one coherence
class (``ag_coh_class``), one AXI tracker (``ag_axi_track``) and ``ag_axi_mgr``. Each runs at the
parameters of its instance. These leave out modules that the list does not cover yet:

* ``ag_rxbuf`` (55,329 cells with its 20 macros) and the own logic of ``ag_arb``, ``ag_axi_sub``,
  ``ag_proto`` and ``ag_lane``, which have no parameter to reduce them by.
* ``ag_flit`` and its parts (``ag_flit_send``, ``ag_flit_recv``, ``ag_flit_extract``, ``ag_replay``,
  ``ag_flit_pack``), whose sizes were not known in time. ``ag_flit_recv`` and ``ag_flit_extract`` can be cut
  to one flit buffer by ``NumBufs``.

The glue in ``ag_top`` is timed only by ``make synth``.

Results
~~~~~~~

Only ``ag_train`` and ``ag_regs`` were run, on the RTL of this release. Both were still in detailed routing
at the end of the session, so the figures below are from the step after the clock tree, timed with
``make pnr-report PNR_STAGE=cts`` on wires estimated from placement. The router's DRC count is not known.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 16 16 14 14

   * - Cut
     - Cells
     - Setup WC (ps)
     - Hold BC (ps)
     - Recovery WC (ps)
     - Removal BC (ps)
     - Step reached
   * - ``ag_train``
     - 13,783
     - +925.7
     - +27.9
     - +1,382.4
     - +64.3
     - detailed routing
   * - ``ag_regs``
     - 15,719
     - -3.1
     - +31.7
     - +1,366.2
     - +59.1
     - detailed routing

After global routing, the flow's own report (``5_global_route.rpt``, worst over both corners) gave a worst
setup slack of +864.3 ps for ``ag_train`` and -19.9 ps for ``ag_regs``, with four failing endpoints, and no
hold violation in either. Setup at BC and hold at WC after the clock tree are positive for both (``ag_train`` +1,442.4 and +0.2 ps, ``ag_regs`` +327.1 and
+3.8 ps). The paths from ``rst_ni`` to the asynchronous pins pass eight or nine cells of the built reset
tree, and the flow's hold repair after the clock tree inserted 83 and 111 buffers. ``ag_regs`` misses setup at WC on one
path, from ``pstrb_i[0]`` to ``det_next_o[10]`` (-3.1 ps, 15 cell levels). The APB write is decoded into the
next deterministic settings combinationally, so the path runs from port to port and has only 20% of the
period left by the 40% delays on both sides. The next worst are ``pstrb_i[0]`` to ``det_cfg_o[9]`` (+15.2 ps,
14 levels) and ``pwdata_i[0]`` to ``det_next_o[8]`` (+91.6 ps, 12 levels). Registering ``det_next_o`` would
remove the path, but ``ag_time`` and ``ag_proto`` read it in the cycle of the write, so the change is not
local and no RTL change was made. The path also depends on the 40% budget of the APB ports, which
``ag_top`` passes straight through.
