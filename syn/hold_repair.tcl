# After the clock tree: port delays from the clock at a register, then timing repair
source [file join [file dirname [info script]] port_latency.tcl]

# The flow's own repair after the clock tree is skipped (SKIP_CTS_REPAIR_TIMING in config.mk) and
# runs here instead, under the new port delays. Run before them, it would buffer every registered
# input against a hold miss that they remove.
repair_timing_helper
detailed_placement

# Hold repair again, with room for more buffers than the flow's limit of 20% of cells. The data
# buffer's wide inputs reached that limit while their budgets counted from the clock port.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
