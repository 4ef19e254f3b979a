# After the clock tree: port budgets from the clock at the registers, then timing repair
source [file join [file dirname [info script]] port_latency.tcl]

# The flow's own repair after the clock tree is skipped (SKIP_CTS_REPAIR_TIMING in config.mk) and
# runs here instead, under the shifted port budgets. Run before the shift, it would buffer every
# registered input against a hold miss that the shift then removes.
repair_timing_helper
detailed_placement

# Hold repair again, with room for more buffers. A unit with wide input buses (the data buffer
# takes 5,881 hold endpoints from its ports) reaches the flow's buffer limit of 20% of cells.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
