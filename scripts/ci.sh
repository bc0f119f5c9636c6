#!/usr/bin/env bash
# CI stages side by side, with their wall times
set -u

build=${1:-build}
make_command=${MAKE:-make}
cores=${JOBS:-$(nproc)}
logs=$build/ci
stages=(lint elab test mutants formal coverage-lines coverage-report)
half=$(((cores + 1) / 2))

# Size the stages that run beside each other by memory as well as by cores. A top-level simulation
# holds up to about 2 GB and a Verilator build up to about 3 GB, and a machine that runs short of
# memory slows every stage far more than fewer jobs do.
memory_gb=$(awk '/^MemTotal:/ {print int($2 / 1048576)}' /proc/meminfo)
test_jobs=$(((memory_gb - 3) / 4))
[ "$test_jobs" -gt "$cores" ] && test_jobs=$cores
[ "$test_jobs" -lt 1 ] && test_jobs=1
side_jobs=$((half < 2 ? half : 2))

mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.status
started=$(date +%s)

format_time() {
  printf '%d:%02d' $(($1 / 60)) $(($1 % 60))
}

# Stop every stage when CI itself is stopped
trap 'trap - INT TERM; echo "make ci: stopped"; kill 0' INT TERM

# Start a stage in the background with its lines tagged, and record its exit code and times
start_stage() {
  local stage=$1
  shift
  echo "== $stage starts at $(format_time $(($(date +%s) - started))): $*"
  (
    begin=$(date +%s)
    "$@" < /dev/null 2>&1 | tee "$logs/$stage.log" | sed -u "s/^/[$stage] /"
    code=${PIPESTATUS[0]}
    echo "$code $begin $(date +%s)" > "$logs/$stage.status"
    echo "== $stage ends with exit $code after $(format_time $(($(date +%s) - begin)))"
  ) &
  pids[$stage]=$!
}

declare -A pids=()
stage_make=("$make_command" --no-print-directory)

# Start the simulator tests on every core, and beside them the Verilator coverage builds and runs,
# lint, elaboration and the proofs, which need no test result
start_stage test "${stage_make[@]}" test JOBS="$test_jobs"
start_stage coverage-lines "${stage_make[@]}" coverage-lines JOBS="$side_jobs"
start_stage formal "${stage_make[@]}" formal
start_stage lint "${stage_make[@]}" lint JOBS="$side_jobs"
start_stage elab "${stage_make[@]}" elab

# Run the mutants once the tests are done, because their baseline is the runs of make test
wait "${pids[test]}"
start_stage mutants "${stage_make[@]}" mutants-ci JOBS="$cores" MUTANTS_BASELINE="$build/test"

# Judge coverage once its Verilator runs and the tests' cover points are both there
wait "${pids[coverage-lines]}"
start_stage coverage-report "${stage_make[@]}" coverage-report
wait

# Print the table of stages and times
echo "== done"
failed=0
printf '%-16s %-16s %7s %9s\n' stage result start "wall time"
for stage in "${stages[@]}"; do
  if read -r code begin end < "$logs/$stage.status" 2>/dev/null; then
    if [ "$code" = 0 ]; then result=pass; else result="FAIL (exit $code)"; failed=1; fi
    printf '%-16s %-16s %7s %9s\n' "$stage" "$result" "$(format_time $((begin - started)))" \
      "$(format_time $((end - begin)))"
  else
    printf '%-16s %-16s %7s %9s\n' "$stage" "no result" - -
    failed=1
  fi
done
printf '%-16s %-16s %7s %9s\n' total "" "" "$(format_time $(($(date +%s) - started)))"

# Repeat the test summary last, where CI reads it
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$logs/test.log" 2>/dev/null | tail -1)
if [ -z "$summary" ]; then
  echo "make ci: no test summary, because the test stage did not finish"
  failed=1
fi
[ -n "$summary" ] && echo "$summary"
[ "$failed" = 0 ]
