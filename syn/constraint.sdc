# Silverton-PMC timing constraints
set clock_period 2200
set input_max 440
# The registers that drive our inputs sit on the same clock tree as ours, so their launch is
# late by about the same insertion delay (250 ps after clock tree synthesis). The minimum input
# delay counts that latency; without it every input pin needs a hold chain of that length.
set clock_insertion 250
set input_min [expr {$clock_insertion + 50}]
set output_max 440
set output_min 50

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports
set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Reset
# rst_n drives only the asynchronous clears of the two synchronizer flops, and its source may
# release it at any time. A release that lands in the first flop's recovery or removal window can
# leave it metastable for a cycle, which the second flop absorbs before core_rst_n rises, so rst_n is
# false-pathed into the synchronizer. Recovery and removal of core_rst_n stay timed at every flop.
# The synchronizer is kept as a module (u_reset_sync/...) or flattened into the top (u_reset_sync.*).
# A unit laid out as the top has no synchronizer, and there rst_n is timed like any other input.
set reset_sync_cells [get_cells -quiet {u_reset_sync/* u_reset_sync.*}]
set reset_sync_clocks [get_pins -quiet -of_objects $reset_sync_cells -filter "is_register_clock==1"]
if {[llength $reset_sync_clocks] == 2} {
  set_false_path -from [get_ports rst_n] -to [get_cells -of_objects $reset_sync_clocks]
} elseif {[current_design] eq "slv_top" || [llength $reset_sync_cells] > 0} {
  error "constraint.sdc: [llength $reset_sync_clocks] reset synchronizer flops found in [current_design], not 2"
}
