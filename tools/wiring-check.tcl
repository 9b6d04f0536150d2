# Check the routed wiring of a unit with laypnr
#
# usage: UNIT=.. ODB=.. METRICS=5_2_route.json REPORT=6_wiring.rpt laypnr -exit wiring-check.tcl

read_db $::env(ODB)

# Count opens, dead ends, rings and joints by metal alone, which the router's DRC count leaves out
set faults [check_wiring]

# Take the route faults that the router found but did not count as violations
set metrics [open $::env(METRICS)]
set text [read $metrics]
close $metrics
if {![regexp {"detailedroute__route__drc_errors_not_counted":\s*(\d+)} $text -> not_counted]} {
  set not_counted missing
}

set out [open $::env(REPORT) w]
puts $out "unit [[ord::get_db_block] getName]"
puts $out "wiring_faults $faults"
puts $out "drc_not_counted $not_counted"
puts $out "end"
close $out
