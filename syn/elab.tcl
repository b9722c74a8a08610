# Elaboration check

yosys -import

set top $::env(ELAB_TOP)
set sources $::env(ELAB_SOURCES)

# Read the whole design, flattened
puts "elab: reading $top"
read_slang {*}$sources --top $top
hierarchy -check -top $top
yosys proc

# Check loops, drivers and latches
puts "elab: checking $top for latches, logic loops and conflicting or missing drivers"
check -assert -nolatches

# Find undriven variables
# The frontend ties a variable that is never assigned to its X default instead
# of leaving it undriven, so check cannot see it. Every X constant is turned
# into an anyseq cell and any named net that such a cell drives is reported.
opt_clean
setundef -anyseq
opt_clean
set undriven [tee -q -s result.string select -list t:\$anyseq %co:+\[Y\] t:\$anyseq %d w:\$* %d]
set undriven [string trim $undriven]
if {$undriven ne ""} {
  puts "elab: undriven nets in $top:"
  puts $undriven
  error "elab: $top has undriven nets"
}

puts "elab: $top passed"
