`verilator_config
// Lint waivers, each with its reason

// Assertions name the reset in disable iff, which Verilator counts as a synchronous use of
// it. Assertions build no logic, so the port reset and the synchronizer's output stay
// asynchronous resets only.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: 'rst_ni'"
lint_off -rule SYNCASYNCNET -file "*/shn_rst_sync.sv" -match "*flopped as both synchronous and async: '*.sync_q'"

// Only the stash flow reads a snoop summary's stash_accepted, and only the atomic flow reads
// whether an atomic was illegal. Until the trackers have those flows the two bits have no reader.
lint_off -rule UNUSEDSIGNAL -file "*/shn_trk_entry.sv" -match "*not used: 'snp_done_i'?0?*"
lint_off -rule UNUSEDSIGNAL -file "*/shn_hnf_top.sv" -match "*not used: 'atom_done'?0?*"

// The assertion macros arm each check at its first reset through a simulation-only flag that
// starts from its declared value; synthesis builds none of it.
lint_off -rule PROCASSINIT -file "*" -match "*Procedural assignment to declaration with initial value: '*_armed'"
