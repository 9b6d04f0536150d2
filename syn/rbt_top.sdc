# Rabat-TDC timing constraints (times in ps, ASAP7)

set fast_period 1607.5
set core_period 3215.0

# Clocks from one PLL, edge-aligned, core at half the fast rate
create_clock -name clk_fast -period $fast_period [get_ports clk_fast_i]
create_clock -name clk_core -period $core_period [get_ports clk_core_i]
set_clock_uncertainty 40 [all_clocks]

# Buffer every net to 200 ps, below the cells' limit of 320 ps, so that synthesis builds the
# wide nets' trees itself instead of leaving them to layout
set_max_transition 200 [current_design]

# Macro-side ports: the tap-latch macros launch and capture on clk_fast
set fast_inputs [get_ports {tap_valid_i* tap_snapshot_i* tap_cycle_i*}]
set_input_delay -clock clk_fast -max [expr {0.30 * $fast_period}] $fast_inputs
set_input_delay -clock clk_fast -min [expr {0.05 * $fast_period}] $fast_inputs
set_output_delay -clock clk_fast -max [expr {0.30 * $fast_period}] [get_ports coarse_tag_o*]
set_output_delay -clock clk_fast -min [expr {-0.05 * $fast_period}] [get_ports coarse_tag_o*]

# Core-side ports: timing receiver, serializer and APB
set core_inputs [get_ports {timing_valid_i timing_msg_i* m_axis_tready_i psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set core_outputs [get_ports {busy_o m_axis_tdata_o* m_axis_tvalid_o m_axis_tlast_o prdata_o* pready_o pslverr_o irq_o}]
set_input_delay -clock clk_core -max [expr {0.30 * $core_period}] $core_inputs
set_input_delay -clock clk_core -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock clk_core -max [expr {0.30 * $core_period}] $core_outputs
set_output_delay -clock clk_core -min [expr {-0.05 * $core_period}] $core_outputs

# Resets are asynchronous at the pins and released through synchronizers
set_false_path -from [get_ports {rst_fast_ni rst_core_ni}]
