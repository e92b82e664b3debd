#!/usr/bin/env bash
# Draws one-line RTL faults and appends them to mutants.tsv. Rows already in the table are kept.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=${SEED:-corundumite}
per_class=${PER_CLASS:-15}
units=${UNITS:-"ingest calib pileup csr_spy seed sweep queue split props sort_out"}
# With FILL=1 only files without a row are drawn, one row each, half of them on control lines.
fill=${FILL:-0}
# With SINCE=<revision> only lines added or changed since that revision are drawn.
since=${SINCE:-}

# Unit files and the test that runs each unit's RTL
declare -A test_of=(
  [ingest]=test-unit-ingest [calib]=test-unit-front [pileup]=test-unit-front
  [csr_spy]=test-unit-front [seed]=test-unit-sweep [sweep]=test-unit-sweep
  [queue]=test-unit-queue [split]=test-unit-cluster [props]=test-unit-cluster
  [sort_out]=test-unit-sort_out [jet]=test-unit-jet [sums]=test-unit-sums
  [cluster]=test-unit-cluster [div]=test-unit-cluster
)

control_words='state|valid|count|ptr|first|last|enable|pending|lock|full|empty|issue|done|start|ready|window|phase|timer|busy|drop|head|tail|slot|bank|commit'

# Operators, tried in this order on a drawn line
old_ops=(' == ' ' != ' ' && ' ' || ' ' >= ' ' > ' ' < ' ' + ' ' - ' "1'b1" "1'b0" ' & ' ' | ' ' ^ ')
new_ops=(' != ' ' == ' ' || ' ' && ' ' > ' ' >= ' ' > ' ' - ' ' + ' "1'b0" "1'b1" ' | ' ' & ' ' | ')

[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\twaiver\n' >"$table"

candidates=$(mktemp)
drawn=$(mktemp)
for unit in $units; do
  for file in rtl/cct_"$unit".sv rtl/cct_"$unit"_*.sv; do
    [ -f "$file" ] || continue
    if [[ "$fill" == 1 ]] && grep -v "^#" "$table" | cut -f4 | grep -qxF "$file"; then continue; fi
    awk -v f="$file" -v u="$unit" '
      /\/\/ ASSERTIONS/ {checks = 1}
      checks {next}
      /^[[:space:]]*\/\// {next}
      /assert|cover|\$error|\$fatal|\$display/ {next}
      /==|!=|&&|\|\||>=| > | < | \+ | - |1.b1|1.b0| & | \| | \^ / {print u "\t" f "\t" FNR}
    ' "$file"
  done
done >"$candidates"

if [[ -n "$since" ]]; then
  changed=$(mktemp)
  for file in $(cut -f2 "$candidates" | sort -u); do
    git diff -U0 "$since" -- "$file" | awk -v f="$file" '
      /^@@/ {
        split($3, range, ",")
        first = substr(range[1], 2) + 0
        count = (2 in range) ? range[2] + 0 : 1
        for (k = 0; k < count; k++) print f "\t" first + k
      }'
  done >"$changed"
  awk -F'\t' 'NR == FNR {keep[$1 "\t" $2] = 1; next} ($2 "\t" $3) in keep' "$changed" "$candidates" \
    >"$candidates.since"
  mv "$candidates.since" "$candidates"
  rm -f "$changed"
fi

pick() {
  local class=$1 filter=$2 taken=0
  [ "$filter" -gt 0 ] || return 0
  while IFS=$'\t' read -r unit file line; do
    text=$(sed -n "${line}p" "$file")
    if [[ "$class" == control ]]; then
      grep -Eq "$control_words" <<<"$text" || continue
    else
      grep -Eq "$control_words" <<<"$text" && continue
    fi
    grep -qF "$file	$line	" "$table" && continue
    [[ "$fill" == 1 ]] && grep -qxF "$file" "$drawn" && continue
    for index in "${!old_ops[@]}"; do
      old=${old_ops[$index]}
      new=${new_ops[$index]}
      if [[ "$text" == *"$old"* ]]; then
        mutated=${text/"$old"/"$new"}
        printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$unit" "$class" "$file" "$line" "$text" "$mutated"
        echo "$file" >>"$drawn"
        taken=$((taken + 1))
        break
      fi
    done
    [ "$taken" -lt "$filter" ] || break
  done < <(shuf --random-source=<(yes "$seed") "$candidates")
}

if [[ "$fill" == 1 ]]; then
  files=$(cut -f2 "$candidates" | sort -u | wc -l)
  control_rows=$((files / 2))
  data_rows=$((files - control_rows))
else
  control_rows=$per_class
  data_rows=$per_class
fi

# Ids are never reused, also after a row has left the table.
next=$(awk -F'\t' '!/^#/ && $1 != "id" && $1 + 0 > max {max = $1 + 0} END {print max + 1}' "$table")
{
  pick control "$control_rows"
  pick data "$data_rows"
} | while IFS=$'\t' read -r unit class file line old new; do
  printf '%d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$class" "$file" "$line" "$old" "$new" \
    "${test_of[$unit]}"
  next=$((next + 1))
done >>"$table"

rm -f "$candidates" "$drawn"
echo "$(($(grep -vc "^#" "$table") - 1)) rows in $table"
