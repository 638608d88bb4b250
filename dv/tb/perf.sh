#!/usr/bin/env bash
# usage: perf.sh LABEL LOG NUMERATOR DENOMINATOR TARGET [COMMAND...]
# Runs COMMAND into LOG, then prints NUMERATOR / DENOMINATOR from the counters the testbench
# printed. TARGET is the lowest passing ratio, or "bound:LATENCY" for the record write bound
# min(32, 4096 / (LATENCY + 16)) bytes per cycle, which is reported and not enforced.
set -u
label=$1
log=$2
numerator=$3
denominator=$4
target=$5
shift 5
mkdir -p "$(dirname "$log")"
status=0
if [ $# -gt 0 ]; then "$@" >"$log" 2>&1 || status=$?; fi
# A failed assertion shows only in the log and the exit status, not in the count of checks.
if [ ! -r "$log" ] || [ "$status" -ne 0 ] || ! grep -q "checks, 0 failed" "$log" ||
   grep -q -E "ERROR|%Error|Assertion" "$log"; then
  grep -m6 -E "FAIL|ERROR|%Error|Assertion" "$log" 2>/dev/null
  echo "$label: 0 passed, 1 failed (the run failed, see $log)"
  exit 1
fi
top=$(sed -n "s/^perf $numerator //p" "$log" | tail -1)
bottom=$(sed -n "s/^perf $denominator //p" "$log" | tail -1)
if [ -z "$top" ] || [ -z "$bottom" ] || [ "$bottom" -eq 0 ]; then
  echo "$label: 0 passed, 1 failed (no $numerator or $denominator counter in $log)"
  exit 1
fi
case $target in
  bound:*)
    latency=${target#bound:}
    awk -v a="$top" -v b="$bottom" -v l="$latency" -v name="$label" 'BEGIN {
      bound = 4096 / (l + 16); if (bound > 32) bound = 32
      printf "%s: %.2f bytes per cycle (%d bytes in %d cycles) at latency %d, bound %.2f, %.0f%% of it\n",
        name, a / b, a, b, l, bound, 100 * a / b / bound
      printf "%s: 1 passed, 0 failed\n", name }'
    ;;
  *)
    awk -v a="$top" -v b="$bottom" -v t="$target" -v name="$label" -v n="$numerator" -v d="$denominator" 'BEGIN {
      r = a / b
      printf "%s: %s / %s = %d / %d = %.4f, target at least %s\n", name, n, d, a, b, r, t
      if (r >= t) printf "%s: 1 passed, 0 failed\n", name
      else { printf "%s: 0 passed, 1 failed\n", name; exit 1 } }'
    ;;
esac
