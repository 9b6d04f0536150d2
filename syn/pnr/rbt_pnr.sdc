# Rabat-TDC unit timing constraints for layout (times in ps, ASAP7)

set fast_period 1607.5
set core_period 3215.0
set unit $::env(DESIGN_NAME)

# Ports that belong to clk_fast, in two-clock units and in core units that feed capture; the
# others belong to clk_core
set fast_ports {
  rbt_time_base    {coarse_tag_o* now_fast_o* core_toggle_o core_in_reset_i}
  rbt_reset_ctrl   {rst_fast_no core_in_reset_o}
  rbt_group        {tap_valid_i* tap_snapshot_i* tap_cycle_i* now_fast_i* core_in_reset_i core_toggle_i}
  rbt_group_inputs {core_taking_o}
}

# Units with one clock pin (clk_i) that runs at the fast rate
set fast_units {rbt_capture_slice rbt_capture_queue rbt_time_phase}

# Clocks from one PLL, edge-aligned, core at half the fast rate
set clock_ports {}
if {[llength [get_ports -quiet clk_fast_i]] > 0} {
  create_clock -name clk_fast -period $fast_period [get_ports clk_fast_i]
  lappend clock_ports clk_fast_i
}
if {[llength [get_ports -quiet clk_core_i]] > 0} {
  create_clock -name clk_core -period $core_period [get_ports clk_core_i]
  lappend clock_ports clk_core_i
}
if {[llength [get_ports -quiet clk_i]] > 0} {
  if {[lsearch -exact $fast_units $unit] >= 0} {
    create_clock -name clk_fast -period $fast_period [get_ports clk_i]
  } else {
    create_clock -name clk_core -period $core_period [get_ports clk_i]
  }
  lappend clock_ports clk_i
}

# A core unit whose output a clk_fast flop takes in the middle of the core cycle (the group's
# core-taking flag into capture) times that port against a virtual clk_fast, because against
# clk_core it would get the whole core period.
if {[llength [all_clocks]] == 1 && [get_name [all_clocks]] eq "clk_core"
    && [dict exists $fast_ports $unit]
    && [llength [get_ports -quiet [dict get $fast_ports $unit]]] > 0} {
  create_clock -name clk_fast -period $fast_period
}

# Jitter and margin for setup, unmodelled clock-tree mismatch for hold
set_clock_uncertainty -setup 40 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# Neighbours take 30% of the period at most and a flop's clock-to-output at least
set max_share 0.30
set min_share 0.02

proc constrain_ports {clock period inputs outputs} {
  global max_share min_share
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max [expr {$max_share * $period}] $inputs
    set_input_delay -clock $clock -min [expr {$min_share * $period}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max [expr {$max_share * $period}] $outputs
    set_output_delay -clock $clock -min [expr {-$min_share * $period}] $outputs
  }
}

# Split the ports between the clocks. Reset ports are timed like the other inputs, because
# each comes from a synchronizer flop of rbt_reset_ctrl on the clock of the domain it resets.
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_ports]]
set data_outputs [all_outputs]
if {[llength [all_clocks]] == 1} {
  set only_clock [get_clocks *]
  if {[get_name $only_clock] eq "clk_fast"} {
    constrain_ports clk_fast $fast_period $data_inputs $data_outputs
  } else {
    constrain_ports clk_core $core_period $data_inputs $data_outputs
  }
} else {
  set fast_set {}
  if {[dict exists $fast_ports $unit]} {
    set fast_set [get_ports [dict get $fast_ports $unit]]
  }
  set fast_inputs {}
  set fast_outputs {}
  foreach port $fast_set {
    if {[get_property $port direction] eq "input"} {
      lappend fast_inputs $port
    } else {
      lappend fast_outputs $port
    }
  }
  set fast_inputs [concat $fast_inputs [get_ports -quiet rst_fast_ni]]
  constrain_ports clk_fast $fast_period $fast_inputs $fast_outputs
  constrain_ports clk_core $core_period [delete_from_list $data_inputs $fast_inputs] \
    [delete_from_list $data_outputs $fast_outputs]
}

# The chip reset pins of rbt_reset_ctrl are asynchronous to both clocks, so recovery and removal
# from them are not timed. Each pin's release is caught by its own synchronizer, and a flop that
# both pins clear together has its reset value at D when it is released, because the other
# pin's synchronizer still holds.
set async_reset_ports {}
if {[info exists ::env(ASYNC_RESET_PORTS)]} {
  set async_reset_ports [get_ports -quiet $::env(ASYNC_RESET_PORTS)]
}
if {[llength $async_reset_ports] > 0} {
  set_false_path -from $async_reset_ports
}
