#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test.
#
# usage: run.sh [UNIT...]   (all rows when no unit is given)
# A mutant is killed when its test fails. A build error is reported as such,
# never as a kill. Exits non-zero when a mutant survives or cannot run.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=${BUILD_DIR:-$root/build}/mutants
mkdir -p "$build"

status=0
summary=$build/summary${1:+_$1}.tsv
printf 'id\tunit\tresult\n' >"$summary"

while IFS=$'\t' read -r id unit file line kind operator old new test; do
  [[ $id == id ]] && continue
  if (($# > 0)) && [[ " $* " != *" $unit "* ]]; then
    continue
  fi

  copy=$build/$id/tree
  rm -rf "$build/$id"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  if ! python3 "$root/dv/mutants/mutate.py" apply "$copy" "$file" "$line" "$old" "$new"; then
    echo "$id: cannot apply" >&2
    printf '%s\t%s\tnot applied\n' "$id" "$unit" >>"$summary"
    status=1
    continue
  fi

  log=$build/$id/test.log
  (cd "$copy" && BUILD_DIR=$build/$id/build timeout 1200 make "$test") >"$log" 2>&1
  rc=$?
  if grep -q -i -e "%Error: Exiting due to" -e "build failed" -e "FAIL build" -e "FAIL tb_[a-z_]* build" "$log"; then
    result="build error"
    status=1
  elif ((rc == 124)); then
    result="wall-clock time-out"
    status=1
  elif ((rc != 0)) && grep -q -e "FAIL" -e "Assertion failed" -e "ERROR" "$log"; then
    result="killed"
  elif ((rc != 0)); then
    result="cannot run"
    status=1
  elif grep -q "^$id"$'\t' "$root/dv/mutants/waivers.tsv"; then
    result="survived, waived"
  else
    result="survived"
    status=1
  fi
  printf '%s\t%s\t%s\n' "$id" "$unit" "$result" >>"$summary"
  echo "$id $unit $operator $file:$line -> $result"
done <"$table"

column -t -s $'\t' "$summary"
exit $status
