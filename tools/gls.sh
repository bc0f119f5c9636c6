#!/usr/bin/env bash
# Run one top-level test on a netlist of mcx_top in Poppy, from unknown state
set -uo pipefail

usage() {
  echo "usage: tools/gls.sh --netlist NET.v --test NAME --out DIR [--seed N] [--threads N]" >&2
  echo "       tools/gls.sh --rtl [--unit UNIT.v ..] --test NAME --out DIR [--seed N] [--threads N]" >&2
  echo "exit: 0 when the test passes and every port control is known from the first reset on" >&2
  exit 2
}

netlist=""
test_name=""
out=""
seed=1
threads=3
rtl=0
units=()
while [ $# -gt 0 ]; do
  case "$1" in
    --netlist) netlist="$2"; shift 2 ;;
    --test) test_name="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --rtl) rtl=1; shift ;;
    --unit) units+=("$2"); shift 2 ;;
    *) usage ;;
  esac
done
[ -n "$test_name" ] && [ -n "$out" ] || usage
[ $rtl = 1 ] || [ -n "$netlist" ] || usage
command -v poppy >/dev/null || { echo "gls: poppy not found" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "gls: FLOW_HOME is not set" >&2; exit 1; }
if [ $rtl = 0 ] && [ ! -s "$netlist" ]; then
  echo "gls: FAIL, netlist $netlist is missing"
  exit 1
fi

# Plusargs of the test, as the regression gives them
line=$(awk -v name="$test_name" '$1 == name' dv/top/tests.list)
[ -n "$line" ] || { echo "gls: FAIL, $test_name is not in dv/top/tests.list"; exit 1; }
plusargs=()
for word in $(cut -d' ' -f5- <<< "$(tr -s ' ' <<< "$line")"); do
  case "$word" in +*) plusargs+=("$word") ;; esac
done

# Expand a file list, paths relative to the repository root
list_files() {
  local line
  while read -r line; do
    line=${line%%//*}
    line=${line%%#*}
    set -- $line
    [ $# -gt 0 ] || continue
    if [ "$1" = "-f" ]; then
      list_files "$2"
    else
      echo "$1"
    fi
  done < "$1"
}

# Design: the netlist, or the RTL with the modules of each --unit netlist taken from it
rm -rf "$out"
mkdir -p "$out"
files=$out/files.f
gates=0
[ $rtl = 0 ] || [ ${#units[@]} -gt 0 ] && gates=1
{
  echo "--timescale 1ps/1ps"
  [ $gates = 1 ] && echo "-nospecify"
  if [ $rtl = 1 ]; then
    replaced=$(cat "${units[@]}" /dev/null | sed -n 's/^ *module \([A-Za-z0-9_]*\).*/\1/p')
    for source in $(list_files rtl/mcx_top.f); do
      grep -qx "$(basename "$source" .sv)" <<< "$replaced" || echo "$source"
    done
    for unit in "${units[@]}"; do
      echo "$unit"
    done
  else
    echo "$netlist"
  fi
  echo "-f dv/gls/tb.f"
  if [ $gates = 1 ]; then
    cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
    for model in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v; do
      echo "-v $model"
    done
  fi
} > "$files"

# Run with every register unknown at the start
log=$out/sim.log
echo "gls $test_name: ${netlist:-RTL${units[*]:+ with ${units[*]}}} seed $seed, $threads threads, log in $log"
echo "poppy sim -f $files --top tb_top --seed $seed --threads $threads ${plusargs[*]}" > "$log"
start=$(date +%s)
/usr/bin/time -v -o "$out/time.txt" poppy sim -f "$files" --top tb_top --seed "$seed" --threads "$threads" \
  --status "$out/status.txt" "${plusargs[@]}" >> "$log" 2>&1
code=$?
seconds=$(( $(date +%s) - start ))
memory_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$out/time.txt" 2>/dev/null)
echo "gls $test_name: poppy exit $code after ${seconds}s, peak memory $(( ${memory_kb:-0} / 1024 )) MiB"

# A pass needs exit 0, the test's pass line and the port check's summary without faults
summary=$(grep -m1 '^reset check: [0-9]' "$log")
passed=0
if [ $code = 0 ] && grep -q "^TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log" \
    && grep -q ' 0 unknown and 0 high-in-reset controls$' <<< "$summary"; then
  passed=1
fi
{
  echo "test $test_name"
  echo "design ${netlist:-rtl ${units[*]}}"
  echo "exit $code"
  echo "seconds $seconds"
  echo "memory_mib $(( ${memory_kb:-0} / 1024 ))"
  echo "summary ${summary:-none}"
  echo "passed $passed"
} > "$out/result.txt"
echo "gls $test_name: ${summary:-no reset check summary}"
if [ $passed = 1 ]; then
  echo "gls $test_name: PASS"
  exit 0
fi
echo "gls $test_name: FAIL"
grep -m10 -E "ERROR|TEST FAILED|Error|error" "$log"
exit 1
