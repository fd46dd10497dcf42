#!/usr/bin/env bash
# Build and check the Murphi models under Rumur
set -euo pipefail

models_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build_dir="${1:-build/murphi}"
cc="${CC:-gcc}"
threads="${MODEL_THREADS:-4}"
time_limit="${MODEL_TIME_LIMIT:-300}"

# Check the tools
for tool in rumur "$cc" timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found (install the Debian package rumur and a C compiler)" >&2
    exit 1
  fi
done

mkdir -p "$build_dir"
status=0

for model in hf_extent hf_pipeline; do
  echo "model: generating $model"
  rumur --threads "$threads" --output "$build_dir/$model.c" "$models_dir/$model.m"

  echo "model: compiling $model"
  "$cc" -std=gnu11 -O2 -mcx16 -o "$build_dir/$model" "$build_dir/$model.c" -lpthread

  # Run with a time limit, because a model past it must be cut down
  echo "model: checking $model"
  log="$build_dir/$model.log"
  start=$(date +%s)
  set +e
  timeout "$time_limit" "$build_dir/$model" >"$log" 2>&1
  result=$?
  set -e
  seconds=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 || true)

  if [ "$result" -eq 124 ]; then
    echo "model: $model FAILED, past the limit of $time_limit s (see $log)"
    status=1
  elif [ "$result" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "model: $model FAILED (exit $result, see $log)"
    grep -E 'failed|violated|deadlock|Assertion|error' "$log" | head -n 5 || true
    status=1
  else
    echo "model: $model passed, ${states:-no state count} in $seconds s"
  fi
done

exit "$status"
