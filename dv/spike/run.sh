#!/usr/bin/env bash
set -uo pipefail

DV_DIR="$(cd "$(dirname "$0")/.." && pwd)"
BUILD_DIR="${BUILD_DIR:-$(cd "$DV_DIR/.." && pwd)/build}"
WORK="$BUILD_DIR/spike"
BUILD="${PV_BUILD:-a}"
TIMEOUT="${SPIKE_TIMEOUT:-120}"
lists=("$@")
[ ${#lists[@]} -gt 0 ] || lists=("$DV_DIR/spike/short.list")

case "$BUILD" in
  a) ISA="rv64gcv_zvl512b_zve64d"; VLENB=64 ;;
  e) ISA="rv64gc_zve32f_zvl256b"; VLENB=32 ;;
  *) echo "run.sh: unknown build $BUILD" >&2; exit 2 ;;
esac

# TOOLS
for tool in spike riscv64-unknown-elf-as riscv64-unknown-elf-ld g++ python3 timeout; do
  command -v "$tool" >/dev/null || { echo "run.sh: $tool not found (run dv/spike/setup.sh)" >&2; exit 2; }
done
mkdir -p "$WORK"

# MODEL
ISS="$BUILD_DIR/pv_iss"
sources=("$DV_DIR"/refmodel/*.cpp "$DV_DIR"/refmodel/*.h)
if [ ! -x "$ISS" ] || [ -n "$(find "${sources[@]}" -newer "$ISS" 2>/dev/null)" ]; then
  g++ -std=c++17 -O2 -frounding-math -Wall -Wextra -Werror -I"$DV_DIR/refmodel" \
    "$DV_DIR"/refmodel/pv_refmodel.cpp "$DV_DIR"/refmodel/pv_refmodel_fp.cpp "$DV_DIR"/refmodel/pv_hart.cpp \
    "$DV_DIR"/refmodel/pv_iss.cpp \
    -o "$ISS" || { echo "run.sh: model build failed" >&2; exit 2; }
fi

JOBS="${JOBS:-2}"
RESULTS="$WORK/results.$$"
: > "$RESULTS"

# Each program writes one result line, so programs can run in parallel.
run_one() {
  local name="$1" source="$2" kind="${3:-}" seed="${4:-}" count="${5:-}"
  local base="$WORK/$name"
  local status="PASS" reason=""

  if [ -n "$kind" ] && ! python3 "$DV_DIR/gen/pv_gen.py" --kind "$kind" --seed "$seed" ${count:+--count "$count"} \
      --vlen $((VLENB * 8)) -o "$source" 2> "$base.gen.log"; then
    status="FAIL"; reason="generator: $(tail -1 "$base.gen.log")"
  elif ! riscv64-unknown-elf-as -march=rv64gv -I "$DV_DIR/tests/env" -o "$base.o" "$source" 2> "$base.as.log"; then
    status="FAIL"; reason="assembler: $(head -1 "$base.as.log")"
  elif ! riscv64-unknown-elf-ld -T "$DV_DIR/tests/env/link.ld" -o "$base.elf" "$base.o" 2> "$base.ld.log"; then
    status="FAIL"; reason="linker: $(head -1 "$base.ld.log")"
  else
    rm -f "$base.spike.sig" "$base.model.sig"
    timeout "$TIMEOUT" spike --isa="$ISA" -m0x80000000:0x200000 --log-commits --log="$base.spike.log" \
      +signature="$base.spike.sig" +signature-granularity=8 "$base.elf" > "$base.spike.out" 2>&1
    local spike_rc=$?
    # Spike adds the unordered FP sums in element order, so the model does too
    timeout "$TIMEOUT" "$ISS" --build "$BUILD" --in-order-sum --signature "$base.model.sig" --trace "$base.trace" "$base.elf" \
      > "$base.model.out" 2>&1
    local model_rc=$?
    if [ $spike_rc -ne 0 ]; then
      status="FAIL"; reason="spike exit $spike_rc"
    elif [ $model_rc -ne 0 ]; then
      status="FAIL"; reason="model exit $model_rc $(head -1 "$base.model.out")"
    elif ! python3 "$DV_DIR/spike/sigdiff.py" --vlenb "$VLENB" "$base.spike.sig" "$base.model.sig" > "$base.diff"; then
      status="FAIL"; reason="state differs"
    elif ! python3 "$DV_DIR/spike/logcheck.py" "$base.spike.log" "$base.trace" > "$base.logcheck"; then
      status="FAIL"; reason="$(head -1 "$base.logcheck")"
    fi
  fi

  if [ "$status" = PASS ]; then
    rm -f "$base.spike.log"
    echo "PASS $name" >> "$RESULTS"
    echo "PASS $name"
  else
    echo "FAIL $name" >> "$RESULTS"
    { echo "FAIL $name: $reason"; [ -s "$base.diff" ] && sed 's/^/    /' "$base.diff" | head -40; } > "$base.report"
    cat "$base.report"
  fi
}

launch() {
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
  run_one "$@" &
}

# PROGRAMS
for list in "${lists[@]}"; do
  [ -f "$list" ] || { echo "run.sh: list $list not found" >&2; exit 2; }
  while read -r kind first second third; do
    case "$kind" in
      ""|\#*) continue ;;
      case)
        launch "$first" "$DV_DIR/tests/cases/$first.S" ;;
      gen)
        launch "gen_${first}_${second}" "$WORK/gen_${first}_${second}.S" "$first" "$second" "$third" ;;
      *)
        echo "run.sh: unparsed list line '$kind $first $second $third' in $list" >&2
        exit 2 ;;
    esac
  done < "$list"
done

wait
passed=$(grep -c '^PASS' "$RESULTS")
failed=$(grep -c '^FAIL' "$RESULTS")
rm -f "$RESULTS"
echo "spike: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
