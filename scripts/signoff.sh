#!/usr/bin/env bash
# Sign-off figures of a routed block
set -uo pipefail

home=$1
name=$2
top=$3
wc_libs=$4
bc_libs=$5
logs=$home/logs/asap7/$name/base
reports=$home/reports/asap7/$name/base
results=$home/results/asap7/$name/base
failed=0

# Print one metric of the flow's JSON files, or nothing
metric() {
  python3 - "$1" "$2" <<'PYTHON' 2>/dev/null
import json, sys
with open(sys.argv[1]) as file:
    value = json.load(file).get(sys.argv[2])
if value is None:
    sys.exit(1)
print(value)
PYTHON
}

# Fail on a figure that is missing
need() {
  if [ -z "$2" ]; then
    echo "signoff: $name: FAILED, no $1 found"
    failed=1
    return 1
  fi
}

# Check router DRC
drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
if need "router DRC count in $logs/5_2_route.json" "$drc"; then
  echo "signoff: $name: $drc router DRC violations"
  [ "$drc" -eq 0 ] || failed=1
fi

# Check that every net is routed
openroad -no_init -no_splash -exit -python /dev/stdin <<PYTHON || failed=1
import odb, sys
db = odb.dbDatabase.create()
odb.read_db(db, "$results/6_final.odb")
open_nets = [net.getName() for net in db.getChip().getBlock().getNets()
             if net.getSigType() not in ("POWER", "GROUND") and len(net.getITerms()) + len(net.getBTerms()) > 1
             and net.getWire() is None]
print(f"signoff: $name: {len(open_nets)} nets without routing", " ".join(open_nets[:10]))
sys.exit(1 if open_nets else 0)
PYTHON

# Report size and utilization
cells=$(metric "$logs/6_report.json" finish__design__instance__count)
area=$(metric "$logs/6_report.json" finish__design__instance__area)
utilization=$(metric "$logs/6_report.json" finish__design__instance__utilization)
macros=$(metric "$logs/6_report.json" finish__design__instance__count__macros)
flops=""
[ -f "$results/6_final.v" ] && flops=$(grep -cE '^\s*(DFF|SDF)[A-Za-z0-9]*_ASAP7_[A-Za-z0-9_]+\s' "$results/6_final.v")
need "instance count in $logs/6_report.json" "$cells" &&
  need "instance area in $logs/6_report.json" "$area" &&
  need "utilization in $logs/6_report.json" "$utilization" &&
  need "macro count in $logs/6_report.json" "$macros" &&
  need "flip-flop count in $results/6_final.v" "$flops" &&
  echo "signoff: $name: $cells instances, $area um2, $(awk -v share="$utilization" 'BEGIN { printf "%.1f", 100 * share }')% utilization, $flops flip-flops, $macros macros"

# Time both corners
for corner in WC BC; do
  spef=$results/6_final_$corner.spef
  [ -f "$spef" ] || spef=$results/6_final.spef
  # Check that the parasitics come from this layout
  # The flow writes them after the final database only when extraction runs, and leaves any older file.
  if [ -f "$spef" ] && [ ! "$spef" -nt "$results/6_final.odb" ]; then
    echo "signoff: $name $corner: FAILED, $spef is older than 6_final.odb, so it is left from an earlier run"
    failed=1
  fi
  libs=$wc_libs
  [ $corner = BC ] && libs=$bc_libs
  NETLIST=$results/6_final.v TOP=$top LIBS="$libs" SDC=syn/constraint.sdc SPEF=$spef CHECK_SLACK=1 \
    sta -no_init -no_splash -exit syn/timing.tcl \
    > "$reports/signoff_$corner.txt" 2>&1 || failed=1
  slack=$(grep -h '^timing: worst setup slack' "$reports/signoff_$corner.txt")
  need "slack line in $reports/signoff_$corner.txt" "$slack" && echo "signoff: $name $corner: ${slack#timing: }"
done

[ $failed -eq 0 ] && echo "signoff: $name passed" || echo "signoff: $name FAILED"
exit $failed
