# Report the routed unit per corner

set report_file $::env(REPORTS_DIR)/6_unit.rpt
set path_file $::env(REPORTS_DIR)/6_unit_paths.rpt
set block [ord::get_db_block]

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

# Write one line per figure
set out [open $report_file w]
puts $out "unit $::env(DESIGN_NAME)"
puts $out "cells $cells"
puts $out [format "area %.2f" $area]
foreach corner $::env(CORNERS) {
  foreach {check kind} {max setup min hold} {
    set path [lindex [find_timing_paths -path_delay $check -corner $corner -group_path_count 1] 0]
    if {$path eq ""} {
      puts $out "$kind $corner none"
    } else {
      puts $out [format "%s %s %.1f" $kind $corner [get_property $path slack]]
    }
  }
}
puts $out "unrouted $unrouted"
close $out

# Keep the worst paths of each corner for the record
set paths [open $path_file w]
close $paths
foreach corner $::env(CORNERS) {
  foreach check {max min} {
    report_checks -path_delay $check -corner $corner -group_path_count 3 -format end >> $path_file
    report_checks -path_delay $check -corner $corner -fields {fanout} >> $path_file
  }
}
