#!/bin/sh
# =============================================================================
# run_models.sh : compile and run the Murphi models
# =============================================================================

set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${MODEL_BUILD_DIR:-$(mktemp -d)}
time_limit=300
failed=0

mkdir -p "$build_dir"

for model in nsk_sc_msg nsk_sc_pipe; do
  echo "model: $model"

  # Runs are pinned to two cores, so more threads only contend
  if ! rumur --threads 2 --deadlock-detection stuck "$model_dir/$model.m" \
       --output "$build_dir/$model.c"; then
    echo "model: $model FAILED (rumur)"
    failed=1
    continue
  fi

  if ! cc -O2 -mcx16 -o "$build_dir/$model" "$build_dir/$model.c" -lpthread; then
    echo "model: $model FAILED (cc)"
    failed=1
    continue
  fi

  # A run past the limit counts as a failure
  timeout "$time_limit" "$build_dir/$model" > "$build_dir/$model.log" 2>&1
  status=$?
  grep -E "states, |error|failed|deadlock" "$build_dir/$model.log" | grep -v "thread"
  if [ "$status" -ne 0 ] || ! grep -q "No error found" "$build_dir/$model.log"; then
    echo "model: $model FAILED (status $status, log $build_dir/$model.log)"
    failed=1
  else
    echo "model: $model passed"
  fi
done

exit $failed
