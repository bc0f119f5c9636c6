#!/usr/bin/env bash
# Synthesize and lay out one block
set -uo pipefail

usage() {
  echo "usage: tools/pnr.sh --block NAME --top TOP --out DIR [--params NAME=VALUE,..] [--cores N] LIST.f .." >&2
  exit 2
}

block=""
top=""
out=""
params="-"
cores=4
lists=()
while [ $# -gt 0 ]; do
  case "$1" in
    --block) block="$2"; shift 2 ;;
    --top) top="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --params) params="$2"; shift 2 ;;
    --cores) cores="$2"; shift 2 ;;
    -*) usage ;;
    *) lists+=("$1"); shift ;;
  esac
done
[ -n "$block" ] && [ -n "$top" ] && [ -n "$out" ] && [ ${#lists[@]} -gt 0 ] || usage
for tool in gatesyn laypnr; do
  command -v $tool >/dev/null || { echo "pnr $block: $tool not found" >&2; exit 127; }
done
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "pnr $block: FLOW_HOME is not set" >&2; exit 127; }

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
rm -rf "$out"
mkdir -p "$out/synth"
out=$(cd "$out" && pwd)
start=$(date +%s)

# Synthesis at the slow corner, with the macros from their Liberty files
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
    SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$lib_dir/asap7sc7p5t_$group")
done
for model in $(grep -oE '(fakeram7|fakeregfile)_[0-9x]+' rtl/macros.f); do
  libs+=(--lib "$lib_dir/$model.lib")
done
synth_args=(--top "$top" "${libs[@]}" --sdc syn/mcx.sdc --same-polarity --mem-max-bits 4096
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'
  --threads "$cores" --stages "$out/synth/stages" --stat "$out/synth/cells.txt" -o "$out/synth/$top.v")
if [ "$params" != "-" ]; then
  for param in ${params//,/ }; do
    synth_args+=(-G "$param")
  done
fi
for list in "${lists[@]}"; do
  synth_args+=(-f "$list")
done
echo "pnr $block: synthesis of $top, log in $out/synth/synth.log"
if ! gatesyn "${synth_args[@]}" > "$out/synth/synth.log" 2>&1 || [ ! -s "$out/synth/$top.v" ]; then
  echo "pnr $block: FAIL in synthesis"
  grep -E "ERROR|Error" "$out/synth/synth.log" | head -20
  exit 1
fi

# Sources for the equivalence check
commit=$(git rev-parse HEAD)
if [ -n "$(git status --porcelain -- rtl pnr syn)" ]; then
  echo "pnr $block: rtl, pnr or syn differ from commit $commit"
fi
{
  echo "commit $commit"
  echo "block $block"
  echo "top $top"
  echo "parameters $params"
  echo "lists ${lists[*]}"
  echo "macros rtl/macros.f"
  echo "synthesized synth/$top.v"
  echo "stages synth/stages"
  echo "routed 6_final.v"
} > "$out/rtl.txt"

# Layout by the stock flow, with the netlist in place of its own synthesis, up to the routed
# netlist and final reports; the GDS merge is left to a make call of its own
work=$out/flow
results=$work/results/asap7/$block/base
mkdir -p "$results"
cp "$out/synth/$top.v" "$results/1_2_yosys.v"
cp syn/mcx.sdc "$results/1_2_yosys.sdc"
echo "pnr $block: layout with the router on $cores cores, log in $out/flow.log"
# The routed repair of a block that misses is a command of laypnr's own
PNR_ROUTED_REPAIR_TCL=$root/tools/pnr_routed_repair.tcl make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/pnr/config.mk" WORK_HOME="$work" \
  PNR_BLOCK="$block" PNR_TOP="$top" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$results/6_final.v" > "$out/flow.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

# Routed netlist and reports where the report script reads them
cp -f "$results/6_final.v" "$out/6_final.v" 2>/dev/null
cp -f "$work/reports/asap7/$block/base/6_block_summary.txt" "$out/summary.txt" 2>/dev/null
cp -f "$work/reports/asap7/$block/base/5_route_drc.rpt" "$out/route_drc.rpt" 2>/dev/null
cp -f "$work/logs/asap7/$block/base/5_2_route.log" "$out/route.log" 2>/dev/null
echo "seconds $seconds" > "$out/time.txt"
if [ $status != 0 ]; then
  echo "pnr $block: FAIL in layout after ${seconds}s"
  grep -E "ERROR|Error" "$out/flow.log" | tail -10
  exit 1
fi
echo "pnr $block: done in ${seconds}s"
