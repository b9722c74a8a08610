# Cell models merged into one module netlist

yosys -import

set module $::env(INLINE_MODULE)

# Read the cell models, the macros and the kept children as black boxes, then the netlist
read_verilog $::env(CELL_MODELS)
read_verilog -lib $::env(MACRO_MODELS)
foreach stub $::env(INLINE_STUBS) {
  read_rtlil $stub
}
read_verilog $::env(INLINE_NETLIST)
hierarchy -check -top $module

# Replace every cell by its model and write the module alone
yosys proc
flatten
opt_clean
select $module
write_verilog -noattr -selected $::env(INLINE_OUTPUT)
