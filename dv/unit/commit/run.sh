#!/bin/bash
set -u
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${BUILD_DIR:-$root/build}/commit"
mkdir -p "$build"

sources=(
  "$root/rtl/pkg/pv_pkg.sv"
  "$root"/rtl/if/*.sv
  "$root/rtl/common/pv_common_fifo.sv"
  "$root/rtl/commit/pv_commit_undo.sv"
  "$root/rtl/commit/pv_commit_fence.sv"
  "$root/rtl/commit/pv_commit_scan.sv"
  "$root/rtl/commit/pv_commit_rsp.sv"
  "$root/rtl/commit/pv_commit_arch.sv"
  "$root/rtl/commit/pv_commit_end.sv"
  "$root/rtl/commit/pv_commit_slot.sv"
  "$root/rtl/commit/pv_commit_rq.sv"
  "$root/rtl/commit/pv_commit.sv"
  "$root/dv/checkers/pv_commit_chk.sv"
  "$here/commit_tb_pkg.sv"
  "$here/commit_ref.sv"
  "$here/tb_commit.sv"
)

(cd "$root" && verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_commit -Mdir "$build/obj" -o tb_commit "${sources[@]#"$root"/}") \
  > "$build/build.log" 2>&1
if [ $? -ne 0 ]; then
  tail -30 "$build/build.log"
  echo "FAIL build"
  exit 1
fi

tests=(trap_restore irq_load irq_store early_vset fence_young multi_commit irq_idle fof_sret_illegal
  reset_mid csr_vxsat fence_settle queue_commit queue_trap queue_irq queue_two_trims queue_fence
  fence_issue_queue fence_kill fence_accept fence_kill_accept fence_rsp_ready fence_rsp_held
  fence_young_rsp fence_tag_reuse reset_ack slot_read_error fence_young_trap fence_young_irq
  fence_young_queue fence_older_trap fence_young_writes)
runs=()
for t in "${tests[@]}"; do runs+=("+test=$t +seed=1"); done
for s in 1 2 3 4 5 6 7 8; do runs+=("+test=random +seed=$s +cycles=50000"); done
for s in 11 12 13; do runs+=("+test=random_stress +seed=$s +cycles=50000"); done
for s in 1 2 3 4; do runs+=("+test=random_queue +seed=$s +cycles=50000"); done

# Failing runs listed in the known issues: reported, not counted against the run
known=(
)

is_known() {
  for k in "${known[@]}"; do [ "$k" = "$1" ] && return 0; done
  return 1
}

pass=0
fail=0
known_fail=0
for r in "${runs[@]}"; do
  log="$build/$(echo "$r" | tr -d '+' | tr ' =' '__').log"
  "$build/obj/tb_commit" $r > "$log" 2>&1
  if grep -q '^PASS' "$log" && ! grep -qE '%Error|Assertion failed|ERROR' "$log"; then
    pass=$((pass + 1))
    grep '^PASS' "$log"
    is_known "$r" && echo "KNOWN $r now passes, remove it from the known list"
  elif is_known "$r"; then
    known_fail=$((known_fail + 1))
    # worded without FAIL, which the mutant flow takes for a kill
    echo "KNOWN $r still fails (see Known issues)"
  else
    fail=$((fail + 1))
    echo "FAIL $r (log $log)"
    grep -m 5 -E 'ERROR|%Error|Assertion|FAIL' "$log"
  fi
done

echo "commit unit: $pass passed, $fail failed, $known_fail known failures"
[ "$fail" -eq 0 ]
