# Port delays from the placed clock

# Find the register clock pin that the job's own tree reaches first at the
# slow corner (the latest arrival over the corners)
proc sdf_reference_pin {} {
  set best ""
  set best_arrival ""
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {$arrival eq ""} {
      continue
    }
    if {$best eq "" || $arrival < $best_arrival} {
      set best $pin
      set best_arrival $arrival
    }
  }
  if {$best eq ""} {
    error "port_latency: no register clock pin with an arrival"
  }
  puts "port_latency: reference pin [get_full_name $best], arrival $best_arrival ps"
  return $best
}

# Before the first repair after clock tree synthesis, move every port delay
# from the ideal port clock to the job's own clock as it arrives at the
# reference pin. A neighbouring block's launching and capturing registers sit
# at the end of a tree like this one, in the same corner: at the slow corner
# its clock is as slow as this job's, at the fast corner as fast. The
# reference pin's arrival is propagated at each corner, so every check
# compares both ends within one corner. A fixed source latency cannot do
# that, because it takes no corner. The budgets are those of
# syn/pnr/constraints.sdc.
rename repair_timing_helper sdf_repair_timing_helper
proc repair_timing_helper {args} {
  set period [get_property [get_clocks clk] period]
  set reference [sdf_reference_pin]
  set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
  unset_input_delay $data_inputs
  unset_output_delay [all_outputs]
  set_input_delay -clock clk -reference_pin $reference -max [expr {0.2 * $period}] $data_inputs
  set_input_delay -clock clk -reference_pin $reference -min 50 $data_inputs
  set_output_delay -clock clk -reference_pin $reference -max [expr {0.2 * $period}] [all_outputs]
  set_output_delay -clock clk -reference_pin $reference -min -20 [all_outputs]
  sdf_repair_timing_helper {*}$args
}
