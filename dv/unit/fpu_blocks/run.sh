#!/usr/bin/env bash
set -uo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
HERE="$ROOT/dv/unit/fpu_blocks"
OUT=${BUILD_DIR:-$ROOT/build}/fpu_blocks
COUNT=${FPU_BLOCKS_COUNT:-2000}
SEED=${FPU_BLOCKS_SEED:-1}
BLOCKS=${FPU_BLOCKS:-"cvt divsqrt rec7"}

declare -A SOURCES=(
  [cvt]="rtl/fpu/pv_fpu_cvt_unit.sv rtl/fpu/pv_fpu_cvt.sv"
  [divsqrt]="rtl/fpu/pv_fpu_div_unpack.sv rtl/fpu/pv_fpu_div_round.sv rtl/fpu/pv_fpu_divsqrt.sv"
  [rec7]="rtl/fpu/pv_fpu_rec7_table.sv rtl/fpu/pv_fpu_rec7_unit.sv rtl/fpu/pv_fpu_rec7.sv"
)

results=()
status=0

# The committed estimate table must match its generator
if [[ " $BLOCKS " == *" rec7 "* ]]; then
  if python3 "$ROOT/dv/gen/pv_rec7_table.py" --check --out "$ROOT/rtl/fpu/pv_fpu_rec7_table.sv"; then
    results+=("PASS rec7 table matches dv/gen/pv_rec7_table.py")
  else
    results+=("FAIL rec7 table differs from dv/gen/pv_rec7_table.py")
    status=1
  fi
fi

for build in a e; do
  defines=()
  gen_args=()
  if [ "$build" = e ]; then
    defines=(+define+PV_BUILD_E)
    gen_args=(--build-e)
  fi
  vec="$OUT/vectors_$build"
  mkdir -p "$vec"
  if ! python3 "$HERE/gen_vectors.py" --out "$vec" --seed "$SEED" --count "$COUNT" \
      --blocks "$(echo $BLOCKS | tr ' ' ',')" "${gen_args[@]}" > "$vec/gen.log" 2>&1; then
    cat "$vec/gen.log"
    for block in $BLOCKS; do results+=("FAIL PV-$build $block (vector generation)"); done
    status=1
    continue
  fi

  for block in $BLOCKS; do
    # A mutated copy builds only the testbenches that contain the mutated file
    if [ -n "${ONLY_WITH:-}" ] && [[ " ${SOURCES[$block]} " != *" $ONLY_WITH "* ]]; then
      results+=("SKIP PV-$build $block, $ONLY_WITH is not among its sources")
      continue
    fi
    mdir="$OUT/obj_${block}_$build"
    log="$OUT/run_${block}_$build.log"
    mkdir -p "$mdir"
    srcs=(rtl/pkg/pv_pkg.sv ${SOURCES[$block]} "dv/unit/fpu_blocks/tb_pv_fpu_$block.sv")
    if ! (cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        -O2 --x-assign unique --x-initial unique -j 2 \
        "${defines[@]}" --top-module "tb_pv_fpu_$block" --Mdir "$mdir" -o sim \
        "${srcs[@]}") > "$mdir/build.log" 2>&1; then
      tail -n 30 "$mdir/build.log"
      results+=("FAIL PV-$build $block (build, see $mdir/build.log)")
      status=1
      continue
    fi
    timeout 1800 "$mdir/sim" +vectors="$vec/$block.vec" +verilator+seed+"$SEED" +verilator+rand+reset+2 \
      > "$log" 2>&1 || true
    if grep -q "^PASS" "$log"; then
      results+=("PASS PV-$build $block: $(grep -E '^total' "$log")")
      while read -r line; do results+=("     PV-$build $line"); done < <(grep -E '^cycles per element' "$log")
    else
      results+=("FAIL PV-$build $block (see $log)")
      grep -E "^(ERROR|total|%)" "$log" | head -n 20
      status=1
    fi
  done
done

echo "fpu_blocks summary:"
for line in "${results[@]}"; do echo "  $line"; done
if [ $status -eq 0 ]; then echo "fpu_blocks: PASS"; else echo "fpu_blocks: FAIL"; fi
exit $status
