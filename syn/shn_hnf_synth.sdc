# Constraints for synthesis, before placement
source [file join [file dirname [info script]] shn_hnf.sdc]

# The internal reset net is not buffered until placement, so recovery and removal
# checks on it are left to the layout and only data pins are timed here.
set_false_path -to [all_registers -async_pins]
