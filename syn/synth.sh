#!/usr/bin/env bash
# Synthesis and timing before placement of the runs in syn/synth_runs.txt
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
builds=("$@")
[ ${#builds[@]} -gt 0 ] || builds=(small large)
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
for tool in sta slang yosys python3; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
fail=0
runs_made=""
declare -A listed=() run_params=() run_boxes=() modeled=()

# Runs that a level reads as a black box write timing models
while read -r build top signoff flow rest; do
  case "$build" in ''|'#'*) continue ;; esac
  for item in $rest; do
    case "$item" in *=*) ;; *) modeled[${item}_$build]=1 ;; esac
  done
done < syn/synth_runs.txt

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

# Liberty files of one corner as the flow gives them, macros included
lib_files() {
  local top=$1 build=$2 corner=$3 files
  files=$(syn/flow.sh "$top" "$build" "print-${corner}_LIB_FILES" </dev/null | sed -n "s/^${corner}_LIB_FILES: //p")
  [ -n "$files" ] || { echo "synth: the flow gives no ${corner}_LIB_FILES" >&2; return 1; }
  echo "$files"
}

# The models of a unit count when its run had the parameters of its line, and when they are newer than the
# flow settings, the file list and every file its own run reads, and than the models of its own black boxes,
# which must count too. The files come from an elaboration of the sources as they are now, so a model
# written before a change is judged the same way.
model_current() {
  local unit=$1 build=$2 corner model source inner sources
  local folder="build/flow/${unit}_$build" params=${run_params[${unit}_$build]:-}
  for corner in WC BC; do
    [ -s "$folder/model_$corner.lib" ] || { echo "synth: $folder/model_$corner.lib is missing" >&2; return 1; }
  done
  # A run records its parameters but not its flow, so a unit moved to the other flow must be run again
  [ "$(cat "$folder/top_params" 2>/dev/null)" = "${params//,/ }" ] ||
    { echo "synth: $folder was not synthesized with the top parameters '${params//,/ }'" >&2; return 1; }
  sources=$(python3 syn/unit_sources.py rtl/irb_"$build".f "$unit" ${params//,/ }) || return 1
  [ -n "$sources" ] || { echo "synth: no source files found for $unit ($build)" >&2; return 1; }
  for corner in WC BC; do
    model="$folder/model_$corner.lib"
    for source in syn/constraint.sdc syn/config.mk rtl/irb_"$build".f $sources; do
      [ -e "$source" ] && [ "$model" -nt "$source" ] || { echo "synth: $model is older than $source" >&2; return 1; }
    done
    for inner in ${run_boxes[${unit}_$build]:-}; do
      source="build/flow/${inner}_$build/model_$corner.lib"
      [ -e "$source" ] && [ "$model" -nt "$source" ] || { echo "synth: $model is older than $source" >&2; return 1; }
    done
  done
  for inner in ${run_boxes[${unit}_$build]:-}; do
    model_current "$inner" "$build" || return 1
  done
}

# Yosys elaborations of one unit in two builds, compared as written
same_netlist() {
  local unit=$1 first=$2 second=$3 build model models=""
  for model in rtl/models/*.sv; do models="$models --blackboxed-module $(basename "$model" .sv)"; done
  mkdir -p build/flow/same
  for build in "$first" "$second"; do
    yosys -q -p "read_slang -D SYNTHESIS --ignore-assertions $models -f rtl/irb_$build.f --top $unit; \
        hierarchy -top $unit; proc; flatten; opt_clean; write_verilog -noattr build/flow/same/${unit}_$build.v" \
        >/dev/null 2>&1 || { echo "synth: yosys failed to elaborate $unit ($build)" >&2; return 1; }
  done
  cmp -s "build/flow/same/${unit}_$first.v" "build/flow/same/${unit}_$second.v"
}

# A run signed off on layout needs a layout in make pnr, of its own build or of another shipped build
# in which the unit elaborates to the same netlist (irb_dma reads no build parameter)
layout_of() {
  local unit=$1 build=$2 other
  awk -v unit="$unit" -v build="$build" '$1 !~ /^#/ && $1 == build && $2 == unit { found = 1 } END { exit !found }' \
    syn/pnr_units.txt && return 0
  for other in $(awk -v unit="$unit" '$1 !~ /^#/ && $2 == unit && $1 != "reduced" { print $1 }' syn/pnr_units.txt); do
    if same_netlist "$unit" "$build" "$other"; then
      echo "synth: ${unit}_$build is signed off on the layout of ${unit}_$other, the same netlist"
      return 0
    fi
  done
  echo "synth: ${unit}_$build is signed off on layout, and syn/pnr_units.txt lays out no build of it with the same netlist" >&2
  return 1
}

while read -r build top signoff flow rest; do
  case "$build" in ''|'#'*) continue ;; esac
  nick="${top}_${build}"
  boxes=()
  params=()
  for item in $rest; do
    case "$item" in *=*) params+=("$item") ;; *) boxes+=("$item") ;; esac
  done
  case "$signoff" in synth|layout) ;; *) echo "synth: $nick has no sign-off kind (synth or layout)" >&2; fail=1; continue ;; esac
  case "$flow:${#boxes[@]}" in hier:0|plan:0|flat:*) ;; *) echo "synth: $nick has flow '$flow' with black boxes '${boxes[*]}'" >&2; fail=1; continue ;; esac

  # Each black box of a flat run is the model of a run above, and must match its parameters
  box_specs=()
  missing=""
  for box in "${boxes[@]}"; do
    [ -n "${listed[${box}_$build]:-}" ] || missing="$missing $box"
    box_specs+=("$box:${run_params[${box}_$build]:-}")
  done
  listed[$nick]=1
  run_params[$nick]=$(IFS=,; echo "${params[*]}")
  run_boxes[$nick]="${boxes[*]}"
  [[ " ${builds[*]} " == *" $build "* ]] || continue
  [ -z "${SYNTH_TOPS:-}" ] || [[ " $SYNTH_TOPS " == *" $top "* ]] || continue
  runs_made="$runs_made $nick"
  [ "$signoff" != layout ] || layout_of "$top" "$build" || fail=1
  if [ -n "$missing" ]; then
    echo "synth: $nick reads the models of$missing, which have no run above it in syn/synth_runs.txt" >&2
    fail=1
    continue
  fi

  work="build/flow/$nick"
  results="$root/$work/results/asap7/$nick/base"
  hierarchical=1
  [ "$flow" = hier ] || hierarchical=0
  export SYNTH_HIERARCHICAL=$hierarchical SYNTH_BLACKBOXES="${boxes[*]}"
  export VERILOG_TOP_PARAMS="${params[*]/=/ }"

  # The flow does not see a change of top parameters, and a run without a record of them had none
  if [ -d "$work/results" ]; then
    made=""
    [ ! -f "$work/top_params" ] || made=$(cat "$work/top_params")
    if [ "$made" != "${params[*]}" ]; then
      echo "synth: $work was synthesized with top parameters '${made:-none}', not '${params[*]}', remove it first" >&2
      fail=1
      continue
    fi
  fi
  mkdir -p "$work"
  echo "${params[*]}" >"$work/top_params"
  rm -f "$work"/model_WC.lib "$work"/model_BC.lib
  model_stem=""
  [ -z "${modeled[$nick]:-}" ] || model_stem="$root/$work/model"

  if [ "$flow" != flat ]; then
    if ! syn/flow.sh "$top" "$build" "$results/2_1_floorplan.odb" </dev/null >"$work/flow.log" 2>&1; then
      echo "synth: flow failed on $nick, see $work/flow.log" >&2
      fail=1
      continue
    fi
    python3 syn/synth_report.py "$work" "$nick" || fail=1
    if PATH_COUNT=10 MODEL_STEM="$model_stem" RUN_SCRIPT="$root/syn/paths.tcl" RUN_LOG_NAME_STEM=paths \
        syn/flow.sh "$top" "$build" run </dev/null >"$work/paths.log" 2>&1; then
      report_paths "$nick" "$work/paths.log" || fail=1
    else
      echo "synth: path report failed on $nick, see $work/paths.log" >&2
      fail=1
    fi
    python3 syn/check_flow.py "$work" "$nick" floorplan "$signoff" || fail=1
  else
    if ! syn/flow.sh "$top" "$build" "$results/1_2_yosys.v" </dev/null >"$work/flow.log" 2>&1; then
      echo "synth: flow failed on $nick, see $work/flow.log" >&2
      fail=1
      continue
    fi

    # Models of the black boxes, checked against the instances and the sources
    wc_models=""
    bc_models=""
    if [ ${#boxes[@]} -gt 0 ]; then
      if ! python3 syn/box_params.py "$nick" "$results/1_2_yosys.v" "rtl/irb_$build.f" "${box_specs[@]}"; then
        fail=1
        continue
      fi
      stale=""
      for box in "${boxes[@]}"; do
        model_current "$box" "$build" || stale="$stale ${box}_$build"
        wc_models="$wc_models $root/build/flow/${box}_$build/model_WC.lib"
        bc_models="$bc_models $root/build/flow/${box}_$build/model_BC.lib"
      done
      if [ -n "$stale" ]; then
        echo "synth: $nick has no current timing models for$stale, run them first" >&2
        fail=1
        continue
      fi
    fi

    python3 syn/strip_params.py "$results/1_2_yosys.v" "$work/netlist.v" || { fail=1; continue; }
    wc_libs=$(lib_files "$top" "$build" WC) || { fail=1; continue; }
    bc_libs=$(lib_files "$top" "$build" BC) || { fail=1; continue; }
    if PATH_COUNT=10 NETLIST="$work/netlist.v" DESIGN_NAME="$top" SDC_FILE="$root/syn/constraint.sdc" \
        WC_LIB_FILES="$wc_libs" BC_LIB_FILES="$bc_libs" WC_MODELS="$wc_models" BC_MODELS="$bc_models" \
        MODEL_STEM="$model_stem" sta -exit syn/sta_netlist.tcl </dev/null >"$work/paths.log" 2>&1; then
      report_paths "$nick" "$work/paths.log" || fail=1
      python3 syn/check_flow.py "$work" "$nick" netlist "$signoff" || fail=1
    else
      echo "synth: netlist timing failed on $nick, see $work/paths.log" >&2
      fail=1
    fi
  fi
  for corner in WC BC; do
    [ -z "$model_stem" ] || [ -s "$work/model_$corner.lib" ] || { echo "synth: $nick wrote no $corner timing model" >&2; fail=1; }
  done
done < syn/synth_runs.txt

# A selection that names a build or top with no run makes nothing, which is no pass
for build in "${builds[@]}"; do
  for top in ${SYNTH_TOPS:-irb_top}; do
    [[ "$runs_made " == *" ${top}_$build "* ]] || { echo "synth: syn/synth_runs.txt has no run of $top in build '$build'" >&2; fail=1; }
  done
done
exit "$fail"
