#!/usr/bin/env bash
# One build of pnr/units.txt through the stock flow in its own build folder
set -euo pipefail

build=$1
work=${PNR_WORK:?}/$build
variant=${PNR_VARIANT:-base}
repo=$(pwd)

line=$(awk -v build="$build" '$1 == build' pnr/units.txt)

# A unit outside the list can still be synthesized alone, as its own top
if [[ -z $line && -n ${PNR_TARGET:-} ]]; then
  line="$build $build $build 512 - - 40 0.60"
fi
if [[ -z $line ]]; then
  echo "pnr: $build is not in pnr/units.txt" >&2
  exit 1
fi
read -r _ unit top z params defines utilization density <<< "$line"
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
echo "pnr: $build of $unit (top $top, Z = $z, $variant) in $work, started $(date -u +%H:%M:%S)"
start=$(date +%s)
status=0
make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/pnr/config.mk" \
  WORK_HOME="$work" FLOW_VARIANT="$variant" NUM_CORES="${PNR_CORES:-2}" \
  PNR_BUILD="$build" PNR_TOP="$top" PNR_Z="$z" PNR_PARAMS="$params" PNR_DEFINES="$defines" \
  PNR_UTILIZATION="$utilization" PNR_DENSITY="$density" ${PNR_TARGET:-} \
  > "$log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
echo "$seconds" > "$work/seconds_$variant"
echo "pnr: $build ended with status $status after $(( seconds / 60 )) min"
[[ $status == 0 ]] || tail -n 20 "$log"
exit $status
