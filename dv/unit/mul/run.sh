#!/usr/bin/env bash
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${BUILD_DIR:-$ROOT/build}/mul
COUNT=${MUL_COUNT:-600}
SEEDS=${MUL_SEEDS:-"1 2 3"}

SOURCES=(
  "$ROOT/rtl/pkg/pv_pkg.sv"
  "$ROOT/rtl/mul/pv_mul_pkg.sv"
  "$ROOT/rtl/if/pv_fu_if.sv"
  "$ROOT/rtl/if/pv_opreq_if.sv"
  "$ROOT/rtl/if/pv_wb_if.sv"
  "$ROOT/rtl/if/pv_cpl_if.sv"
  "$ROOT/rtl/if/pv_ctl_if.sv"
  "$ROOT/rtl/mul/pv_mul_dec.sv"
  "$ROOT/rtl/mul/pv_mul_lane.sv"
  "$ROOT/rtl/mul/pv_div_lane.sv"
  "$ROOT/rtl/mul/pv_div.sv"
  "$ROOT/rtl/common/pv_common_walker.sv"
  "$ROOT/rtl/common/pv_common_opreq.sv"
  "$ROOT/rtl/common/pv_common_wbq.sv"
  "$ROOT/rtl/mul/pv_mul.sv"
  "$ROOT/dv/checkers/pv_common_unit_chk.sv"
  "$ROOT/dv/checkers/pv_mul_chk.sv"
  "$ROOT/dv/unit/mul/pv_mul_ref_pkg.sv"
  "$ROOT/dv/unit/mul/tb_pv_mul.sv"
)

status=0
for build in a e; do
  defines=()
  [ "$build" = e ] && defines=(+define+PV_BUILD_E)
  mdir="$OUT/obj_$build"
  mkdir -p "$mdir"
  (cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -j 2 \
    "${defines[@]}" --top-module tb_pv_mul --Mdir "$mdir" -o sim \
    "${SOURCES[@]#"$ROOT"/}") > "$mdir/build.log" 2>&1 || { cat "$mdir/build.log"; exit 1; }
  for seed in $SEEDS; do
    log="$OUT/run_${build}_$seed.log"
    "$mdir/sim" +seed="$seed" +count="$COUNT" +verilator+seed+"$seed" \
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
