#!/usr/bin/env bash
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${BUILD_DIR:-$ROOT/build}/alu
COUNT=${ALU_COUNT:-1500}
SEEDS=${ALU_SEEDS:-"1 2 3"}

SOURCES=(
  "$ROOT/rtl/pkg/pv_pkg.sv"
  "$ROOT/rtl/alu/pv_alu_pkg.sv"
  "$ROOT/rtl/if/pv_fu_if.sv"
  "$ROOT/rtl/if/pv_opreq_if.sv"
  "$ROOT/rtl/if/pv_wb_if.sv"
  "$ROOT/rtl/if/pv_cpl_if.sv"
  "$ROOT/rtl/if/pv_ctl_if.sv"
  "$ROOT/rtl/alu/pv_alu_dec.sv"
  "$ROOT/rtl/alu/pv_alu_spread.sv"
  "$ROOT/rtl/alu/pv_alu_compact.sv"
  "$ROOT/rtl/alu/pv_alu_lane.sv"
  "$ROOT/rtl/common/pv_common_walker.sv"
  "$ROOT/rtl/common/pv_common_opreq.sv"
  "$ROOT/rtl/common/pv_common_wbq.sv"
  "$ROOT/rtl/alu/pv_alu.sv"
  "$ROOT/dv/checkers/pv_common_unit_chk.sv"
  "$ROOT/dv/checkers/pv_alu_chk.sv"
  "$ROOT/dv/unit/alu/pv_alu_ref_pkg.sv"
  "$ROOT/dv/unit/alu/tb_pv_alu.sv"
)

status=0
for build in a e; do
  defines=()
  [ "$build" = e ] && defines=(+define+PV_BUILD_E)
  mdir="$OUT/obj_$build"
  mkdir -p "$mdir"
  (cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -O2 --x-assign unique --x-initial unique -j 2 \
    "${defines[@]}" --top-module tb_pv_alu --Mdir "$mdir" -o sim \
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
