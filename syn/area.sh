#!/usr/bin/env bash
# Generic gate count of units, flattened by Yosys without technology mapping: syn/area.sh BUILD UNIT...
set -euo pipefail
cd "$(dirname "$0")/.."
[ $# -ge 2 ] || { echo "usage: syn/area.sh BUILD UNIT..." >&2; exit 1; }
build=$1
shift
command -v yosys >/dev/null || { echo "area: yosys not found" >&2; exit 1; }
mkdir -p build/area

# The macros' simulation models stay black boxes, as in synthesis, so their bits are not counted as flip-flops
models=""
for model in rtl/models/*.sv; do models="$models --blackboxed-module $(basename "$model" .sv)"; done
export TMPDIR=/tmp
fail=0
printf "%-16s %-6s %10s %10s\n" unit build cells flops
for unit in "$@"; do
  log="build/area/${unit}_${build}.log"
  if ! yosys -q -l "$log" -p "read_slang -D SYNTHESIS --ignore-assertions $models -f rtl/irb_${build}.f --top ${unit}; \
      hierarchy -top ${unit}; synth -top ${unit} -flatten -noabc; tee -o build/area/${unit}_${build}.stat stat" \
      >/dev/null; then
    echo "area: yosys failed on $unit ($build), see $log" >&2
    fail=1
    continue
  fi
  cells=$(awk '$2 == "cells" {print $1; exit}' "build/area/${unit}_${build}.stat")
  flops=$(awk '$2 ~ /^\$_(S?DFFC?E?|ALDFFE?|DFFSRE?)_/ {sum += $1} END {print sum + 0}' \
    "build/area/${unit}_${build}.stat")
  if [ -z "$cells" ]; then
    echo "area: no cell count for $unit ($build) in build/area/${unit}_${build}.stat" >&2
    fail=1
    continue
  fi
  printf "%-16s %-6s %10s %10s\n" "$unit" "$build" "$cells" "$flops"
done
exit "$fail"
