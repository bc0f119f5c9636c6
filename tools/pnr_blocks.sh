#!/usr/bin/env bash
# Lay out the blocks of pnr/blocks
set -uo pipefail

usage() {
  echo "usage: tools/pnr_blocks.sh [--jobs N] [--cores N] [--build DIR] [--python PYTHON] [--blocks 'a b ..']" >&2
  exit 2
}

jobs=1
cores=4
build=build
python=python3
selected=""
while [ $# -gt 0 ]; do
  case "$1" in
    --jobs) jobs="$2"; shift 2 ;;
    --cores) cores="$2"; shift 2 ;;
    --build) build="$2"; shift 2 ;;
    --python) python="$2"; shift 2 ;;
    --blocks) selected="$2"; shift 2 ;;
    *) usage ;;
  esac
done
[[ "$jobs" =~ ^[1-9][0-9]*$ ]] || usage

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

# Check the chosen blocks against the list
blocks=$(sed 's/#.*//' pnr/blocks | awk 'NF')
[ -n "$blocks" ] || { echo "pnr: no blocks in pnr/blocks"; exit 1; }
for name in $selected; do
  awk -v name="$name" '$1 == name {found = 1} END {exit !found}' <<< "$blocks" \
    || { echo "pnr: block $name is not in pnr/blocks"; exit 1; }
done
rows=$(awk -v names=" $selected " 'names == "  " || index(names, " " $1 " ")' <<< "$blocks")
names=$(awk '{print $1}' <<< "$rows" | tr '\n' ' ')

# The list runs smallest first, so several jobs take it from the end to start the long blocks early
order=$rows
if [ "$jobs" -gt 1 ]; then
  order=$(tac <<< "$rows")
fi
echo "pnr: $(wc -l <<< "$rows") blocks, $jobs at a time on $cores cores each"

# Lay out each block, keeping at most the given number running
mkdir -p "$build/pnr"
failures=$(mktemp)
running=0
while read -r block top params lists; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  (
    # shellcheck disable=SC2086
    tools/pnr.sh --block "$block" --top "$top" --params "$params" --cores "$cores" \
      --out "$build/pnr/$block" $lists || echo "$block" >> "$failures"
  ) &
  running=$((running + 1))
done <<< "$order"
wait

# Report every chosen block in list order
# shellcheck disable=SC2086
"$python" scripts/pnr_report.py --build "$build/pnr" $names
report=$?
failed=$(wc -l < "$failures")
rm -f "$failures"
echo "pnr: $failed blocks failed in the flow"
[ "$failed" = 0 ] && [ "$report" = 0 ]
