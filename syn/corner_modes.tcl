# A timing mode for each corner, for the stages after the clock tree
# The ports' virtual clock takes the latency of the tree, and a mode has one latency for all of
# its corners. With WC and BC in one mode it ran from BC's earliest arrival to WC's latest, so
# setup at WC and hold at BC both lost the gap between the two trees. Every stage reads one mode
# back from the database and its SDC, so we split it again here at each stage.
if {[llength [get_modes]] == 1 && [llength $::env(CORNERS)] > 1} {
  set constraints [file join $::env(RESULTS_DIR) corner_modes.sdc]
  write_sdc $constraints

  # A scene can be neither moved nor deleted, so the corners that the flow defined stay behind
  # in a mode without constraints, where nothing is timed. Names reach the new scenes.
  set_mode flow_corners

  foreach corner $::env(CORNERS) {
    read_sdc -mode $corner $constraints
    define_scene $corner -mode $corner -liberty $::env([string toupper $corner]_LIB_FILES)
  }

  # The stage's own SDC is written from the mode of commands
  set_mode [lindex $::env(CORNERS) 0]
}
