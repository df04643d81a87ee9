# Cells and area per first-level unit of nbk_chip from a hierarchical Yosys
# stat: the local figures of every module block, summed over the instance
# tree of the design hierarchy section

/^=== .* ===$/ {
  module = $2
  if (module == "design") {
    in_tree = 1
  }
  next
}

!in_tree && NF == 3 && $NF == "cells" {
  cells[module] = $1
}

!in_tree && /Chip area for module/ {
  name = $0
  sub(/.*module '\\/, "", name)
  sub(/': .*/, "", name)
  area[name] = $NF
}

# Instance tree, the top first and its children at the same indent
in_tree && !tree_done && /^ +[0-9]+ +[-0-9.E+]+ +[^ ]+$/ {
  name = $3
  if (top == "") {
    top = name
    next
  }
  depth = (match($0, /[^ ]+$/) - 20) / 2 + 1
  if (depth == 1) {
    unit = name
    sub(/\$.*/, "", unit)
    if (!(unit in seen)) {
      order[++units] = unit
      seen[unit] = 1
    }
    instances[unit]++
  }
  if (!(name in cells) || !(name in area)) {
    missing = 1
  }
  unit_cells[unit] += cells[name]
  unit_area[unit] += area[name]
}

in_tree && units > 0 && /^$/ {
  tree_done = 1
}

END {
  if (units == 0 || missing || !(top in cells)) {
    exit 1
  }
  printf "  %-22s %9s %10s %14s\n", "unit", "instances", "cells", "area_um2"
  printf "  %-22s %9d %10d %14.0f\n", "top-level glue", 1, cells[top], area[top]
  for (i = 1; i <= units; i++) {
    unit = order[i]
    printf "  %-22s %9d %10d %14.0f\n", unit, instances[unit], unit_cells[unit], unit_area[unit]
  }
}
