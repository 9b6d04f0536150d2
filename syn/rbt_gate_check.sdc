# Constraints of the triplication gate-level check (times in ps, ASAP7)

set core_period 3215.0

# Core clock on the block's clock pin
create_clock -name clk_core -period $core_period [get_ports clk_i]
set_clock_uncertainty 40 [all_clocks]

# Data ports at a third of the period
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk_core -max [expr {0.30 * $core_period}] $data_inputs
set_input_delay -clock clk_core -min [expr {0.05 * $core_period}] $data_inputs
set_output_delay -clock clk_core -max [expr {0.30 * $core_period}] [all_outputs]
set_output_delay -clock clk_core -min [expr {-0.05 * $core_period}] [all_outputs]

# Reset is asynchronous at the pin
set_false_path -from [get_ports rst_ni]
