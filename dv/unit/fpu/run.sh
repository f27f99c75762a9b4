#!/usr/bin/env bash
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
HERE="$ROOT/dv/unit/fpu"
OUT=${BUILD_DIR:-$ROOT/build}/fpu
SEEDS=${FPU_SEEDS:-"1 2 3"}
BATCHES=${FPU_BATCHES:-250}
VECTORS=${FPU_VECTORS:-20000}

python3 -c "import softfloatpy" || { echo "softfloatpy is not installed"; exit 1; }

LANE_SOURCES=(
  "$ROOT/rtl/pkg/pv_pkg.sv"
  "$ROOT/rtl/fpu/pv_fpu_pkg.sv"
  "$ROOT/rtl/fpu/pv_fpu_fma_core.sv"
  "$ROOT/rtl/fpu/pv_fpu_fma.sv"
  "$HERE/tb_pv_fpu_fma.sv"
)

UNIT_SOURCES=(
  "$ROOT/rtl/pkg/pv_pkg.sv"
  "$ROOT/rtl/fpu/pv_fpu_pkg.sv"
  "$ROOT/rtl/if/pv_fu_if.sv"
  "$ROOT/rtl/if/pv_opreq_if.sv"
  "$ROOT/rtl/if/pv_wb_if.sv"
  "$ROOT/rtl/if/pv_cpl_if.sv"
  "$ROOT/rtl/if/pv_ctl_if.sv"
  "$ROOT/rtl/alu/pv_alu_spread.sv"
  "$ROOT/rtl/alu/pv_alu_compact.sv"
  "$ROOT/rtl/fpu/pv_fpu_fma_core.sv"
  "$ROOT/rtl/fpu/pv_fpu_misc.sv"
  "$ROOT/rtl/fpu/pv_fpu_cvt_unit.sv"
  "$ROOT/rtl/fpu/pv_fpu_cvt.sv"
  "$ROOT/rtl/fpu/pv_fpu_div_unpack.sv"
  "$ROOT/rtl/fpu/pv_fpu_div_round.sv"
  "$ROOT/rtl/fpu/pv_fpu_divsqrt.sv"
  "$ROOT/rtl/fpu/pv_fpu_iter.sv"
  "$ROOT/rtl/fpu/pv_fpu_rec7_table.sv"
  "$ROOT/rtl/fpu/pv_fpu_rec7_unit.sv"
  "$ROOT/rtl/fpu/pv_fpu_rec7.sv"
  "$ROOT/rtl/fpu/pv_fpu_lane.sv"
  "$ROOT/rtl/fpu/pv_fpu_dec.sv"
  "$ROOT/rtl/fpu/pv_fpu_result.sv"
  "$ROOT/rtl/common/pv_common_walker.sv"
  "$ROOT/rtl/common/pv_common_opreq.sv"
  "$ROOT/rtl/common/pv_common_wbq.sv"
  "$ROOT/rtl/fpu/pv_fpu.sv"
  "$ROOT/dv/checkers/pv_common_unit_chk.sv"
  "$ROOT/dv/checkers/pv_fpu_chk.sv"
  "$HERE/tb_pv_fpu.sv"
)

# A mutated copy builds only the testbenches that contain the mutated file
contains_mutant() {
  [ -z "${ONLY_WITH:-}" ] || [[ " $* " == *"/$ONLY_WITH "* ]]
}

build() {
  local top="$1" mdir="$2"
  shift 2
  mkdir -p "$mdir"
  (cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -j 2 \
    --top-module "$top" --Mdir "$mdir" -o sim "${@#"$ROOT"/}") > "$mdir/build.log" 2>&1 ||
    { cat "$mdir/build.log"; exit 1; }
}

check() {
  local label="$1" log="$2"
  if grep -q "^PASS" "$log"; then
    echo "$label: $(grep -E "^(PASS|total)" "$log" | tr '\n' ' ')"
  else
    echo "$label: FAIL (see $log)"
    grep -E "^(ERROR|FAIL|%)" "$log" | head -n 25
    status=1
  fi
}

status=0
mkdir -p "$OUT"

for build in a e; do
  defines=()
  vlen=512
  elen=64
  if [ "$build" = e ]; then
    defines=(+define+PV_BUILD_E)
    vlen=256
    elen=32
  fi

  # FMA lane against SoftFloat vectors
  if contains_mutant "${LANE_SOURCES[@]}"; then
    build tb_pv_fpu_fma "$OUT/lane_$build" "${defines[@]}" "${LANE_SOURCES[@]}"
    for seed in $SEEDS; do
      vectors="$OUT/lane_${build}_$seed.txt"
      log="$OUT/lane_${build}_$seed.log"
      python3 "$HERE/gen_fma.py" --seed "$seed" --count "$VECTORS" --fp64 $((elen == 64)) --out "$vectors"
      "$OUT/lane_$build/sim" +vectors="$vectors" > "$log" 2>&1 || true
      check "PV-$build FMA lane seed $seed" "$log"
    done
  fi

  # Whole unit against SoftFloat instruction batches
  contains_mutant "${UNIT_SOURCES[@]}" || continue
  build tb_pv_fpu "$OUT/unit_$build" "${defines[@]}" "${UNIT_SOURCES[@]}"
  for seed in $SEEDS; do
    batches="$OUT/unit_${build}_$seed.txt"
    log="$OUT/unit_${build}_$seed.log"
    python3 "$HERE/gen_unit.py" --seed "$seed" --batches "$BATCHES" --vlen $vlen --elen $elen \
      --out "$batches"
    "$OUT/unit_$build/sim" +batches="$batches" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 > "$log" 2>&1 || true
    check "PV-$build unit seed $seed" "$log"
  done
done

# Conversion, divide and square root, and estimate blocks
"$ROOT/dv/unit/fpu_blocks/run.sh" || status=1

exit $status
