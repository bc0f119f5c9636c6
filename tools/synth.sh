#!/usr/bin/env bash
# Synthesize one top with gatesyn
set -uo pipefail

usage() {
  echo "usage: tools/synth.sh --top TOP --sdc FILE.sdc --macros MACROS.f --out DIR [--threads N] [--memory-bits N] [--keep MODULE,..] [--mock-memories] [--param NAME=VALUE ..] LIST.f .." >&2
  exit 2
}

top=""
sdc=""
macros=""
out=""
threads=$(nproc)
memory_bits=4096
keep="-"
mock=0
params=()
lists=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --sdc) sdc="$2"; shift 2 ;;
    --macros) macros="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --memory-bits) memory_bits="$2"; shift 2 ;;
    --keep) keep="$2"; shift 2 ;;
    --mock-memories) mock=1; shift ;;
    --param) params+=("$2"); shift 2 ;;
    -*) usage ;;
    *) lists+=("$1"); shift ;;
  esac
done
[ -n "$top" ] && [ -n "$sdc" ] && [ -n "$macros" ] && [ -n "$out" ] && [ ${#lists[@]} -gt 0 ] || usage
command -v gatesyn >/dev/null || { echo "tools/synth.sh: gatesyn not found" >&2; exit 127; }
[ -n "${FLOW_HOME:-}" ] || { echo "tools/synth.sh: FLOW_HOME is not set" >&2; exit 127; }

# Run in a clean folder
rm -rf "$out"
mkdir -p "$out"
log="$out/synth.log"
echo "synth $top: started, log in $log"
start=$(date +%s)
gatesyn "$(dirname "$0")/synth.tcl" top "$top" out "$out" sdc "$sdc" threads "$threads" \
  memory_bits "$memory_bits" mock "$mock" keep "$keep" macros "$macros" params "${params[*]}" lists "${lists[*]}" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
if [ $status != 0 ] || [ ! -s "$out/$top.v" ]; then
  echo "synth $top: FAIL after ${seconds}s"
  grep -E "ERROR|Error" "$log" | head -20
  exit 1
fi

# Summarize the estimate of the layout
result=$(grep -m1 "\[FLOW-040\]" "$log" | sed 's/^.*FLOW-040\] //')
worst=$(grep -m1 "\[FLOW-046\]" "$log" \
  | sed -n 's/^.*latest path runs from \(.*\) to \(.*\); report_estimate.*$/\1 -> \2/p' \
  | sed 's/\$_[A-Z0-9_]*_//g')
if [ -z "$result" ] || [ -z "$worst" ]; then
  echo "synth $top: FAIL, the log has no timing estimate or worst path"
  exit 1
fi
registers=$(awk '$1 == "registers" {print $2; exit}' "$log")

# List the estimate's paths by slack, with the module whose estimate holds them
paths=$(awk '
  /^Module [^ ]+: period / {module = $2; sub(/:$/, "", module); next}
  module != "" && /^Path from [^ ]+ to [^ ]+: starts at .*, slack -?[0-9.]+$/ {
    end = $5
    sub(/:$/, "", end)
    print $NF, module, $3, end
  }' "$log" | sed 's/\$_[A-Z0-9_]*_//g' | sort -g -k1,1)
if [ -z "$paths" ]; then
  echo "synth $top: FAIL, the log has no paths of the layout estimate"
  exit 1
fi
echo "synth $top: done in ${seconds}s, $registers registers"
echo "synth $top: $result"
echo "synth $top: worst path $worst"
echo "synth $top: five worst paths of the estimate (slack in ps, module, start, end):"
head -5 <<< "$paths" | sed 's/^/  /'
failing=$(awk '$1 < 0' <<< "$paths" | wc -l)
echo "synth $top: $failing paths of the estimate have negative slack"
echo "synth $top: netlist $out/$top.v"
{
  echo "top $top"
  echo "seconds $seconds"
  awk '$1 == "cells" || $1 == "registers" || $1 == "area" {print $1, $2} \
       $1 == "worst" && $2 == "slack" {print "ideal_slack", $3}' "$log"
  echo "estimate $result"
  echo "worst_path $worst"
  head -5 <<< "$paths" | sed 's/^/path /'
  awk '$1 < 0' <<< "$paths" | sed 's/^/failing /'
  echo "netlist $out/$top.v"
} > "$out/summary.txt"

# A missed clock fails the run
if grep -q "FLOW-042" "$log" || ! grep -q "is met" <<< "$result"; then
  echo "synth $top: FAIL, the clock is missed"
  grep -m1 "FLOW-042" "$log"
  exit 1
fi
