# Port clock latency after clock tree synthesis

# Measure the smallest insertion delay of the job's own clock tree
proc sdf_min_insertion_delay {} {
  sta::with_output_to_variable report { report_clock_latency -clock [get_clocks clk] }
  foreach line [split $report "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> minimum maximum]} {
      return $minimum
    }
  }
  error "port_latency: no latency line in report_clock_latency"
}

# Launch the port delays from the earliest register clock before the first
# repair. A neighbouring block's register sees a clock tree like this job's,
# so counting its launch from an ideal clock would ask hold buffers for a
# clock skew that the placed design does not have.
rename repair_timing_helper sdf_repair_timing_helper
proc repair_timing_helper {args} {
  set latency [sdf_min_insertion_delay]
  puts "port_latency: port clock source latency $latency ps"
  set_clock_latency -source $latency [get_clocks clk_port]
  sdf_repair_timing_helper {*}$args
}
