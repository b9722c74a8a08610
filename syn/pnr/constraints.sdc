# Silkeborg-DFE layout constraints

# Clock, 368.64 MHz, in picoseconds
set clock_period 2712.6
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
# A neighbouring block gets 20 % of the period on each side. The minimum delays
# model its clock-to-output time (inputs) and its hold time (outputs). The reset
# input gets the same budget, and OpenSTA's recovery and removal checks time it
# to every asynchronous reset pin of the job. The synchronizer's last flip-flop
# and the net from it to the jobs lie in sdf_top, which no job holds.
#
# Until clock tree synthesis the ports are timed against clk_port, an ideal
# copy of the clock. syn/pnr/port_latency.tcl then moves the same budgets to
# the job's own clock as it arrives at its earliest register clock pin
# (-reference_pin), because the neighbour's launching and capturing registers
# sit at the end of a tree like this one, at the same corner. Change the
# budgets in both files.
create_clock -name clk_port -period $clock_period
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_port -max [expr {0.2 * $clock_period}] $data_inputs
set_input_delay -clock clk_port -min 50 $data_inputs
set_output_delay -clock clk_port -max [expr {0.2 * $clock_period}] [all_outputs]
set_output_delay -clock clk_port -min -20 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
