#!/usr/bin/env bash
# Run the SymbiYosys proofs of dv/formal, one line per proof
#
# Usage: dv/formal/run.sh [--known] [--list] [proof ...]
# Proofs listed in known.txt fail today and run only with --known. A bounded check (mode bmc) is reported
# with its depth. Any failure, error, missing tool or time-out makes the exit status non-zero.
# --list prints the names of the proofs a run would take, so that make can run them as separate jobs.
set -uo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
out="$root/build/formal"
limit="${FORMAL_TIMEOUT:-600}"

known=0
list=0
names=()
for arg in "$@"; do
  case "$arg" in
    --known) known=1 ;;
    --list) list=1 ;;
    *) names+=("$arg") ;;
  esac
done

known_list="$(grep -v '^#' "$here/known.txt" 2>/dev/null | awk '{print $1}')"
is_known() { grep -qx "$1" <<<"$known_list"; }

if [ ${#names[@]} -eq 0 ]; then
  for file in "$here"/*.sby; do
    name="$(basename "$file" .sby)"
    if is_known "$name" && [ "$known" -eq 0 ]; then
      echo "SKIP   $name (known failure, run with --known)" >&2
      continue
    fi
    if ! is_known "$name" && [ "$known" -eq 1 ]; then continue; fi
    names+=("$name")
  done
fi

if [ "$list" -eq 1 ]; then
  printf '%s\n' "${names[@]}"
  exit 0
fi

missing=0
for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    echo "ERROR  formal: $tool not found"
    missing=1
  fi
done
[ "$missing" -eq 0 ] || exit 1

mkdir -p "$out"
fail=0
total_start=$(date +%s)
for name in "${names[@]}"; do
  sby_file="$here/$name.sby"
  if [ ! -f "$sby_file" ]; then
    echo "ERROR  $name: no $name.sby"
    fail=1
    continue
  fi
  mode="$(awk '$1 == "mode" {print $2}' "$sby_file")"
  depth="$(awk '$1 == "depth" {print $2}' "$sby_file")"
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$out/$name" "$name.sby" >"$out/$name.log" 2>&1)
  rc=$?
  took=$(($(date +%s) - start))
  status="$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$out/$name.log" | tail -1)"
  if [ "$rc" -eq 124 ]; then
    result="ERROR  $name: timed out after ${limit} s"
    fail=1
  elif [ "$rc" -eq 0 ] && [ "$status" = "PASS" ]; then
    if [ "$mode" = "bmc" ]; then
      result="PASS   $name: bounded, no failure in $depth cycles from reset (${took} s)"
    elif [ "$mode" = "cover" ]; then
      result="PASS   $name: every cover point reached within $depth cycles (${took} s)"
    else
      result="PASS   $name: proved (${took} s)"
    fi
  elif [ "$status" = "FAIL" ]; then
    result="FAIL   $name: $(grep -m1 -o 'failed assertion [^ ]*' "$out/$name.log") (${took} s), see $out/$name"
    fail=1
  else
    result="ERROR  $name: ${status:-no status} (rc $rc, ${took} s), see $out/$name.log"
    fail=1
  fi
  if is_known "$name"; then result="$result [known failure]"; fi
  echo "$result"
done
echo "formal: ${#names[@]} run in $(($(date +%s) - total_start)) s"
exit "$fail"
