set clk_period 2778
create_clock -name core_clock -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]
set data_outputs [all_outputs]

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
  set_input_delay -max [expr $clk_period * $bus_share] -clock core_clock $bus_inputs
  set_input_delay -min 20 -clock core_clock $bus_inputs
}
if { [llength $bus_outputs] > 0 } {
  set_output_delay -max [expr $clk_period * $bus_share] -clock core_clock $bus_outputs
  set_output_delay -min -20 -clock core_clock $bus_outputs
}

# Ports between units split the period: 40 percent to the sending unit, 20 to
# the owner multiplexers of ej_top and 40 to the receiving unit, so that a path
# between two unit layouts closes at the block clock. The wires between units
# are not in either share.
set send_share 0.4
set glue_share 0.2
set unit_inputs [delete_from_list $data_inputs $bus_inputs]
set unit_outputs [delete_from_list $data_outputs $bus_outputs]

# The sending unit's flops sit on the same clock tree, so unit inputs are
# timed against a virtual clock that carries the tree's insertion delay (about
# 120 ps at WC in a unit layout). Against the ideal clock every input would
# need about 150 ps of hold buffers.
if { [llength $unit_inputs] > 0 } {
  create_clock -name unit_clock -period $clk_period
  set_clock_latency -source 120 [get_clocks unit_clock]
}
if { [llength $unit_inputs] > 0 } {
  set_input_delay -max [expr $clk_period * ($send_share + $glue_share)] -clock unit_clock $unit_inputs
  set_input_delay -min 20 -clock unit_clock $unit_inputs
}
# Unit outputs are timed against the ideal clock. Against the virtual clock a
# small unit, whose own tree is shorter than 120 ps, needed a hold buffer on
# every output and ran out of buffers in clock tree synthesis. The ideal edge
# takes the launching tree's delay out of the sending unit's share instead.
if { [llength $unit_outputs] > 0 } {
  set_output_delay -max [expr $clk_period * (1 - $send_share)] -clock core_clock $unit_outputs
  set_output_delay -min -20 -clock core_clock $unit_outputs
}
