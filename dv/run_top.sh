#!/usr/bin/env bash
set -uo pipefail

REPO="$(cd "$(dirname "$0")/.." && pwd)"
DV_DIR="$REPO/dv"
BUILD_DIR="${BUILD_DIR:-$REPO/build}"

# BUILD SELECTION
# PV-E gets its own work folder, so both harnesses can stay built.
case "${PV_BUILD:-a}" in
  a) TOP=pv_vpu_a; LIST_PREFIX=top_; WORK="$BUILD_DIR/top"; DEFINES=(); GEN_SHAPE=() ;;
  e) TOP=pv_vpu_e; LIST_PREFIX=top_e_; WORK="$BUILD_DIR/top_e"; DEFINES=(-DPV_BUILD_E); GEN_SHAPE=(--vlen 256 --elen 32) ;;
  *) echo "run_top.sh: unknown PV_BUILD '${PV_BUILD}' (a or e)" >&2; exit 2 ;;
esac
OBJ="$WORK/obj"
RTL_F="${RTL_F:-$REPO/rtl/$TOP.f}"
TIMEOUT="${TOP_TIMEOUT:-600}"
JOBS="${JOBS:-2}"
COVERAGE="${COVERAGE:-1}"

[ $# -ge 1 ] || { echo "usage: $0 build|short|long|LIST|case:NAME|gen:KIND:SEED [+plusargs]" >&2; exit 2; }
target="$1"
shift
extra=("$@")

# TOOLS
for tool in verilator riscv64-unknown-elf-as riscv64-unknown-elf-ld python3 timeout; do
  command -v "$tool" >/dev/null || { echo "run_top.sh: $tool not found (run dv/spike/setup.sh)" >&2; exit 2; }
done
[ -f "$RTL_F" ] || { echo "run_top.sh: RTL file list $RTL_F not found" >&2; exit 2; }
[ -f "$REPO/rtl/top/$TOP.sv" ] || { echo "run_top.sh: top $TOP (rtl/top/$TOP.sv) not found, no harness to build" >&2; exit 2; }
mkdir -p "$WORK"

# HARNESS BUILD
# The file list is read relative to the repository root.
harness_sources=("$DV_DIR"/tb/*.cpp "$DV_DIR"/tb/*.h "$DV_DIR"/tb/*.sv "$DV_DIR"/refmodel/*.cpp "$DV_DIR"/refmodel/*.h
  "$DV_DIR"/checkers/*.sv "$DV_DIR/run_top.sh")
rtl_sources=($(cd "$REPO" && sed -e 's/#.*//' -e '/^[[:space:]]*-/d' "$RTL_F" | tr -s ' \t' '\n' | sed '/^$/d'))
# A checker is compiled only when the module it binds to is in this build.
checkers=()
for checker in "$DV_DIR"/checkers/*.sv; do
  bound=$(sed -n 's/^bind[[:space:]]\{1,\}\([A-Za-z0-9_]*\).*/\1/p' "$checker" | head -1)
  if [ -z "$bound" ] || printf "%s\n" "${rtl_sources[@]}" | grep -q "/$bound\.sv\$"; then checkers+=("$checker"); fi
done
# The end-event monitor is bound only to a top that has the event.
monitors=("$DV_DIR/tb/pv_vrf_mon.sv")
if grep -q '\btrim_end_valid\b' "$REPO/rtl/top/$TOP.sv"; then
  monitors+=("$DV_DIR/tb/pv_trim_mon.sv")
  DEFINES+=(-DPV_TRIM_END)
fi
# Line, branch and covergroup counters cost no second build, because every
# list runs on the instrumented harness and leaves its counts for make coverage.
coverage_flags=()
[ "$COVERAGE" = 1 ] && coverage_flags=(--coverage-line --coverage-user)

# build_harness WORK [TCM_BASE] builds WORK/obj/pv_tb unless it is up to
# date, and two lists run at once share one build. A PV-E harness with the
# TCM window moved to TCM_BASE gets no coverage counters, because its runs
# leave no coverage data.
build_harness() {
  local work="$1" base="${2:-}" lock
  local obj="$work/obj" counters=("${coverage_flags[@]}") window=() cdefines=("${DEFINES[@]}")
  if [ -n "$base" ]; then
    counters=()
    window=("-GTCM_BASE=32'h${base#0x}")
    cdefines+=("-DPV_TCM_BASE=$base")
  fi
  local stamp="${counters[*]}"
  [ -n "$base" ] && stamp="$stamp ${window[*]}"
  mkdir -p "$work"
  exec {lock}>"$work/build.lock"
  flock "$lock"
  if [ ! -x "$obj/pv_tb" ] || [ "$(cat "$obj/pv_tb.flags" 2>/dev/null)" != "$stamp" ] ||
     [ -n "$(cd "$REPO" && find "${harness_sources[@]}" "${rtl_sources[@]}" "$RTL_F" -newer "$obj/pv_tb" 2>/dev/null)" ]; then
    echo "run_top.sh: building harness in $obj"
    rm -f "$obj/pv_tb.flags"
    # The C++ compile runs JOBS jobs of its own rather than waiting for free
    # job slots, because every list waits for the harness. Code that runs once
    # at start-up is compiled without optimization. The design is compiled at
    # -O1, because at -O2 it took 60 % longer to compile and ran slower.
    if ! (cd "$REPO" && verilator --cc --exe --assert --x-assign unique --x-initial unique \
        -Wno-fatal -Wno-lint -Wno-style "${counters[@]}" --top-module "$TOP" -Mdir "$obj" -o pv_tb \
        "${DEFINES[@]/#-D/+define+}" "${window[@]}" \
        -f "$RTL_F" "${monitors[@]}" "${checkers[@]}" \
        -CFLAGS "-std=c++17 -frounding-math -I$DV_DIR/refmodel -I$DV_DIR/tb ${cdefines[*]}" \
        "$DV_DIR/tb/pv_tb.cpp" "$DV_DIR/refmodel/pv_refmodel.cpp" "$DV_DIR/refmodel/pv_refmodel_fp.cpp" \
        "$DV_DIR/refmodel/pv_hart.cpp" &&
        make -C "$obj" -f "V$TOP.mk" -j "$JOBS" OPT_FAST=-O1 OPT_GLOBAL=-O2 OPT_SLOW=-O0 pv_tb) \
        > "$work/build.log" 2>&1; then
      tail -30 "$work/build.log"
      echo "run_top.sh: harness build in $obj failed" >&2
      exec {lock}>&-
      return 1
    fi
    echo "$stamp" > "$obj/pv_tb.flags"
  fi
  exec {lock}>&-
}

build_harness "$WORK" || exit 2
[ "$target" = build ] && exit 0
source "$DV_DIR/tb/pv_jobs.sh"

# Lists run side by side on one harness, so each call keeps its programs and
# logs in a folder named after its list.
case "$target" in
  short | long) RUNS="$WORK/$LIST_PREFIX$target" ;;
  case:* | gen:*) RUNS="$WORK/single" ;;
  *) RUNS="$WORK/$(basename "$target" .list)" ;;
