// Testbench coverage off
`verilator_config

// Name the testbench files by their own names. The RTL is read through the testbench's
// file lists (dv/top/../../rtl/), so a folder pattern such as "dv/*" would drop it too.
coverage_off -file "*/tb_*"
coverage_off -file "*_tb.sv"
coverage_off -file "*/rbt_ref_*"
coverage_off -file "*/rbt_drv_*"
coverage_off -file "*/rbt_checker.sv"
coverage_off -file "*/scn_*"
coverage_off -file "*/fakeram*"
coverage_off -file "*/rbt_fakeram_model.sv"
coverage_off -file "*/rbt_mon_*"
