Serchio-HNF layout
==================

The layout is made at the reduced sizes (64 SLC sets and 128 SF sets, the define
``SHN_SMALL_ARRAYS``), which keep every width and every rule of the full design. Even so the node
is far too large for the router as one block, so we lay it out one unit at a time, as the blocks
of a hierarchical flow. Every unit comes from one synthesized netlist of the whole node, and every
run uses the same flow settings (``syn/config.mk``) and the same constraints (``syn/shn_hnf.sdc``).
What we need from each unit is that every net is routed with no DRC violation and that setup and
hold are met at the WC and BC corners at 400 MHz (with 25 ps of clock uncertainty), under port
budgets that add up to one clock period across every border between units.

``make pnr`` lays out every unit in turn, smallest first, so that a fault of the flow shows early.
``make pnr UNIT=u_dbuf`` lays out one unit, named by its instance path below the top. The tools
that run each step and their own settings are described in ``tools/``.

Units
-----

Synthesis keeps every module that the top instantiates, with the ports of its RTL, so each unit
is a module of the netlist and can be cut out whole. ``syn/units.py`` lists the units: one for
each instance below the top, and one for each module where several instances share it. The eleven
clock gates are laid out once, and so are the two pairs of receive buffers of the same width. A
path can go deeper than one level, so a unit can also be laid out by its parts (``make pnr
UNIT='u_poc/g_trk[0].u_entry'`` is one tracker entry).

A unit of more than 250,000 cells is replaced by its own submodules. Only the snoop filter is that
large, and synthesis keeps its set array's submodules under names such as ``u_array.u_ctrl``. The
filter is laid out in these parts:

==================================  ==================  =================================================
Part                                Module              Contents
==================================  ==================  =================================================
``u_sf/u_lookup``                   ``shn_sf_lookup``   compare, NRU victim choice and row update
``u_sf/u_array.u_ctrl``             ``shn_set_ctrl``    initialization walk, write register, read refusal
``u_sf/u_array.u_rd_mux``           ``shn_set_rd_mux``  read-data multiplexer over the 16 banks
``u_sf/u_array.g_bank[0].u_bank``   ``shn_set_bank``    one bank with its write buffer, forwarding and RAM
``u_sf/glue``                       glue                the filter's remaining cells
==================================  ==================  =================================================

The banks are alike, so one of the 16 stands for all. ``make pnr UNIT=u_sf`` tries the whole
filter.

The top's own cells, such as the gating of the receive buffers' valid and ready by the clock
enables, are laid out as one more unit, the top's glue (``glue``). A unit that is laid out by its
parts has a glue of its own for the cells outside them (``u_sf/glue``). A glue is cut out of the
netlist as a module of its own, and after the layout the routed glue goes back in place of those
cells.
With the snoop filter's parts and glues, ``make pnr`` lays out 27 units and parts.

Port budgets
------------

A unit alone does not know when its inputs arrive or when its outputs are needed, so each port
gets a budget from a timing of the whole reduced netlist. ``make pnr PNR_BUDGETS=1`` times the
netlist at the slow corner with every unit's ports kept and writes ``syn/unit_budgets.txt``. For
every port bit of every unit it finds the pin that drives the border, and it takes the arrival of
the signal there plus half the slack of the worst path through it. That one time splits the period
between the two sides. The receiving unit takes it as its input delay, and the driving unit takes
the period less that time as its output delay, so for one bit the two add up to exactly 2.5 ns.

The bits of a bus can arrive far apart, and one time for the whole bus would have to be the latest
input bit and the earliest output bit. A path through a unit from a late input bit to an early
output bit could then be left less than nothing, even where the bits' own times leave it plenty.
The table therefore has one row per port only where the times of all its bits lie within 100 ps
of each other. Any other port is split into contiguous bit ranges whose times lie within 100 ps,
and a range takes the time of its tightest bit (the latest for an input, the earliest for an
output). A bit thus never gets more room than its own time gives it, and at most 100 ps less.

