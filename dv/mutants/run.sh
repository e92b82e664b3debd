#!/usr/bin/env bash
# Applies each listed fault to a copy of the tree and runs the unit testbench named in its row, or
# the equivalence proofs of a row whose test is eqy.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
build=${BUILD:-build}
work=$build/mutants
ids=${IDS:-all}
jobs=${JOBS:-$(nproc)}
seed=${SEED:-1}
limit=${MUTANT_TIMEOUT:-900}
eqy_limit=${MUTANT_EQY_TIMEOUT:-300}
eqy_memory=${MUTANT_EQY_MEMORY:-2000000}
max_waived=2

for tool in verilator python3 timeout make tar eqy yosys; do
  command -v "$tool" >/dev/null || { echo "mutants: $tool not found" >&2; exit 1; }
done

# KILL MARKS
# A run is a kill only if it ends with a nonzero status and its log holds one of two marks: the
# tag that UNIT_FAIL (dv/unit/unit_check.svh) prints for a failed check of the bench or its cycle
# watchdog, or Verilator's stop on a failed assertion or $fatal of an RTL file. No other line of a
# log counts, whatever words it holds. A plain $fatal of a bench reports stimulus it could not
# read, and Verilator's settle message a model stopped before any check, so neither is a kill.
fail_tag='^UNIT CHECK FAILED: '
rtl_stop='^%Error: rtl/[^:]+:[0-9]+: Verilog \$stop'
kill_marks="$fail_tag|$rtl_stop"
settle_lines='DIDNOTCONVERGE: .* region did not converge'

# Only the macro may print the tag, so that no ordinary line of a bench or the RTL can carry it.
tagged=$(grep -rlF "${fail_tag#^}" rtl dv/unit | sort | tr '\n' ' ')
if [ "$tagged" != "dv/unit/unit_check.svh " ]; then
  echo "mutants: the failure tag must appear in dv/unit/unit_check.svh alone, found in: $tagged" >&2
  exit 1
fi

# Standalone runs share the tree's compiler cache.
if command -v ccache >/dev/null; then
  export OBJCACHE=${OBJCACHE:-ccache}
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/$build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
  export CCACHE_NOHASHDIR=${CCACHE_NOHASHDIR:-1}
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
fi

mkdir -p "$work"
results=$work/results.txt
times=$work/times.tsv
: >"$results"
: >"$times"

# BASELINE
# Each unit test named by a selected row must pass on the unmodified tree. A unit test keeps its
# coverage data file only when it passed in full, after its stop cases, so that file marks a pass
# and its log alone does not. A pass newer than the RTL, the testbench and the Makefile is reused,
# and any other test runs here. The rows of a unit whose test fails are not run.
passed_dir=${COV_DIR:-$build/coverage}/data/seed$seed
baseline_tests=$(grep -v "^#" "$table" | tail -n +2 | while IFS=$'\t' read -r id _ _ _ _ _ _ test _; do
  if [[ "$ids" == all || " $ids " == *" $id "* ]]; then echo "$test"; fi
done | sort -u)
for test in $baseline_tests; do
  [[ "$test" == test-unit-* ]] || continue
  unit=${test#test-unit-}
  log=$build/unit/$unit/run.log
  if [ -s "$passed_dir/unit_$unit.dat" ] && [ -f "$log" ] && grep -q "TEST PASSED" "$log" &&
    [ -z "$(find rtl "dv/unit/$unit" Makefile -type f -newer "$log" | head -n 1)" ]; then
    continue
  fi
  if ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory "$test" JOBS="$jobs" \
    BUILD="$build" >"$work/baseline-$unit.log" 2>&1; then
    echo "mutants: $test fails on the unmodified tree (log in $work/baseline-$unit.log)" >&2
  fi
done

# RUNTIME
# The warm-ups start side by side, so the Verilator runtime that every copy shares goes into the
# compiler cache once before them.
if [ "${OBJCACHE:-}" = ccache ] && [[ "$baseline_tests" == *test-unit-* ]] &&
  ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory runtime-copy UNIT_OPT=-O0 \
    JOBS="$jobs" BUILD="$build" >"$work/runtime.log" 2>&1; then
  echo "mutants: the Verilator runtime did not build (log in $work/runtime.log)" >&2
  exit 1
fi

# LINES
# Rows whose line moved are run at the line where their text now stands.
locations=$work/lines.tsv
python3 dv/mutants/relocate.py >"$locations"

apply_fault='
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1] != old:
    sys.exit(f"line {line} of {path} no longer reads as drawn")
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
'

