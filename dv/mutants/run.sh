#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test.
#
# usage: run.sh [UNIT...]   (all rows when no unit is given)
# A mutant is killed when its test fails. A build error is reported as such,
# never as a kill. Exits non-zero when a mutant survives or cannot run.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
build=${BUILD_DIR:-$root/build}/mutants
time_limit=${MUTANT_TIMEOUT:-1200}
mkdir -p "$build"

JOBS=${MUTANT_JOBS:-${JOBS:-2}}
source "$root/dv/tb/pv_jobs.sh"

# Mutated copies share one compiler cache with the main build.
export CCACHE_DIR=${CCACHE_DIR:-${BUILD_DIR:-$root/build}/ccache}
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then export OBJCACHE=ccache; fi

# The test stops at its first failure, because one failing check kills the
# mutant, and as soon as lint fails on the copy. It runs in its own process
# group so that the stop reaches every simulation it started. The sub-make
# gets no jobserver, so tokens it held cannot be lost when it is stopped.
# The model of a mutated copy is compiled without optimization, which halves
# its build, because a mutant is usually killed early in its test. The
# run-time library keeps its flags, so that it comes from the cache.
run_test() {
  local copy=$1 unit_build=$2 file=$3 test=$4 log=$5
  local pid start rc running
  (cd "$copy" && exec env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL BUILD_DIR="$unit_build" ONLY_WITH="$file" JOBS=2 \
    setsid make "$test" OPT_FAST=-O0 OPT_SLOW=-O0) >"$log" 2>&1 &
  pid=$!
  start=$SECONDS
  while running=" $(jobs -rp | tr '\n' ' ') " && [[ $running == *" $pid "* ]]; do
    if [ -n "$lint_pid" ] && [[ $running != *" $lint_pid "* ]]; then
      wait "$lint_pid"
      lint_rc=$?
      lint_pid=""
    fi
    if ((lint_rc != 0)) || grep -q -e "FAIL" -e "Assertion failed" -e "ERROR" "$log"; then
      kill -- -"$pid" 2>/dev/null
      break
    fi
    if ((SECONDS - start > time_limit)); then
      kill -- -"$pid" 2>/dev/null
      wait "$pid"
      return 124
    fi
    sleep 1
  done
  wait "$pid"
  rc=$?
  return $rc
}

# The copy holds the work tree as the main make test sees it: tracked files
# with their edits and new files not yet added, without ignored ones (build
# output) or files deleted from the work tree.
copy_tree() {
  (cd "$root" && git ls-files -z --cached --others --exclude-standard |
    while IFS= read -r -d '' path; do [ -f "$path" ] && printf '%s\0' "$path"; done |
    xargs -0 cp --parents -t "$1")
}

# A mutated line can only change the lint of the builds whose file list names
# its file. The other builds lint exactly as the tree does, which make lint
# checks.
lint_targets() {
  local targets=()
  grep -qx "$1" "$root/rtl/pv_vpu_a.f" && targets+=(lint-a)
  grep -qx "$1" "$root/rtl/pv_vpu_e.f" && targets+=(lint-e)
  ((${#targets[@]} > 0)) || targets=(lint)
  echo "${targets[@]}"
}

# One mutant: copy, apply, lint and run, classify
run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 operator=$5 old=$6 new=$7 test=$8
  local copy=$build/$id/tree
  local result
  rm -rf "$build/$id"
  mkdir -p "$copy"
  copy_tree "$copy"
  if ! python3 "$root/dv/mutants/mutate.py" apply "$copy" "$file" "$line" "$old" "$new"; then
    result="cannot apply"
  else
    # Lint runs beside the test. A copy that fails it does not build, so its
    # test is stopped and its result ignored.
    (cd "$copy" && exec env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL BUILD_DIR="$build/$id/build" \
      make $(lint_targets "$file")) >"$build/$id/lint.log" 2>&1 &
    lint_pid=$!
    lint_rc=0
    local log=$build/$id/test.log
    run_test "$copy" "$build/$id/build" "$file" "$test" "$log"
    local rc=$?
    if [ -n "$lint_pid" ]; then
      wait "$lint_pid"
      lint_rc=$?
    fi
    if ((lint_rc != 0)); then
      result="build error (lint)"
    elif grep -q -i -e "%Error: Exiting due to" -e "build failed" -e "FAIL build" -e "FAIL tb_[a-z_]* build" "$log"; then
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

# Rows start one test at a time in turn, so that the first copy of each
# testbench is compiled before later copies of it start, and those find every
# object file that their mutation leaves unchanged in the compiler cache.
ids=()
rows=()
declare -A test_rows=()
tests=()
while IFS=$'\t' read -r id unit file line kind operator old new test; do
  [[ $id == id ]] && continue
  if (($# > 0)) && [[ " $* " != *" $unit "* ]]; then
    continue
  fi
  [ -n "${test_rows[$test]+set}" ] || tests+=("$test")
  test_rows[$test]+="${#rows[@]} "
  ids+=("$id")
  rows+=("$id"$'\t'"$unit"$'\t'"$file"$'\t'"$line"$'\t'"$operator"$'\t'"$old"$'\t'"$new"$'\t'"$test")
done <"$table"

# Tests with more rows carry more of the run, so they go first in each round.
sorted=()
while read -r _ test; do sorted+=("$test"); done < <(
  for test in "${tests[@]}"; do
    read -r -a indices <<<"${test_rows[$test]}"
    echo "${#indices[@]} $test"
  done | sort -s -k1,1nr)
tests=("${sorted[@]}")

order=()
round=0
while ((${#order[@]} < ${#rows[@]})); do
  for test in "${tests[@]}"; do
    read -r -a indices <<<"${test_rows[$test]}"
    ((round < ${#indices[@]})) && order+=("${indices[$round]}")
  done
  round=$((round + 1))
done

for index in "${order[@]}"; do
  IFS=$'\t' read -r id unit file line operator old new test <<<"${rows[$index]}"
  rm -f "$build/$id.result"
  pv_jobs_run run_mutant "$id" "$unit" "$file" "$line" "$operator" "$old" "$new" "$test"
done
pv_jobs_wait

status=0
((${#ids[@]} > 0)) || { echo "run.sh: no mutant rows selected" >&2; status=1; }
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
