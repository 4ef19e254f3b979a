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

Synthesis of the reduced build of the present RTL gives 1,103,631 cells in 397,447 um2, of which
146 RAM macros take 248,164 um2 (the laid-out RTL of Results gave 1,106,225 cells). The macros sit in four units:

==========  =====================  ======
Unit        Macro                  Count
==========  =====================  ======
``u_data``  ``fakeram7_256x256``   32
``u_sf``    ``fakeram7_64x256``    80
``u_pipe``  ``fakeram7_64x256``    24
``u_dbuf``  ``fakeregfile_64x64``  10
==========  =====================  ======

The largest units by cell count are the snoop filter (367,135 cells), the POC queue (226,667) and
the tag pipeline (135,003). The top's own cells, the link buffers and the clock gates come to
30,988.

Floorplan
---------

The die is sized from the cell area at 40% utilization, which gives a square of 997.3 um with a
core of 990,194 um2. The flow's macro placer places the RAMs with a halo of 5 um on every side,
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
``HOLD_SLACK_MARGIN``       10                       hold is repaired to 10 ps, which leaves room
                                                     for what routing adds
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

One run of ``make pnr`` was made, on the RTL of commit 9a11c5e, with ``NUM_CORES=8``. That RTL
differs from the present one in the memory read arbiter, the allocation register of request
ingress, the set arrays' write row and the link senders' hold of a flit when link-up falls, and
the run had a single timing mode (the mode for each corner came after it). It was ended during
the timing repair after global routing, because detailed routing could not have finished in the
time left for it, so there is no detailed routing, DRC count or final slack. The stages it finished, from their logs:

==========================  ========  ===========
Stage                       Time      Peak memory
==========================  ========  ===========
``1_synth``                 8 s       1.6 GB
``2_1_floorplan``           66 s      6.0 GB
``2_2_floorplan_macro``     110 s     4.5 GB
``2_3_floorplan_tapcell``   6 s       1.6 GB
``2_4_floorplan_pdn``       23 s      2.5 GB
``3_1_place_gp_skip_io``    26 s      4.3 GB
``3_2_place_iop``           5 s       2.0 GB
``3_3_place_gp``            329 s     11.1 GB
``3_4_place_resized``       73 s      7.5 GB
``3_5_place_dp``            72 s      7.5 GB
``4_1_cts``                 1,916 s   16.0 GB
``5_1_grt``                 ended     15.1 GB so far
==========================  ========  ===========

After detailed placement the block has 411,970 um2 of cells at 42% utilization. The clock tree
has 14,781 buffers, a latency of 1,217 to 1,333 ps at WC and 115.5 ps of skew. The repair after
the tree took 28 minutes of the stage's 32, most of it on hold at BC (115,863 buffers), because
with one mode the ports were timed against the wrong corner's tree. Setup after that repair
missed by 678.6 ps at ``prdata_o[26]`` and hold by 520.5 ps at ``mem_req_flit_o[77]``, both
port paths of the kind that a mode for each corner removes. Global routing routed all 1,366,277
nets in 5 minutes with 27% of the tracks used and 12,885 tracks of overflow on 18 gcell edges,
the tightest area at 139% of what detailed routing can fill. The whole block therefore fits the
machine through global routing, at 16.0 GB at most, and the unit split is not needed.

What misses
-----------

* No detailed routing exists, so the router's DRC count and the routed slacks at WC and BC are not
  known, and the routed block has not been proved equal to its RTL.
* The mode for each corner has been tried on a small test design only, not on the block, and its
  two extra scenes add memory to the clock tree and routing stages that is not measured.
* The hold repair at the clock tree stage took 28 minutes with one mode. With a mode for each
  corner it should add few buffers, as on the test design, but this is not measured on the block.
* The hook before the floorplan keeps unit ports, and kept ports may cost timing where a repair
  would have put a buffer across a port.
* Synthesis of the reduced build of the present RTL misses setup by 45.4 ps over 23 endpoints, from
  the memory request sender's credit flags through the read arbiter to the read slots' state
  (``make pnr``, ``synth_units.txt``), before any layout. The full-size build meets 400 MHz.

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
(38,644 cells in the present layout, ``make pnr``). That takes out registers whose only loads are
input bits that no cell of another unit reads, so a routed unit can lack outputs that its RTL has,
and the top then holds unit inputs without a driver. The checker refuses such a candidate, so every
unit check of the routed block is refused, and the block is proved whole instead (539 s on 4
threads, ``make eq EQ_STEPS=routed``).
