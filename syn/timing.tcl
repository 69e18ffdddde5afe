# Static timing report
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design -no_black_boxes $::env(TOP)
read_sdc $::env(SDC)

# Check recovery and removal at asynchronous clears
set sta_recovery_removal_checks_enabled 1

# Use the routed clock tree and parasitics where given
# A netlist without parasitics is the synthesized one. There core_rst_n runs unbuffered from the
# synchronizer to every flop, so paths from the synchronizer (or from the rst_n of a unit laid out
# as the top) are left to the routed check. Hold is timed only on the routed netlist, because the
# flow adds the hold buffers after clock tree synthesis.
set routed [expr {[info exists ::env(SPEF)] && $::env(SPEF) ne ""}]
if {$routed} {
  read_spef $::env(SPEF)
  set_propagated_clock [all_clocks]
} elseif {[llength $reset_sync_clocks] > 0} {
  set_false_path -from [get_cells -of_objects $reset_sync_clocks]
} else {
  set_false_path -from [get_ports rst_n]
}

# Report the worst paths
puts "timing: $::env(TOP) from $::env(NETLIST)"
report_checks -path_delay max -group_path_count 10 -sort_by_slack -fields {slew cap fanout} -digits 1
report_tns -digits 1
report_wns -digits 1
set setup [sta::time_sta_ui [sta::worst_slack_cmd max]]
if {$routed} {
  report_checks -path_delay min -group_path_count 3 -sort_by_slack -digits 1
  set hold [sta::time_sta_ui [sta::worst_slack_cmd min]]
  puts [format "timing: worst setup slack %.1f ps, worst hold slack %.1f ps" $setup $hold]
} else {
  set hold ""
  puts [format "timing: worst setup slack %.1f ps, hold not timed before clock tree synthesis" $setup]
}

# Report the worst path ending in each unit
# A unit is named by its instance under the top (u_dbuf is slv_dbuf, g_mport[2].u_mport is
# slv_mport), so the instances of one unit share a row. One search ranks every endpoint.
set worst {}
foreach path [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
                -unique_paths_to_endpoint -sort_by_slack] {
  set pin [$path pin]
  set name [get_full_name $pin]
  set slack [$path slack]
  set unit "slv_top"
  foreach part [split $name "./"] {
    if {[string match "u_*" $part]} {
      set unit "slv_[string range $part 2 end]"
      break
    }
  }
  if {![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0]} {
    dict set worst $unit [list $slack $pin $name]
  }
}
puts "timing: worst setup path of each unit"
dict for {unit entry} $worst {
  puts [format "timing: unit %-12s slack %8.1f ps at %s" $unit \
          [sta::time_sta_ui [lindex $entry 0]] [lindex $entry 2]]
}
dict for {unit entry} $worst {
  puts "timing: worst path of $unit"
  report_checks -path_delay max -to [lindex $entry 1] -digits 1
}

# Fail on negative slack or a missing figure where asked
# A design with no constrained path reports an infinite slack, which is no pass.
proc slack_known {slack} {
  expr {[string is double -strict $slack] && abs($slack) < 1e9}
}
if {[info exists ::env(CHECK_SLACK)] && $::env(CHECK_SLACK) ne ""} {
  if {![slack_known $setup] || ($routed && ![slack_known $hold])} {
    puts "timing: FAILED, no slack figure"
    exit 1
  }
  if {$setup < 0 || ($routed && $hold < 0)} {
    puts "timing: FAILED, negative slack"
    exit 1
  }
}
