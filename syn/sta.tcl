# Static timing at the slow corner

set out $::env(SYNTH_DIR)
set top $::env(SYNTH_TOP)

# Load the cells, macros and netlist
foreach lib [lsort [glob $out/lib/asap7sc7p5t_*.lib]] {
  read_liberty $lib
}
foreach lib [lsort [glob $out/lib/fake*.lib]] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $top
read_sdc syn/constraints.sdc

# Time data pins only
# The synchronized reset is one unbuffered net before placement, so recovery and
# removal checks on the asynchronous reset pins would only measure that net.
set sta_recovery_removal_checks_enabled 0

# Check the constraints
puts "sta: constraint check"
check_setup -verbose -no_clock -unconstrained_endpoints -loops -generated_clocks

# Report the worst paths
puts "sta: worst setup paths"
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1
puts "sta: worst hold path, ideal clock"
report_checks -path_delay min -group_path_count 1 -digits 1
report_tns -digits 1
puts "worst setup slack [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts "worst hold slack [sta::format_time [sta::worst_slack_cmd min] 1] ps"