esac
mkdir -p "$RUNS"
RESULTS="$RUNS/results.$$"
# Coverage of a list comes from its latest run alone
[ "$target" = "${target#case:}" ] && [ "$target" = "${target#gen:}" ] && rm -f "$RUNS"/*.dat
: > "$RESULTS"

# ERROR CLASSES
# A known list line names the classes of harness error that its run may show,
# as in "known:irq_latency case NAME ...". Each class is an extended regular
# expression for the text after "ERROR cycle N: ".
declare -A error_classes=(
  [trap_latency]='^trap report latency [0-9]+ over [0-9]+ cycles$'
  [irq_latency]='^interrupted response [0-9]+ cycles after the request, over [0-9]+$'
  [fence_deadline]='^fence (on tag [0-9]+|without a tag) not acknowledged( and its stores not done)? within [0-9]+ cycles of its last waited (response|retirement) at cycle [0-9]+ \(raised at cycle [0-9]+, [0-9]+ younger (instruction owes its response|instructions owe their responses)\)$'
)

# known_errors_only NAME LOG CLASSES: true when the harness ended its run with
# FAIL and every error it printed belongs to one of the comma-separated
# classes. Suppressed errors, assertion messages and a count that differs from
# the printed lines all count as other errors.
known_errors_only() {
  local name="$1" log="$2" class pattern text count printed=0
  local classes=() patterns=()
  IFS=, read -r -a classes <<< "$3"
  for class in "${classes[@]}"; do patterns+=("${error_classes[$class]}"); done

  count=$(sed -n "s/^FAIL $name (seed [0-9]*, \([0-9]*\) errors)\$/\1/p" "$log")
  [ -n "$count" ] && [ "$count" -gt 0 ] || return 1
  grep -q -E '^%(Error|Fatal)' "$log" && return 1

  while IFS= read -r text; do
    printed=$((printed + 1))
    [[ $text =~ ^ERROR\ cycle\ [0-9]+:\ (.*)$ ]] || return 1
    text="${BASH_REMATCH[1]}"
    for pattern in "${patterns[@]}"; do
      [[ $text =~ $pattern ]] && continue 2
    done
    return 1
  done < <(grep '^ERROR' "$log")
  [ "$printed" -eq "$count" ]
}

# Each run writes one result line, so runs can go in parallel.
run_one() {
  local name="$1" source="$2"
  shift 2
  local base="$RUNS/$name"
  if ! riscv64-unknown-elf-as -march=rv64gv "${asm_options[@]}" -I "$DV_DIR/tests/env" -o "$base.o" "$source" \
       > "$base.as.log" 2>&1 ||
     ! riscv64-unknown-elf-ld -T "$DV_DIR/tests/env/link.ld" -o "$base.elf" "$base.o" >> "$base.as.log" 2>&1; then
    echo "FAIL $name" >> "$RESULTS"
    echo "FAIL $name: $(grep -m1 -i error "$base.as.log")"
    return
  fi
  rm -f "$base.dat"
  # The limit is in CPU seconds, so that a run on a machine with fewer cores
  # than runs, as under make -j2 beside the mutants' lint, is not cut short.
  # A wall-clock limit of four times as long stops a run that waits.
  (
    ulimit -t "$TIMEOUT"
    timeout $((4 * TIMEOUT)) "$harness" +elf="$base.elf" +name="$name" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$base.dat" "$@" "${extra[@]}"
    exit $?
  ) > "$base.log" 2>&1
  local rc=$?
  # Only passing runs count towards coverage
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$base.log"; then
    if [ -n "$known_classes" ]; then
      echo "PASS $name marked" >> "$RESULTS"
      echo "PASS $name $* (marked known:$known_classes, the mark can be removed)"
    else
      echo "PASS $name" >> "$RESULTS"
      echo "PASS $name $*"
    fi
  elif [ -n "$known_classes" ] && [ $rc -eq 1 ] && known_errors_only "$name" "$base.log" "$known_classes"; then
    # A listed known failure: reported, not counted against the run
    rm -f "$base.dat"
    echo "KNOWN $name" >> "$RESULTS"
    echo "KNOWN FAIL $name $* (known:$known_classes, see doc/known_issues.rst)"
    grep -E '^(ERROR|INFO)' "$base.log" | head -4 | sed 's/^/    /'
  else
    rm -f "$base.dat"
    echo "FAIL $name" >> "$RESULTS"
    {
      case $rc in
        124) echo "FAIL $name: time-out after $((4 * TIMEOUT)) s of wall time" ;;
        137 | 152) echo "FAIL $name: time-out after ${TIMEOUT} CPU-seconds" ;;
        *) echo "FAIL $name $* (exit $rc)" ;;
      esac
      [ -n "$known_classes" ] && echo "    marked known:$known_classes, but failed in another way"
      grep -E '^(ERROR|INFO|%Error|%Warning)' "$base.log" | head -12 | sed 's/^/    /'
    } > "$base.report"
    cat "$base.report"
  fi
}

# A list line that starts with "known:CLASS,..." is a failing test listed in the
# known issues. It counts as a known failure only when every error of its run
# is of a listed class, and as a failure otherwise. One that starts with
# "regress" repeats what other lines cover, so it runs only in the release
# regression (REGRESS=1).
known_classes=""
REGRESS="${REGRESS:-0}"

# A PV-E line with +tcm_base=ADDRESS runs on a harness built with the TCM
# window there, and its program is assembled with TCM_BASE set to it.
harness="$OBJ/pv_tb"
asm_options=()

launch() {
  local argument base=""
  for argument in "${@:3}" "${extra[@]}"; do
    [[ $argument == +tcm_base=* ]] && base="${argument#+tcm_base=}"
  done
  harness="$OBJ/pv_tb"
  asm_options=()
  if [ -n "$base" ] && [ "${PV_BUILD:-a}" = e ]; then
    harness="$BUILD_DIR/top_e_tcm_${base#0x}/obj/pv_tb"
    asm_options=(--defsym "TCM_BASE=$base")
    if ! build_harness "$BUILD_DIR/top_e_tcm_${base#0x}" "$base"; then
      echo "FAIL $1" >> "$RESULTS"
      echo "FAIL $1: no harness with the TCM window at $base"
      return
    fi
  fi
  pv_jobs_run run_one "$@"
}

run_line() {
  local kind="$1" first="${2:-}" second="${3:-}"
  case "$kind" in
    known:?*)
      local class classes=()
      IFS=, read -r -a classes <<< "${kind#known:}"
      for class in "${classes[@]}"; do
        [ -n "${error_classes[$class]:-}" ] || { echo "run_top.sh: unknown error class '$class' in '$*'" >&2; exit 2; }
      done
      shift
      known_classes="${kind#known:}"
      run_line "$@"
      known_classes="" ;;
    regress)
      shift
      [ "$REGRESS" = 1 ] && run_line "$@" ;;
    case)
      shift 2
      # Runs of one program with other plusargs get their own files.
      local name="$first"
      [ $# -gt 0 ] && name="${first}_$(printf '%s' "$*" | cksum | cut -d' ' -f1)"
      launch "$name" "$DV_DIR/tests/cases/$first.S" "$@" ;;
    gen)
      shift 3
      local name="gen_${first}_${second}"
      [ $# -gt 0 ] && name="${name}_$(printf '%s' "$*" | cksum | cut -d' ' -f1)"
      # Forms this build does not take would only add illegal-instruction traps
      local options=("${GEN_SHAPE[@]}")
      [[ " $* " == *" +mem_forms=1 "* ]] || options+=(--built-forms)
      # +spike_program=1 keeps the program exactly as the Spike flow generates it
      [[ " $* " == *" +spike_program=1 "* ]] || options+=(--arith-restart)
      if ! python3 "$DV_DIR/gen/pv_gen.py" --kind "$first" --seed "$second" "${options[@]}" \
          -o "$RUNS/$name.S"; then
        echo "FAIL $name" >> "$RESULTS"
        echo "FAIL $name: generator"
        return
      fi
      launch "$name" "$RUNS/$name.S" +seed="$second" "$@" ;;
    *)
      echo "run_top.sh: unparsed list line '$*'" >&2
      exit 2 ;;
  esac
}

case "$target" in
  short) lists=("$DV_DIR/tests/cases/${LIST_PREFIX}short.list") ;;
  long) lists=("$DV_DIR/tests/cases/${LIST_PREFIX}long.list") ;;
  case:*) run_line case "${target#case:}"; lists=() ;;
  gen:*) IFS=: read -r _ kind seed <<< "$target"; run_line gen "$kind" "$seed"; lists=() ;;
  *) lists=("$target") ;;
esac

for list in "${lists[@]}"; do
  [ -f "$list" ] || { echo "run_top.sh: list $list not found" >&2; exit 2; }
  while read -r -a words; do
    [ ${#words[@]} -eq 0 ] && continue
    [[ "${words[0]}" == \#* ]] && continue
    run_line "${words[@]}"
  done < "$list"
done

pv_jobs_wait
passed=$(grep -c '^PASS' "$RESULTS")
failed=$(grep -c '^FAIL' "$RESULTS")
known=$(grep -c '^KNOWN' "$RESULTS")
marked=$(grep -c '^PASS .* marked$' "$RESULTS")
rm -f "$RESULTS"
echo "top: $passed passed, $failed failed, $known known failures"
[ "$marked" -eq 0 ] || echo "top: $marked known lines passed, so their marks can be removed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
