#!/usr/bin/env bash
# Lint every shipped build with Verilator and slang
set -uo pipefail

out=${1:-build/lint}
jobs=${2:-${JOBS:-$(nproc)}}
mkdir -p "$out"

builds=$(scripts/builds.sh)
builds_status=$?
if [ -z "$builds" ]; then
  echo "lint: no builds found"
  exit 1
fi

# Lint one build and leave its verdict line and findings in $out/$top.result
lint_build() {
  local top=$1
  shift
  local arguments=(-f rtl/macros.f)
  local list
  for list in "$@"; do
    arguments+=(-f "$list")
  done

  # A unit top has interface ports, the full design has flat ones
  local verilator_waivers=(lint/verilator.vlt)
  local slang_options=(-Werror --error-limit 0)
  if [ "$top" != mcx_top ]; then
    verilator_waivers+=(lint/verilator_unit.vlt)
    slang_options+=(--allow-toplevel-iface-ports)
  fi

  # Verilator with every warning, waivers in lint/verilator.vlt
  local verilator_result=ok
  if ! verilator --lint-only -Wall "${verilator_waivers[@]}" "${arguments[@]}" --top-module "$top" \
      > "$out/$top.verilator.log" 2>&1; then
    verilator_result=FAIL
  fi

  # slang with its default warnings as errors
  local slang_result=ok
  if ! slang "${slang_options[@]}" "${arguments[@]}" --top "$top" -q > "$out/$top.slang.log" 2>&1; then
    slang_result=FAIL
  fi

  {
    echo "lint $top: verilator $verilator_result, slang $slang_result"
    if [ "$verilator_result" = FAIL ]; then grep -E "^%(Warning|Error)" "$out/$top.verilator.log" | head -20; fi
    if [ "$slang_result" = FAIL ]; then grep -E "error|warning" "$out/$top.slang.log" | head -20; fi
  } > "$out/$top.result"
  cat "$out/$top.result"
}

# Lint the builds side by side, a few at a time, the full design first because it takes longest
builds=$(grep '^mcx_top ' <<< "$builds"; grep -v '^mcx_top ' <<< "$builds")
tops=()
while read -r top lists; do
  tops+=("$top")
  rm -f "$out/$top.result"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  lint_build "$top" $lists &
done <<< "$builds"
wait

# Count the failures from the verdict lines, and a build with none as failed
failed=0
for top in "${tops[@]}"; do
  line=$(head -1 "$out/$top.result" 2>/dev/null)
  case "$line" in
    *"verilator ok, slang ok") ;;
    "") echo "lint $top: no result"; failed=$((failed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "lint: ${#tops[@]} builds, $failed failures"
[ "$failed" = 0 ] && [ "$builds_status" = 0 ]
