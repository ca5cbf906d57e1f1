#!/usr/bin/env bash
# Lays out one unit of one build and checks it: syn/pnr.sh UNIT BUILD
set -uo pipefail
cd "$(dirname "$0")/.."
unit=$1
build=$2
mkdir -p build/pnr
export FLOW_FOLDER=pnr SYNTH_HIERARCHICAL=0 HOLD_SLACK_MARGIN=20

# Memory share
# A layout holds the machine's memory lock shared while it runs, and a unit of PNR_WHOLE holds it alone
# with every core, because its detailed route needs most of the memory of a 24 GB machine.
lock=--shared
export NUM_CORES=${PNR_CORES:-2}
if [[ " ${PNR_WHOLE:-} " == *" $unit:$build "* ]]; then
  lock=--exclusive
  NUM_CORES=$(nproc)
fi

began=$(date +%s)
(
  flock "$lock" 9 || exit 1
  syn/flow.sh "$unit" "$build" finish &&
    RUN_SCRIPT="$PWD/syn/corners.tcl" RUN_LOG_NAME_STEM=corners syn/flow.sh "$unit" "$build" run
) 9>build/pnr/.memory_lock >"build/pnr/${unit}_$build.log" 2>&1
status=$?
if [ $status -eq 0 ]; then
  python3 syn/check_flow.py "build/pnr/${unit}_$build" "${unit}_$build" finish
  status=$?
else
  echo "pnr: flow failed on $unit ($build), see build/pnr/${unit}_$build.log" >&2
fi
echo "pnr ${unit}_$build: $(( $(date +%s) - began )) s on $NUM_CORES cores"
exit $status
