#!/usr/bin/env bash
# Proves that mutant M28 cannot change a slide result while element indices stay below VLMAX_MAX.
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
OUT=${BUILD_DIR:-$ROOT/build}/perm/m28
rm -rf "$OUT"
mkdir -p "$OUT/tree/rtl/perm"

# MUTANT COPY
row=$(grep -P '^M28\t' "$ROOT/dv/mutants/mutants.tsv")
IFS=$'\t' read -r _ _ file line _ _ old new _ <<< "$row"
cp "$ROOT/$file" "$OUT/tree/$file"
python3 "$ROOT/dv/mutants/mutate.py" apply "$OUT/tree" "$file" "$line" "$old" "$new"
sed -i 's/^module pv_perm_net$/module pv_perm_net_m28/' "$OUT/tree/$file"

for build in a e; do
  defines=""
  [ "$build" = e ] && defines="-DPV_BUILD_E"
  cat > "$OUT/equiv_$build.sby" <<SBY
[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang $defines pv_pkg.sv pv_perm_pkg.sv pv_perm_net.sv pv_perm_net_m28.sv pv_perm_m28_equiv.sv --top pv_perm_m28_equiv
prep -top pv_perm_m28_equiv

[files]
$ROOT/rtl/pkg/pv_pkg.sv
$ROOT/rtl/perm/pv_perm_pkg.sv
$ROOT/rtl/perm/pv_perm_net.sv
pv_perm_net_m28.sv $OUT/tree/$file
$ROOT/dv/unit/perm/pv_perm_m28_equiv.sv
SBY
  (cd "$OUT" && sby -f "equiv_$build.sby" > "equiv_$build.log" 2>&1) || true
  if grep -q "DONE (PASS" "$OUT/equiv_$build.log"; then
    echo "PV-$build: M28 equivalent on slide steps"
  else
    echo "PV-$build: M28 equivalence not proved (see $OUT/equiv_$build.log)"
    tail -n 15 "$OUT/equiv_$build.log"
    exit 1
  fi
done
