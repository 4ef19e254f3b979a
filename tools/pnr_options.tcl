# laypnr settings of the block's layout, before the first step of the floorplan (PRE_FLOORPLAN_TCL)
# laypnr keeps both in the database, so they hold for every later stage.

# The units keep their ports, so that the routed block can be proved one unit at a time
set_opt_config -keep_module_ports 1

# The ports' virtual clock takes the latency of the clock tree at every step. The latency is one
# per timing mode, so from the tree on syn/corner_modes.tcl puts each corner in a mode of its own.
align_virtual_clocks -follow
