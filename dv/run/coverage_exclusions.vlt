`verilator_config
// Coverage exclusions, each with its reason
