#!/usr/bin/env bash
# Hierarchical synthesis of the runs in syn/synth_runs.txt, with timing before placement
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
builds=("$@")
[ ${#builds[@]} -gt 0 ] || builds=(small large)
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
export SYNTH_HIERARCHICAL=1
fail=0

# Worst endpoints and the port-to-port paths of one run's path log; a log without both sections fails
report_paths() {
  local nick=$1 log=$2
  if ! grep -q "^worst setup paths" "$log" || ! grep -q "^port to port paths: [0-9][0-9]*$" "$log"; then
    echo "synth: path report failed on $nick, see $log" >&2
    return 1
  fi
  sed -n '/^worst setup paths/,/^Startpoint/p' "$log" | sed '$d'
  awk -v nick="$nick" '
    /^port to port paths$/ { inside = 1; next }
    inside && /^port to port paths: / { count = $NF; inside = 0; done = 1; next }
    inside && /^port path [^ ]+ [^ ]+ -?[0-9.]+ ps$/ { print nick ": " $0; rows++; next }
    inside { print "synth: unparsed port path line on " nick ": " $0 > "/dev/stderr"; bad = 1 }
    END {
      if (!done || bad || rows != count) exit 1
      print nick ": " count " port to port paths"
    }' "$log" || { echo "synth: port path report incomplete on $nick, see $log" >&2; return 1; }
}

while read -r build top blackboxes; do
  case "$build" in ''|'#'*) continue ;; esac
  # "flat" instead of a module list: no black boxes, but the flattened run with netlist timing
  flat=0
  if [ "$blackboxes" = flat ]; then
    flat=1
    blackboxes=""
  elif [ -n "$blackboxes" ]; then
    flat=1
  fi
  export SYNTH_BLACKBOXES="$blackboxes"
  [[ " ${builds[*]} " == *" $build "* ]] || continue
  [ -z "${SYNTH_TOPS:-}" ] || [[ " $SYNTH_TOPS " == *" $top "* ]] || continue
  nick="${top}_${build}"
  work="build/flow/$nick"
  results="$root/$work/results/asap7/$nick/base"
  mkdir -p "$work"

  # A level above other units: flattened with its units as black boxes, timed on the netlist, so the
  # paths that enter or leave a black box are not timed here but in the unit's own run
  if [ "$flat" -eq 1 ]; then
    if ! SYNTH_HIERARCHICAL=0 syn/flow.sh "$top" "$build" "$results/1_2_yosys.v" </dev/null >"$work/flow.log" 2>&1; then
      echo "synth: flow failed on $nick, see $work/flow.log" >&2
      fail=1
      continue
    fi
    python3 syn/strip_params.py "$results/1_2_yosys.v" "$work/netlist.v" || { fail=1; continue; }
    if PATH_COUNT=10 NETLIST="$work/netlist.v" DESIGN_NAME="$top" SDC_FILE="$root/syn/constraint.sdc" \
        PLATFORM_DIR="$FLOW_HOME/platforms/asap7" sta -exit syn/sta_netlist.tcl </dev/null >"$work/paths.log" 2>&1; then
      { grep -c "Creating black box" "$work/paths.log" || true; } | sed "s/^/$nick: black boxes: /"
      report_paths "$nick" "$work/paths.log" || fail=1
    else
      echo "synth: path report failed on $nick, see $work/paths.log" >&2
      fail=1
    fi
    continue
  fi

  if ! syn/flow.sh "$top" "$build" "$results/2_1_floorplan.odb" </dev/null >"$work/flow.log" 2>&1; then
    echo "synth: flow failed on $nick, see $work/flow.log" >&2
    fail=1
    continue
  fi

  python3 syn/synth_report.py "$work" "$nick" || fail=1
  python3 syn/check_flow.py "$work" "$nick" floorplan || fail=1
  if PATH_COUNT=10 RUN_SCRIPT="$root/syn/paths.tcl" RUN_LOG_NAME_STEM=paths \
      syn/flow.sh "$top" "$build" run </dev/null >"$work/paths.log" 2>&1; then
    report_paths "$nick" "$work/paths.log" || fail=1
  else
    echo "synth: path report failed on $nick, see $work/paths.log" >&2
    fail=1
  fi
done < syn/synth_runs.txt

exit "$fail"
