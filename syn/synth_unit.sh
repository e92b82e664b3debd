#!/usr/bin/env bash
set -euo pipefail

top=$1
period=$2
out=$3
shift 3
files=("$@")

export TMPDIR=/tmp

# TOOLS AND LIBRARY
for tool in yosys sta gzip; do
  command -v "$tool" >/dev/null || { echo "synth-unit: $tool not found" >&2; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] || { echo "synth-unit: FLOW_HOME is not set" >&2; exit 1; }
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_names=(
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
)

# The gzipped Liberty files are unpacked outside the repository because yosys reads them plain.
lib_cache=/tmp/cct_asap7_rvt_ss
mkdir -p "$lib_cache"
libs=()
for name in "${lib_names[@]}"; do
  src=$lib_dir/$name
  [ -f "$src" ] || { echo "synth-unit: missing $src" >&2; exit 1; }
  dst=$lib_cache/${name%.gz}
  if [ ! -s "$dst" ] || [ "$src" -nt "$dst" ]; then
    tmp=$(mktemp "$dst.XXXXXX")
    if [[ $name == *.gz ]]; then
      gzip -dc "$src" >"$tmp"
    else
      cp "$src" "$tmp"
    fi
    mv "$tmp" "$dst"
  fi
  libs+=("$dst")
done
seq_lib=${libs[0]}

for file in "${files[@]}"; do
  [ -f "$file" ] || { echo "synth-unit: missing $file" >&2; exit 1; }
done
mkdir -p "$out"

# SYNTHESIS
# ABC gets the combinational libraries only, SIMPLE first, and only the drive-strength exclusions.
# It fails with status B when the sequential library comes first, when INVBUF comes first with any
# exclusion, or when an exclusion pattern matches no cell.
lib_args=""
for lib in "${libs[@]}"; do
  lib_args+=" -liberty $lib"
done
logic_lib_args=""
for lib in "${libs[@]:1}"; do
  logic_lib_args+=" -liberty $lib"
done
logic_dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*"
seq_dont_use="-dont_use SDF* -dont_use ICG*"

param_args=""
for param in ${SYNTH_PARAMS:-}; do
  param_args+=" -G $param"
done

read_libs=""
for lib in "${libs[@]}"; do
  read_libs+="read_liberty -lib -ignore_miss_dir -setattr blackbox $lib"$'\n'
done

# The driver and load match the platform's defaults so that ABC buffers high-fanout nets.
cat >"$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
CONSTR

cat >"$out/synth.ys" <<YS
${read_libs}read_slang -D SYNTHESIS --top $top$param_args ${files[*]}
hierarchy -check -top $top
synth -top $top -flatten
check -nolatches -assert
rename -wire t:\$_*DFF*
dfflibmap $seq_dont_use -liberty $seq_lib
abc -D $period -constr $out/abc.constr $logic_dont_use $logic_lib_args
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge
check -mapped -assert
tee -o $out/area.rpt stat $lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
YS

echo "synth-unit: yosys on $top (log in $out/yosys.log)"
if ! yosys -q -l "$out/yosys.log" -s "$out/synth.ys" >/dev/null; then
  tail -n 30 "$out/yosys.log" >&2
  echo "synth-unit: yosys failed" >&2
  exit 1
fi

# TIMING
# SYNTH_STA=0 stops after the netlist, for callers that time it with their own constraints.
if [ "${SYNTH_STA:-1}" = 0 ]; then
  cat "$out/area.rpt"
  grep -q "Chip area" "$out/area.rpt" || { echo "synth-unit: area report missing" >&2; exit 1; }
  echo "synth-unit: $top mapped, not timed"
  exit 0
fi
echo "synth-unit: OpenSTA at $period ps"
if ! LIBS="${libs[*]}" NETLIST=$out/netlist.v TOP=$top PERIOD=$period \
  sta -no_init -no_splash -exit "$(dirname "$0")/sta.tcl" >"$out/timing.rpt" 2>&1; then
  cat "$out/timing.rpt" >&2
  echo "synth-unit: OpenSTA failed" >&2
  exit 1
fi

# REPORT
cat "$out/area.rpt"
cat "$out/timing.rpt"
status=0
grep -q "Chip area" "$out/area.rpt" || { echo "synth-unit: area report missing" >&2; status=1; }
for section in "Startpoint:" "Endpoint:" "data arrival time" "slack" "^wns" "^tns"; do
  grep -q -- "$section" "$out/timing.rpt" || { echo "synth-unit: '$section' missing from the timing report" >&2; status=1; }
done
[ "$status" -eq 0 ] || exit 1

slack=$(awk '/slack \((MET|VIOLATED)\)/ { print $1; exit }' "$out/timing.rpt")
[ -n "$slack" ] || { echo "synth-unit: no slack figure found" >&2; exit 1; }
if grep -q "slack (VIOLATED)" "$out/timing.rpt"; then
  echo "synth-unit: $top misses $period ps, worst slack $slack ps"
  exit 1
fi
echo "synth-unit: $top meets $period ps, worst slack $slack ps"
