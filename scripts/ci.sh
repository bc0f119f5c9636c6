#!/usr/bin/env bash
# CI stages with their wall times
set -u

build=${1:-build}
make_command=${MAKE:-make}
stages=(lint elab test mutants formal coverage)
declare -A targets=([mutants]=mutants-ci)
declare -A results=()
declare -A seconds=()

mkdir -p "$build"
rm -f "$build/test.log"
started=$(date +%s)
failed=""

format_time() {
  printf '%d:%02d' $(($1 / 60)) $(($1 % 60))
}

# Run the stages in order and stop at the first that fails
for stage in "${stages[@]}"; do
  echo "== $stage"
  target=${targets[$stage]:-$stage}
  begin=$(date +%s)
  if [ "$stage" = test ]; then
    set -o pipefail
    $make_command --no-print-directory "$target" | tee "$build/test.log"
    code=$?
    set +o pipefail
  else
    $make_command --no-print-directory "$target"
    code=$?
  fi
  seconds[$stage]=$(($(date +%s) - begin))
  if [ "$code" = 0 ]; then
    results[$stage]=pass
  else
    results[$stage]="FAIL (exit $code)"
    failed=$stage
    break
  fi
done

# Print the table of stages and times
echo "== done"
printf '%-10s %-16s %9s\n' stage result "wall time"
for stage in "${stages[@]}"; do
  if [ -n "${results[$stage]:-}" ]; then
    printf '%-10s %-16s %9s\n' "$stage" "${results[$stage]}" "$(format_time "${seconds[$stage]}")"
  else
    printf '%-10s %-16s %9s\n' "$stage" "not run" "-"
  fi
done
printf '%-10s %-16s %9s\n' total "" "$(format_time $(($(date +%s) - started)))"

# Repeat the test summary last, where CI reads it
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/test.log" 2>/dev/null | tail -1)
if [ -n "$summary" ]; then
  echo "$summary"
else
  echo "make ci: no test summary, because the test stage did not finish"
fi
[ -z "$failed" ] && [ -n "$summary" ]