make_copy() {
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -cf - --exclude='./build*' --exclude=./.git . | tar -xf - -C "$copy"
  python3 -c "$apply_fault" "$copy/$file" "$line" "$old" "$new"
}

# WARM-UP
# An unchanged copy of the tree builds each unit testbench of the table once, with the flags of
# the copies, and runs it. The copies are built differently from make test, so a kill in a unit
# counts only if this run passes and prints no line that a copy's run would count as a kill. The
# build also fills the compiler cache. A copy differs from the tree in one line, and a fault that
# leaves the generated headers alone finds most of its compiled groups there. Without it, the
# first copies of a unit, built side by side, would each compile the whole model.
warm_one() {
  local unit=$1
  local copy=$work/warm-$unit
  local log=$work/warm-$unit.log
  local start=$SECONDS built status=0 first
  rm -rf "$copy" "$work/warm-$unit.result"
  mkdir -p "$copy"
  tar -cf - --exclude='./build*' --exclude=./.git . | tar -xf - -C "$copy"
  if ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$copy" --no-print-directory "unit-bin-$unit" \
    JOBS=1 UNIT_OPT=-O0 >"$work/warm-$unit.build.log" 2>&1; then
    built=$SECONDS
    echo "did not build (log in $work/warm-$unit.build.log)" >"$work/warm-$unit.result"
  else
    built=$SECONDS
    timeout "$limit" "$copy/build/unit/$unit/obj/Vtb_$unit" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +outdir="$(pwd)/$build/unit/$unit/out" >"$log" 2>&1 || status=$?
    first=$(grep -E -m1 "$kill_marks" "$log" || true)
    if [ "$status" -eq 0 ] && grep -q "TEST PASSED" "$log" && [ -n "$first" ]; then
      echo "passed, but printed a kill mark: $first" >"$work/warm-$unit.result"
    elif [ "$status" -eq 0 ] && grep -q "TEST PASSED" "$log"; then
      echo passed >"$work/warm-$unit.result"
    else
      echo "failed with status $status (log in $log)" >"$work/warm-$unit.result"
    fi
  fi
  printf 'warm-%s\t%s\twarm-up\t%d\t%d\n' "$unit" "test-unit-$unit" $((built - start)) \
    $((SECONDS - built)) >>"$times"
  rm -rf "$copy"
}

