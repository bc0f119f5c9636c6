#!/bin/sh
# Murphi model runs
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out="$root/build/model"
limit=300
status=0
mkdir -p "$out"

# Check the tools first, because a model that cannot run has failed
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

run_model() {
  name=$1
  deadlock=$2
  echo "model: $name: generating verifier"
  if ! rumur --deadlock-detection "$deadlock" --output "$out/$name.c" "$root/model/$name.m" >"$out/$name.gen.log" 2>&1; then
    echo "model: $name: FAIL (rumur, see $out/$name.gen.log)"
    return 1
  fi

  echo "model: $name: compiling"
  if ! cc -O2 -mcx16 -pthread -o "$out/$name" "$out/$name.c" >"$out/$name.cc.log" 2>&1; then
    echo "model: $name: FAIL (compiler, see $out/$name.cc.log)"
    return 1
  fi

  echo "model: $name: checking (limit ${limit}s)"
  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$out/$name.log" | tail -n 1)

  # Accept only a finished run that reports no error
  if [ "$code" -eq 124 ]; then
    echo "model: $name: FAIL (time-out after ${limit}s)"
    return 1
  fi
  if [ "$code" -ne 0 ] || ! grep -q 'No error found' "$out/$name.log"; then
    reason=$(grep -A 2 'error trace for the error' "$out/$name.log" | sed -n 3p | sed 's/^[[:space:]]*//')
    echo "model: $name: FAIL (${reason:-exit code $code}, see $out/$name.log)"
    return 1
  fi
  echo "model: $name: PASS, ${states:-?} states in ${seconds}s"
  return 0
}

run_model ctx_protocol stuck || status=1
run_model commit_pipeline stuttering || status=1

if [ "$status" -ne 0 ]; then
  echo "model: FAILED"
else
  echo "model: all models passed"
fi
exit "$status"
