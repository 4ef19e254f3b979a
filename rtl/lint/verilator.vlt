`verilator_config
// Lint waivers, each with its reason

// Assertions name the asynchronous reset in disable iff, which Verilator counts as a
// synchronous use of it. Assertions build no logic, so the reset stays asynchronous only.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: 'rst_ni'"
