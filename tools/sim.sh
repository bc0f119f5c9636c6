#!/usr/bin/env bash
# Compile and run one test in the simulator
set -u

usage() {
  echo "usage: tools/sim.sh --files F.f --top TOP --seed N --out DIR [--random-init] [-GNAME=VALUE ...] [+plusarg ...]" >&2
  echo "exit: the simulator's code, or 3 when the design did not build" >&2
  exit 2
}

files=""
top=""
seed=""
out=""
random_init=0
extra=()

while [ $# -gt 0 ]; do
  case "$1" in
    --files) files="$2"; shift 2 ;;
    --top) top="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --random-init) random_init=1; shift ;;
    -G*|+*) extra+=("$1"); shift ;;
    *) echo "tools/sim.sh: unknown argument $1" >&2; usage ;;
  esac
done
[ -n "$files" ] && [ -n "$top" ] && [ -n "$seed" ] && [ -n "$out" ] || usage
command -v poppy >/dev/null || { echo "tools/sim.sh: poppy not found" >&2; exit 127; }

mkdir -p "$out"
options=(sim -f "$files" --top "$top" --seed "$seed" --status "$out/status.txt")

# Start the DUT instance from random two-state values, drawn from the test seed
if [ "$random_init" = 1 ]; then
  options+=("--two-state=random:$seed" --two-state-scope "$top.dut")
fi

# Cap the simulator's threads where the machine is shared
if [ -n "${SIM_THREADS:-}" ]; then
  options+=(--threads "$SIM_THREADS" --build-threads "$SIM_THREADS")
fi

echo "poppy ${options[*]} ${extra[*]}" > "$out/sim.log"
poppy "${options[@]}" "${extra[@]}" >> "$out/sim.log" 2>&1
code=$?

# Tell a design that did not build from a run that failed
if [ "$(head -c 7 "$out/status.txt" 2>/dev/null)" = "refused" ]; then
  echo "tools/sim.sh: the design did not build" >> "$out/sim.log"
  exit 3
fi
exit $code
