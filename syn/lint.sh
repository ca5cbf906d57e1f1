#!/usr/bin/env bash
# Verible formatting of every RTL file, and Verilator -Wall and slang on the lint tops of syn/tops.txt, for each build
set -euo pipefail
cd "$(dirname "$0")/.."
builds=("$@")
[ ${#builds[@]} -gt 0 ] || builds=(small large)
command -v verilator >/dev/null || { echo "lint: verilator not found" >&2; exit 1; }
command -v slang >/dev/null || { echo "lint: slang not found" >&2; exit 1; }
command -v verible-verilog-format >/dev/null || { echo "lint: verible-verilog-format not found" >&2; exit 1; }
fail=0

# Verible's formatting of every RTL file of the build
lists=()
for build in "${builds[@]}"; do lists+=("rtl/irb_${build}.f"); done
for file in $(sort -u "${lists[@]}"); do
  if ! verible-verilog-format --verify "$file" >/dev/null 2>&1; then
    echo "lint: $file is not formatted (verible-verilog-format --inplace $file)" >&2
    fail=1
  fi
done

tops=0
for build in "${builds[@]}"; do
  while read -r top checks; do
    case "$top" in ''|'#'*) continue ;; esac
    # A line without checks gets both
    case " ${checks:-lint elab} " in *" lint "*) ;; *) continue ;; esac
    tops=$((tops + 1))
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
[ "$tops" -gt 0 ] || { echo "lint: syn/tops.txt names no lint top" >&2; exit 1; }
[ "$fail" -eq 0 ] && echo "lint: clean on ${builds[*]}"
exit "$fail"
