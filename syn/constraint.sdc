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
# rst_n fans out unbuffered to every flop until placement buffers it, so it is left untimed in synthesis
# and in the flow's own repair steps. The sign-off check of the routed design sets SLV_TIME_RESET and
# then times it like any other input, which covers recovery and removal at the flops.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0 && ![info exists ::env(SLV_TIME_RESET)]} {
  set_false_path -from $reset_ports
}
