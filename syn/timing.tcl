# Static timing report
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# Use the routed clock tree and parasitics where given
# Before placement the synchronized reset net is not yet buffered, so it is left untimed.
if {[info exists ::env(SPEF)] && $::env(SPEF) ne ""} {
  read_spef $::env(SPEF)
  set_propagated_clock [all_clocks]
} else {
  set_false_path -from [get_cells -hierarchical *reset_sync*]
}

# Report the worst paths
puts "timing: $::env(TOP) from $::env(NETLIST)"
report_checks -path_delay max -group_path_count 10 -sort_by_slack -fields {slew cap fanout} -digits 1
report_checks -path_delay min -group_path_count 3 -sort_by_slack -digits 1
report_tns -digits 1
report_wns -digits 1
set setup [sta::time_sta_ui [sta::worst_slack_cmd max]]
set hold [sta::time_sta_ui [sta::worst_slack_cmd min]]
puts [format "timing: worst setup slack %.1f ps, worst hold slack %.1f ps" $setup $hold]

# Fail on negative slack where asked
if {[info exists ::env(CHECK_SLACK)] && $::env(CHECK_SLACK) ne "" && ($setup < 0 || $hold < 0)} {
  puts "timing: FAILED, negative slack"
  exit 1
}
