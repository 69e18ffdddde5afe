# Mutant equivalence proof

# Settings of the row: top, files, probes, blacklist, conditions, and optionally monitors and legal
set id $::env(EQUIV_ID)
set gate_root $::env(EQUIV_GATE)
set out $::env(EQUIV_OUT)
set monitors {}
set legal {}
source formal/equiv/$id.tcl
if {($legal eq "") != ([llength $monitors] == 0)} {
  error "equiv: $id: monitors and legal must be set together"
}

proc selected {expression} {
  return [string trim [yosys tee -q -s result.string select -list {*}$expression]]
}

# Add a plain wire driven by an expression and make it an output, so that both sides carry it
proc add_probe {top name width expression} {
  yosys add -wire $name $width $top
  yosys cd $top
  yosys connect -set $name $expression
  yosys cd
  yosys expose $top/w:$name
}

# Elaborate the original and the faulty copy the same way, with every register as an output
# Monitors are read from this tree into both copies, because the faulty copy holds only the sources.
foreach {side root} [list gold . gate $gate_root] {
  yosys design -reset
  puts "equiv: $id: reading the $side unit $top from $root"
  yosys read_slang --top $top --unroll-limit=100000 {*}[lmap path $files {file join $root $path}] \
    {*}$monitors
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten

  # Bring out the monitor's legal signal before its logic is cleaned away as unused
  if {$legal ne ""} {
    add_probe $top equiv_legal 1 $legal
  }
  yosys memory_map
  yosys opt_clean
  yosys expose -dff $top

  # Add the row's probes under the same names on both sides
  foreach {name width expression} $probes {
    add_probe $top $name $width $expression
  }
  yosys rename $top $side
  yosys design -save $side
}

# Join both sides on shared inputs, with a comparison for each output and register
yosys design -reset
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys miter -equiv -make_outputs -make_outcmp -flatten gold gate miter
yosys hierarchy -top miter

# Assert every comparison, except the faulty register, and some only while a qualifier is set
set comparisons [split [selected {miter/w:cmp_*}] "\n"]
set compared 0
set conditioned 0
set skipped {}
yosys cd miter
foreach wire $comparisons {
  set name [string range [lindex [split $wire /] 1] 4 end]
  if {[lsearch -exact $blacklist $name] >= 0} {
    lappend skipped $name
  } elseif {[dict exists $conditions $name]} {
    yosys add -assert cmp_$name -if gold_[dict get $conditions $name]
    puts "equiv: $id: $name compared only while [dict get $conditions $name] is set"
    incr compared
    incr conditioned
  } else {
    yosys add -assert cmp_$name
    incr compared
  }
}

# Enforce every comparison only while the gold monitor has seen legal inputs in every cycle so far
if {$legal ne ""} {
  yosys add -assume gold_equiv_legal
  puts "equiv: $id: comparisons enforced only while $legal has been set in every cycle"
}
yosys cd
puts "equiv: $id: $compared outputs and registers compared, not compared: [join $skipped { }]"
if {[llength $skipped] != [llength $blacklist] || $conditioned != [dict size $conditions]} {
  error "equiv: $id: a register named in the blacklist or the conditions was not found"
}

# Write one AIG whose output is set when any assertion fails, for ABC to prove
# Registers without a reset start at zero in both copies, and rst_n is a free input in every cycle.
# miter -assert turns an assumption into a register that holds the output low from the first
# cycle in which the assumption fails.
yosys async2sync
yosys delete miter/w:trigger
yosys miter -assert miter
yosys techmap
yosys opt -fast
yosys dffunmap
yosys aigmap
yosys opt_clean
yosys setundef -undriven -zero
yosys setundef -init -zero
yosys write_aiger -zinit $out/miter.aig
puts "equiv: $id: wrote $out/miter.aig"
