source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source [file dirname [info script]]/summary.tcl

# the reset net is unbuffered before placement, so only data pins and outputs are timed here
set endpoints [concat [all_registers -data_pins] [all_outputs]]
foreach corner $::env(CORNERS) {
  puts "corner $corner"
  report_checks -corner $corner -path_delay max -to $endpoints -group_path_count 10 \
    -endpoint_path_count 1 -fields {slew cap fanout} -digits 1
}
report_summary $endpoints
