#!/usr/bin/env bash
set -u

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
BUILD="${BUILD:-${BUILD_DIR:-$ROOT/build}/vrf}"
DEFINES="${DEFINES:-}"
JOBS="${JOBS:-4}"
mkdir -p "$BUILD"

PKG=("$ROOT/rtl/pkg/pv_pkg.sv" "$ROOT"/rtl/if/*.sv)
CODEC=("$ROOT/rtl/common/pv_common_secded_enc.sv" "$ROOT/rtl/common/pv_common_secded_dec.sv")
RAMS=("$ROOT/rtl/common/pv_common_ram_1r1w.sv" "$ROOT/rtl/common/pv_common_ram_regs.sv")
VRF=("$ROOT/rtl/vrf/pv_vrf_bank.sv" "$ROOT/rtl/vrf/pv_vrf.sv")
ERRLOG=("$ROOT/rtl/common/pv_common_fifo.sv" "$ROOT/rtl/vrf/pv_errlog.sv")

status=0

run_test() {
  local name="$1"
  shift
  local dir="$BUILD/obj_$name"
  # A mutated copy builds only the testbenches that contain the mutated file
  if [ -n "${ONLY_WITH:-}" ] && [[ " $* " != *"/$ONLY_WITH "* ]]; then
    echo "== $name skipped, $ONLY_WITH is not among its sources"
    return
  fi
  echo "== $name"
  if ! (cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $DEFINES \
      --x-assign unique --x-initial unique \
      --build-jobs "$JOBS" --Mdir "$dir" --top "$name" -o "$name" "${@#"$ROOT"/}") \
      >"$BUILD/$name.build.log" 2>&1; then
    echo "FAIL $name: build failed, see $BUILD/$name.build.log"
    status=1
    return
  fi
  # state starts random so that nothing can lean on initial values
  "$dir/$name" +verilator+rand+reset+2 +verilator+seed+11 >"$BUILD/$name.log" 2>&1
  grep -E "^(PASS|FAIL)|%Error|Assertion failed" "$BUILD/$name.log" | head -20
  if ! grep -q "^PASS $name" "$BUILD/$name.log" || grep -q "%Error\|Assertion failed" "$BUILD/$name.log"; then
    status=1
  fi
}

run_test tb_secded "${CODEC[@]}" "$ROOT/dv/unit/vrf/tb_secded.sv"
run_test tb_errlog "${PKG[@]}" "${ERRLOG[@]}" "$ROOT/dv/checkers/pv_errlog_chk.sv" \
  "$ROOT/dv/unit/vrf/tb_errlog.sv"
run_test tb_vrf "${PKG[@]}" "${CODEC[@]}" "${RAMS[@]}" "${VRF[@]}" \
  "$ROOT/dv/checkers/pv_vrf_chk.sv" "$ROOT/dv/unit/vrf/tb_vrf.sv"

if [ "$status" -eq 0 ]; then echo "PASS vrf unit tests"; else echo "FAIL vrf unit tests"; fi
exit "$status"
