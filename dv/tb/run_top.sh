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
# A case file without a "ci" of true or false would run neither here nor in make test-release.
if [ ${#cases[@]} -eq 0 ]; then
  listing=$(python3 - "$case_dir" <<'PY'
import glob, json, os, sys
for path in sorted(glob.glob(os.path.join(sys.argv[1], "*.json"))):
    with open(path) as f:
        ci = json.load(f).get("ci")
    if not isinstance(ci, bool):
        sys.exit(f"{path}: \"ci\" is {ci!r}, not true or false")
    if ci:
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
# One Python process expands the cases, TB_JOBS at a time and the longest first, and names each
# case as its expansion ends. Each expansion runs in a child forked from it, so that NumPy, SciPy
# and the model are imported once and not for every case. The simulations start in that order,
# TB_JOBS side by side, and report in name order. TB_COVERAGE, when set, is a folder that takes
# one coverage data file per case.
run_case() {
  local name=$1 expanded=$2 build=$3 issue=$4
  local json=$case_dir/$name.json
  local out=${TB_CASES:-build/cases}/$name
  local log=$logs/$name.log
  local start result=FAIL reason="" rc seconds figure
  local data=${TB_COVERAGE:+$TB_COVERAGE/top_$name.dat}
  local coverage=()
  start=$(date +%s)
  rm -f "$log" "$logs/$name.result" "$logs/$name.report" "$logs/$name.measure"
  if [ -n "$data" ]; then
    rm -f "$data"
    coverage=("+verilator+coverage+file+$data")
  fi

  if [ ! -f "$json" ]; then
    reason="no case file $json"
  elif [ "$build" != large ] && [ "$build" != small ]; then
    reason="case file has no valid \"build\" field"
  elif [ "$expanded" != 0 ]; then
    reason="expansion failed, see $logs/$name.expand.log"
  elif [ ! -f "$out/stim.txt" ] || [ ! -f "$out/expect.txt" ] || [ ! -f "$out/spy.txt" ]; then
    reason="expansion left no stim.txt, expect.txt or spy.txt in $out"
  elif ! grep -q '^F ' "$out/expect.txt"; then
    reason="$out/expect.txt lists no frame, so the scoreboard would compare nothing"
  elif [ ! -x "$tb_dir/$build/Vtb_top" ]; then
    reason="$tb_dir/$build/Vtb_top not built"
  else
    timeout "${TB_TIMEOUT:-4h}" "$tb_dir/$build/Vtb_top" +stim="$out/stim.txt" +expect="$out/expect.txt" \
      +spy="$out/spy.txt" \
      +target="$target" +case="$name" +verilator+rand+reset+2 +verilator+seed+"${TB_SEED:-1}" \
      "${coverage[@]}" "${plusargs[@]}" >"$log" 2>&1
    rc=$?
    if [ $rc -eq 124 ]; then
      reason="timed out after ${TB_TIMEOUT:-4h}"
    elif [ $rc -eq 0 ] && grep -q '^TEST PASSED$' "$log"; then
      result=PASS
    else
      reason="simulation failed (exit $rc), see $log"
    fi
  fi
  if [ $result = PASS ] && [ -n "$data" ] && [ ! -s "$data" ]; then
    result=FAIL
    reason="no coverage data file $data"
  fi

  # A case listed as a known issue may fail in simulation without failing the target. Any
  # other failure of it (expansion, missing model) still counts.
  if [ $result = FAIL ] && [ -n "$issue" ] && [[ $reason == "simulation failed"* ]]; then
    result=KNOWN
    reason="$reason; known issue: $issue"
  elif [ $result = PASS ] && [ -n "$issue" ]; then
    reason="passes, so its known_issue entry can go"
  fi

  {
    if [ $result = PASS ]; then
      grep '^MEASURE ' "$log" >"$logs/$name.measure"
      # Every frame header matched the model, so the model's convergence figure and list hold for
      # the design too.
      if [ "$target" = test-convergence ]; then
        figure=$(grep -E '^(convergence|unconverged events)' "$out/summary.txt" || true)
        echo "$figure" >>"$logs/$name.measure"
        if ! grep -q '^convergence' <<<"$figure" || ! grep -q '^unconverged events' <<<"$figure"; then
          echo "$target: $name has no convergence figure or list of unconverged events"
          result=FAIL
          reason="no convergence figure or unconverged list in $out/summary.txt"
        fi
      fi
    elif [ $result = KNOWN ]; then
      echo "$target: $name failed as a known issue: $issue"
      [ -f "$log" ] && grep -v '^- ' "$log" | tail -n 25
    else
      echo "$target: $name FAILED: $reason"
      [ -f "$log" ] && grep -v '^- ' "$log" | tail -n 25
    fi
  } >"$logs/$name.report"

  # A known issue passes the target, but its data file is no result
  if [ -n "$data" ] && [ $result != PASS ]; then
    rm -f "$data"
  fi

  seconds=$(($(date +%s) - start))
  printf '%s\n%-6s %-32s %-6s %6ss  %s\n' "$result" "$result" "$name" "${build:-?}" "$seconds" \
    "$reason" >"$logs/$name.result"
}

order=$(python3 - "$case_dir" "${cases[@]}" <<'PY'
import json, os, sys

def events(name):
    try:
        with open(os.path.join(sys.argv[1], name + ".json")) as f:
            return int(json.load(f).get("events", 0))
    except (OSError, ValueError, TypeError):
        return 0

print(" ".join(sorted(sys.argv[2:], key=lambda name: -events(name))))
PY
) || order="${cases[*]}"

# A case keeps no output of an earlier run, so that one whose expansion breaks off leaves none
for name in $order; do
  rm -f "${TB_CASES:-build/cases}/$name"/{stim,expect,spy}.txt "$logs/$name".{expand.log,result}
done

running=0
while IFS=$'\t' read -r name expanded build issue; do
  if [ $running -ge "$workers" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_case "$name" "$expanded" "$build" "$issue" </dev/null &
  running=$((running + 1))
done < <(python3 -m dv.model.make_cases "$case_dir" "${TB_CASES:-build/cases}" "$logs" $order \
  --jobs "$workers" --workers "$workers")
wait

failed=0
known=0
summary=()
: >"$logs/measure.txt"
for name in "${cases[@]}"; do
  if [ ! -f "$logs/$name.result" ]; then
    summary+=("$(printf '%-6s %-32s %-6s %6s   %s' FAIL "$name" ? - "the runner left no result")")
    failed=$((failed + 1))
    continue
  fi
  result=$(head -n 1 "$logs/$name.result")
  summary+=("$(sed -n 2p "$logs/$name.result")")
  cat "$logs/$name.report"
  case $result in
    PASS) tee -a "$logs/measure.txt" <"$logs/$name.measure" ;;
    KNOWN) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

# SUMMARY
echo "$target summary (seed ${TB_SEED:-1}):"
printf '  %s\n' "${summary[@]}"
echo "$target: ${#cases[@]} cases, $failed failed, $known failed as known issues"
[ $failed -eq 0 ]
