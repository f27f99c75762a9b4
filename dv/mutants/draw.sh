#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the mutant table.
#
# usage: draw.sh [--control N] UNIT COUNT TEST FILE...
# Half of the lines (rounded up) come from control logic unless --control
# gives their number. Rows are only ever added; a row leaves the table only if
# it no longer builds or its line is gone.
set -euo pipefail

control_count=""
if [[ ${1:-} == --control ]]; then
  control_count=$2
  shift 2
fi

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
# Lines that already have a row are left out, so a later draw adds new faults.
for file in "$@"; do
  python3 "$here/mutate.py" candidates "$file"
done >"$work/candidates"
if [[ -f $table ]]; then
  tail -n +2 "$table" | cut -f3,4 >"$work/taken"
  awk -F'\t' 'NR == FNR { taken[$1 FS $2] = 1; next } !(($1 FS $2) in taken)' "$work/taken" "$work/candidates" >"$work/all"
else
  cp "$work/candidates" "$work/all"
fi

grep -P '\tcontrol$' "$work/all" >"$work/control" || true
grep -P '\tdata$' "$work/all" >"$work/data" || true

control_count=${control_count:-$(((count + 1) / 2))}
((control_count <= count)) || { echo "draw.sh: --control $control_count exceeds $count rows" >&2; exit 2; }
data_count=$((count - control_count))

if [[ ! -f $table ]]; then
  printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n' >"$table"
fi

# New rows continue after the highest ID in the table, so that the IDs of rows
# that left it are never given again.
last=$(tail -n +2 "$table" | cut -f1 | sed -n 's/^M0*\([0-9][0-9]*\)$/\1/p' | sort -n | tail -1)
next=$((${last:-0} + 1))

# Seeded byte stream so that the draw can be repeated exactly. A later draw
# for a unit that already has rows takes its own stream, named by its first
# new ID, because the unit's first stream would pick the same lines again.
seed=pv-mutants-$unit
if cut -f2 "$table" | grep -qx "$unit"; then seed=$seed-M$next; fi
seed_stream() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null
}

{
  shuf -n "$control_count" --random-source=<(seed_stream) "$work/control"
  shuf -n "$data_count" --random-source=<(seed_stream) "$work/data"
} >"$work/drawn"

while IFS=$'\t' read -r file line class; do
  python3 "$here/mutate.py" row "$file" "$line" "$class" "$unit" "$test" "$next" >>"$table"
  next=$((next + 1))
done <"$work/drawn"
