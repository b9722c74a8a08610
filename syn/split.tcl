# Hierarchy split for synthesis

yosys -import

set top $::env(SYNTH_TOP)
set out [file normalize $::env(SYNTH_DIR)]
set keep $::env(SYNTH_KEEP)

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

# Read the macros as black boxes, then the design with its hierarchy
puts "split: reading $top"
foreach lib [lsort [glob $out/lib/*.lib]] {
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
    puts "split: array $array of $bits bits is outside the RAM wrappers"
    puts $problem_report "$array: $bits bits outside the RAM wrappers"
  }
}
close $problem_report

# Mark the kept modules and flatten everything else into them
set kept [list $top]
foreach name $keep {
  set found [modules $name\$*]
  if {[llength $found] == 0} {
    puts "split: keep $name: not in this build"
    continue
  }
  puts "split: keep $name: [llength $found] variant(s)"
  lappend kept {*}$found
}
setattr -mod -set keep_hierarchy 1 {*}[lmap module $kept {escape $module}]
flatten
hierarchy -top $top
opt_clean

# Give each variant a plain name, numbered when a module has several
foreach module [lsort $kept] {
  dict lappend variants [lindex [split $module \$] 0] $module
  dict set first_paths $module [lindex [lsort -dictionary [instance_paths $module $top]] 0]
}
set renamed {}
dict for {base members} $variants {
  set index 0
  foreach module $members {
    set name [expr {[llength $members] == 1 ? $base : "${base}_$index"}]
    if {$module ne $name} {
      chtype -set $name t:[escape $module]
      yosys rename $module $name
    }
    dict set renamed $name [dict get $first_paths $module]
    incr index
  }
}

# Write each module with the kept modules it instantiates
set hierarchy_report [open $out/hierarchy.txt w]
file mkdir $out/modules
foreach name [lsort [dict keys $renamed]] {
  puts $hierarchy_report "module $name [dict get $renamed $name]"
  foreach child [lsort [dict keys $renamed]] {
    set count [llength [lsearch -all -inline -not [selected $name/t:$child] ""]]
    if {$count > 0} {
      puts $hierarchy_report "child $name $child $count"
    }
  }
  file mkdir $out/modules/$name
  select $name
  write_rtlil -selected $out/modules/$name/rtl.il
  select -clear
}
close $hierarchy_report

# Write the port stubs that parents read in place of their children
blackbox {*}[dict keys $renamed]
foreach name [dict keys $renamed] {
  select =$name
  write_rtlil -selected $out/modules/$name/stub.il
  select -clear
}
puts "split: [dict size $renamed] modules written to $out/modules"
