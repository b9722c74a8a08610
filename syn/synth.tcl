# ASAP7 synthesis

yosys -import

set top $::env(SYNTH_TOP)
set out [file normalize $::env(SYNTH_DIR)]
set period $::env(SYNTH_PERIOD_PS)
set keep $::env(SYNTH_KEEP)
set cell_libs [lsort [glob $out/lib/asap7sc7p5t_*.lib]]
set macro_libs [lsort [glob $out/lib/fake*.lib]]
set seq_lib [glob $out/lib/asap7sc7p5t_SEQ_*.lib]
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

proc selected {args} {
  return [split [string trim [tee -q -s result.string select -list {*}$args]] "\n"]
}

# Return the modules whose names match a glob pattern
proc modules {pattern} {
  set names {}
  foreach line [lrange [split [string trim [tee -q -s result.string ls]] "\n"] 1 end] {
    set name [string trim $line]
    if {[string match $pattern $name]} {
      lappend names $name
    }
  }
  return $names
}

proc escape {name} {
  return [string map {\[ \\\[ \] \\\] * \\* ? \\?} $name]
}

# Return every hierarchical path at which a module is instantiated
proc instance_paths {module top} {
  if {$module eq $top} {
    return [list ""]
  }
  set paths {}
  foreach cell [selected t:[escape $module]] {
    set slash [string first / $cell]
    set parent [string range $cell 0 [expr {$slash - 1}]]
    set name [string range $cell [expr {$slash + 1}] end]
    foreach prefix [instance_paths $parent $top] {
      lappend paths [expr {$prefix eq "" ? $name : "$prefix.$name"}]
    }
  }
  return $paths
}

# Keep the merged Liberty cache private, because other runs share the default one
libcache -scl -dir $out/scl

# Read the cells and macros as black boxes, then the design with its hierarchy
puts "synth: reading $top"
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}
read_slang -f $out/sources.f --top $top --keep-hierarchy --disable-instance-caching=false \
  --ignore-assertions
hierarchy -check -top $top
yosys proc
memory_collect

# List every RAM wrapper instance
set memory_report [open $out/memories.txt w]
set problem_report [open $out/memory_problems.txt w]
foreach module [concat [modules sdf_ram_sp\$*] [modules sdf_ram_1r1w\$*]] {
  set tiles [selected [escape $module]/t:sdf_asap7_*]
  set arrays [selected [escape $module]/t:\$mem_v2]
  set paths [instance_paths $module $top]
  if {[llength $tiles] > 0 && [lindex $tiles 0] ne ""} {
    set cell [string range [lindex $tiles 0] [expr {[string first / [lindex $tiles 0]] + 1}] end]
    set depth [rtlil::get_attr -uint $module $cell sdf_ram_depth]
    set width [rtlil::get_attr -uint $module $cell sdf_ram_width]
    set macro_depth [rtlil::get_attr -uint $module $cell sdf_ram_macro_depth]
    set macro_width [rtlil::get_attr -uint $module $cell sdf_ram_macro_width]
    set kind [expr {[string match sdf_ram_sp* $module] ? "fakeram7" : "fakeregfile"}]
    set implementation "[llength $tiles] x ${kind}_${macro_depth}x${macro_width}"
  } elseif {[llength $arrays] > 0 && [lindex $arrays 0] ne ""} {
    set cell [string range [lindex $arrays 0] [expr {[string first / [lindex $arrays 0]] + 1}] end]
    set depth [rtlil::get_param -uint $module $cell SIZE]
    set width [rtlil::get_param -uint $module $cell WIDTH]
    set implementation "flip-flops"
  } else {
    set depth 0
    set width 0
    set implementation "no storage found"
    puts $problem_report "$module has no storage"
  }
  foreach path $paths {
    set line [format "%-70s %6d x %4d = %8d bits  %s" $path $depth $width \
      [expr {$depth * $width}] $implementation]
    puts $memory_report $line
  }
}
close $memory_report

# Refuse arrays over 4,096 bits outside the wrappers, as the layout flow does
foreach array [selected t:\$mem_v2] {
  if {$array eq ""} {
    continue
  }
  set slash [string first / $array]
  set module [string range $array 0 [expr {$slash - 1}]]
  set cell [string range $array [expr {$slash + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $cell SIZE] * [rtlil::get_param -uint $module $cell WIDTH]}]
  if {$bits > 4096 && ![string match sdf_ram_* $module]} {
    puts "synth: array $array of $bits bits is outside the RAM wrappers"
    puts $problem_report "$array: $bits bits outside the RAM wrappers"
  }
}
close $problem_report

# Keep the named modules as separate hierarchy
foreach name $keep {
  set modules [modules $name\$*]
  if {[llength $modules] == 0} {
    puts "synth: keep $name: not in this build"
    continue
  }
  puts "synth: keep $name: [llength $modules] module(s)"
  setattr -mod -set keep_hierarchy 1 {*}[lmap module $modules {escape $module}]
}

# Map to generic logic with the other modules flattened
puts "synth: coarse and fine synthesis"
synth -top $top -flatten -noabc
opt -purge

# Map flip-flops and logic to the slow-corner cells
puts "synth: technology mapping at $period ps"
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -constr $out/abc.constr \
  {*}[concat {*}[lmap lib $cell_libs {list -liberty $lib}]] {*}$dont_use -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped

# Report and write the netlist
tee -q -o $out/stat.txt stat -top $top {*}[concat {*}[lmap lib [concat $cell_libs $macro_libs] {list -liberty $lib}]]
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
puts "synth: netlist written to $out/netlist.v"
