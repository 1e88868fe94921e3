# Pin intervals for line-wide buses

# Place the bits of the given buses along one edge in four intervals by bit
# position, so that a mask bit sits by the data bits it covers
proc au_spread_bus {edge buses} {
  set parts 4
  set block [ord::get_db_block]
  set die [$block getDieArea]
  set edge_length [expr {min([$die dx], [$die dy]) / [$block getDbUnitsPerMicron]}]

  # Order the bits by their position in their bus
  set names {}
  foreach bus $buses {
    set ports [get_ports $bus\[*\]]
    set width [llength $ports]
    foreach port $ports {
      set name [get_full_name $port]
      regexp {\[(\d+)\]$} $name -> bit
      lappend names [list [expr {double($bit) / $width}] $name]
    }
  }
  set names [lsort -real -index 0 $names]

  # Give each interval a quarter of the bits
  set count [llength $names]
  for {set part 0} {$part < $parts} {incr part} {
    set first [expr {$part * $count / $parts}]
    set last [expr {($part + 1) * $count / $parts - 1}]
    set pins {}
    foreach entry [lrange $names $first $last] {
      lappend pins [lindex $entry 1]
    }
    set low [expr {int($part * $edge_length / $parts)}]
    set high [expr {int(($part + 1) * $edge_length / $parts)}]
    set_io_pin_constraint -region $edge:$low-$high -pin_names $pins
  }
}
