#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -uo pipefail

out=${1:-build/lint}
mkdir -p "$out"

builds=$(scripts/builds.sh)
builds_status=$?
if [ -z "$builds" ]; then
  echo "lint: no builds found"
  exit 1
fi

failed=0
count=0
while read -r top lists; do
  count=$((count + 1))
  arguments=(-f rtl/macros.f)
  for list in $lists; do
    arguments+=(-f "$list")
  done

  # A unit top has interface ports, the full design has flat ones
  verilator_waivers=(lint/verilator.vlt)
  slang_options=(-Werror --error-limit 0)
  if [ "$top" != mcx_top ]; then
    verilator_waivers+=(lint/verilator_unit.vlt)
    slang_options+=(--allow-toplevel-iface-ports)
  fi

  # Verilator with every warning, waivers in lint/verilator.vlt
  if verilator --lint-only -Wall "${verilator_waivers[@]}" "${arguments[@]}" --top-module "$top" \
      > "$out/$top.verilator.log" 2>&1; then
    verilator_result=ok
  else
    verilator_result=FAIL
    failed=$((failed + 1))
  fi

  # slang with its default warnings as errors
  if slang "${slang_options[@]}" "${arguments[@]}" --top "$top" -q > "$out/$top.slang.log" 2>&1; then
    slang_result=ok
  else
    slang_result=FAIL
    failed=$((failed + 1))
  fi

  echo "lint $top: verilator $verilator_result, slang $slang_result"
  if [ "$verilator_result" = FAIL ]; then grep -E "^%(Warning|Error)" "$out/$top.verilator.log" | head -20; fi
  if [ "$slang_result" = FAIL ]; then grep -E "error|warning" "$out/$top.slang.log" | head -20; fi
done <<< "$builds"

echo "lint: $count builds, $failed failures"
[ "$failed" = 0 ] && [ "$builds_status" = 0 ]
