Serchio-HNF layout
==================

The node is laid out at the reduced sizes (64 SLC sets and 128 SF sets, the define
``SHN_SMALL_ARRAYS``), which keep every width and every rule of the full design. ``make pnr``
synthesizes the reduced build and then lays out the whole block in one run of the stock flow
(OpenROAD-flow-scripts on the ASAP7 platform), from the floorplan to the final report. Every unit
keeps its ports through synthesis and layout, so the routed netlist can be proved equal to the
RTL one unit at a time. Which tool runs each step, and with which options, is described in
``tools/``.

The layout must route every net with no DRC violation and meet setup and hold at the WC and BC
corners at 400 MHz (2,500 ps), with 25 ps of clock uncertainty.

Netlist
-------

Synthesis of the reduced build gives 1,104,878 cells in 397,602 um2, of which 146 RAM macros take
248,164 um2. The macros sit in four units:

==========  =====================  ======
Unit        Macro                  Count
==========  =====================  ======
``u_data``  ``fakeram7_256x256``   32
``u_sf``    ``fakeram7_64x256``    80
``u_pipe``  ``fakeram7_64x256``    24
``u_dbuf``  ``fakeregfile_64x64``  10
==========  =====================  ======

Floorplan
---------

The die is sized from the cell area at 40% utilization, which gives a square of 998.5 um with a
core of 992,721 um2. The flow's macro placer places the RAMs with a halo of 5 um on every side,
so that channels stay open between them for the wires that cross. The macros leave 668,721 um2
of rows for 143,150 um2 of standard cells, and global placement aims at a density of 0.60. The
pins are placed by the flow.

Settings
--------

``syn/config.mk`` holds every setting of the run, in the stock flow's variables:

==========================  =======================  ==============================================
Variable                    Value                    Reason
==========================  =======================  ==============================================
``OPENROAD_HIERARCHICAL``   1                        keeps the units as modules of the routed
                                                     netlist, for the equivalence check by unit
``SYNTH_HIERARCHICAL``      1                        the same for synthesis, with the modules
                                                     that ``syn/units.py --keep`` names
``CORNERS``                 WC BC                    setup and hold at the slow and fast corners
``CORE_UTILIZATION``        40                       room for the clock tree, buffers and repair
``PLACE_DENSITY``           0.60
``MACRO_PLACE_HALO``        5 5                      with 2 um, global routing ran short of tracks
                                                     between the data array's RAMs
``TNS_END_PERCENT``         100                      every failing endpoint is repaired
``HOLD_SLACK_MARGIN``       30                       hold is repaired to 30 ps, which leaves room
                                                     for what detailed placement and routing
                                                     change after the last repair
``SYNTH_MEMORY_MAX_BITS``   8192                     the snoop engine keeps 4,160 bits of state in
                                                     flops
``PRE_CTS_TCL``             ``time_resets.tcl``      see Hooks
``PRE_GLOBAL_ROUTE_TCL``    ``corner_modes.tcl``     see Hooks
``PRE_DETAIL_ROUTE_TCL``    ``corner_modes.tcl``     see Hooks
``PRE_FINAL_REPORT_TCL``    ``corner_modes.tcl``     see Hooks
``POST_FINAL_REPORT_TCL``   ``final_figures.tcl``    see Hooks
==========================  =======================  ==============================================

Constraints
-----------

``syn/shn_hnf.sdc`` sets the 2,500 ps clock on ``clk_i`` with 25 ps of uncertainty. The ports
leave 500 ps to the outside on each side. Inputs change 50 ps after the clock at the earliest,
and outputs may change right after it. Every output is loaded with 5 fF, about 20 um of wire and
the input of a partner's register, and every input but the clock is driven by a four-times
buffer (``BUFx4_ASAP7_75t_R``), as a partner's register drives it across the mesh stop.

The port delays count from a virtual clock of the same period (``clk_ports``), and the layout
gives that clock the latency of our own tree at every step. This times the ports as they will be
used, against neighbours whose registers get the clock when ours do. Timed from ``clk_i`` at its
port, every path through a port would lose the tree's delay on one of its checks. For example,
an input that changes 50 ps after the clock would have to be held until its register's clock
arrives about 1 ns later, and the hold repair would have to pad every input by that much.

