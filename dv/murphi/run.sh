#!/bin/sh
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-${BUILD_DIR:-build}/murphi}
limit=300
status=0

for tool in rumur cc timeout awk; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done
mkdir -p "$build" || exit 1

# CPU seconds used so far by the children of this shell. times must run in
# this shell, not in a command substitution.
cpu_seconds() {
  awk 'NR == 2 { n = split($1 " " $2, t, " "); s = 0
                 for (i = 1; i <= n; i++) { split(t[i], p, "m"); sub("s", "", p[2]); s += p[1] * 60 + p[2] }
                 print s }' "$build/times.txt"
}

for model in pv_messages pv_pipeline; do
  log="$build/$model.log"
  if ! rumur --threads 1 --output "$build/$model.c" "$here/$model.m" >"$log" 2>&1 \
     || ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL: $model does not build (see $log)"
    status=1
    continue
  fi

  # The limit is on CPU time, so that other jobs on the machine do not fail a
  # model that fits. The wall-clock limit only catches a checker that stops
  # using the CPU.
  times >"$build/times.txt"
  cpu_start=$(cpu_seconds)
  start=$(date +%s)
  (ulimit -t "$limit"; exec timeout $((limit * 10)) "$build/$model") >"$log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  times >"$build/times.txt"
  cpu=$(awk -v a="$cpu_start" -v b="$(cpu_seconds)" 'BEGIN { printf "%.0f", b - a }')
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$log" | tail -n 1)

  if [ "$rc" -eq 137 ] || [ "$rc" -eq 152 ]; then
    echo "FAIL: $model ran past ${limit} s of CPU time (${seconds} s wall)"
    status=1
  elif [ "$rc" -eq 124 ]; then
    echo "FAIL: $model ran past $((limit * 10)) s of wall-clock time (${cpu} s CPU)"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "FAIL: $model ($(grep -m 1 -E 'failed|deadlock|liveness|not hit' "$log" | sed 's/^[[:space:]]*//'))"
    status=1
  else
    echo "PASS: $model, $states, ${cpu} s CPU, ${seconds} s wall"
  fi
done

exit $status
