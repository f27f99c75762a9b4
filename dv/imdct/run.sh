#!/usr/bin/env bash
# Holds the IMDCT programs to the RMS limit on Spike and on the reference model.
set -uo pipefail

REPO="$(cd "$(dirname "$0")/../.." && pwd)"
DV_DIR="$REPO/dv"
BUILD_DIR="${BUILD_DIR:-$REPO/build}"
WORK="$BUILD_DIR/imdct"
SEED=1
TIMEOUT="${IMDCT_TIMEOUT:-300}"

for tool in spike riscv64-unknown-elf-as riscv64-unknown-elf-ld g++ python3 timeout; do
  command -v "$tool" >/dev/null || { echo "imdct: $tool not found (run dv/spike/setup.sh)" >&2; exit 2; }
done
mkdir -p "$WORK"

# MODEL
ISS="$WORK/pv_iss"
g++ -std=c++17 -O2 -frounding-math -I"$DV_DIR/refmodel" \
  "$DV_DIR"/refmodel/pv_refmodel.cpp "$DV_DIR"/refmodel/pv_refmodel_fp.cpp "$DV_DIR"/refmodel/pv_hart.cpp \
  "$DV_DIR"/refmodel/pv_iss.cpp -o "$ISS" || { echo "imdct: model build failed" >&2; exit 2; }

passed=0
failed=0
for format in fp32 q31; do
  program="$DV_DIR/tests/cases/imdct_$format.S"
  base="$WORK/$format"

  # The committed program must be what the generator writes today
  python3 "$DV_DIR/imdct/imdct.py" --format "$format" --seed "$SEED" --write "$base.S" || exit 2
  if ! cmp -s "$base.S" "$program"; then
    echo "FAIL imdct_$format: $program differs from the generator's output"
    failed=$((failed + 1))
    continue
  fi

  if ! riscv64-unknown-elf-as -march=rv64gv -I "$DV_DIR/tests/env" -o "$base.o" "$program" > "$base.as.log" 2>&1 ||
     ! riscv64-unknown-elf-ld -T "$DV_DIR/tests/env/link.ld" -o "$base.elf" "$base.o" >> "$base.as.log" 2>&1; then
    echo "FAIL imdct_$format: $(grep -m1 -i error "$base.as.log")"
    failed=$((failed + 1))
    continue
  fi

  rm -f "$base.spike.sig" "$base.model.sig"
  timeout "$TIMEOUT" spike --isa=rv64gcv_zvl512b_zve64d -m0x80000000:0x200000 \
    +signature="$base.spike.sig" +signature-granularity=8 "$base.elf" > "$base.spike.out" 2>&1
  spike_rc=$?
  timeout "$TIMEOUT" "$ISS" --build a --signature "$base.model.sig" "$base.elf" > "$base.model.out" 2>&1
  model_rc=$?
  if [ $spike_rc -ne 0 ] || [ $model_rc -ne 0 ]; then
    echo "FAIL imdct_$format: spike exit $spike_rc, model exit $model_rc"
    failed=$((failed + 1))
    continue
  fi

  if python3 "$DV_DIR/imdct/imdct.py" --format "$format" --seed "$SEED" \
      --check "$base.spike.sig" "$base.model.sig"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "imdct: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
