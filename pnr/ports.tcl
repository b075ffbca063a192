# =============================================================================
# ports.tcl : port delays against each corner's clock tree
# =============================================================================

# Runs once the netlist and the SDC are read. The port budgets of the SDC
# are moved from the virtual clock to the clock at one flip-flop of the
# unit, so every corner times its ports against its own tree. A virtual
# clock holds one latency for all corners: the WC tree then set the BC hold
# checks of the outputs, about 110 ps too late.

# Reference flip-flop, first by name
set port_reference ""
set flop_pins {}
foreach pin [all_registers -clock clk_i -edge_triggered -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_memory]} {
    lappend flop_pins [get_full_name $pin]
  }
}
if {[llength $flop_pins] > 0} {
  set port_reference [get_pins [lindex [lsort $flop_pins] 0]]
}

# Port budgets of the SDC
if {$port_reference eq ""} {
  puts "ports.tcl: no flip-flop on clk_i, ports stay on the virtual clock"
} else {
  set data_inputs [all_inputs -no_clocks]
  unset_input_delay  -clock clk_port $data_inputs
  unset_output_delay -clock clk_port [all_outputs]
  set_input_delay  -max $::input_delay_max  -clock clk_i -reference_pin $port_reference $data_inputs
  set_input_delay  -min $::input_delay_min  -clock clk_i -reference_pin $port_reference $data_inputs
  set_output_delay -max $::output_delay_max -clock clk_i -reference_pin $port_reference [all_outputs]
  set_output_delay -min $::output_delay_min -clock clk_i -reference_pin $port_reference [all_outputs]
  puts "ports.tcl: port delays against [get_full_name $port_reference]"
}
