#!/usr/bin/env bash
set -euo pipefail

unit=$1
size=$2
out=$3

export TMPDIR=/tmp
script_dir=$(cd "$(dirname "$0")" && pwd)

# TOOLS AND LIBRARIES
for tool in sta python3; do
  command -v "$tool" >/dev/null || { echo "sta-ports: $tool not found" >&2; exit 1; }
done
[ -x /usr/bin/time ] || { echo "sta-ports: /usr/bin/time not found" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "sta-ports: FLOW_HOME is not set" >&2; exit 1; }
[ -f "$out/netlist.v" ] || { echo "sta-ports: missing $out/netlist.v" >&2; exit 1; }
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
declare -A corner_libs
for corner in SS FF; do
  files=""
  for name in SEQ_RVT_${corner}_nldm_220123.lib SIMPLE_RVT_${corner}_nldm_211120.lib.gz \
    INVBUF_RVT_${corner}_nldm_220122.lib.gz AO_RVT_${corner}_nldm_211120.lib.gz \
    OA_RVT_${corner}_nldm_211120.lib.gz; do
    file=$lib_dir/asap7sc7p5t_$name
    [ -f "$file" ] || { echo "sta-ports: missing $file" >&2; exit 1; }
    files+=" $file"
  done
  corner_libs[$corner]=$files
done

# TIMING
echo "sta-ports: OpenSTA on $unit, $size build (report in $out/ports.rpt)"
rm -f "$out/ports.rpt" "$out/ports.txt"
if ! PORTS="${PORTS:-}" LIBS_WC="${corner_libs[SS]}" LIBS_BC="${corner_libs[FF]}" \
  NETLIST=$out/netlist.v TOP=$unit SDC=$script_dir/pnr/constraints.sdc \
  /usr/bin/time -v -o "$out/sta.time" sta -no_init -no_splash -exit "$script_dir/sta_ports.tcl" >"$out/ports.rpt" 2>&1; then
  tail -n 30 "$out/ports.rpt" >&2
  echo "sta-ports: OpenSTA failed" >&2
  exit 1
fi

# SUMMARY
status=0
python3 "$script_dir/sta_ports.py" --unit "$unit" --size "$size" --ports "${PORTS:-}" \
  "$out/ports.rpt" >"$out/ports.txt" || status=$?
cat "$out/ports.txt"
exit "$status"
