#!/usr/bin/env bash
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${BUILD_DIR:-$ROOT/build}/perm
COUNT=${PERM_COUNT:-1500}
SEEDS=${PERM_SEEDS:-"1 2 3"}
FRED_COUNT=${PERM_FRED_COUNT:-150}

SOURCES=(
  "$ROOT/rtl/pkg/pv_pkg.sv"
  "$ROOT/rtl/fpu/pv_fpu_pkg.sv"
  "$ROOT/rtl/perm/pv_perm_pkg.sv"
  "$ROOT/rtl/if/pv_fu_if.sv"
  "$ROOT/rtl/if/pv_opreq_if.sv"
  "$ROOT/rtl/if/pv_wb_if.sv"
  "$ROOT/rtl/if/pv_cpl_if.sv"
  "$ROOT/rtl/if/pv_ctl_if.sv"
  "$ROOT/rtl/perm/pv_perm_dec.sv"
  "$ROOT/rtl/perm/pv_perm_net.sv"
  "$ROOT/rtl/perm/pv_perm_mask.sv"
  "$ROOT/rtl/perm/pv_perm_red.sv"
  "$ROOT/rtl/perm/pv_perm_fadd_core.sv"
  "$ROOT/rtl/perm/pv_perm_fadd.sv"
  "$ROOT/rtl/perm/pv_perm_fred.sv"
  "$ROOT/rtl/common/pv_common_opreq.sv"
  "$ROOT/rtl/common/pv_common_wbq.sv"
  "$ROOT/rtl/perm/pv_perm.sv"
  "$ROOT/dv/checkers/pv_common_unit_chk.sv"
  "$ROOT/dv/checkers/pv_perm_chk.sv"
  "$ROOT/dv/unit/perm/pv_perm_ref_pkg.sv"
  "$ROOT/dv/unit/perm/tb_pv_perm.sv"
)

status=0
for build in a e; do
  defines=()
  [ "$build" = e ] && defines=(+define+PV_BUILD_E)
  mdir="$OUT/obj_$build"
  mkdir -p "$mdir"
  (cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -j 2 \
    "${defines[@]}" --top-module tb_pv_perm --Mdir "$mdir" -o sim \
    "${SOURCES[@]#"$ROOT"/}") > "$mdir/build.log" 2>&1 || { cat "$mdir/build.log"; exit 1; }
  for seed in $SEEDS; do
    log="$OUT/run_${build}_$seed.log"
    cases="$OUT/fred_${build}_$seed.txt"
    python3 "$ROOT/dv/unit/perm/fred_vectors.py" --build "$build" --seed "$seed" \
      --count "$FRED_COUNT" --out "$cases" || { echo "PV-$build seed $seed: FAIL (no FP cases)"; exit 1; }
    squash=()
    if [ "$build" = a ]; then
      python3 "$ROOT/dv/unit/perm/fred_vectors.py" --build a --seed "$seed" --squash-pair \
        --out "$OUT/fred_squash_$seed.txt" || { echo "PV-a seed $seed: FAIL (no squash pair)"; exit 1; }
      squash=(+fred_squash="$OUT/fred_squash_$seed.txt")
    fi
    "$mdir/sim" +seed="$seed" +count="$COUNT" +fred="$cases" "${squash[@]}" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 > "$log" 2>&1 || true
    if grep -q "^PASS" "$log"; then
      echo "PV-$build seed $seed: $(grep -E '^(PASS|total)' "$log" | tr '\n' ' ')"
    else
      echo "PV-$build seed $seed: FAIL (see $log)"
      tail -n 25 "$log"
      status=1
    fi
  done
done
exit $status
