#!/usr/bin/env bash
# Synthesize every unit in syn/units.txt one after another, time the whole
# design from the unit netlists, then time each unit alone
set -euo pipefail

out_root=${SYN_BUILD:-build/synth}
only=${SYN_UNITS:-}
# A subset of the units is timed alone only, unless SYN_STEPS asks for chip
if [[ -n $only ]]; then
  steps=${SYN_STEPS:-synth unit}
else
  steps=${SYN_STEPS:-synth chip unit}
fi
export TMPDIR=/tmp
export SYN_FILE_LIST=${SYN_FILE_LIST:-rtl/cl_top.f}
export SYN_PERIOD_PS=2604
export SYN_SDC=syn/cl_synth.sdc
export SYN_UNITS_FILE=syn/units.txt

units() {
  while read -r top count black_boxes timing; do
    case $top in
      '' | '#'*) continue ;;
    esac
    if [[ -n $only && " $only " != *" $top "* ]]; then
      continue
    fi
    echo "$top $black_boxes $timing"
  done < syn/units.txt
}

mkdir -p "$out_root"
status=0

# Yosys
if [[ " $steps " == *" synth "* ]]; then
  while read -r top black_boxes timing; do
    out="$out_root/$top"
    echo "synth: $top yosys ($(date -u +%H:%M:%S))"
    rm -rf "$out"
    mkdir -p "$out"
    [[ $black_boxes == - ]] && black_boxes=
    if ! SYN_TOP=$top SYN_OUT=$out SYN_BLACKBOX=$black_boxes \
      /usr/bin/time -v -o "$out/yosys.time" \
      yosys -q -l "$out/yosys.log" -c syn/synth.tcl > "$out/yosys.out" 2>&1; then
      echo "synth: $top yosys failed, see $out/yosys.log"
      status=1
      continue
    fi
    python3 syn/strip_black_box_params.py "$out/netlist.v" "$black_boxes" > "$out/strip.log"
  done < <(units)
fi

# OpenSTA on the whole design, linked from the unit netlists
if [[ " $steps " == *" chip "* ]]; then
  out="$out_root/chip"
  mkdir -p "$out"
  rm -f "$out"/sta_*
  echo "synth: whole design sta ($(date -u +%H:%M:%S))"
  if ! SYN_TOP=cl_top SYN_OUT=$out SYN_NETLISTS=$out_root \
    /usr/bin/time -v -o "$out/sta.time" \
    sta -no_init -exit syn/sta.tcl > "$out/sta.log" 2>&1; then
    echo "synth: whole design sta failed, see $out/sta.log"
    status=1
  else
    cat "$out/sta_summary.txt"
  fi
fi

# OpenSTA on each unit alone
if [[ " $steps " == *" unit "* ]]; then
  while read -r top _ timing; do
    [[ $timing == unit ]] || continue
    out="$out_root/$top"
    echo "synth: $top sta ($(date -u +%H:%M:%S))"
    rm -f "$out"/sta_*
    if ! SYN_TOP=$top SYN_OUT=$out /usr/bin/time -v -o "$out/sta.time" \
      sta -no_init -exit syn/sta.tcl > "$out/sta.log" 2>&1; then
      echo "synth: $top sta failed, see $out/sta.log"
      status=1
      continue
    fi
    cat "$out/sta_summary.txt"
  done < <(units)
fi
exit $status
