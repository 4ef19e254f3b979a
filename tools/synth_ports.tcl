# gatesyn settings for the flow script (SYNTH_GATESYN_TCL) with every unit's ports kept

# Registers keep their polarity, so that eqcheck can pair them with the RTL
set_design_rules -same_polarity

proc after_synthesis {} {
  report_results
  report_memories
  report_checks -path_delay min_max -group_count 20
}

# Every module keeps the ports of its text, so that each unit of the netlist can be laid out
# and proved against its own RTL
set_keep_hierarchy -all -ports
