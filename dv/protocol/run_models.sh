#!/usr/bin/env bash
# =============================================================================
# run_models.sh : build and check every Murphi model here
# =============================================================================
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=$1
time_limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}
mkdir -p "$build_dir"

# Murphi checker, from the Debian package
if ! command -v rumur >/dev/null; then
  echo "rumur not found, installing the Debian package rumur"
  if ! apt-get update >"$build_dir/apt.log" 2>&1 ||
     ! apt-get install -y rumur >>"$build_dir/apt.log" 2>&1 ||
     ! command -v rumur >/dev/null; then
    echo "FAIL: rumur cannot be installed (see $build_dir/apt.log)" >&2
    exit 1
  fi
fi
rumur --version
command -v gcc >/dev/null || { echo "FAIL: gcc not found" >&2; exit 1; }

# All models, or those named in MODELS
shopt -s nullglob
if [ -n "${MODELS:-}" ]; then
  models=()
  for name in $MODELS; do
    models+=("$model_dir/$name.m")
  done
else
  models=("$model_dir"/*.m)
fi
if [ ${#models[@]} -eq 0 ]; then
  echo "no models in $model_dir" >&2
  exit 1
fi

# Liveness is checked by each model, so the stuttering deadlock check is off
failed=0
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  log=$build_dir/$name.log

  if [ ! -f "$model" ]; then
    echo "$name: FAIL (no model $model)"
    failed=1
    continue
  fi
  if ! rumur --deadlock-detection off --pack-state off --threads "$threads" --output "$build_dir/$name.c" "$model" \
       >"$build_dir/$name.gen.log" 2>&1; then
    echo "$name: FAIL (model does not translate)"
    failed=1
    continue
  fi
  if ! gcc -std=c11 -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread \
       >"$build_dir/$name.cc.log" 2>&1; then
    echo "$name: FAIL (verifier does not compile)"
    failed=1
    continue
  fi

  start=$(date +%s)
  status=0
  timeout "$time_limit" "$build_dir/$name" >"$log" 2>&1 || status=$?
  seconds=$(( $(date +%s) - start ))

  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1 || true)
  if [ "$status" -eq 124 ]; then
    echo "$name: FAIL (time-out after ${time_limit} s)"
    failed=1
  elif [ "$status" -ne 0 ] || ! grep -q 'No error found' "$log" || [ -z "$states" ]; then
    echo "$name: FAIL (see $log)"
    failed=1
  else
    echo "$name: PASS, $states, ${seconds} s"
  fi
done

exit $failed
