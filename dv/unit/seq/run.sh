#!/bin/sh
set -u
ROOT=${ROOT:-$(cd "$(dirname "$0")/../../.." && pwd)}
BUILD=${BUILD:-${BUILD_DIR:-$ROOT/build}/seq}
DEFINES=${DEFINES:-}
mkdir -p "$BUILD"

(cd "$ROOT" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
  $DEFINES --top-module tb_seq -Mdir "$BUILD/obj" -o tb_seq \
  rtl/pkg/pv_pkg.sv rtl/if/*.sv rtl/common/*.sv rtl/seq/*.sv \
  dv/checkers/pv_seq_chk.sv \
  dv/unit/seq/tb_seq_pkg.sv dv/unit/seq/tb_seq.sv) \
  > "$BUILD/build.log" 2>&1 || { tail -40 "$BUILD/build.log"; echo "FAIL tb_seq build"; exit 1; }

fails=0
runs=0
run() {
  [ -n "${ONLY:-}" ] && [ "$ONLY" != "$1" ] && return
  runs=$((runs + 1))
  log="$BUILD/$1_$2.log"
  "$BUILD/obj/tb_seq" +test="$1" +seed="$2" ${3:+"+insns=$3"} > "$log" 2>&1
  if grep -q "^PASS" "$log" && ! grep -q -e "^FAIL" -e "Assertion failed" -e "%Error" "$log"; then
    grep "^PASS" "$log"
  else
    fails=$((fails + 1))
    grep -m 12 -e "ERROR" -e "Assertion" -e "%Error" -e "^FAIL" "$log"
    echo "FAIL tb_seq $1 seed $2 (log $log)"
  fi
}

run chain_v0 1
run war_v0 1
run masked_rate 1
run restore 1
run reset 1 1000
for seed in 1 2 3 4 5; do
  run random "$seed" 1500
done

echo "tb_seq: $((runs - fails)) of $runs passed"
[ "$fails" -eq 0 ]
