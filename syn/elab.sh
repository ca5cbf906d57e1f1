#!/usr/bin/env bash
# Yosys elaboration of the elab tops of syn/tops.txt: no latch, combinational loop, undriven or
# multiply driven net
set -euo pipefail
cd "$(dirname "$0")/.."
builds=("$@")
[ ${#builds[@]} -gt 0 ] || builds=(small large)
command -v yosys >/dev/null || { echo "elab: yosys not found" >&2; exit 1; }
mkdir -p build/elab
export TMPDIR=/tmp
fail=0
tops=0
for build in "${builds[@]}"; do
  while read -r top checks; do
    case "$top" in ''|'#'*) continue ;; esac
    # A line without checks gets both
    case " ${checks:-lint elab} " in *" elab "*) ;; *) continue ;; esac
    tops=$((tops + 1))
    log="build/elab/${top}_${build}.log"
    if ! yosys -q -l "$log" -p "read_slang -D SYNTHESIS -f rtl/irb_${build}.f --top ${top}; \
        hierarchy -check -top ${top}; proc; opt_clean; \
        select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; \
        check -assert -noinit" >/dev/null; then
      echo "elab: $top ($build) failed, see $log" >&2
      fail=1
    fi
  done < syn/tops.txt
done
[ "$tops" -gt 0 ] || { echo "elab: syn/tops.txt names no elab top" >&2; exit 1; }
[ "$fail" -eq 0 ] && echo "elab: clean on ${builds[*]}"
exit "$fail"
