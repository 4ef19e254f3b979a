# Time recovery and removal at the reset pins, now that placement has buffered the reset net
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}

# Then a mode for each corner, so that the tree sets the ports' latency corner by corner
source [file join [file dirname [info script]] corner_modes.tcl]
