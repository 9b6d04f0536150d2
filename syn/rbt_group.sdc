# Rabat-TDC group timing constraints (times in ps, ASAP7)

set fast_period 1607.5
set core_period 3215.0

# Clocks from one PLL, edge-aligned, core at half the fast rate
create_clock -name clk_fast -period $fast_period [get_ports clk_fast_i]
create_clock -name clk_core -period $core_period [get_ports clk_core_i]
set_clock_uncertainty 40 [all_clocks]

# Fast-domain ports: the tap-latch macros and the time base
set fast_inputs [get_ports {tap_valid_i* tap_snapshot_i* tap_cycle_i* now_fast_i* core_in_reset_i core_toggle_i}]
set_input_delay -clock clk_fast -max [expr {0.30 * $fast_period}] $fast_inputs
set_input_delay -clock clk_fast -min [expr {0.05 * $fast_period}] $fast_inputs

# Core-domain ports: the shared units of the top
set core_inputs [delete_from_list [all_inputs] [get_ports {clk_fast_i clk_core_i rst_fast_ni rst_core_ni tap_valid_i* tap_snapshot_i* tap_cycle_i* now_fast_i* core_in_reset_i core_toggle_i}]]
set_input_delay -clock clk_core -max [expr {0.30 * $core_period}] $core_inputs
set_input_delay -clock clk_core -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk_core -max [expr {0.30 * $core_period}] [all_outputs]
set_output_delay -clock clk_core -min [expr {-0.05 * $core_period}] [all_outputs]

# Resets are asynchronous at the pins and released through synchronizers in the top
set_false_path -from [get_ports {rst_fast_ni rst_core_ni}]
