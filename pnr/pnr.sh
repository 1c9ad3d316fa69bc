#!/usr/bin/env bash
# One unit of pnr/units.txt through the stock flow in its own build folder
set -euo pipefail

unit=$1
work=${PNR_WORK:?}/$unit
variant=${PNR_VARIANT:-base}
repo=$(pwd)

line=$(awk -v unit="$unit" '$1 == unit' pnr/units.txt)

# A unit outside the list can still be synthesized alone, as its own top
if [[ -z $line && -n ${PNR_TARGET:-} ]]; then
  line="$unit $unit 512 - - 40 0.60"
fi
if [[ -z $line ]]; then
  echo "pnr: $unit is not in pnr/units.txt" >&2
  exit 1
fi
read -r _ top z params defines utilization density <<< "$line"
z=${PNR_Z:-$z}
params=${PNR_TOP_PARAMS:-$params}
[[ $params == - ]] && params=
[[ $defines == - ]] && defines=
params=${params//,/ }
defines=${defines//,/ }

# PNR_Z, PNR_TOP_PARAMS and PNR_VARIANT build the unit at another size beside
# its layout, and PNR_TARGET stops the flow at one of its targets
mkdir -p "$work"
log=$work/flow_$variant.log
echo "pnr: $unit (top $top, Z = $z, $variant) in $work, started $(date -u +%H:%M:%S)"
start=$(date +%s)
status=0
make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/pnr/config.mk" \
  WORK_HOME="$work" FLOW_VARIANT="$variant" NUM_CORES="${PNR_CORES:-2}" \
  PNR_UNIT="$unit" PNR_TOP="$top" PNR_Z="$z" PNR_PARAMS="$params" PNR_DEFINES="$defines" \
  PNR_UTILIZATION="$utilization" PNR_DENSITY="$density" ${PNR_TARGET:-} \
  > "$log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
echo "$seconds" > "$work/seconds_$variant"
echo "pnr: $unit ended with status $status after $(( seconds / 60 )) min"
[[ $status == 0 ]] || tail -n 20 "$log"
exit $status