On the RTL of commit f3889e1, ``make pnr PNR_BUDGETS=1`` wrote 19,715 rows for 5,022 ports, of
which 1,288 were split into bit ranges.

For example, the table holds 1,385 ps for bits 32 to 0 of the tag pipeline's back-invalidation
request (``bi_req_o[32:0]``), so the tag pipeline gives those bits 1,115 ps of output delay. The
request ingress has its own row for the same bits (``bi_req_i[32:0]``) at 1,484 ps, the latest of
them, and takes them with 1,484 ps of input delay. The two sides of a border can thus add up to
as much as 200 ps over the period, which only takes room away.

A few rules complete the table:

* A module with several instances takes the latest input and the earliest output of each bit over
  them, which again only takes room away.
* A port or range that no timed path reaches, such as the synchronized reset, is written as ``-``
  and takes 20% of the period (500 ps) on each side. A path through a unit from one such port to
  another is then left 1,500 ps, where half the period on each side would leave it nothing.
  Untimed bits of a timed bus get ranges of their own, and where they meet a timed bit in one
  budget (the glue, or a module with several instances) they count as 500 ps of input delay or
  of output delay.
* The top's own pins leave 500 ps to the outside on each side.
* Hold budgets are the same on every port. Inputs change 50 ps after the clock at the earliest, and
  outputs may change right after it.

A glue has no rows of its own. Its ports are the nets that its cells share with the units and
with the top's pins, one bit each, and a port takes the time of the bit on the other side of the
border, or the tightest of them where the net has several loads.

Note that a path straight through a unit, from an input port to an output port, is left only
the delay that synthesis gave it. Its two ends share the slack of the whole path, and the unit in
between gets none of it. Its layout then adds an input and an output buffer and takes the clock
uncertainty once more. On the RTL of commit f3889e1 this was the worst path of every unit that
missed setup (``make pnr UNIT=u_cfg`` missed by 114.2 ps from ``part_rd_limit_i[8]`` to
``prdata_o[8]``, a path with 612 ps of slack in the whole netlist). Without the port buffers
(``DONT_BUFFER_PORTS=1``) the power controller's worst path went from -59.8 ps to -15.2 ps and the
top's glue from -55.0 ps to -24.4 ps. That does not close these paths, so the setting is left at
the flow's default.

The 100 ps of a bit range can take the rest of such a path. In ``make pnr UNIT=u_pipe`` the path
from ``pass_i[52]`` to ``sf_lk_line_o[16]`` has 51 ps of synthesized delay and the bits' own times
leave it 51 ps, but the input's range (``pass_i[67:48]``) is 83 ps later than bit 52, so the
budgets leave it -32 ps before any cell is placed. The snoop filter's lookup lost 101 ps the same
way, from ``upd_entry_i[9]`` to ``upd_row_o[639]``.

The table is generated, and it is only valid for the netlist it was made from. Its header holds
the netlist's SHA-256, and ``make pnr`` stops before the first unit if that does not match. After
any change of the RTL the table must be made again with ``PNR_BUDGETS=1``. The table in the
repository was made on the RTL of commit f3889e1, so on the current RTL ``make pnr`` stops at this
check until the table is made again.

Reference register
------------------

In a hierarchical flow the top's clock tree balances the insertion delay of every unit, so a port
sees the clock when the unit's registers do, not when the clock port does. We lay out each unit
as such a block. Up to the clock tree the unit's clock is ideal and the port delays count from it.
After the tree, ``syn/port_latency.tcl`` picks the register whose clock arrives at the median time
at the WC corner, over the unit's flip-flops and macros, and sets every port delay again relative
to the clock at that register's clock pin (``-reference_pin``), for setup and hold alike. An input
then arrives later, and an output is due later, by that register's clock latency.

