#!/usr/bin/env bash
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${BUILD_DIR:-$ROOT/build}/tcm
SEEDS=${TCM_SEEDS:-"1 2 3"}

SOURCES=(
  "$ROOT/rtl/pkg/pv_pkg.sv"
  "$ROOT/rtl/if/pv_mem_if.sv"
  "$ROOT/rtl/if/pv_memctl_if.sv"
  "$ROOT/rtl/if/pv_ctl_if.sv"
  "$ROOT/rtl/if/pv_sdrain_if.sv"
  "$ROOT/rtl/if/pv_err_if.sv"
  "$ROOT/rtl/tcm/pv_tcm_st.sv"
  "$ROOT/rtl/tcm/pv_tcm.sv"
  "$ROOT/dv/checkers/pv_store_chk.sv"
  "$ROOT/dv/checkers/pv_tcm_chk.sv"
  "$ROOT/dv/unit/tcm/tb_pv_tcm.sv"
)

mdir="$OUT/obj"
mkdir -p "$mdir"
(cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -O2 --x-assign unique --x-initial unique -j 2 +define+PV_BUILD_E \
  --top-module tb_pv_tcm --Mdir "$mdir" -o sim \
  "${SOURCES[@]#"$ROOT"/}") > "$mdir/build.log" 2>&1 || { cat "$mdir/build.log"; echo "FAIL tcm build"; exit 1; }

status=0
for seed in $SEEDS; do
  log="$OUT/run_$seed.log"
  timeout 300 "$mdir/sim" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1 || true
  if grep -q "^PASS" "$log" && ! grep -q -E "^ERROR|Assertion failed|%Error" "$log"; then
    grep "^PASS" "$log"
  else
    echo "FAIL tcm seed $seed (see $log)"
    grep -m 10 -E "^ERROR|Assertion failed|%Error" "$log" || tail -n 5 "$log"
    status=1
  fi
done
exit $status
