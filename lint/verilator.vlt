// Lint waivers
`verilator_config

// The package holds constants for every unit and testbench, so a build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/jd_pkg.sv"
