`verilator_config
// Lint waivers, each with its reason

// Assertions name the reset in disable iff, which Verilator counts as a synchronous use of
// it. Assertions build no logic, so the port reset and the synchronizer's output stay
// asynchronous resets only.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: 'rst_ni'"

// The reset synchronizer's stages are plain flops by design, so that the node's reset is asserted
// at a clock edge, and its last stage is the node's asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*/shn_rst_sync.sv" -match "*flopped as both synchronous and async: '*.sync_q'"

// The assertion macros arm each check at its first reset through a simulation-only flag that
// starts from its declared value; synthesis builds none of it.
lint_off -rule PROCASSINIT -file "*" -match "*Procedural assignment to declaration with initial value: '*_armed'"

// The link-up catch is set by the low level of a partner's link-up, so that a fall with the clock
// stopped is kept, and samples the same input at each edge to know whether an edge saw it.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*_lnkup_i'"
