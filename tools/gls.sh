#!/usr/bin/env bash
# Run one top-level test on a netlist of mcx_top in Poppy, from unknown state
set -uo pipefail

usage() {
  echo "usage: tools/gls.sh --netlist NET.v --test NAME --out DIR [--seed N] [--threads N] [--max-cycles N]" >&2
  echo "       tools/gls.sh --rtl [--unit UNIT.v ..] --test NAME --out DIR [--seed N] [--threads N] [--max-cycles N]" >&2
  echo "exit: 0 when the test passes and every port control is known from the first reset on" >&2
  exit 2
}

netlist=""
test_name=""
out=""
seed=1
threads=3
max_cycles=40000
rtl=0
units=()
while [ $# -gt 0 ]; do
  case "$1" in
    --netlist) netlist="$2"; shift 2 ;;
    --test) test_name="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --max-cycles) max_cycles="$2"; shift 2 ;;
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
if [ $rtl = 0 ] && ! grep -q '^module mcx_top(' "$netlist"; then
  echo "gls: FAIL, netlist $netlist does not define mcx_top"
  exit 1
fi

# Plusargs of the test, as the regression gives them
line=$(awk -v name="$test_name" '$1 == name' dv/top/tests.list)
[ -n "$line" ] || { echo "gls: FAIL, $test_name is not in dv/top/tests.list"; exit 1; }
plusargs=()
for word in $(cut -d' ' -f5- <<< "$(tr -s ' ' <<< "$line")"); do
  case "$word" in +*) plusargs+=("$word") ;; esac
done

# Stop a run that hangs on an unknown handshake long before the regression's watchdog would
grep -q '^+max_cycles=' <<< "$(printf '%s\n' "${plusargs[@]}")" || plusargs+=("+max_cycles=$max_cycles")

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

# Connect the ports of a netlist module by name; an interface port a.b of the RTL is a port \a.b
connections() {
  awk -v module="$2" '
    $0 ~ "^module " module "\\(" {inside = 1; next}
    inside && /^ *(input|output|inout) / {
      line = $0
      sub(/ *; *$/, "", line)
      count = split(line, words, " ")
      name = words[count]
      signal = name
      sub(/^\\/, "", signal)
      ports[++total] = sprintf("      .%s%s (%s)", name, (name ~ /^\\/) ? " " : "", signal)
      next
    }
    inside && total > 0 {exit}
    END {
      for (i = 1; i <= total; i++) print ports[i] (i < total ? "," : "")
    }' "$1"
}

# Wrap a unit netlist whose ports were interfaces in the RTL header of its module
wrap_unit() {
  local unit=$1 module=$2 source=$3 wrapped=$4
  sed "s/^module $module(/module ${module}_gates(/" "$unit" > "$wrapped"
  {
    echo
    echo "// RTL ports of $module around its netlist"
    awk -v module="$module" '$0 ~ "^module " module "( |$)" {inside = 1} inside {print} inside && /^\);/ {exit}' "$source"
    echo
    echo "  ${module}_gates u_gates ("
    connections "$unit" "$module"
    echo "  );"
    echo
    echo "endmodule"
  } >> "$wrapped"
}

# Design: the netlist, or the RTL with the modules of each --unit netlist taken from it
rm -rf "$out"
mkdir -p "$out"
files=$out/files.f
gates=0
[ $rtl = 0 ] || [ ${#units[@]} -gt 0 ] && gates=1
sources=()
[ $rtl = 1 ] && mapfile -t sources < <(list_files rtl/mcx_top.f)
unit_files=()
for unit in "${units[@]}"; do
  [ -s "$unit" ] || { echo "gls: FAIL, unit netlist $unit is missing"; exit 1; }
  module=$(sed -n 's/^module \([A-Za-z0-9_]*\)(.*/\1/p' "$unit")
  if [ "$(wc -w <<< "$module")" = 1 ] && sed -n "/^module $module(/,/;/p" "$unit" | grep -q '\\[A-Za-z0-9_]*\.'; then
    source=$(printf '%s\n' "${sources[@]}" | grep -m1 "/$module\.sv$")
    [ -n "$source" ] || { echo "gls: FAIL, no RTL source of $module for the ports of $unit"; exit 1; }
    mkdir -p "$out/units"
    wrap_unit "$unit" "$module" "$source" "$out/units/$module.v"
    echo "gls: $module of $unit runs in gates inside the RTL ports of $source"
    unit_files+=("$out/units/$module.v")
  else
    unit_files+=("$unit")
  fi
done
{
  echo "--timescale 1ps/1ps"
  [ $gates = 1 ] && echo "-nospecify"
  if [ $rtl = 1 ]; then
    replaced=$(cat "${units[@]}" /dev/null | sed -n 's/^ *module \([A-Za-z0-9_]*\).*/\1/p')
    for source in "${sources[@]}"; do
      grep -qx "$(basename "$source" .sv)" <<< "$replaced" || echo "$source"
    done
    for unit in "${unit_files[@]}"; do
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

# Count the cells below a module, macros included, each module as often as it is placed
count_cells() {
  awk -v top="$2" '
    function total(module,    sum, key, parts) {
      if (module in counted) return counted[module]
      sum = own[module]
      for (key in uses) {
        split(key, parts, SUBSEP)
        if (parts[1] == module && (parts[2] in defined)) sum += uses[key] * total(parts[2])
      }
      counted[module] = sum
      return sum
    }
    /^module / {current = $2; sub(/\(.*/, "", current); defined[current] = 1; next}
    /^endmodule/ {current = ""; next}
    current != "" && $1 ~ /_ASAP7_75t_[A-Z]+$|^fakeram7_|^fakeregfile_/ {own[current]++; next}
    current != "" && $1 ~ /^[A-Za-z_][A-Za-z0-9_$]*$/ && $1 !~ /^(wire|input|output|inout|assign|reg)$/ {uses[current, $1]++}
    END {print total(top) + 0}' "$1"
}
if [ $rtl = 0 ]; then
  cells=$(count_cells "$netlist" mcx_top)
  echo "gls $test_name: $cells cells in gates"
else
  cells=0
  for unit in "${units[@]}"; do
    module=$(sed -n 's/^module \([A-Za-z0-9_]*\)(.*/\1/p' "$unit" | tail -1)
    cells=$((cells + $(count_cells "$unit" "$module")))
  done
  [ ${#units[@]} = 0 ] || echo "gls $test_name: $cells cells in one copy of each unit in gates"
fi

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
  echo "cells$([ $rtl = 1 ] && echo _per_copy) $cells"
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