The tree is slower at WC than at BC, and a virtual clock has one latency in each timing mode.
With both corners in one mode, the latency runs from the earliest arrival at BC to the latest at
WC, and every port path loses the gap between the two trees. On the block the tree took about
1,220 to 1,330 ps at WC and the virtual clock got 729 to 1,321 ps, so the outputs missed setup
at WC by up to 679 ps and hold at BC by up to 528 ps, which no repair could recover. From the
clock tree on, every stage therefore times each corner in a mode of its own
(``syn/corner_modes.tcl``), and each corner's tree sets the latency of its own mode. The
database and the SDC that a stage hands on hold one mode, so the split is made again at the
start of each stage.

On a small test design (a datapath of 208 registers on a 120 um die, taken to the end of the
stock flow with the block's clock, port delays and corners) the split gave the figures below.
The slacks are those of the worst output port, timed on the routed layout with its extracted
parasitics:

==========================  ================  =================================
Figure                      One mode          Mode by corner
==========================  ================  =================================
Latency of ``clk_ports``    62 to 106 ps      103 to 106 ps (WC), 62 to 67 (BC)
Hold buffers of CTS         216               2
Port setup slack at WC      1,744.3 ps        1,824.4 ps
Port hold slack at BC       16.5 ps           27.1 ps
==========================  ================  =================================

The latencies are those the clock tree stage gave after the tree. With one mode, the capture
edge of an output at WC was taken at 50 ps (the BC tree) and its hold check at BC at 87 ps (the
WC tree). With a mode by corner these were 83 ps at WC and 55 ps at BC, the trees of the
corners themselves.

``rst_ni`` only clears the reset synchronizer, whose release is synchronous, so the path from
the port is false. The internal reset net is not buffered until placement, so the reset pins of
the registers are left untimed until then. The flit-pending inputs reach ``qactive_o`` through an
OR, so that they wake a node whose clock is stopped. These paths have no capturing edge in the
node, and they are held to two clock periods, port delays included.

Hooks
-----

Three hooks in ``syn/`` remain, each for a step that the stock flow does not have:

``syn/time_resets.tcl`` (``PRE_CTS_TCL``)
   Lifts the false paths to the reset pins before the clock tree, so that recovery and removal
   are timed and repaired from then on. The flow has no way to change a constraint between
   steps. It then sources ``corner_modes.tcl``.

``syn/corner_modes.tcl`` (``PRE_GLOBAL_ROUTE_TCL``, ``PRE_DETAIL_ROUTE_TCL``, ``PRE_FINAL_REPORT_TCL``)
   Runs at the start of the clock tree stage (from ``time_resets.tcl``), both routing stages and
   the final report. It writes the stage's constraints out and reads them back into a mode for
   each corner of ``CORNERS``, each with a scene of that corner's libraries. A scene cannot be
   moved or deleted, so the flow's own scenes stay behind in a mode without constraints
   (``flow_corners``), where nothing is timed. The corner names reach the new scenes, so
   ``report_checks -corner WC`` and the flow's reports time the WC mode, and the stage's SDC is
   written from it. Before the tree the clocks are ideal and the latency is 0 at both corners,
   and the fill step does no timing, so those stages keep one mode.

``syn/final_figures.tcl`` (``POST_FINAL_REPORT_TCL``)
   Writes the routed nets, the worst setup and hold slack at each corner and the worst failing
   path to each endpoint at each corner. The flow's own report gives one worst slack over both
   corners and no count of routed nets.

A fourth hook runs before the floorplan, with the router's own commands, so it is kept with the
tools (``tools/``). It keeps every unit's ports as synthesis wrote them, with buffers, clock trees
and new logic on one side of each port, so that the routed units can be proved alone. It also has
the ports' virtual clock follow the latency of the tree.

Results
-------

``make pnr`` ran once on the present RTL and settings, with ``NUM_CORES=8``, from the netlist that
the head of its ``report.txt`` names. Every stage finished:

==========================  ========  ===========
Stage                       Time      Peak memory
==========================  ========  ===========
``2_1_floorplan``           67 s      6.0 GB
``2_2_floorplan_macro``     108 s     4.5 GB
``3_3_place_gp``            529 s     10.9 GB
``3_4_place_resized``       125 s     7.4 GB
``3_5_place_dp``            71 s      7.4 GB
``4_1_cts``                 1,551 s   23.9 GB
``5_1_grt``                 1,822 s   23.7 GB
``5_2_route``               571 s     23.8 GB
``6_1_merge``               272 s     8.6 GB
``6_report``                281 s     23.9 GB
All stages                  5,521 s   23.9 GB
==========================  ========  ===========

The clock tree, global routing and the report each take about 24 GB, which is all of the
machine's memory, so the run needs swap space and nothing else of size beside it. After detailed
placement the block is at 41.8% utilization. The clock tree has 13,915 buffers, a latency of
978 to 1,078 ps at WC and 100 ps of skew. With the 30 ps margin, the hold repair after the tree
inserted 167,442 buffers (3.1% more area) and the one after global routing 27,876. Detailed
routing cleared the overflow that global routing left:

============================================  ===================  ==============================
Figure                                        Target               Result
============================================  ===================  ==============================
Cells after layout                                                 1,536,478
Signal nets routed                            all                  1,452,854 of 1,452,854
Router DRC violations                         0                    0
Worst setup slack at WC and at BC             0 ps or better       +109.1 ps and +520.4 ps
Worst hold slack at WC and at BC              0 ps or better       +45.9 ps and +7.2 ps
============================================  ===================  ==============================

The closest hold paths are those through the ports at BC (+7.2 ps), where the inputs change 50 ps
after the clock at the earliest and the outputs may change right after it. Every flit output has
a port register that drives only its port (see the design notes), so the repair can pad a port
path alone. The closest setup paths at WC run from the POC queue's hazard CAM through the pass
pick into the pass issue register. After the clock tree they missed by 770 ps with the estimates
of placement, and the repairs with routed wires closed them. The gating check of the SF's clock
gate, whose latch the tree balances with the registers, was 11.6 ps short after global routing
and met by 135.0 ps on the routed wires.

What misses
-----------

* Nothing of the layout's own targets. The hook before the floorplan keeps unit ports, and kept
  ports may cost timing where a repair would have put a buffer across a port.
* Synthesis of the reduced build misses setup by 2.7 ps over 17 endpoints inside the data array
  before any layout (``make pnr``, ``synth_units.txt``), and the layout meets setup. The
  full-size build meets 400 MHz.

Equivalence
-----------

``make eq`` checks the full-size netlist of ``make synth-ports`` and the routed block. The
full-size netlist is tried whole first. Where that gets no answer within its time budget, every
unit whose module the top instantiates once is checked alone, with the other such units as black
boxes, and a last check takes the top's own logic together with the link buffers and clock
gates, whose modules have several instances, and boxes every other unit. Together these cover
every cell of the netlist, but a whole netlist without an answer still fails ``make eq``.

The routed block (``6_final.v``, written by the flow with the hierarchy and without fill and tap
cells) is checked in the same way, whole first and then in the same units, against the reference of
the reduced synthesis run that it was laid out from. Its units and the boxes of each check must be
those of the synthesized netlist, or the check fails before the first proof. The flow writes every
further instance of a module as a copy with a name of its own (``shn_clk_gate_g_cg[3].u_cg``), and
a copy counts as its module. The unit clocks come from clock gates, so the checker sees crossings
between clocks, and its check of glitches on clocks and resets is turned off.

The floorplan step of the stock flow removes the logic that drives nothing in the whole block
(38,600 cells in the present layout, ``make pnr``). That takes out registers whose only loads are
input bits that no cell of another unit reads, so a routed unit can lack outputs that its RTL has,
and the top then holds unit inputs without a driver. The checker refuses such a candidate, so a
unit check of the routed block cannot stand in for the whole one. The present layout was proved
whole (868 s on 4 threads, ``make eq``), so its unit checks did not run.
