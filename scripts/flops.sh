#!/usr/bin/env bash
# Flip-flop, cell and area count from synthesis statistics
set -euo pipefail

flop_cell='^(DFF|SDF)[A-Za-z0-9]*_ASAP7_'
macro_cell='^fake(ram|regfile)'

# Read the whole design's cell count
# A hierarchical report lists every module and then the whole design again, so count that part alone.
cell_count() {
  awk '/^=== design hierarchy ===/ { found = "" }
    $3 == "cells" && $1 ~ /^[0-9]+$/ && found == "" { found = $1 }
    END { print found }' "$1"
}

stats=$1
limit=${2:-}
[ -f "$stats" ] || { echo "flops: $stats not found"; exit 1; }
cells=$(cell_count "$stats")
[ -n "$cells" ] || { echo "flops: no cell count in $stats"; exit 1; }

# Sum each unit's modules
# A module is named by its instance path (slv_ffs$slv_top.g_pipe[0].u_trk.u_issue...), and the
# first u_ instance in that path names the unit, as in the timing report. The whole-design part
# at the end is the reference that the unit rows must add up to.
table=$(awk -v flop="$flop_cell" -v macro="$macro_cell" '
  function number(text) { return text ~ /^[0-9.]+([eE][-+]?[0-9]+)?$/ }
  /^=== design hierarchy ===/ { module = ""; whole = 1; next }
  /^=== .* ===$/ {
    module = $2
    unit = module
    if (index(module, "$") > 0) {
      unit = "slv_top"
      parts = split(substr(module, index(module, "$") + 1), path, ".")
      for (part = 1; part <= parts; part++) {
        if (path[part] ~ /^u_/) { unit = "slv_" substr(path[part], 3); break }
      }
    }
    units[unit] = 1
    next
  }
  $1 ~ /^[0-9]+$/ && number($2) && $3 ~ /_ASAP7_|^fake/ {
    if (whole) {
      if ($3 ~ macro) { total_macros += $1; total_macro_area += $2 }
      else { total_cells += $1; total_area += $2 }
      if ($3 ~ flop) total_flops += $1
    } else if (module != "") {
      if ($3 ~ macro) { macros[unit] += $1; macro_area[unit] += $2 }
      else { cells[unit] += $1; area[unit] += $2 }
      if ($3 ~ flop) flops[unit] += $1
    }
  }
  END {
    if (!whole) {
      for (unit in units) {
        total_flops += flops[unit]; total_cells += cells[unit]; total_area += area[unit]
        total_macros += macros[unit]; total_macro_area += macro_area[unit]
      }
    }
    for (unit in units) {
      printf "%s %d %d %.1f %d %.1f\n", unit, flops[unit], cells[unit], area[unit], macros[unit], macro_area[unit]
      sum_flops += flops[unit]; sum_cells += cells[unit]; sum_macros += macros[unit]
    }
    printf "~total %d %d %.1f %d %.1f\n", total_flops, total_cells, total_area, total_macros, total_macro_area
    if (sum_flops != total_flops || sum_cells != total_cells || sum_macros != total_macros) print "~mismatch"
  }' "$stats" | LC_ALL=C sort)

# Print the table
units=$(grep -c -v '^~' <<<"$table" || true)
[ "$units" -gt 1 ] || echo "flops: flat netlist, so no split by unit"
printf "flops: %-10s %10s %10s %12s %7s %12s\n" unit flip-flops "std cells" "area um2" macros "macro um2"
while read -r unit flops std area macros macro_area; do
  [ "$unit" = "~mismatch" ] && continue
  printf "flops: %-10s %10d %10d %12.1f %7d %12.1f\n" "${unit#\~}" "$flops" "$std" "$area" "$macros" "$macro_area"
done <<<"$table"
if grep -q '^~mismatch' <<<"$table"; then
  echo "flops: FAILED, the unit rows do not add up to the whole design"
  exit 1
fi

# Check the flip-flop limit where given
read -r _ flops std area macros macro_area < <(grep '^~total' <<<"$table")
[ $((std + macros)) -eq "$cells" ] || { echo "flops: FAILED, $cells cells but $std standard cells and $macros macros parsed"; exit 1; }
echo "flops: $flops flip-flops in $std standard cells ($area um2) and $macros macros ($macro_area um2)${limit:+, limit $limit}"
if [ -n "$limit" ] && [ "$flops" -gt "$limit" ]; then
  echo "flops: FAILED, over the limit"
  exit 1
fi
