# Cell model check against the Liberty files

yosys -import

set models $::env(CELL_MODELS)
set libraries $::env(CELL_LIBRARIES)

# Read the models under other names, then the cells as Yosys reads them
read_verilog $models
set file [open $models]
set matches [regexp -all -inline -line {^module (\S+) \(} [read $file]]
close $file
set names [lsort [lmap {line name} $matches {set name}]]
foreach name $names {
  yosys rename $name ${name}__model
}
foreach library $libraries {
  read_liberty -ignore_miss_func $library
}
yosys proc
async2sync

# Prove every model equal to its cell for 8 clocks from a zero state
foreach name $names {
  puts "check_cells: $name"
  design -save all
  miter -equiv -flatten -ignore_gold_x $name ${name}__model miter
  hierarchy -top miter
  flatten
  opt_clean
  sat -seq 8 -set-init-zero -prove trigger 0 -verify -show-ports miter
  design -load all
}
puts "check_cells: [llength $names] models equal to their cells"
