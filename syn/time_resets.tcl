# Time recovery and removal at the reset pins, now that placement has buffered the reset net
unset_path_exceptions -to [all_registers -async_pins]
