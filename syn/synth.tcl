# ASAP7 synthesis of one module

yosys -import

set module $::env(SYNTH_MODULE)
set out [file normalize $::env(SYNTH_DIR)]
set work $out/modules/$module
set period $::env(SYNTH_PERIOD_PS)
set cell_libs [lsort [glob $out/lib/asap7sc7p5t_*.lib]]
set macro_libs [lsort [glob $out/lib/fake*.lib]]
set seq_lib [glob $out/lib/asap7sc7p5t_SEQ_*.lib]
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

libcache -scl -dir $out/scl

# Read the cells, the child stubs and the module
puts "synth: reading $module"
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}
foreach child $::env(SYNTH_CHILDREN) {
  read_rtlil $out/modules/$child/stub.il
}
read_rtlil $work/rtl.il
hierarchy -check -top $module

# Map to generic logic
puts "synth: coarse and fine synthesis of $module"
synth -top $module -flatten -noabc
opt -purge

# Map flip-flops and logic to the slow-corner cells
puts "synth: technology mapping of $module at $period ps"
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero
set constr [open $work/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $work/abc.constr \
  {*}[concat {*}[lmap lib $cell_libs {list -liberty $lib}]] {*}$dont_use -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped

# Report the cells and write the netlist
tee -q -o $work/stat.json stat -json -top $module
write_verilog -noattr -noexpr -nohex -nodec $work/netlist.v
puts "synth: $module written to $work/netlist.v"
