# Static timing of one module at the slow corner

set out $::env(SYNTH_DIR)
set module $::env(SYNTH_MODULE)
set work $out/modules/$module

# Name a net, looking through inverters when it has a numbered name
proc net_name {net depth} {
  set name [get_full_name $net]
  if {![regexp {^_[0-9]+_$} $name] || $depth == 0} {
    return $name
  }
  foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set cell [get_cells -of_objects $load]
    if {[string match INV* [get_property $cell ref_name]]} {
      foreach output [get_pins -of_objects $cell -filter "direction == output"] {
        set inverted [net_name [get_nets -of_objects $output] [expr {$depth - 1}]]
        if {![regexp {^_[0-9]+_$} $inverted]} {
          return "~$inverted"
        }
      }
    }
  }
  return $name
}

# Name a path end after its register, because mapped flip-flops have numbered names
proc path_point {pin} {
  set name [get_full_name $pin]
  if {[string first / $name] < 0} {
    return $name
  }
  set cell [get_cells -of_objects $pin]
  if {![regexp {^_[0-9]+_$} [get_full_name $cell]]} {
    return $name
  }
  foreach output [get_pins -of_objects $cell -filter "direction == output"] {
    set net [get_nets -quiet -of_objects $output]
    if {$net ne ""} {
      return "[net_name $net 2]([lindex [split $name /] end])"
    }
  }
  return $name
}

# Print the worst path of the current constraints on one line
proc report_worst {kind path_delay} {
  set path_ends [find_timing_paths -path_delay $path_delay -group_path_count 1 -sort_by_slack]
  if {[llength $path_ends] == 0} {
    puts "sta: $kind none"
    return
  }
  set path_end [lindex $path_ends 0]
  set slack [get_property $path_end slack]
  set from [path_point [get_property $path_end startpoint]]
  set to [path_point [get_property $path_end endpoint]]
  puts "sta: $kind $slack $from $to"
}

# Load the cells, macros, child models and netlist
foreach lib [lsort [glob $out/lib/*.lib]] {
  read_liberty $lib
}
foreach child $::env(SYNTH_CHILDREN) {
  read_liberty $out/modules/$child/model.lib
}
read_verilog $work/netlist.v
link_design $module
read_sdc syn/constraints.sdc

# Time data pins only
# The synchronized reset is one unbuffered net before placement, so recovery and
# removal checks on the asynchronous reset pins would only measure that net.
set sta_recovery_removal_checks_enabled 0

# Tell whether a net is tied off, looking through buffers and inverters
proc tied {net depth} {
  global out
  foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set cell [get_cells -of_objects $driver]
    set ref [get_property $cell ref_name]
    if {[string match TIE* $ref]} {
      return 1
    }
    if {[lsearch -exact $::env(SYNTH_CHILDREN) $ref] >= 0} {
      set pin [lindex [split [get_full_name $driver] /] end]
      set file [open $out/modules/$ref/constants.txt]
      set listed [lsearch -exact [split [read $file] "\n"] $pin]
      close $file
      return [expr {$listed >= 0}]
    }
    if {$depth > 0 && ([string match BUF* $ref] || [string match INV* $ref])} {
      set input [get_pins -of_objects $cell -filter "direction == input"]
      return [tied [get_nets -of_objects $input] [expr {$depth - 1}]]
    }
  }
  return 0
}

# List the outputs that are tied off, here or in a child
# A tied output has no arc in the model that the parent reads, so it shows up
# there as an unconstrained endpoint. synth.py accepts only the ports listed.
set constants [open $work/constants.txt w]
foreach port [all_outputs] {
  set name [get_full_name $port]
  set net [get_nets -quiet [list $name]]
  if {$net ne "" && [tied $net 4]} {
    puts $constants $name
  }
}
close $constants

# Check the constraints
# Unconstrained endpoints are allowed on child pins only, because an input that
# the child leaves unused has no arc in its model. synth.py checks the list.
puts "sta: constraint check of $module"
if {![check_setup -verbose -no_clock -loops -generated_clocks]} {
  puts "sta: constraint check failed"
}
check_setup -verbose -unconstrained_endpoints

# Report the worst paths with the port budgets
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 >$work/setup.rpt
report_checks -path_delay min -group_path_count 1 -digits 1 >$work/hold.rpt
report_worst "setup ports" max
report_worst "hold ports" min

# Extract the model that the parent is timed with
write_timing_model -library_name $module -cell_name $module $work/model.lib
puts "sta: model written to $work/model.lib"

# Report the worst paths that start and end inside the module
# The paths through the ports are timed again in the parent, through this
# module's model, so the port budgets are dropped here.
set_false_path -from [delete_from_list [all_inputs] [get_ports clk]]
set_false_path -to [all_outputs]
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 >$work/setup_internal.rpt
report_worst "setup internal" max
report_worst "hold internal" min
puts "sta: done"
