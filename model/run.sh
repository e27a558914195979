#!/usr/bin/env bash
# Generate, compile and run every protocol model; any error, deadlock or
# failed invariant or liveness property fails the run.
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
build="${MODEL_BUILD:-$here/../build/model}"
limit="${MODEL_TIME_LIMIT:-300}"
models=("$@")
if [ ${#models[@]} -eq 0 ]; then
  models=(protocol tag_pipe mcc_protocol mcc_freelist)
fi

if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL: rumur not found (Debian package rumur)" >&2
  exit 1
fi
cc="${CC:-cc}"
mkdir -p "$build"

status=0
for name in "${models[@]}"; do
  src="$here/$name.m"
  log="$build/$name.log"
  if [ ! -f "$src" ]; then
    echo "FAIL: $name: no model $src" >&2
    status=1
    continue
  fi

  rumur --symmetry-reduction heuristic --output "$build/$name.c" "$src"
  "$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

  start=$(date +%s)
  set +e
  timeout "$limit" "$build/$name" >"$log" 2>&1
  rc=$?
  set -e
  elapsed=$(( $(date +%s) - start ))

  states=$(grep -m1 -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log" | sed 's/^[[:space:]]*//' || true)
  if [ "$rc" -eq 124 ]; then
    echo "FAIL: $name: no verdict within ${limit}s" >&2
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log" || [ -z "$states" ]; then
    echo "FAIL: $name: see $log" >&2
    sed -n '/error trace for the error/,/^$/p' "$log" | sed -n '1,4p' >&2
    status=1
  else
    echo "PASS: $name: $states (${elapsed}s)"
  fi
done
exit $status
