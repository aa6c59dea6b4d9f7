set clk_period 2604
set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

# vdf_glue has no flops and no clock port, so its port delays refer to a virtual clock
if {[llength [get_ports -quiet i_clk]]} {
  create_clock -name core_clock -period $clk_period [get_ports i_clk]
} else {
  create_clock -name core_clock -period $clk_period
}

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# reset comes from a core flop and is buffered after placement
set_input_delay -max [expr {$clk_period * 0.10}] -clock core_clock [get_ports i_rst_n]
set_input_delay -min $input_min -clock core_clock [get_ports i_rst_n]
