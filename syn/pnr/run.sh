#!/usr/bin/env bash
set -euo pipefail

unit=$1
work=$2
params=${3:-}

export TMPDIR=/tmp
script_dir=$(cd "$(dirname "$0")" && pwd)

# TOOLS
for tool in make openroad yosys klayout python3; do
  command -v "$tool" >/dev/null || { echo "pnr: $tool not found" >&2; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
[ -f "$FLOW_HOME/Makefile" ] || { echo "pnr: no flow in $FLOW_HOME" >&2; exit 1; }

# The flow takes every core unless PNR_CORES limits it.
cores=${PNR_CORES:-$(nproc)}
work=$(mkdir -p "$work" && cd "$work" && pwd)
flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$script_dir/config.mk" "NUM_CORES=$cores")

# The unit goes to the flow through the environment, because a parameter value may hold quotes
# that the flow's nested make calls would not pass on. A later Cfg overrides the small build.
export PNR_UNIT=$unit
export PNR_PARAMS="Cfg cct_pkg::CfgSmall $params"
export PNR_WORK=$work

# LAYOUT
# A run starts from synthesis. PNR_TARGET stops it after an earlier stage of the flow (grt, say)
# and PNR_KEEP=1 continues it from the stages already done, so that the memory of global routing
# can be checked before the detailed router starts. The parameters must not change in between.
target=${PNR_TARGET:-finish}
if [ "${PNR_KEEP:-0}" != 1 ]; then
  rm -rf "$work"/{logs,objects,reports,results} "$work"/{flow,report}.log
elif [ "$(cat "$work/params.txt" 2>/dev/null)" != "$PNR_PARAMS" ]; then
  echo "pnr: $unit was started with other parameters, run it again without PNR_KEEP" >&2
  exit 1
fi
echo "$PNR_PARAMS" >"$work/params.txt"
echo "pnr: $unit to $target on $cores cores (log in $work/flow.log)"
status=0
"${flow[@]}" "$target" >>"$work/flow.log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  tail -n 30 "$work/flow.log" >&2
  echo "pnr: the flow failed on $unit" >&2
  exit 1
fi
if [ "$target" != finish ]; then
  echo "pnr: $unit stopped after $target, no report"
  exit 0
fi

# REPORT
"${flow[@]}" RUN_SCRIPT="$script_dir/report.tcl" RUN_LOG_NAME_STEM=pnr_report run \
  >"$work/report.log" 2>&1 || { tail -n 30 "$work/report.log" >&2; echo "pnr: report failed" >&2; exit 1; }
python3 "$script_dir/summary.py" "$work" | tee "$work/summary.txt"
