set clk_period 2712.67
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name core_clock -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# the reset is synchronized outside the block and fans out unbuffered until placement
set_input_delay -max $io_max -clock core_clock [get_ports i_rst_n]
set_input_delay -min $io_min -clock core_clock [get_ports i_rst_n]
