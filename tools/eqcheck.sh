#!/usr/bin/env bash
# Prove one netlist equal to its RTL with eqcheck
set -uo pipefail

usage() {
  echo "usage: tools/eqcheck.sh --top TOP --netlist NET.v --out DIR [--stages DIR] [--macros MACROS.f]" >&2
  echo "       [--params NAME=VALUE,..] [--wall SECONDS] [--threads N] [--mutate] LIST.f .." >&2
  echo "exit: 0 proved equal, 1 not proved (a difference, no answer or a run that failed)," >&2
  echo "      with --mutate 0 when the change is found, 3 when no gate can be changed" >&2
  exit 2
}

top=""
netlist=""
out=""
stages=""
macros=rtl/macros.f
params="-"
wall=1800
threads=3
mutate=0
lists=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --netlist) netlist="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --stages) stages="$2"; shift 2 ;;
    --macros) macros="$2"; shift 2 ;;
    --params) params="$2"; shift 2 ;;
    --wall) wall="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --mutate) mutate=1; shift ;;
    -*) usage ;;
    *) lists+=("$1"); shift ;;
  esac
done
[ -n "$top" ] && [ -n "$netlist" ] && [ -n "$out" ] && [ ${#lists[@]} -gt 0 ] || usage
for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "eqcheck $top: $tool not found" >&2; exit 1; }
done
[ -n "${FLOW_HOME:-}" ] || { echo "eqcheck $top: FLOW_HOME is not set" >&2; exit 1; }
[ -s "$netlist" ] || { echo "eqcheck $top: FAIL, netlist $netlist is missing"; exit 1; }
for list in "${lists[@]}" "$macros"; do
  [ -f "$list" ] || { echo "eqcheck $top: FAIL, file list $list is missing"; exit 1; }
done

# Run in a real folder with every input one folder below, as eqcheck refuses links
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
inputs=$out/in
start=$(date +%s)

# Copy the netlist, and change one gate for a check that must fail
cp -L "$netlist" "$inputs/netlist.v"
if [ "$mutate" = 1 ]; then
  swapped=""
  for pair in AND2x2:OR2x2 OR2x2:AND2x2 NAND2x1:NOR2x1 NOR2x1:NAND2x1 XOR2x1:XNOR2x1 AND3x1:OR3x1; do
    from=${pair%%:*}_ASAP7_75t_R
    to=${pair##*:}_ASAP7_75t_R
    if grep -q "^ *$from " "$inputs/netlist.v"; then
      sed -i "0,/^\( *\)$from /s//\1$to /" "$inputs/netlist.v"
      swapped="$from to $to"
      break
    fi
  done
  [ -n "$swapped" ] || { echo "eqcheck $top: no gate to change in $netlist"; exit 3; }
  echo "eqcheck $top: mutant with the first $swapped"
fi
if [ -n "$stages" ]; then
  [ -d "$stages" ] || { echo "eqcheck $top: FAIL, stages folder $stages is missing"; exit 1; }
  cp -rL "$stages" "$inputs/stages"
fi

# Count the cells, macros included
cells=$(awk '$1 ~ /_ASAP7_75t_[A-Z]+$|^fakeram7_|^fakeregfile_/ {count++} END {print count + 0}' "$inputs/netlist.v")

# Standard cells at the slow corner, then the macros, which stay black boxes
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
    SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
macro_libs=()
for model in $(grep -oE '(fakeram7|fakeregfile)_[0-9x]+' "$macros" | sort -u); do
  macro_libs+=("$lib_dir/$model.lib")
done

# Reference from the RTL
ref_args=(ref --top "$top" -o "$inputs/ref.v" --findings "$inputs/findings.txt")
for lib in "${macro_libs[@]}"; do
  ref_args+=(--lib "$lib")
done
if [ "$params" != "-" ]; then
  for param in ${params//,/ }; do
    ref_args+=(-G "$param")
  done
fi
for list in "${lists[@]}"; do
  ref_args+=(-f "$list")
done
echo "eqcheck $top: writing the reference, log in $out/ref.log"
if ! gatesyn "${ref_args[@]}" > "$out/ref.log" 2>&1 || [ ! -s "$inputs/ref.v" ]; then
  echo "eqcheck $top: FAIL, the reference was not written"
  grep -E "ERROR|Error" "$out/ref.log" | head -20
  exit 1
fi

# Let an x of the RTL take any value only where the reference has one
[ -f "$inputs/findings.txt" ] || { echo "eqcheck $top: FAIL, the reference wrote no findings"; exit 1; }
golden_x=free
open_values=$(grep -cE '^(x|undriven|full_case|parallel_case) ' "$inputs/findings.txt")
if [ "$open_values" -gt 0 ]; then
  golden_x=dont_care
  echo "eqcheck $top: $open_values values left open by the RTL, so an x of the reference may take any value:"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$inputs/findings.txt" | head -8 | sed 's/^/  /'
fi
if grep -qE '^(z|latch|stop) ' "$inputs/findings.txt"; then
  echo "eqcheck $top: the reference reports three-state nets, latches or a stop:"
  grep -E '^(z|latch|stop) ' "$inputs/findings.txt" | head -8 | sed 's/^/  /'
fi

# Job file
quote_list() {
  local item first=1
  printf '['
  for item in "$@"; do
    [ $first = 1 ] || printf ', '
    printf "'%s'" "$item"
    first=0
  done
  printf ']'
}
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quote_list "${libs[@]}" "${macro_libs[@]}")"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  grep -qE '^ *input +clk *;' "$inputs/ref.v" && echo "clock: ['clk']"
  [ -n "$stages" ] && echo "hints: ['in/stages']"
  echo "budget_wall_s: $wall"
  echo "threads: $threads"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} > "$out/job.yaml"

# Proof, with a guard past the budget
echo "eqcheck $top: proving $cells cells with $threads threads, at most ${wall}s, log in $out/eqcheck.log"
(cd "$out" && timeout $((wall + 300)) eqcheck --config job.yaml > run.log 2>&1)
code=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -m1 -o 'Verdict: .*' "$out/run.log" | cut -c1-300)

case $code in
  0) result=equal ;;
  1) result=different ;;
  2) result="no answer" ;;
  124) result="timed out" ;;
  *) result="did not run" ;;
esac
{
  echo "top $top"
  echo "netlist $netlist"
  echo "netlist_sha1 $(sha1sum < "$netlist" | cut -c1-12)"
  echo "cells $cells"
  echo "exit $code"
  echo "result $result"
  echo "seconds $seconds"
  echo "golden_x $golden_x"
  echo "open_values $open_values"
  echo "mutant $mutate"
  echo "verdict ${verdict:-none}"
} > "$out/result.txt"
echo "eqcheck $top: $result after ${seconds}s (exit $code)"
[ -n "$verdict" ] && echo "eqcheck $top: $verdict"

# A mutant passes only when the difference is found
if [ "$mutate" = 1 ]; then
  [ $code = 1 ] && exit 0
  [ $code = 0 ] && echo "eqcheck $top: FAIL, the changed gate was not found"
  grep -m5 -E 'error|refused' "$out/run.log"
  exit 1
fi
[ $code = 0 ] && exit 0
grep -m8 -E 'diagnosis|error|refused' "$out/run.log"
exit 1
