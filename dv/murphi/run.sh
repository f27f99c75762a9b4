#!/bin/sh
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-${BUILD_DIR:-build}/murphi}
limit=300
status=0

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done
mkdir -p "$build" || exit 1

for model in pv_messages pv_pipeline; do
  log="$build/$model.log"
  if ! rumur --threads 2 --output "$build/$model.c" "$here/$model.m" >"$log" 2>&1 \
     || ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL: $model does not build (see $log)"
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$model" >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    echo "FAIL: $model ran past ${limit} s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "FAIL: $model ($(grep -m 1 -E 'failed|deadlock|liveness' "$log" | sed 's/^[[:space:]]*//'))"
    status=1
  else
    echo "PASS: $model, $states, ${seconds} s"
  fi
done

exit $status
