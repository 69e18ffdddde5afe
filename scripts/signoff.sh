#!/usr/bin/env bash
# Sign-off checks of a routed block
set -uo pipefail

home=$1
name=$2
top=$3
wc_libs=$4
bc_libs=$5
results=$home/results/asap7/$name/base
reports=$home/reports/asap7/$name/base
failed=0

# Check router DRC
drc=$reports/5_route_drc.rpt
if [ ! -f "$drc" ]; then
  echo "signoff: $name: $drc not found"
  failed=1
else
  violations=$(grep -ci "violation" "$drc" || true)
  echo "signoff: $name: $violations router DRC violations"
  [ "$violations" -eq 0 ] || failed=1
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

# Time both corners with reset timed
for corner in WC BC; do
  spef=$results/6_final_$corner.spef
  [ -f "$spef" ] || spef=$results/6_final.spef
  libs=$wc_libs
  [ $corner = BC ] && libs=$bc_libs
  NETLIST=$results/6_final.v TOP=$top LIBS="$libs" SDC=syn/constraint.sdc SPEF=$spef \
    CHECK_SLACK=1 SLV_TIME_RESET=1 sta -no_init -no_splash -exit syn/timing.tcl \
    > "$reports/signoff_$corner.txt" 2>&1 || failed=1
  echo "signoff: $name $corner: $(grep '^timing:' "$reports/signoff_$corner.txt" | tail -n 1)"
done

[ $failed -eq 0 ] && echo "signoff: $name passed" || echo "signoff: $name FAILED"
exit $failed
