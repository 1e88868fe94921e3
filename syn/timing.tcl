# Setup timing of the synthesized netlist at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time data pins only, because resets are unbuffered before placement
set sta_recovery_removal_checks_enabled 0

# Buffer the nets that exceed the library's slew, load or fanout limits, as
# the flow does after floorplan. Synthesis leaves, for example, one gate
# driving the write mask pins of every macro column.
repair_design -pre_placement

set corner WC
set reports $::env(REPORTS_DIR)
puts "timing: corner $corner, reports in $reports"

# List the worst path to every endpoint
report_checks -corner $corner -path_delay max -format end -group_path_count 10000000 \
  -endpoint_path_count 1 > $reports/au_endpoints.rpt
report_checks -corner $corner -path_delay max -format summary -group_path_count 10000000 \
  -endpoint_path_count 1 > $reports/au_paths.rpt

# List the worst path between registers to every register endpoint. In a
# unit run the port paths are budgets, so these are the unit's own result.
report_checks -corner $corner -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -format summary -group_path_count 10000000 \
  -endpoint_path_count 1 > $reports/au_register_paths.rpt

# Find the worst endpoint under each unit instance. An endpoint line holds
# the pin, its cell, the required time, arrival time and slack. A flat netlist
# separates the instance names with dots, a hierarchical one with slashes.
set worst [dict create]
set endpoints 0
set file [open $reports/au_endpoints.rpt r]
while {[gets $file line] >= 0} {
  if {![regexp {^(\S+) \([^)]*\)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)} $line -> pin \
    required arrival slack]} {
    continue
  }
  incr endpoints
  if {![regexp {^((?:[^./]*[./])*?u_[^./]*)[./]} $pin -> scope]} {
    set scope top
  }
  if {![dict exists $worst $scope] || $slack < [lindex [dict get $worst $scope] 1]} {
    dict set worst $scope [list $pin $slack]
  }
}
close $file
if {$endpoints == 0} {
  error "timing: no endpoint found in $reports/au_endpoints.rpt"
}
puts "timing: $endpoints endpoints in [dict size $worst] unit instances"

# Write the worst path of each unit instance in full
set unit_file [open $reports/au_unit_paths.rpt w]
close $unit_file
foreach scope [lsort [dict keys $worst]] {
  set pin [lindex [dict get $worst $scope] 0]
  set target [get_pins -quiet $pin]
  if {[llength $target] == 0} {
    set target [get_ports -quiet $pin]
  }
  if {[llength $target] == 0} {
    error "timing: endpoint $pin not found"
  }
  set unit_file [open $reports/au_unit_paths.rpt a]
  puts $unit_file "Unit instance: $scope"
  close $unit_file
  report_checks -corner $corner -path_delay max -to $target -format full \
    -fields {fanout input} >> $reports/au_unit_paths.rpt
}

# Write the worst paths in full
report_checks -corner $corner -path_delay max -group_path_count 40 -endpoint_path_count 1 \
  -format full -fields {fanout input} > $reports/au_worst_paths.rpt

report_worst_slack -max
report_tns
puts "timing: done"
