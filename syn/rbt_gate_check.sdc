# Constraints of the triplication gate-level check (times in ps, ASAP7)

set core_period 3215.0

# Core clock on the block's clock pin, clk_i or clk_core_i
set clock_ports [get_ports -quiet {clk_i clk_core_i}]
set reset_ports [get_ports -quiet {rst_ni rst_core_ni}]
create_clock -name clk_core -period $core_period $clock_ports
set_clock_uncertainty 40 [all_clocks]

# Data ports at a third of the period
set data_inputs [delete_from_list [all_inputs] [concat $clock_ports $reset_ports]]
set_input_delay -clock clk_core -max [expr {0.30 * $core_period}] $data_inputs
set_input_delay -clock clk_core -min [expr {0.05 * $core_period}] $data_inputs
set_output_delay -clock clk_core -max [expr {0.30 * $core_period}] [all_outputs]
set_output_delay -clock clk_core -min [expr {-0.05 * $core_period}] [all_outputs]

# Reset is asynchronous at the pin
set_false_path -from $reset_ports
