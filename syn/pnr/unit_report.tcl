# Report the routed unit per corner

set report_file $::env(REPORTS_DIR)/6_unit.rpt
set path_file $::env(REPORTS_DIR)/6_unit_paths.rpt
set sdc_file $::env(REPORTS_DIR)/6_unit.sdc
set check_file $::env(REPORTS_DIR)/6_unit_checks.rpt
set block [ord::get_db_block]
file delete -force $report_file $sdc_file $check_file

# Count the logic cells and their area, leaving out fill, decap and tap cells
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[string match "DECAP*" [$master getName]] || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# Count signal nets with two or more pins that have no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Name a pin as the database does, since the timer escapes brackets
proc pin_name {pin} {
  set iterm [sta::sta_to_db_pin $pin]
  return "[[$iterm getInst] getName]/[[$iterm getMTerm] getName]"
}

# True for a net driven by a cell without inputs (a tie cell)
proc tied_net {net} {
  set driver [$net getFirstOutput]
  if {$driver eq "NULL"} {
    return 0
  }
  foreach mterm [[[$driver getInst] getMaster] getMTerms] {
    if {[$mterm getIoType] eq "INPUT" && [$mterm getSigType] eq "SIGNAL"} {
      return 0
    }
  }
  return 1
}

# Find the asynchronous set and reset pins of the flip-flops that are not tied off
set async_pins {}
foreach pin [all_registers -async_pins] {
  set iterm [sta::sta_to_db_pin $pin]
  set net [$iterm getNet]
  if {$net eq "NULL" || [tied_net $net]} {
    continue
  }
  dict set async_pins [pin_name $pin] 1
}

# Follow the asynchronous reset ports of the unit through logic up to the flip-flops; the
# pins they reach are untimed by the constraints
set exempt {}
set seen {}
set queue {}
if {[info exists ::env(ASYNC_RESET_PORTS)]} {
  foreach name $::env(ASYNC_RESET_PORTS) {
    set bterm [$block findBTerm $name]
    if {$bterm ne "NULL" && [$bterm getNet] ne "NULL"} {
      lappend queue [$bterm getNet]
    }
  }
}
while {[llength $queue] > 0} {
  set net [lindex $queue 0]
  set queue [lrange $queue 1 end]
  if {[dict exists $seen [$net getName]]} {
    continue
  }
  dict set seen [$net getName] 1
  foreach iterm [$net getITerms] {
    if {![$iterm isInputSignal]} {
      continue
    }
    set inst [$iterm getInst]
    set name "[$inst getName]/[[$iterm getMTerm] getName]"
    if {[dict exists $async_pins $name]} {
      dict set exempt $name 1
    }
    if {[[$inst getMaster] isSequential]} {
      continue
    }
    foreach output [$inst getITerms] {
      if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
        lappend queue [$output getNet]
      }
    }
  }
}

# Count the pins whose recovery check the timer reports at the slow corner
proc async_paths {check corner count} {
  if {$count == 0} {
    return {}
  }

  return [find_timing_paths -path_delay $check -corner $corner -path_group asynchronous \
            -group_path_count $count -endpoint_path_count 1 -unique_paths_to_endpoint]
}
set timed {}
if {[catch {async_paths max [lindex $::env(CORNERS) 0] [dict size $async_pins]} paths]} {
  set timed "unreadable"
} else {
  foreach path $paths {
    dict set timed [pin_name [get_property $path endpoint]] 1
  }
  set timed [dict size $timed]
}

# Write back the constraints that the timer holds, for the port delays, clocks and exceptions
write_sdc $sdc_file

# Let the timer look for register clock pins without a clock and endpoints without a check
proc setup_check {flag file append} {
  if {$append} {
    set clean [check_setup -verbose $flag >> $file]
  } else {
    set clean [check_setup -verbose $flag > $file]
  }
  return [expr {$clean ? "clean" : "warning"}]
}
if {[catch {setup_check -no_clock $check_file 0} unclocked_check]} {
  set unclocked_check "unreadable"
}
if {[catch {setup_check -unconstrained_endpoints $check_file 1} unconstrained_check]} {
  set unconstrained_check "unreadable"
}

# Count the register clock pins that a clock reaches, and the flip-flops of each triplicated
# copy by the timer's own names
set clock_pins [all_registers -clock_pins]
set clocked 0
foreach pin $clock_pins {
  if {[llength [get_property $pin clocks]] > 0} {
    incr clocked
  }
}
set copies {0 0 0}
foreach register [all_registers -cells -edge_triggered] {
  if {[regexp {.*copy([012])_q} [get_full_name $register] -> index]} {
    lset copies $index [expr {[lindex $copies $index] + 1}]
  }
}

# Take the worst slack over every path group, and apart from that over the asynchronous one
proc worst_slack {paths} {
  set worst ""
  foreach path $paths {
    set value [get_property $path slack]
    if {$worst eq "" || $value < $worst} {
      set worst $value
    }
  }
  if {$worst eq ""} {
    return "none"
  }
  return [format "%.1f" $worst]
}

# Write one line per figure
set out [open $report_file w]
puts $out "unit [$block getName]"
puts $out "cells $cells"
puts $out [format "area %.2f" $area]
puts $out "recovery_checks [expr {$::sta_recovery_removal_checks_enabled ? "on" : "off"}]"
puts $out "async_pins [dict size $async_pins]"
puts $out "async_exempt [dict size $exempt]"
puts $out "async_timed $timed"
puts $out "registers [llength $clock_pins]"
puts $out "registers_clocked $clocked"
puts $out "unclocked_check $unclocked_check"
puts $out "unconstrained_check $unconstrained_check"
foreach index {0 1 2} {
  puts $out "copy$index [lindex $copies $index]"
}
foreach corner $::env(CORNERS) {
  foreach {check kind async_kind} {max setup recovery min hold removal} {
    if {[catch {find_timing_paths -path_delay $check -corner $corner -group_path_count 1} paths]} {
      puts $out "$kind $corner unreadable"
    } else {
      puts $out "$kind $corner [worst_slack $paths]"
    }
    if {[catch {async_paths $check $corner [expr {min(1, [dict size $async_pins])}]} paths]} {
      puts $out "$async_kind $corner unreadable"
    } else {
      puts $out "$async_kind $corner [worst_slack $paths]"
    }
  }
}
puts $out "unrouted $unrouted"

# List every port, then close the report with a line of its own so that a cut report shows
foreach port [all_inputs] {
  puts $out "port in [get_full_name $port]"
}
foreach port [all_outputs] {
  puts $out "port out [get_full_name $port]"
}
puts $out "end"
close $out

# Keep the worst paths of each corner for the record
set paths [open $path_file w]
close $paths
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 3 -format end >> $path_file
    report_checks -path_delay $check -corner $corner -fields {fanout} >> $path_file
    if {[dict size $async_pins] > [dict size $exempt]} {
      report_checks -path_delay $check -corner $corner -path_group asynchronous \
        -fields {fanout} >> $path_file
    }
  }
}
