# Routed nets, router violations and slack per corner of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
# Take the final constraints, or those the fill step wrote where the flow
# leaves no final copy
set sdc 6_final.sdc
if {![file exists $::env(RESULTS_DIR)/$sdc]} {
  set sdc 6_1_fill.sdc
}
load_design 6_final.odb $sdc
set reports $::env(REPORTS_DIR)
set out [open $reports/au_corners.rpt w]

# Count signal and clock nets with and without routed wires
set block [ord::get_db_block]
set nets 0
set routed 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL" && [$net getWire] ne ""} {
    incr routed
  } else {
    lappend unrouted [$net getName]
  }
}
puts $out "nets $nets"
puts $out "routed $routed"
foreach name [lrange $unrouted 0 19] {
  puts $out "unrouted $name"
}

# Take parasitics from the extracted layout
if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts $out "parasitics spef"
} else {
  estimate_parasitics -placement
  puts $out "parasitics placement"
}
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

# Report the worst slack of each corner, resets included
foreach name $::env(CORNERS) {
  set setup [sta::worst_slack -corner $name -max]
  set hold [sta::worst_slack -corner $name -min]
  puts $out [format "corner %s setup %.1f hold %.1f" $name $setup $hold]
  report_checks -corner $name -path_delay max -format full_clock_expanded \
    > $reports/au_${name}_setup.rpt
  report_checks -corner $name -path_delay min -format full_clock_expanded \
    > $reports/au_${name}_hold.rpt
}
close $out
puts "corners: report in $reports/au_corners.rpt"
