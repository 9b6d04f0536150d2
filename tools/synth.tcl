# Synthesize a build on the ASAP7 slow corner and report the worst slack per clock
#
# usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR [FLOORPLAN]

lassign $argv top filelist sdc out floorplan
file mkdir $out

# Read the slow-corner standard cells, then the RAM macros
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
read_liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
foreach macro [glob -nocomplain $lib_dir/fakeram*.lib] {
  read_liberty $macro
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Place the rough layout in the floorplan of the whole design, with the cells' and macros' sizes
if {$floorplan ne ""} {
  set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
  read_lef $lef_dir/asap7_tech_1x_201209.lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
  read_lef {*}[glob $lef_dir/fakeram*.lef]
  read_def $floorplan
}

# Keep register polarity so the netlist compares with the RTL
set_design_rules -same_polarity

# Read the design and its constraints
set sources {}
set list_file [open $filelist]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line] || [string match "+*" $line]} {
    continue
  }
  lappend sources [file join [file dirname $filelist] $line]
}
close $list_file
read_rtl -top $top -include [file dirname $filelist] {*}$sources

# Build each group as one block, as it is laid out
if {$top eq "rbt_top"} {
  set_keep_hierarchy -ports rbt_group
}
link_design $top
read_sdc $sdc

set_thread_count 8
synthesize -removed $out/removed.txt
write_netlist $out/$top.v
report_design_area
report_worst_slack -max
report_worst_slack -min

# Report the worst endpoints of each clock, and the layout estimate behind FLOW-040
foreach clock [all_clocks] {
  puts "worst endpoints captured by [get_name $clock]"
  report_checks -to $clock -group_path_count 3 -format end
}
report_checks -path_count 1
report_estimate -path_count 2
