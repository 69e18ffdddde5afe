# Silverton-PMC timing constraints
set clock_period 2200
set port_delay_max 440
set port_delay_min 50

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Find the reset synchronizer
# Synthesis keeps it as a module (u_reset_sync/...) or flattens it into the top (u_reset_sync.*).
# A unit laid out as the top has none.
set reset_sync_cells [get_cells -quiet {u_reset_sync/* u_reset_sync.*}]
set reset_sync_clocks [get_pins -quiet -of_objects $reset_sync_cells -filter "is_register_clock==1"]
if {[llength $reset_sync_clocks] != 2 && ([current_design] eq "slv_top" || [llength $reset_sync_cells] > 0)} {
  error "constraint.sdc: [llength $reset_sync_clocks] reset synchronizer flops found in [current_design], not 2"
}

# Choose the port delay reference
# The first synchronizer flop by name, or in a unit laid out as the top the first flip-flop by name.
# Macro clock pins are left out, because a macro is not a leaf of the balanced tree.
set reference_clocks $reset_sync_clocks
if {[llength $reference_clocks] == 0} {
  foreach cell [all_registers -cells -edge_triggered] {
    if {[string match "*DFF*" [get_property $cell ref_name]]} {
      lappend reference_clocks {*}[get_pins -of_objects $cell -filter "is_register_clock==1"]
    }
  }
}
set clock_names {}
foreach pin $reference_clocks {
  lappend clock_names [get_full_name $pin]
}
if {[llength $clock_names] == 0} {
  error "constraint.sdc: no flip-flop in [current_design] to take the port delays from"
}
set port_reference [get_pins [lindex [lsort $clock_names] 0]]

# Ports
# The registers at the far end of every port sit on the chip's clock tree, which is balanced with
# ours, so every port delay is taken from the clock at one of our flops (-reference_pin). The
# neighbours' latency then follows our tree at each corner for the minimum and the maximum of every
# input and output, and it is zero before clock tree synthesis, like that of every other flop.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $port_reference -max $port_delay_max $data_inputs
set_input_delay -clock clk -reference_pin $port_reference -min $port_delay_min $data_inputs
set_output_delay -clock clk -reference_pin $port_reference -max $port_delay_max [all_outputs]
set_output_delay -clock clk -reference_pin $port_reference -min $port_delay_min [all_outputs]

# Port drive and load
# The neighbours drive each input from a small buffer and take each output into a few gate inputs
# over a short wire. The ASAP7 platform's driver cell and load for ABC (ABC_DRIVER_CELL and
# ABC_LOAD_IN_FF) stand for them.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Reset
# rst_n drives only the asynchronous clears of the two synchronizer flops, and its source may
# release it at any time. A release that lands in the first flop's recovery or removal window can
# leave it metastable for a cycle, which the second flop absorbs before core_rst_n rises, so rst_n is
# false-pathed into the synchronizer. Recovery and removal of core_rst_n stay timed at every flop.
# In a unit laid out as the top, rst_n stands for core_rst_n and is timed like any other input.
if {[llength $reset_sync_clocks] == 2} {
  set_false_path -from [get_ports rst_n] -to [get_cells -of_objects $reset_sync_clocks]
}
