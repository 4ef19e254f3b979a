# gatesyn settings for the flow script (SYNTH_GATESYN_TCL)

# Registers keep their polarity, so that eqcheck can pair them with the RTL
set_design_rules -same_polarity

proc after_synthesis {} {
  report_results
  report_memories
  report_checks -path_delay min_max -group_count 20
}
