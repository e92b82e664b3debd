#!/usr/bin/env bash
# Runs the sort and output testbench with one event's sums withheld. The run must stop with the
# design's assertion on that event's sums, after the testbench has noted the T0+L-24 bound and
# before any testbench check fails.
set -euo pipefail

dir=$1
seed=${2:-1}
log=$dir/sums_missing.log

status=0
"$dir/obj/Vtb_sort_out" +verilator+rand+reset+2 +verilator+seed+"$seed" +sums_missing \
  +verilator+coverage+file+"$dir/sums_missing.dat" \
  >"$log" 2>&1 || status=$?

seq=$(sed -n 's/^sums of event \([0-9]*\) withheld past T0+L-24 at cycle [0-9]*$/\1/p' "$log")
noted=$(grep -n -m1 "withheld past T0+L-24" "$log" | cut -d: -f1 || true)
first=$(grep -n -m1 -E "%Error|%Fatal|FAIL|TEST PASSED" "$log" || true)
line=${first%%:*}

if [ "$status" -eq 0 ] || [ -z "$seq" ] || [ -z "$first" ] || [ "$line" -le "$noted" ] ||
  ! grep -Eq "%Error.*sums of event $seq (missing|later)" <<<"$first"; then
  echo "sort_out sums missing: FAIL, the run did not stop on the assertion for the withheld sums" >&2
  echo "  exit status $status, first check: ${first#*:}" >&2
  echo "  log in $log" >&2
  exit 1
fi
echo "sort_out sums missing: stopped by the assertion on event $seq: ${first#*:}"
