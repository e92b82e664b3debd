#!/usr/bin/env bash
# Applies each listed fault to a copy of the tree and runs the test named in its row.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work=build/mutants
ids=${IDS:-all}
jobs=${JOBS:-2}
mkdir -p "$work"
results=$work/results.tsv
: >"$results"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 waiver=$7
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -cf - --exclude=./build --exclude=./.git . | tar -xf - -C "$copy"

  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1] != old:
    sys.exit(f"line {line} of {path} no longer reads as drawn")
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
PY

  local verdict
  if make -C "$copy" "$test" >"$copy/log.txt" 2>&1; then
    verdict=survived
  elif grep -q "TEST FAILED\|%Error: .*Assertion\|Assertion failed\|watchdog\|MISMATCH\|\$fatal\|%Fatal\|ERROR: Found [0-9]* problems\|ERROR: Assertion failed: selection" "$copy/log.txt"; then
    verdict=killed
  else
    verdict=error
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$verdict" "$waiver" >>"$results"
  echo "mutant $id ($test): $verdict"
}
export -f run_one
export work results

grep -v "^#" "$table" | tail -n +2 | while IFS=$'\t' read -r id unit class file line old new test waiver; do
  if [[ "$ids" == all || " $ids " == *" $id "* ]]; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test" "${waiver:-}"
  fi
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _

sort -n -o "$results" "$results"
survivors=$(awk -F'\t' '$3 == "survived" && $4 == ""' "$results" | wc -l)
errors=$(awk -F'\t' '$3 == "error"' "$results" | wc -l)
waived=$(awk -F'\t' '$3 == "survived" && $4 != ""' "$results" | wc -l)
echo "mutants: $(wc -l <"$results") run, $(grep -c killed "$results" || true) killed," \
  "$survivors survived, $waived waived, $errors did not build or run"
[ "$waived" -le 2 ] && [ "$survivors" -eq 0 ] && [ "$errors" -eq 0 ]
