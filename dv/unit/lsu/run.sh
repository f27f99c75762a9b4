#!/bin/bash
# Builds the memory path testbench and runs every test; exits non-zero on any failure.
set -u
HERE=$(cd "$(dirname "$0")" && pwd)
ROOT=$(cd "$HERE/../../.." && pwd)
BUILD=${BUILD_DIR:-$ROOT/build}/mem
OBJ=$BUILD/lsu_tb
mkdir -p "$OBJ"

SRC=(
  "$ROOT/rtl/pkg/pv_pkg.sv"
  "$ROOT/rtl/lsu/pv_lsu_pkg.sv"
  "$ROOT"/rtl/if/*.sv
  "$ROOT/rtl/common/pv_common_fifo.sv"
  "$ROOT/rtl/common/pv_common_opreq.sv"
  "$ROOT/rtl/common/pv_common_ram_1r1w.sv"
  "$ROOT/rtl/lsu/pv_lsu_qfifo.sv"
  "$ROOT/rtl/lsu/pv_lsu_ldq.sv"
  "$ROOT/rtl/lsu/pv_lsu_piece.sv"
  "$ROOT/rtl/lsu/pv_lsu_ldwb.sv"
  "$ROOT/rtl/lsu/pv_lsu_stpk.sv"
  "$ROOT/rtl/lsu/pv_lsu_mask.sv"
  "$ROOT/rtl/lsu/pv_lsu_seg.sv"
  "$ROOT/rtl/lsu/pv_lsu_seg_st.sv"
  "$ROOT/rtl/lsu/pv_lsu_index.sv"
  "$ROOT/rtl/lsu/pv_lsu_opreq.sv"
  "$ROOT/rtl/lsu/pv_lsu_status.sv"
  "$ROOT/rtl/lsu/pv_lsu_walk.sv"
  "$ROOT/rtl/lsu/pv_lsu_agen.sv"
  "$ROOT/rtl/lsu/pv_lsu_issue.sv"
  "$ROOT/rtl/lsu/pv_lsu.sv"
  "$ROOT/rtl/xlate/pv_xlate.sv"
  "$ROOT/rtl/axi/pv_axi_ldbuf.sv"
  "$ROOT/rtl/axi/pv_axi.sv"
  "$ROOT/dv/checkers/pv_lsu_chk.sv"
  "$ROOT/dv/checkers/pv_lsu_index_chk.sv"
  "$ROOT/dv/checkers/pv_xlate_chk.sv"
  "$ROOT/dv/checkers/pv_store_chk.sv"
  "$ROOT/dv/checkers/pv_axi_chk.sv"
  "$HERE/pv_lsu_tb.sv"
)

(cd "$ROOT" && verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --top-module pv_lsu_tb -Mdir "$OBJ" -o pv_lsu_tb "${SRC[@]#"$ROOT"/}") > "$BUILD/lsu_build.log" 2>&1 \
  || { tail -30 "$BUILD/lsu_build.log"; echo "FAIL build"; exit 1; }

TESTS=${TESTS:-"stride_store_128 fault_elem64 slot_reuse free_at_w load_after_store strides overlap_store straddle shootdown bus_errors read_error_forms read_error_strides read_error_drop stops reset_mid big_page mask_poison mask_poison_load masked_burst stream stream_st fof seg_nf seg_fault_field3 seg_restart seg_fof seg_random:1 seg_random:2 seg_random:3 fof_random:1 fof_random:2 fof_random:3 random:1 random:2 random:3 random:4 random:5 random:6 random:7 random:8 indexed:1 indexed:2 indexed_repeat index_poison indexed_random:1 indexed_random:2 indexed_random:3 idxseg:1 idxseg:2 idxseg_fault_field2 idxseg_irq idxseg_rate idxseg_poison_index idxseg_random:1 idxseg_random:2 idxseg_random:3"}
fails=0
for t in $TESTS; do
  name=${t%%:*}
  seed=1
  [[ "$t" == *:* ]] && seed=${t##*:}
  log="$BUILD/lsu_${name}_${seed}.log"
  timeout 600 "$OBJ/pv_lsu_tb" +test="$name" +seed="$seed" > "$log" 2>&1
  if grep -q "^PASS" "$log"; then
    echo "PASS $name seed $seed"
  else
    echo "FAIL $name seed $seed (see $log)"
    fails=$((fails + 1))
  fi
done
echo "$fails failing"
[ "$fails" -eq 0 ]
