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

These are pre-placement figures with ideal clocks and no wire load, so they are optimistic. Layout has not
been run, and the reset and clock trees do not exist yet. Hold slack before the clock tree tells little and is
printed only to show that the minimum delays are read.
