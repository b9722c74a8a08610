# Silkeborg-DFE timing constraints

# Clock, 368.64 MHz, in picoseconds
set clock_period 2712.6
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
# A neighbouring block gets 20 % of the period on each side. The minimum delays
# model its clock-to-output time (inputs) and its hold time (outputs).
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.2 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max [expr {0.2 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Reset
# The reset input is asynchronous and is released through the synchronizer, so
# no path from it is timed. Before placement the synchronized reset is one
# unbuffered net, and syn/sta.tcl leaves out recovery and removal. The layout
# jobs time the release at their own reset port (syn/pnr/constraints.sdc), but
# no job holds sdf_top, so the net from the synchronizer to the units is timed
# nowhere.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
