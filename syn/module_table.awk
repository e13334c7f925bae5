# =============================================================================
# module_table.awk : cells and flops per module from a Yosys stat
# =============================================================================

/^=== design hierarchy ===/ {
  module = ""
  next
}

/^=== .* ===$/ {
  module = $2
  modules[++count] = module
  cells[module] = 0
  flops[module] = 0
  next
}

module != "" && $2 == "cells" {
  cells[module] = $1
}

module != "" && $2 ~ /DFF/ {
  flops[module] += $1
}

END {
  if (count == 0) {
    print "module_table.awk: no module in the stat report"
    exit 1
  }
  printf "%-64s %9s %9s\n", "module", "cells", "flops"
  for (row = 1; row <= count; row++) {
    module = modules[row]
    printf "%-64s %9d %9d\n", module, cells[module], flops[module]
    total_cells += cells[module]
    total_flops += flops[module]
  }
  printf "%-64s %9d %9d\n", "total", total_cells, total_flops
}
