# Elaboration check of the shipped builds
set out build/elab
file mkdir $out
set failed 0

foreach build {full reduced} {
  yosys design -reset
  puts "elab: reading $build build"
  yosys read_slang --top slv_top --unroll-limit=100000 -f rtl/$build.f
  yosys hierarchy -check -top slv_top
  yosys proc

  # Count latches left by proc
  set found [string trim [yosys tee -q -s result.string select -list t:\$*latch* t:\$sr t:\$_SR_* t:\$_DLATCH*]]
  set latches [expr {$found eq "" ? 0 : [llength [split $found "\n"]]}]

  # Flatten so that loops and drivers across modules show
  yosys flatten
  yosys tee -q -o $out/${build}_check.txt check
  set handle [open $out/${build}_check.txt]
  set report [read $handle]
  close $handle

  # Find nets left undriven
  # The slang frontend ties an undriven variable to x rather than leaving it open, and check misses that,
  # so every net tied to an x constant is counted as undriven.
  yosys opt_clean
  yosys write_rtlil $out/${build}.il
  set handle [open $out/${build}.il]
  set undriven {}
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^  connect (\S+) (.*)$} $line -> net value] && [regexp {\d+'[01xz]*[xz]} $value]} {
      lappend undriven $net
    }
  }
  close $handle
  foreach net $undriven {
    puts "elab: $build: undriven net $net"
  }

  # Any problem found by check fails
  set problems -1
  regexp {Found and reported (\d+) problems} $report -> problems
  foreach line [split $report "\n"] {
    if {[regexp {^Warning|found logic loop|no driver|conflicting driver} $line]} {
      puts "elab: $build: $line"
    }
  }
  set before $failed
  if {$problems != 0} {
    puts "elab: $build FAILED, check reported $problems problems (see $out/${build}_check.txt)"
    set failed 1
  }
  if {[llength $undriven] != 0} {
    puts "elab: $build FAILED, [llength $undriven] undriven nets"
    set failed 1
  }
  if {$latches != 0} {
    puts "elab: $build FAILED, $latches latches"
    puts $found
    set failed 1
  }
  if {$failed == $before} {
    puts "elab: $build clean, no latch, loop, undriven or multiply driven net"
  }
}

if {$failed} {
  error "elab: failed"
}
puts "elab: passed"
