set clk_period 2778
create_clock -name core_clock -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]
set data_outputs [all_outputs]

# In a unit layout every port delay is taken from the clock at one of the
# unit's own flops rather than from the ideal edge. The neighbouring units and
# the bus agents sit on the same balanced tree, so their flops see the same
# insertion delay. Against the ideal edge the unit's own tree delay (90 to
# 390 ps after clock tree synthesis) turns into a hold requirement on every
# input, and the hold repair ran out of buffers on ej_res, ej_dma and ej_cov.
# Before clock tree synthesis the reference pin sees the ideal edge.
set port_reference [list -clock core_clock]
if { $::env(DESIGN_NAME) != "ej_top" } {
  set clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  if { [llength $clock_pins] > 0 } {
    lappend port_reference -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]
  }
}

# bus ports: 30 percent of the period outside the block, 20 ps hold margin
set bus_share 0.3
if { $::env(DESIGN_NAME) == "ej_top" } {
  set bus_inputs $data_inputs
  set bus_outputs $data_outputs
} else {
  set bus_inputs [get_ports -quiet {p*_i axi_*_i}]
  set bus_outputs [get_ports -quiet {p*_o axi_*_o irq_o}]
}
if { [llength $bus_inputs] > 0 } {
  set_input_delay -max [expr $clk_period * $bus_share] {*}$port_reference $bus_inputs
  set_input_delay -min 20 {*}$port_reference $bus_inputs
}
if { [llength $bus_outputs] > 0 } {
  set_output_delay -max [expr $clk_period * $bus_share] {*}$port_reference $bus_outputs
  set_output_delay -min -20 {*}$port_reference $bus_outputs
}

# Ports between units split the period: 40 percent to the sending unit, 20 to
# the owner multiplexers of ej_top and 40 to the receiving unit, so that a path
# between two unit layouts closes at the block clock. The wires between units
# are not in either share.
set send_share 0.4
set glue_share 0.2
set unit_inputs [delete_from_list $data_inputs $bus_inputs]
set unit_outputs [delete_from_list $data_outputs $bus_outputs]
if { [llength $unit_inputs] > 0 } {
  set_input_delay -max [expr $clk_period * ($send_share + $glue_share)] {*}$port_reference $unit_inputs
  set_input_delay -min 20 {*}$port_reference $unit_inputs
}
if { [llength $unit_outputs] > 0 } {
  set_output_delay -max [expr $clk_period * (1 - $send_share)] {*}$port_reference $unit_outputs
  set_output_delay -min -20 {*}$port_reference $unit_outputs
}
