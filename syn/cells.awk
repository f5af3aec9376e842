# per-instance and per-unit cell, area, flop and macro counts from a hierarchical yosys stat
/^=== .*\$/ {
  split($2, name, "$")
  path = name[2]
  depth = split(path, level, ".")
  unit = depth > 1 ? level[2] : path
  if (!(unit in cells)) {
    order[++units] = unit
  }
}

/^ +[0-9]+ +[0-9.E+]+ +cells$/ && path != "" {
  instance_cells = $1
}

/^ +[0-9]+ +[0-9.E+]+ +DFF/ && path != "" {
  flops[unit] += $1
  instance_flops += $1
}

/^ +[0-9]+ +[0-9.E+]+ +fakeram/ && path != "" {
  macros[unit] += $1
  instance_cells -= $1
}

/^ +Chip area for module/ && path != "" {
  area[unit] += $NF
  cells[unit] += instance_cells
  printf "%-70s %7d %9.1f %6d\n", path, instance_cells, $NF, instance_flops
  path = ""
  instance_cells = 0
  instance_flops = 0
}

END {
  if (units == 0) {
    print "cells: no module in the stat report" > "/dev/stderr"
    exit 1
  }
  printf "\n%-16s %7s %9s %6s %6s\n", "unit", "cells", "area", "flops", "macros"
  for (i = 1; i <= units; i++) {
    unit = order[i]
    printf "%-16s %7d %9.1f %6d %6d\n", unit, cells[unit], area[unit], flops[unit], macros[unit]
    total_cells += cells[unit]
    total_area += area[unit]
    total_flops += flops[unit]
    total_macros += macros[unit]
  }
  printf "%-16s %7d %9.1f %6d %6d\n", "total", total_cells, total_area, total_flops, total_macros
}
