set clock_period 2500
set io_max_delay [expr {0.2 * $clock_period}]
set input_min_delay 50
set output_min_delay 0

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays are referred to a clock pin at the leaves of the balanced clock tree rather
# than to the clk port, because the registers outside the block sit on the same tree.
# Referred to the port, every input would carry the full insertion delay of the tree (about
# 450 ps at the slow corner) as a hold violation. The whole top takes the clock pin of its
# first register-bank macro. Before clock-tree synthesis the reference pin has no latency, so
# the delays are then the same as at the port.
#
# A unit laid out alone stands for one part of the top, whose neighbours hang from the same
# balanced tree, so its ports are referred to a leaf of its own tree: the first register-bank
# macro of the operand path, the first stack macro of the reconvergence unit, and otherwise
# the clock pin of the first register that timing finds. The parent's registers then launch
# and capture at the latency of the unit's own leaves, as they do in the whole top.
set reference_candidates {
  {u_operand.u_regfile.g_lane[0].g_bank[0].u_bank.g_macros.g_slice[0].g_column[0].u_macro/clk}
  {u_regfile.g_lane[0].g_bank[0].u_bank.g_macros.g_slice[0].g_column[0].u_macro/clk}
  {u_stack.u_ram.g_macros.g_slice[0].g_column[0].u_macro/clk}
}
set reference_pin {}
foreach candidate $reference_candidates {
  set reference_pin [get_pins -quiet $candidate]
  if {[llength $reference_pin]} {
    break
  }
}
if {![llength $reference_pin]} {
  set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
}
set reference [expr {[llength $reference_pin] ? [list -reference_pin $reference_pin] : {}}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max_delay -clock clk {*}$reference $data_inputs
set_input_delay -min $input_min_delay -clock clk {*}$reference $data_inputs
set_output_delay -max $io_max_delay -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min_delay -clock clk {*}$reference [all_outputs]
