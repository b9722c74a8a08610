# Port clock latency after clock tree synthesis

# Measure the smallest insertion delay of the job's own clock tree at one corner
proc sdf_min_insertion_delay {corner} {
  # Substitute the corner first, because the body runs outside this procedure
  sta::with_output_to_variable report "report_clock_latency -clocks clk -scenes $corner"
  foreach line [split $report "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> minimum maximum]} {
      return $minimum
    }
  }
  error "port_latency: no latency line in report_clock_latency at corner $corner"
}

# Launch and capture the port delays from the earliest register clock before
# the first repair. A neighbouring block's register sees a clock tree like this
# job's, so counting from an ideal clock would ask hold buffers for a clock skew
# that the placed design does not have. The source latency takes no corner, so
# the early value is the smallest of the corners and the late value the
# largest, which keeps every check at either corner on the safe side.
rename repair_timing_helper sdf_repair_timing_helper
proc repair_timing_helper {args} {
  set latencies {}
  foreach corner $::env(CORNERS) {
    set latency [sdf_min_insertion_delay $corner]
    puts "port_latency: smallest insertion delay at $corner $latency ps"
    lappend latencies $latency
  }
  set early [tcl::mathfunc::min {*}$latencies]
  set late [tcl::mathfunc::max {*}$latencies]
  puts "port_latency: port clock source latency early $early ps, late $late ps"
  set_clock_latency -source -early $early [get_clocks clk_port]
  set_clock_latency -source -late $late [get_clocks clk_port]
  sdf_repair_timing_helper {*}$args
}
