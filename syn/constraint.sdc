set clk_period 2778
create_clock -name core_clock -period $clk_period [get_ports clk]

# bus ports: 30 percent of the period outside the block, 20 ps hold margin
set io_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max [expr $clk_period * 0.3] -clock core_clock $io_inputs
set_input_delay -min 20 -clock core_clock $io_inputs
set_output_delay -max [expr $clk_period * 0.3] -clock core_clock [all_outputs]
set_output_delay -min -20 -clock core_clock [all_outputs]

# the reset input is synchronized inside, so only its release is timed
set_input_delay -max [expr $clk_period * 0.3] -clock core_clock [get_ports rst_n]
set_input_delay -min 20 -clock core_clock [get_ports rst_n]
