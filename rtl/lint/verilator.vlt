`verilator_config
// Lint waivers, each with its reason

// Assertions name the reset in disable iff, which Verilator counts as a synchronous use of
// it. Assertions build no logic, so the port reset and the synchronizer's output stay
// asynchronous resets only.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: 'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/shn_rst_sync.sv" -match "*flopped as both synchronous and async: '*.sync_q'"

// The assertion macros arm each check at its first reset through a simulation-only flag that
// starts from its declared value; synthesis builds none of it.
lint_off -rule PROCASSINIT -file "*" -match "*Procedural assignment to declaration with initial value: '*_armed'"
