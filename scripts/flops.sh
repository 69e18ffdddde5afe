#!/usr/bin/env bash
# Flip-flop and cell count from synthesis statistics
set -euo pipefail

# Read the whole design's cell count
# A hierarchical report lists every module and then the whole design again, so count that part alone.
cell_count() {
  awk '/^=== design hierarchy ===/ { found = "" }
    $3 == "cells" && $1 ~ /^[0-9]+$/ && found == "" { found = $1 }
    END { print found }' "$1"
}

# Print the cell count alone with --cells
if [ "$1" = "--cells" ]; then
  cells=$(cell_count "$2")
  [ -n "$cells" ] || { echo "flops: no cell count in $2" >&2; exit 1; }
  echo "$cells"
  exit 0
fi

stats=$1
limit=$2
[ -f "$stats" ] || { echo "flops: $stats not found"; exit 1; }

# Sum the flip-flop cells of the standard-cell library, whole design only
cells=$(cell_count "$stats")
flops=$(awk '/^=== design hierarchy ===/ { sum = 0 }
  $1 ~ /^[0-9]+$/ && $3 ~ /^(DFF|SDF)[A-Za-z0-9]*_ASAP7_/ { sum += $1 }
  END { print sum + 0 }' "$stats")
[ -n "$cells" ] || { echo "flops: no cell count in $stats"; exit 1; }

echo "flops: $flops flip-flops in $cells cells, limit $limit"
if [ "$flops" -gt "$limit" ]; then
  echo "flops: FAILED, over the limit"
  exit 1
fi
