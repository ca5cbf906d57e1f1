#!/usr/bin/env bash
# Runs the OpenROAD flow on one top of one build: syn/flow.sh TOP BUILD [flow target]
set -euo pipefail
top=$1
build=$2
target=${3:-finish}
root=$(cd "$(dirname "$0")/.." && pwd)
[ -n "${FLOW_HOME:-}" ] || { echo "flow: FLOW_HOME is not set" >&2; exit 1; }

# Work folder, build/flow unless FLOW_FOLDER names another (make pnr uses pnr). The flow does not notice a
# change of its settings in a folder it has run in, so runs of different flows must not share one.
folder=${FLOW_FOLDER:-flow}
case "$folder" in
  ''|*/*|.|..) echo "flow: FLOW_FOLDER must be one folder name under build, not '$folder'" >&2; exit 1 ;;
esac
work="$root/build/$folder/${top}_${build}"
mkdir -p "$work"
cd "$work"
export TMPDIR=/tmp
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME="$top" BUILD="$build" PROJECT_ROOT="$root" \
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}" "$target"