The median keeps a few registers near the clock port or at the end of a long branch from pulling
the reference away from the bulk. A reference pin follows the tree at each corner and through
routing, where one source latency on a virtual clock would time the BC corner's hold against the
WC corner's latency. A unit without edge-triggered registers, such as the clock gate, keeps its
delays from the ideal clock. Note that the other registers of a unit see their difference from
the reference as skew against the ports.

Floorplan
---------

Every unit takes 40% utilization. ``syn/units.py`` sizes the core from the unit's cell count, with
a side of 10 um at least, and widens the die margin where the unit's pins need more edge than the
core has. It counts about eight pins a micron, on every second track of M4 and M5. This matters
for the small link units, whose ports are far wider than their logic. Global placement aims at a
density of 0.60.

The RAM macros are placed with a halo of 5 um on every side, which leaves channels between them
for the wires that cross. With 2 um the data array's 32 RAMs left one channel about 3% short of
the tracks it needed, and global routing failed. The halo only affects the four units with macros
(the data array, the tag pipeline, the data buffer and a snoop filter bank).

Hold repair
-----------

The flow's own timing repair after the clock tree is skipped, and ``syn/hold_repair.tcl`` runs it
after ``port_latency.tcl`` has set the new port delays. Run before them, it would buffer every
registered input against a hold miss that the reference register removes. The same script then
repairs hold again with room for up to 60% added buffers, where the flow stops at 20%. The data
buffer takes thousands of input bits straight into registers, and with budgets counted from the
clock port its hold repair ran into that limit.

The internal reset net is not buffered until placement, so the constraints leave the reset pins
untimed up to then. ``syn/time_resets.tcl`` times recovery and removal at those pins again before
the clock tree.

Results of a unit
-----------------

Each layout ends with ``syn/unit_figures.tcl``, which writes the routed nets and the worst setup
and hold slack at each corner. ``syn/pnr_report.py`` then prints one line a unit with the cells,
routed nets, the router's DRC count, the reference register's clock latency at WC and the four
slacks. A missing report or section, a missing latency line, a port delay in the final
constraints that does not name the reference register, or a line it cannot read fails the report.

On the RTL of the present commit only the top's glue was laid out (``make pnr PNR_BUDGETS=1
UNIT=glue``), under a budget table made from that RTL's reduced netlist. It has 261 cells, routes
523 of 523 nets with no DRC violation and meets hold (15.7 ps at WC, 17.7 ps at BC), but misses
setup by 624.2 ps at WC and 540.0 ps at BC, on the path from the memory data receiver's pending
output to ``qactive_o``. The top's constraints give the flit-pending to ``qactive_o`` paths two
periods, and the glue's port budgets do not carry that exception yet. The other 26 units and parts
were not laid out on this RTL. The figures of the RTL of commit f3889e1 follow.

When the clock gate is laid out, note that it has no register, so its ports count from the ideal
clock, and a setup slack of 0 there is its latch borrowing time from the enable.

Results on the RTL of commit f3889e1
------------------------------------

The layout has not been made on one commit yet. The figures below are of the RTL of commit
f3889e1, from before the last RTL fixes, with the budget table of its netlist. Twelve
of the 27 units and parts were laid out one at a time (``make pnr UNIT=<path> NUM_CORES=3``) and
read with ``syn/pnr_report.py``, and every one was proved equal to its RTL (``make eq
EQ_STEPS=routed EQ_ONLY=<unit>``). The other 15 were not laid out. A whole ``make pnr`` is
estimated, not measured, at 1.5 to 2.7 hours. Slacks are in ps.

