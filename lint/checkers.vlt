// Lint waivers with bound checkers
`verilator_config

// A checker's disable iff reads the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'"
lint_off -rule SYNCASYNCNET -file "*" -match "*'jd_demod_top.rst_sync_n'"
