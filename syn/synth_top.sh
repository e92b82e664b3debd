#!/usr/bin/env bash
set -euo pipefail

top=$1
period=$2
out=$3
file_list=$4
shift 4
keep=("$@")

export TMPDIR=/tmp
script_dir=$(cd "$(dirname "$0")" && pwd)

# TOOLS AND LIBRARIES
for tool in yosys sta gzip python3; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
[ -x /usr/bin/time ] || { echo "synth: /usr/bin/time not found" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
[ -f "$file_list" ] || { echo "synth: missing $file_list" >&2; exit 1; }
kogge_stone=$FLOW_HOME/platforms/common/lcu_kogge_stone.v
[ -f "$kogge_stone" ] || { echo "synth: missing $kogge_stone" >&2; exit 1; }
source "$script_dir/asap7_libs.sh"
mkdir -p "$out"

# SYNTHESIS
# The units keep their hierarchy so that cells, flops and slack can be reported per unit, and
# everything below a unit is flattened into it. The adders take the Kogge-Stone carry map, as
# the flow does, because -noabc would otherwise leave ripple carries.
read_libs=""
for lib in "${libs[@]}" "${macro_libs[@]}"; do
  read_libs+="read_liberty -lib -ignore_miss_dir -setattr blackbox $lib"$'\n'
done
keep_cmds=""
for module in "${keep[@]}"; do
  keep_cmds+="setattr -mod -set keep_hierarchy 1 ${module}\$*"$'\n'
done
logic_lib_args=""
for lib in "${logic_libs[@]}"; do
  logic_lib_args+=" -liberty $lib"
done
stat_lib_args=""
for lib in "${libs[@]}" "${macro_libs[@]}"; do
  stat_lib_args+=" -liberty $lib"
done

cat >"$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
CONSTR

cat >"$out/synth.ys" <<YS
${read_libs}read_slang -D SYNTHESIS -D CCT_RAM_MACROS --keep-hierarchy -f $file_list --top $top
hierarchy -check -top $top
${keep_cmds}synth -top $top -flatten -noabc -extra-map $kogge_stone
check -nolatches -assert
rename -wire t:\$_*DFF*
tee -q -o $out/flops.txt select -list t:\$_*DFF*
dfflibmap -dont_use SDF* -dont_use ICG* -liberty $seq_lib
abc -D $period -constr $out/abc.constr -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*$logic_lib_args
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge
check -mapped -assert
tee -q -o $out/stat.json stat -json$stat_lib_args
tee -q -o $out/area.rpt stat -top $top$stat_lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
YS

echo "synth: yosys on $top (log in $out/yosys.log)"
if ! /usr/bin/time -v -o "$out/yosys.time" yosys -q -l "$out/yosys.log" -s "$out/synth.ys" \
  >/dev/null; then
  tail -n 30 "$out/yosys.log" >&2
  echo "synth: yosys failed" >&2
  exit 1
fi

# TIMING
echo "synth: OpenSTA at $period ps"
if ! LIBS="${libs[*]} ${macro_libs[*]}" NETLIST=$out/netlist.v TOP=$top PERIOD=$period \
  ENDPOINTS=$out/endpoints.rpt /usr/bin/time -v -o "$out/sta.time" \
  sta -no_init -no_splash -exit "$script_dir/sta_top.tcl" >"$out/timing.rpt" 2>&1; then
  tail -n 30 "$out/timing.rpt" >&2
  echo "synth: OpenSTA failed" >&2
  exit 1
fi

# SUMMARY
python3 "$script_dir/summary.py" --top "$top" --period "$period" --dir "$out"
