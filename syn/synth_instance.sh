#!/usr/bin/env bash
set -euo pipefail

top=$1
period=$2
file_list=$3
unit=$4
hier=$5
out=$6
shift 6
keep=("$@")

export TMPDIR=/tmp
script_dir=$(cd "$(dirname "$0")" && pwd)

# TOOLS AND LIBRARIES
for tool in yosys gzip; do
  command -v "$tool" >/dev/null || { echo "synth-instance: $tool not found" >&2; exit 1; }
done
[ -x /usr/bin/time ] || { echo "synth-instance: /usr/bin/time not found" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "synth-instance: FLOW_HOME is not set" >&2; exit 1; }
[ -f "$file_list" ] || { echo "synth-instance: missing $file_list" >&2; exit 1; }
kogge_stone=$FLOW_HOME/platforms/common/lcu_kogge_stone.v
[ -f "$kogge_stone" ] || { echo "synth-instance: missing $kogge_stone" >&2; exit 1; }
source "$script_dir/asap7_libs.sh"
mkdir -p "$out"

# INSTANCE
# read_slang names each elaborated module <type>$<top>.<instance path>. The whole build is read
# so that the instance gets the parameters and types of its place in the build.
module="$unit\$$top.$hier"

# SYNTHESIS
# The commands are those of synth_top.sh, so the instance maps as it does in the whole build,
# kept units below it included. Timing is not run because these netlists serve simulation.
read_libs=""
for lib in "${libs[@]}" "${macro_libs[@]}"; do
  read_libs+="read_liberty -lib -ignore_miss_dir -setattr blackbox $lib"$'\n'
done
keep_cmds=""
for name in "${keep[@]}"; do
  keep_cmds+="setattr -mod -set keep_hierarchy 1 ${name}\$*"$'\n'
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
${keep_cmds}hierarchy -check -top \\$module
synth -top \\$module -flatten -noabc -extra-map $kogge_stone
check -nolatches -assert
dfflibmap -dont_use SDF* -dont_use ICG* -liberty $seq_lib
abc -D $period -constr $out/abc.constr -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*$logic_lib_args
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge
check -mapped -assert
tee -q -o $out/area.rpt stat -top \\$module$stat_lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v.tmp
YS

echo "synth-instance: yosys on $module (log in $out/yosys.log)"
rm -f "$out/netlist.v"
if ! /usr/bin/time -f "%e s, peak %M KB" -o "$out/yosys.time" \
  yosys -q -l "$out/yosys.log" -s "$out/synth.ys" >/dev/null; then
  tail -n 30 "$out/yosys.log" >&2
  echo "synth-instance: yosys failed" >&2
  exit 1
fi
mv "$out/netlist.v.tmp" "$out/netlist.v"
cells=$(awk '/ cells$/ { print $1; exit }' "$out/area.rpt")
echo "synth-instance: $module, ${cells:-?} cells, yosys $(cat "$out/yosys.time")"
