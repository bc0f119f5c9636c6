#!/usr/bin/env bash
# Run the SymbiYosys proofs and their covers
set -uo pipefail

out=${1:-build/formal}
mkdir -p "$out"

# Yosys's abc hangs with a long TMPDIR
export TMPDIR=/tmp

jobs="buf:prove buf:cover drr:prove drr:cover commit:bmc commit:cover lease_near:prove lease_near:cover"
failed=0
count=0

# Start every run at once, each on one core
for entry in $jobs; do
  job=${entry%%:*}
  task=${entry##*:}
  directory="$out/${job}_$task"
  rm -rf "$directory"
  echo "formal: start $job $task"
  sby -f "formal/mcx_$job.sby" -d "$directory" "$task" > "$directory.log" 2>&1 &
done
wait

# Judge each run by its own log
for entry in $jobs; do
  job=${entry%%:*}
  task=${entry##*:}
  directory="$out/${job}_$task"
  count=$((count + 1))
  status=$(grep -o 'DONE ([A-Z]*' "$directory.log" | tail -1 | cut -d'(' -f2)
  elapsed=$(grep -o 'Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* ([0-9]*)' "$directory.log" | tail -1 |
    sed 's/.*(\([0-9]*\))$/\1/')
  echo "formal: $job $task ${status:-ERROR} in ${elapsed:-?} s"
  if [ "$status" != PASS ]; then
    failed=$((failed + 1))
    grep -E 'failed assertion|unreached cover|ERROR' "$directory.log" | head -5
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "formal: $failed of $count runs failed"
  exit 1
fi
echo "formal: all $count runs passed"
