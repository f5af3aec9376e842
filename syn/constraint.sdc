set clock_period 2500
set io_max_delay [expr {0.2 * $clock_period}]
set input_min_delay 50
set output_min_delay 0

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]