==========================  =======  =======  ===  ========  =======  ========  =======
Unit                        Cells    Routed   DRC  WC setup  WC hold  BC setup  BC hold
==========================  =======  =======  ===  ========  =======  ========  =======
``u_pwr``                   2,225    2,427    0    -59.8     16.5     -0.8      13.6
``u_dbuf``                  40,611   39,302   0    -69.1     17.3     -23.4     10.8
``u_mem_req_tx``            296      391      0    -57.0     17.9     -17.4     21.6
``u_mem_dat_tx``            1,950    2,153    0    -55.2     21.2     -15.9     21.4
``u_atom``                  24,745   24,049   0    6.0       27.9     127.9     9.9
``u_cfg``                   12,040   11,916   0    -114.2    14.6     -15.4     9.4
``glue``                    254      482      0    -55.0     15.9     -15.0     17.9
``u_pipe``                  167,664  159,221  0    -127.4    31.8     -94.2     3.5
``u_ingress``               35,786   34,953   0    76.2      23.8     208.3     12.2
``u_sf/u_array.u_ctrl``     6,553    7,427    0    -76.2     23.7     -27.2     13.3
``u_sf/u_lookup``           15,908   16,503   0    -176.4    30.9     -116.9    10.1
``u_sf/u_array.u_rd_mux``   79,676   50,262   0    -828.6    109.0    -437.9    38.9
==========================  =======  =======  ===  ========  =======  ========  =======

Every one of the twelve routes every net with no DRC violation and meets hold at both corners.
Only the atomics unit and request ingress meet setup. Each of the other ten misses on a path
straight through the unit, for the reason given under Port budgets. The table below gives each
worst path at WC with the input and output delay of its two ends in ps, and whether the RTL after
commit f3889e1 no longer has the path. The later RTL has not been laid out, so a removed path
does not yet show that its unit meets setup.

==========================  ========================================================  =====  ======  =======
Unit                        Worst path at WC                                          Input  Output  Removed
==========================  ========================================================  =====  ======  =======
``u_pwr``                   ``rx_pending_i[0]`` to ``qactive_o``                      1,223  1,192   yes
``u_dbuf``                  ``alloc_req_i`` to ``alloc_gnt_o``                        1,125  1,320   yes
``u_mem_req_tx``            ``pend_i`` to ``flitpend_o``                              1,351  1,106   yes
``u_mem_dat_tx``            ``in_valid_i`` to ``flitpend_o``                          1,079  1,377   yes
``u_cfg``                   ``part_rd_limit_i[8]`` to ``prdata_o[8]``                 1,560  831     no
``glue``                    ``u_dat_rx_out_valid_o`` to ``u_dbuf_dat_in_valid_i``     242    2,212   no
``u_pipe``                  ``pass_i[52]`` to ``sf_lk_line_o[16]``                    437    2,095   yes
``u_sf/u_array.u_ctrl``     ``rd_valid_i`` to ``rd_fire_o``                           1,640  810     no
``u_sf/u_lookup``           ``upd_entry_i[9]`` to ``upd_row_o[639]``                  1,851  681     no
``u_sf/u_array.u_rd_mux``   ``bank_data_i[9654]`` to ``rd_row_o[694]``                1,679  756     no
==========================  ========================================================  =====  ======  =======

The read-data multiplexer stands apart. It is a wide multiplexer on a die that its 19,047 pins
size, and its budgets leave it 65 ps, so it needs a change of the design or of the partition, not
of the layout.

Equivalence by unit
-------------------

``make eq`` proves the netlists equal to the RTL. The full-size netlist that it checks comes from
``make synth-ports``, which keeps the same unit ports as the layout's synthesis. The check first
tries that netlist whole. Where the whole gets no answer within its time budget, every unit whose
module the top instantiates once is checked alone, with the other such units as black boxes, and a
last check takes the top's own logic with the link buffers and clock gates, whose modules have
several instances, and boxes every other unit. Together these cover every cell of the netlist, but
a whole netlist without an answer still fails ``make eq``.

Each routed unit is checked in the same way, its routed module in place of the synthesized one in
the reduced netlist. For the snoop filter the routed bank takes the place of all 16 banks, and
each other part and the filter's glue takes the place of its own synthesized module. A unit that
``make pnr`` names but has not laid out fails the check, and ``EQ_PNR_DIR`` can point the routed
checks at the layout of another build folder, which is only read.

The unit clocks come from clock gates, so the checker sees crossings between clocks, and its
check of glitches on clocks and resets is turned off.
