# worst setup and hold slack per corner, then cell, macro and area totals
proc report_summary {endpoints} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      if {$endpoints == {}} {
        set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack]
      } else {
        set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack \
          -to $endpoints]
      }
      set path [lindex $paths 0]
      puts "worst $delay slack $corner [sta::format_time [$path slack] 1]"
    }
  }

  # fill, tap and end cells are left out of the cell count
  set cells 0
  set macros 0
  set area 0
  foreach instance [[ord::get_db_block] getInsts] {
    set master [$instance getMaster]
    if {[$master isBlock]} {
      incr macros
    } elseif {[$master getType] ni {CORE CORE_TIEHIGH CORE_TIELOW}} {
      continue
    } else {
      incr cells
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
  }
  set microns [[ord::get_db_tech] getDbUnitsPerMicron]
  puts "cells $cells"
  puts "macros $macros"
  puts "design area [format %.1f [expr {$area / $microns / $microns}]] um2"
}
