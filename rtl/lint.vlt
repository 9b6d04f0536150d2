// Verilator lint waivers, each with its reason
`verilator_config

// Package constants and types are shared by all units and the testbench, so a build
// that leaves some unused is expected.
lint_off -rule UNUSEDPARAM -file "*/rbt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rbt_reg_pkg.sv"
