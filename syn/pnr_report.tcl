source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# timing uses the extracted parasitics of the routed design, so a missing spef is an error
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
source [file dirname [info script]]/summary.tcl

# signal nets with two or more pins and no routed wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "routed nets [expr {$nets - $unrouted}] of $nets"
puts "unrouted nets $unrouted"

report_summary {}
