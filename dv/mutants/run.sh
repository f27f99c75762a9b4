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
jobs=${MUTANT_JOBS:-2}
mkdir -p "$build"

# One mutant: copy, apply, run, classify
run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 operator=$5 old=$6 new=$7 test=$8
  local copy=$build/$id/tree
  local result
  rm -rf "$build/$id"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  if ! python3 "$root/dv/mutants/mutate.py" apply "$copy" "$file" "$line" "$old" "$new"; then
    result="cannot apply"
  else
    local log=$build/$id/test.log
    (cd "$copy" && BUILD_DIR=$build/$id/build timeout 1200 make "$test") >"$log" 2>&1
    local rc=$?
    if grep -q -i -e "%Error: Exiting due to" -e "build failed" -e "FAIL build" -e "FAIL tb_[a-z_]* build" "$log"; then
      result="build error"
    elif ((rc == 124)); then
      result="wall-clock time-out"
    elif ((rc != 0)) && grep -q -e "FAIL" -e "Assertion failed" -e "ERROR" "$log"; then
      result="killed"
    elif ((rc != 0)); then
      result="cannot run"
    elif grep -q "^$id"$'\t' "$root/dv/mutants/waivers.tsv"; then
      result="survived, waived"
    else
      result="survived"
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "$unit" "$result" >"$build/$id.result"
  echo "$id $unit $operator $file:$line -> $result"
}

ids=()
while IFS=$'\t' read -r id unit file line kind operator old new test; do
  [[ $id == id ]] && continue
  if (($# > 0)) && [[ " $* " != *" $unit "* ]]; then
    continue
  fi
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run_mutant "$id" "$unit" "$file" "$line" "$operator" "$old" "$new" "$test" &
  ids+=("$id")
done <"$table"
wait

status=0
printf 'id\tunit\tresult\n'
for id in "${ids[@]}"; do
  if [[ ! -f $build/$id.result ]]; then
    printf '%s\t?\tno result\n' "$id"
    status=1
    continue
  fi
  cat "$build/$id.result"
  case $(cut -f3 "$build/$id.result") in
    killed | "survived, waived") ;;
    *) status=1 ;;
  esac
done
exit $status
