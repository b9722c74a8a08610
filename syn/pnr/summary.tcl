# Layout summary per corner

set summary_path $::env(REPORTS_DIR)/pnr_summary.txt
set summary [open $summary_path w]
set block [ord::get_db_block]

# Write the worst path of one check at one corner
proc worst_path {summary corner check} {
  set path_ends [find_timing_paths -corner $corner -path_delay $check \
    -group_path_count 1 -sort_by_slack]
  if {[llength $path_ends] == 0} {
    puts $summary "slack $corner $check none"
    return
  }
  set path_end [lindex $path_ends 0]
  set slack [get_property $path_end slack]
  set from [get_full_name [get_property $path_end startpoint]]
  set to [get_full_name [get_property $path_end endpoint]]
  puts $summary [format "slack %s %s %.1f %s %s" $corner $check $slack $from $to]
}

# Report slack at every corner
foreach corner $::env(CORNERS) {
  worst_path $summary $corner max
  worst_path $summary $corner min
}

# Count cells and their area without the physical-only cells
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
set units [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.1f" $area]
set die [$block getDieArea]
puts $summary [format "die %.1f %.1f" [expr {double([$die dx]) / $units}] [expr {double([$die dy]) / $units}]]

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "summary: unrouted net [$net getName]"
  }
}
puts $summary "unrouted $unrouted"
close $summary
puts "summary: written to $summary_path"
