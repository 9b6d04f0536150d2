`verilator_config
// Lint waivers, each with its reason

// Package constants and types are shared by all units and the testbench, so a build
// that leaves some unused is expected.
lint_off -rule UNUSEDPARAM -file "*/rbt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rbt_reg_pkg.sv"

// The assertion macros hold checks off in reset with the asynchronous reset net,
// which the linter reports as a net used both synchronously and asynchronously.
lint_off -rule SYNCASYNCNET

// The RAM macro models stand in for hard macros and are not shipped RTL.
lint_off -file "*/dv/models/*"