# EQUIVALENCE
# A row whose test is eqy is closed by proofs instead of a test. Each of its configurations in
# dv/mutants/eqy compares the tree (gold) with the faulted copy (gate) and must end in PASS. A
# configuration that reads one module alone gets the parameters of a named instance in each tree
# from dv/mutants/eqy/config.py. A proof that fails, ends undecided or cannot run (including a
# parameter look-up that fails) leaves the row a survivor, never a kill. Each
# proof runs under its own time limit and an address-space cap (in KiB), so that two rows proved
# side by side fit a small CI machine.
prove_one() {
  local configs=(dv/mutants/eqy/"$id"-*.eqy)
  local config name proof passed=0 start=$SECONDS
  if [ ! -f "${configs[0]}" ]; then
    verdict=survived detail="no proof dv/mutants/eqy/$id-*.eqy"
    return
  fi
  if ! make_copy; then
    verdict=error detail="fault not applied"
    return
  fi
  for config in "${configs[@]}"; do
    name=$(basename "$config" .eqy)
    proof=$work/eqy-$name
    if ! python3 dv/mutants/eqy/config.py "$PWD" "$(cd "$copy" && pwd)" "$config" >"$proof.eqy" \
      2>"$proof.config.log"; then
      verdict=survived detail="$name not configured (log in $proof.config.log)"
      return
    fi
    (
      ulimit -v "$eqy_memory"
      exec timeout "$eqy_limit" eqy -f -j 1 -d "$proof" "$proof.eqy"
    ) >"$proof.log" 2>&1 || true
    if grep -q "DONE (PASS" "$proof.log"; then
      passed=$((passed + 1))
    elif grep -q "DONE (FAIL" "$proof.log"; then
      verdict=survived detail="not equivalent in $name (log in $proof.log)"
      return
    else
      verdict=survived detail="$name undecided or did not run (log in $proof.log)"
      return
    fi
  done
  verdict=equivalent detail="$passed eqy proofs pass in $((SECONDS - start)) s"
  rm -rf "$copy" "$work"/eqy-"$id"-*/
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=$7
  if [[ "$test" == warm-up ]]; then
    warm_one "${id#warm-}"
    return
  fi
  local unit=${test#test-unit-}
  local copy=$work/$id
  local log=$work/$id.log
  local build_log=$work/$id.build.log
  local verdict detail
  local start=$SECONDS built=$SECONDS

  # Seconds spent on the copy and its build, then on the run or the proofs
  report() {
    printf '%s\x1f%s\x1f%s\x1f%s\x1f%s\n' "$id" "$test" "$verdict" "$waiver" "$detail" >>"$results"
    printf '%s\t%s\t%s\t%d\t%d\n' "$id" "$test" "$verdict" $((built - start)) $((SECONDS - built)) \
      >>"$times"
  }

  if [[ "$test" == eqy ]]; then
    prove_one
    report
    return
  fi
  if [[ "$test" != test-unit-* ]] || [ ! -d "dv/unit/$unit" ]; then
    verdict=error detail="no unit testbench $test"
    report
    return
  fi
  stimulus=$(pwd)/$build/unit/$unit/out
  if [ ! -s "$passed_dir/unit_$unit.dat" ] ||
    ! grep -q "TEST PASSED" "$build/unit/$unit/run.log" 2>/dev/null; then
    verdict=error detail="$test has not passed on the unmodified tree"
    report
    return
  fi

  if ! make_copy; then
    verdict=error detail="fault not applied"
    report
    return
  fi

  # BUILD
  # The copy is built outside the calling make's job server.
  if ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$copy" --no-print-directory \
    "unit-bin-$unit" JOBS=1 UNIT_OPT=-O0 >"$build_log" 2>&1; then
    built=$SECONDS
    verdict=error detail="did not build (log in $build_log)"
    report
    rm -rf "$copy"
    return
  fi
  built=$SECONDS

  # RUN
  # A failed check ends the run at once, through $fatal or Verilator's stop on an assertion. A
  # wall-clock time-out is not a kill, while the testbench's own cycle watchdog is.
  local status=0 mark
  timeout "$limit" "$copy/build/unit/$unit/obj/Vtb_$unit" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +outdir="$stimulus" >"$log" 2>&1 || status=$?
  mark=$(grep -E -m1 "$kill_marks" "$log" || true)
  if [[ "$mark" =~ $rtl_stop ]]; then
    mark=$(grep -E -m1 "%(Error|Fatal): .*Assertion failed" "$log" || echo "$mark")
  fi

  if [ "$status" -eq 124 ]; then
    verdict=error detail="wall-clock time-out after $limit s"
  elif [ -n "$mark" ] && [ "$status" -ne 0 ]; then
    verdict=killed detail=$mark
  elif [ -n "$mark" ]; then
    verdict=error detail="exited 0 after a kill mark: $mark"
  elif grep -Eq "$settle_lines" "$log"; then
    verdict=survived detail="the simulation stopped before any check: $(grep -E -m1 "$settle_lines" "$log")"
  elif [ "$status" -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    verdict=survived detail=""
  else
    verdict=error
    detail="ended with status $status and no failed check: $(grep -E -m1 "%(Error|Fatal)" "$log" || true)"
  fi
  report
  rm -rf "$copy"
}
export -f run_one make_copy prove_one warm_one
export build work results times limit eqy_limit eqy_memory seed kill_marks rtl_stop settle_lines apply_fault
export passed_dir

# The table's comment lines and header are skipped; the line comes from the relocation step.
selected=0
while IFS=$'\t' read -r id _; do
  if [[ "$ids" == all || " $ids " == *" $id "* ]]; then selected=$((selected + 1)); fi
done <"$locations"

# The warm-ups of the units with selected rows go first, then the proofs, which are the longest
# rows, then the copies of the units with the longest builds (heavy), so that the short copies of
# the other units fill the end of the run. The warm-ups go in the same order. A copy that starts
# before its unit's warm-up has finished only compiles more.
heavy="sweep cluster queue front"
rows() {
  grep -v "^#" "$table" | tail -n +2 | awk -F'\t' -v heavy="$heavy" '
    BEGIN { count = split(heavy, names, " "); for (i = 1; i <= count; i++) rank["test-unit-" names[i]] = i }
    { print ($8 == "eqy" ? 0 : ($8 in rank) ? rank[$8] : count + 1) "\t" $0 }' |
    sort -s -n -k1,1 | cut -f2- | while IFS=$'\t' read -r id unit class file line old new test waiver; do
    if [[ "$ids" == all || " $ids " == *" $id "* ]]; then
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$file" "$line" "$old" \
        "$new" "$test" "${waiver:-}"
    fi
  done
}
{
  rows | cut -f8 | awk '!seen[$0]++' | sed -n 's/^test-unit-//p' | while read -r unit; do
    if [ -d "dv/unit/$unit" ]; then
      printf 'warm-%s\0\0\0\0\0warm-up\0\0' "$unit"
    fi
  done
  rows | while IFS=$'\t' read -r id unit class file line old new test waiver; do
    line=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$locations")
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "${waiver:-}"
  done
} | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _

# REPORT
# A row of a unit whose unchanged testbench did not pass in the warm-up is not run, whatever its
# copy did.
judged=$work/results.judged
while IFS=$'\x1f' read -r id test verdict waiver detail; do
  unit=${test#test-unit-}
  if [[ "$test" == test-unit-* ]] && [ -d "dv/unit/$unit" ] &&
    [ "$(cat "$work/warm-$unit.result" 2>/dev/null)" != passed ]; then
    verdict=error
    detail=$(cat "$work/warm-$unit.result" 2>/dev/null || echo "has no warm-up result")
    detail="the unchanged $unit testbench, built as the copies are, $detail"
  fi
  printf '%s\x1f%s\x1f%s\x1f%s\x1f%s\n' "$id" "$test" "$verdict" "$waiver" "$detail"
done <"$results" >"$judged"
sort -n "$judged" >"$results"
while IFS=$'\x1f' read -r id test verdict waiver detail; do
  case $verdict in
    killed) echo "mutant $id ($test): caught: ${detail:0:120}" ;;
    equivalent) echo "mutant $id ($test): proved equivalent: $detail" ;;
    survived)
      if [ -n "$waiver" ]; then
        echo "mutant $id ($test): survived, waived: $waiver"
      else
        echo "mutant $id ($test): SURVIVED${detail:+, $detail}"
      fi
      ;;
    *) echo "mutant $id ($test): NOT RUN: $detail (log in $work/$id.log)" ;;
  esac
done <"$results"

total=$(wc -l <"$results")
killed=$(awk -F'\x1f' '$3 == "killed"' "$results" | wc -l)
survivors=$(awk -F'\x1f' '$3 == "survived" && $4 == ""' "$results" | wc -l)
waived=$(awk -F'\x1f' '$3 == "survived" && $4 != ""' "$results" | wc -l)
equivalent=$(awk -F'\x1f' '$3 == "equivalent"' "$results" | wc -l)
errors=$(awk -F'\x1f' '$3 != "killed" && $3 != "survived" && $3 != "equivalent"' "$results" | wc -l)
[ "$total" -eq "$selected" ] || echo "mutants: $selected rows selected but $total results" >&2
echo "mutants: $total run, $killed caught, $equivalent proved equivalent, $survivors survived," \
  "$waived waived, $errors did not build or run"
[ "$total" -gt 0 ] && [ "$total" -eq "$selected" ] && [ "$waived" -le "$max_waived" ] && [ "$survivors" -eq 0 ] &&
  [ "$errors" -eq 0 ]
