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
for tool in yosys sta gzip python3 xargs; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
[ -x /usr/bin/time ] || { echo "synth: /usr/bin/time not found" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
[ -f "$file_list" ] || { echo "synth: missing $file_list" >&2; exit 1; }
kogge_stone=$FLOW_HOME/platforms/common/lcu_kogge_stone.v
[ -f "$kogge_stone" ] || { echo "synth: missing $kogge_stone" >&2; exit 1; }
source "$script_dir/asap7_libs.sh"
rm -rf "$out"
mkdir -p "$out/parts" "$out/time"
start=$(date +%s)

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

run_yosys() {
  local name=$1 script=$2 log=$3
  if ! /usr/bin/time -v -o "$out/time/$name.time" yosys -q -l "$log" -s "$script" >/dev/null; then
    tail -n 30 "$log" >&2
    echo "synth: yosys failed on $name (log in $log)" >&2
    return 1
  fi
}

# ELABORATION
# The whole build is elaborated once and every kept unit is then synthesized in its own Yosys
# process, with the kept units below it as black boxes. A single process on the large build
# passes 12 GB in the generic optimization and more after it, while the hierarchy is kept at the
# units anyway, so nothing is optimized across a unit boundary in either flow.
cat >"$out/elaborate.ys" <<YS
${read_libs}read_slang -D SYNTHESIS -D CCT_RAM_MACROS --keep-hierarchy -f $file_list --top $top
hierarchy -check -top $top
${keep_cmds}write_rtlil $out/elaborated.il
YS
echo "synth: elaborating $top (log in $out/elaborate.log)"
run_yosys elaborate "$out/elaborate.ys" "$out/elaborate.log"
python3 "$script_dir/synth_parts.py" --top "$top" "$out/elaborated.il" >"$out/parts.txt"

cat >"$out/abc.constr" <<CONSTR
set_driving_cell BUFx2_ASAP7_75t_R
set_load 3.898
CONSTR

# UNITS
# Each line of parts.txt gives a part's file name, its module and the kept modules below it.
while read -r name module boxes; do
  blackbox_cmds=""
  for box in $boxes; do
    blackbox_cmds+="blackbox \\$box"$'\n'
  done
  part=$out/parts/$name
  mkdir -p "$part"
  cat >"$part/synth.ys" <<YS
read_rtlil $out/elaborated.il
hierarchy -top \\$module
${blackbox_cmds}synth -top \\$module -flatten -noabc -extra-map $kogge_stone
check -nolatches -assert
rename -wire t:\$_*DFF*
tee -q -o $part/flops.txt select -list t:\$_*DFF*
dfflibmap -dont_use SDF* -dont_use ICG* -liberty $seq_lib
abc -D $period -constr $out/abc.constr -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*$logic_lib_args
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
opt_clean -purge
check -mapped -assert
tee -q -o $part/stat.json stat -json$stat_lib_args
write_verilog -noattr -noexpr -nohex -nodec $part/netlist.v
YS
done <"$out/parts.txt"

# Parts run side by side, as many as the cores and the free memory allow at about 5 GB a part,
# largest first.
if [ -z "${SYNTH_JOBS:-}" ]; then
  free_gb=$(awk '/MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
  SYNTH_JOBS=$((free_gb / 5))
  [ "$SYNTH_JOBS" -le "$(nproc)" ] || SYNTH_JOBS=$(nproc)
  [ "$SYNTH_JOBS" -ge 1 ] || SYNTH_JOBS=1
fi
export out
export -f run_yosys
echo "synth: $(wc -l <"$out/parts.txt") parts, $SYNTH_JOBS at a time (logs in $out/parts)"
if ! cut -d' ' -f1 "$out/parts.txt" \
  | xargs -P "$SYNTH_JOBS" -I{} bash -c 'run_yosys {} "$out/parts/{}/synth.ys" "$out/parts/{}/yosys.log"'; then
  echo "synth: a part failed" >&2
  exit 1
fi

# ASSEMBLY
# The part netlists are joined as they are. Reading them back into one Yosys process would take
# more memory than the part runs, so the statistics are taken per part and the check that every
# part is defined exactly once is made on the netlists.
python3 "$script_dir/synth_join.py" --top "$top" --parts "$out/parts.txt" --dir "$out/parts" \
  --netlist "$out/netlist.v" --flops "$out/flops.txt" --stat "$out/stat.json"
echo $(($(date +%s) - start)) >"$out/yosys_seconds.txt"
rm -f "$out/elaborated.il"

# TIMING
# One OpenSTA run per corner, because two corners in one run would pass the memory of the machine
# on the large build. The fast corner times the reset tree only.
echo "synth: OpenSTA at $period ps"
if ! CORNER=WC LIBS="${libs[*]} ${macro_libs[*]}" NETLIST=$out/netlist.v TOP=$top PERIOD=$period \
  ENDPOINTS=$out/endpoints.rpt RESET_REPORT=$out/reset_WC.rpt /usr/bin/time -v -o "$out/sta.time" \
  sta -no_init -no_splash -exit "$script_dir/sta_top.tcl" >"$out/timing.rpt" 2>&1; then
  tail -n 30 "$out/timing.rpt" >&2
  echo "synth: OpenSTA failed" >&2
  exit 1
fi
if ! CORNER=BC LIBS="${fast_libs[*]} ${macro_libs[*]}" NETLIST=$out/netlist.v TOP=$top PERIOD=$period \
  RESET_REPORT=$out/reset_BC.rpt /usr/bin/time -v -o "$out/sta_fast.time" \
  sta -no_init -no_splash -exit "$script_dir/sta_top.tcl" >"$out/timing_fast.rpt" 2>&1; then
  tail -n 30 "$out/timing_fast.rpt" >&2
  echo "synth: OpenSTA failed at the fast corner" >&2
  exit 1
fi

# SUMMARY
python3 "$script_dir/summary.py" --top "$top" --period "$period" --dir "$out"
