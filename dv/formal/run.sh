#!/usr/bin/env bash
# Run the SymbiYosys proofs of dv/formal/proofs.list at the formal build.
#
# usage: run.sh [PROOF...]   (every listed proof when none is given)
# A proof passes only when sby reports PASS. A missing tool, an error, a
# time-out or an undecided result fails it. A line that starts with "known"
# is a proof that fails on the RTL and is listed in the known issues.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
src=$root/dv/formal
out=${BUILD_DIR:-$root/build}/formal
time_limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$out"

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: required tool '$tool' is missing" >&2
    exit 2
  fi
done

JOBS=${FORMAL_JOBS:-${JOBS:-2}}
source "$root/dv/tb/pv_jobs.sh"

RESULTS=$(mktemp)
trap 'rm -f "$RESULTS"' EXIT

# Mode, engine and depth of a proof, as its sby file sets them
describe() {
  local mode engine depth
  mode=$(sed -n 's/^mode[[:space:]]\{1,\}//p' "$1" | head -1)
  engine=$(sed -n '/^\[engines\]/{n;p;}' "$1")
  depth=$(sed -n 's/^depth[[:space:]]\{1,\}//p' "$1" | head -1)
  echo "$mode, $engine${depth:+, depth $depth}"
}

# One proof in its own work folder. sby finds the sources relative to dv/formal.
run_one() {
  local name=$1 known=$2 rc status start seconds line
  start=$SECONDS
  (cd "$src" && timeout "$time_limit" sby -f -d "$out/$name" "$name.sby") > "$out/$name.log" 2>&1
  rc=$?
  seconds=$((SECONDS - start))
  status=$(cat "$out/$name/status" 2>/dev/null | awk '{print $1}')
  [ $rc -eq 124 ] && status=TIMEOUT
  [ -n "$status" ] || status=ERROR
  line="$name in ${seconds}s ($(describe "$src/$name.sby"))"
  if [ "$status" = PASS ] && [ $rc -eq 0 ]; then
    [ "$known" = 1 ] && line="$line, listed as known but passes"
    echo "PASS $line" | tee -a "$RESULTS"
  elif [ "$known" = 1 ]; then
    echo "KNOWN $status $line, see doc/known_issues.rst" | tee -a "$RESULTS"
  else
    echo "FAIL $status $line, log in $out/$name.log" | tee -a "$RESULTS"
    grep -E 'failed assertion|ERROR|Error' "$out/$name.log" | head -5 | sed 's/^/    /'
  fi
}

wanted=" $* "
while read -r -a words; do
  [ ${#words[@]} -eq 0 ] && continue
  [[ "${words[0]}" == \#* ]] && continue
  known=0
  if [ "${words[0]}" = known ]; then
    known=1
    words=("${words[@]:1}")
  fi
  if [ "${words[0]}" != proof ] || [ ${#words[@]} -ne 2 ] || [ ! -f "$src/${words[1]}.sby" ]; then
    echo "formal: unparsed list line '${words[*]}'" >&2
    echo "FAIL list line '${words[*]}'" >> "$RESULTS"
    continue
  fi
  [ $# -gt 0 ] && [[ $wanted != *" ${words[1]} "* ]] && continue
  pv_jobs_run run_one "${words[1]}" "$known"
done < "$src/proofs.list"

pv_jobs_wait
passed=$(grep -c '^PASS' "$RESULTS")
failed=$(grep -c '^FAIL' "$RESULTS")
known=$(grep -c '^KNOWN' "$RESULTS")
echo "formal: $passed passed, $failed failed, $known known failures"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
