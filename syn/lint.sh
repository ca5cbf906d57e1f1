#!/usr/bin/env bash
# Verilator -Wall and slang on every top of each build
set -euo pipefail
cd "$(dirname "$0")/.."
builds=("$@")
[ ${#builds[@]} -gt 0 ] || builds=(small large)
command -v verilator >/dev/null || { echo "lint: verilator not found" >&2; exit 1; }
command -v slang >/dev/null || { echo "lint: slang not found" >&2; exit 1; }
fail=0
for build in "${builds[@]}"; do
  while read -r top; do
    case "$top" in ''|'#'*) continue ;; esac
    if ! verilator --lint-only --quiet -Wall syn/lint_waivers.vlt -f "rtl/irb_${build}.f" --top-module "$top"; then
      echo "lint: verilator failed on $top ($build)" >&2
      fail=1
    fi
    if ! slang -q -f "rtl/irb_${build}.f" --top "$top"; then
      echo "lint: slang failed on $top ($build)" >&2
      fail=1
    fi
  done < syn/tops.txt
done
[ "$fail" -eq 0 ] && echo "lint: clean on ${builds[*]}"
exit "$fail"
