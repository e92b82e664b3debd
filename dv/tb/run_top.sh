#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."

if [ $# -lt 1 ]; then
  echo "usage: $0 TARGET [+plusarg ...] [CASE ...], without cases every case marked \"ci\" runs" >&2
  exit 1
fi
target=$1
shift
plusargs=()
cases=()
for arg in "$@"; do
  if [[ $arg == +* ]]; then plusargs+=("$arg"); else cases+=("$arg"); fi
done

case_dir=dv/tests/cases
workers=${TB_JOBS:-$(nproc)}
tb_dir=${TB_DIR:-build/tb}
logs=$tb_dir/logs/$target
mkdir -p "$logs"

# CASE LIST
if [ ${#cases[@]} -eq 0 ]; then
  listing=$(python3 - "$case_dir" <<'PY'
import glob, json, os, sys
for path in sorted(glob.glob(os.path.join(sys.argv[1], "*.json"))):
    with open(path) as f:
        if json.load(f).get("ci") is True:
            print(os.path.splitext(os.path.basename(path))[0])
PY
  ) || { echo "$target: cannot read the case files in $case_dir"; exit 1; }
  read -r -a cases <<<"$(echo $listing)"
  if [ ${#cases[@]} -eq 0 ]; then
    echo "$target: no case in $case_dir is marked \"ci\": true"
    exit 1
  fi
fi

# RUNS
failed=0
known=0
summary=()
: >"$logs/measure.txt"
for name in "${cases[@]}"; do
  json=$case_dir/$name.json
  out=${TB_CASES:-build/cases}/$name
  log=$logs/$name.log
  start=$(date +%s)
  result=FAIL
  reason=""
  rm -f "$log" "$out/stim.txt" "$out/expect.txt" "$out/spy.txt"

  build=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["build"])' "$json" 2>/dev/null)
  issue=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1])).get("known_issue", ""))' \
    "$json" 2>/dev/null)
  if [ ! -f "$json" ]; then
    reason="no case file $json"
  elif [ "$build" != large ] && [ "$build" != small ]; then
    reason="case file has no valid \"build\" field"
  elif ! python3 -m dv.model.make_case "$json" "$out" --workers "$workers" \
    >"$logs/$name.expand.log" 2>&1; then
    reason="expansion failed, see $logs/$name.expand.log"
  elif [ ! -f "$out/stim.txt" ] || [ ! -f "$out/expect.txt" ] || [ ! -f "$out/spy.txt" ]; then
    reason="expansion left no stim.txt, expect.txt or spy.txt in $out"
  elif [ ! -x "$tb_dir/$build/Vtb_top" ]; then
    reason="$tb_dir/$build/Vtb_top not built"
  else
    timeout "${TB_TIMEOUT:-4h}" "$tb_dir/$build/Vtb_top" +stim="$out/stim.txt" +expect="$out/expect.txt" \
      +spy="$out/spy.txt" \
      +target="$target" +case="$name" +verilator+rand+reset+2 +verilator+seed+"${TB_SEED:-1}" \
      "${plusargs[@]}" >"$log" 2>&1
    rc=$?
    if [ $rc -eq 124 ]; then
      reason="timed out after ${TB_TIMEOUT:-4h}"
    elif [ $rc -eq 0 ] && grep -q '^TEST PASSED$' "$log"; then
      result=PASS
    else
      reason="simulation failed (exit $rc), see $log"
    fi
  fi

  # A case listed as a known issue may fail in simulation without failing the target. Any
  # other failure of it (expansion, missing model) still counts.
  if [ $result = FAIL ] && [ -n "$issue" ] && [[ $reason == "simulation failed"* ]]; then
    result=KNOWN
    reason="$reason; known issue: $issue"
  elif [ $result = PASS ] && [ -n "$issue" ]; then
    reason="passes, so its known_issue entry can go"
  fi

  seconds=$(($(date +%s) - start))
  summary+=("$(printf '%-6s %-32s %-6s %6ss  %s' "$result" "$name" "${build:-?}" "$seconds" "$reason")")
  if [ $result = PASS ]; then
    grep '^MEASURE ' "$log" | tee -a "$logs/measure.txt"
    # Every frame header matched the model, so the model's convergence figure and list hold for
    # the design too.
    if [ "$target" = test-convergence ]; then
      figure=$(grep -E '^(convergence|unconverged events)' "$out/summary.txt" || true)
      echo "$figure" | tee -a "$logs/measure.txt"
      grep -q '^convergence' <<<"$figure" \
        || { echo "$target: $name has no convergence figure"; failed=$((failed + 1)); }
    fi
  elif [ $result = KNOWN ]; then
    known=$((known + 1))
    echo "$target: $name failed as a known issue: $issue"
    [ -f "$log" ] && grep -v '^- ' "$log" | tail -n 25
  else
    failed=$((failed + 1))
    echo "$target: $name FAILED: $reason"
    [ -f "$log" ] && grep -v '^- ' "$log" | tail -n 25
  fi
done

# SUMMARY
echo "$target summary (seed ${TB_SEED:-1}):"
printf '  %s\n' "${summary[@]}"
echo "$target: ${#cases[@]} cases, $failed failed, $known failed as known issues"
[ $failed -eq 0 ]
