# Cells and area per module of a hierarchical Yosys stat report, and the totals of the top
/^=== design hierarchy ===/ {
  hierarchy = 1
}
/^=== .* ===$/ && !hierarchy {
  module = $2
}
!hierarchy && / cells$/ {
  cells[module] = $1
}
!hierarchy && /^ +[0-9]+ +- +  [a-z_0-9]+$/ {
  count[$3] += $1
}
/Chip area for module/ {
  area[module] = $NF
}
hierarchy && / cells$/ && total_cells == "" {
  total_cells = $1
}
/Chip area for top module/ {
  total_area = $NF
}
END {
  sort = "sort"
  for (name in cells) {
    instances = (name in count) ? count[name] : 1
    printf "%-28s %10d %10d %12.1f\n", name, instances, cells[name], area[name] | sort
  }
  close(sort)
  printf "%-28s %10s %10d %12.1f\n", "total", "", total_cells, total_area
}
