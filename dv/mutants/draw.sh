#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the mutant table.
#
# usage: draw.sh UNIT COUNT TEST FILE...
# Half of the lines (rounded up) come from control logic. Rows are only ever
# added; a row leaves the table only if it no longer builds or its line is gone.
set -euo pipefail

unit=$1
count=$2
test=$3
shift 3

here=$(cd "$(dirname "$0")" && pwd)
table=$here/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# CANDIDATE LINES
# A candidate carries at least one operator of the fixed list in mutate.py.
for file in "$@"; do
  python3 "$here/mutate.py" candidates "$file"
done >"$work/all"

grep -P '\tcontrol$' "$work/all" >"$work/control" || true
grep -P '\tdata$' "$work/all" >"$work/data" || true

control_count=$(((count + 1) / 2))
data_count=$((count - control_count))

# Seeded byte stream so that the draw can be repeated exactly
seed_stream() {
  openssl enc -aes-256-ctr -pass pass:"pv-mutants-$unit" -nosalt </dev/zero 2>/dev/null
}

{
  shuf -n "$control_count" --random-source=<(seed_stream) "$work/control"
  shuf -n "$data_count" --random-source=<(seed_stream) "$work/data"
} >"$work/drawn"

if [[ ! -f $table ]]; then
  printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n' >"$table"
fi

next=$(($(tail -n +2 "$table" | wc -l) + 1))
while IFS=$'\t' read -r file line class; do
  python3 "$here/mutate.py" row "$file" "$line" "$class" "$unit" "$test" "$next" >>"$table"
  next=$((next + 1))
done <"$work/drawn"
