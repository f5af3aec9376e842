set clock_period 2500
set io_max_delay [expr {0.2 * $clock_period}]
set input_min_delay 50
set output_min_delay 0

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are referred to the clock pin of the first register-bank macro rather than
# to the clk port, because the registers outside the block sit on the same balanced clock
# tree. Referred to the port, every input would carry the full insertion delay of the tree
# (about 450 ps at the slow corner) as a hold violation. Before clock-tree synthesis the
# reference pin has no latency, so the delays are then the same as at the port. A unit
# laid out alone has no such macro and keeps the port as its reference.
set reference_pin [get_pins -quiet \
  {u_operand.u_regfile.g_lane[0].g_bank[0].u_bank.g_macros.g_slice[0].g_column[0].u_macro/clk}]
set reference [expr {[llength $reference_pin] ? [list -reference_pin $reference_pin] : {}}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max_delay -clock clk {*}$reference $data_inputs
set_input_delay -min $input_min_delay -clock clk {*}$reference $data_inputs
set_output_delay -max $io_max_delay -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min_delay -clock clk {*}$reference [all_outputs]
