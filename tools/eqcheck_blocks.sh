#!/usr/bin/env bash
# Prove every laid out block equal to its RTL
set -uo pipefail

usage() {
  echo "usage: tools/eqcheck_blocks.sh --dir BLOCKS_DIR --out DIR [--netlist routed|synthesized] [--blocks \"a b\"]" >&2
  echo "       [--wall SECONDS] [--threads N]" >&2
  exit 2
}

dir=""
out=""
kind=routed
blocks=""
wall=1800
threads=3
while [ $# -gt 0 ]; do
  case "$1" in
    --dir) dir="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --netlist) kind="$2"; shift 2 ;;
    --blocks) blocks="$2"; shift 2 ;;
    --wall) wall="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    *) usage ;;
  esac
done
[ -n "$dir" ] && [ -n "$out" ] || usage
case "$kind" in routed|synthesized) ;; *) usage ;; esac
tools=$(cd "$(dirname "$0")" && pwd)
[ -d "$dir" ] && dir=$(cd "$dir" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Each block folder holds rtl.txt: block, top, parameters, lists, macros, and netlists relative to it
field() {
  awk -v key="$2" '$1 == key {$1 = ""; sub(/^ /, ""); print; exit}' "$1"
}

# Folder to run a block from: here, or a copy of rtl/ at the commit its rtl.txt names when that differs
rtl_root() {
  local commit snapshot
  commit=$(field "$1" commit)
  if [ -z "$commit" ] || git diff --quiet "$commit" -- rtl 2>/dev/null; then
    pwd
    return
  fi
  snapshot=$out/rtl_at/${commit:0:12}
  if [ ! -d "$snapshot/rtl" ]; then
    mkdir -p "$snapshot"
    git archive "$commit" rtl | tar -x -C "$snapshot" || return 1
  fi
  echo "$snapshot"
}

manifests=()
for manifest in "$dir"/*/rtl.txt; do
  [ -f "$manifest" ] || continue
  block=$(field "$manifest" block)
  case " $blocks " in "  "|*" $block "*) manifests+=("$manifest") ;; esac
done
if [ ${#manifests[@]} = 0 ]; then
  echo "eqcheck: no block with rtl.txt under $dir${blocks:+ among $blocks}"
  exit 1
fi

failed=0
rows=()
passed=()
for manifest in "${manifests[@]}"; do
  folder=$(dirname "$manifest")
  block=$(field "$manifest" block)
  top=$(field "$manifest" top)
  params=$(field "$manifest" parameters)
  lists=$(field "$manifest" lists)
  macros=$(field "$manifest" macros)
  netlist=$(field "$manifest" "$kind")
  stages=$(field "$manifest" stages)
  if [ -z "$block" ] || [ -z "$top" ] || [ -z "$lists" ] || [ -z "$netlist" ]; then
    echo "eqcheck: FAIL, $manifest lacks block, top, lists or $kind"
    rows+=("${block:-?} - - 0 - unreadable")
    failed=$((failed + 1))
    continue
  fi

  if [ ! -s "$folder/$netlist" ]; then
    echo "eqcheck $block: FAIL, $folder/$netlist is missing"
    rows+=("$block $top - 0 - no-$kind-netlist")
    failed=$((failed + 1))
    continue
  fi

  # Hand the block to the single check, with the RTL it was built from
  if ! root=$(rtl_root "$manifest"); then
    echo "eqcheck $block: FAIL, no RTL at commit $(field "$manifest" commit)"
    rows+=("$block $top - 0 - no-rtl-at-commit")
    failed=$((failed + 1))
    continue
  fi
  [ "$root" = "$PWD" ] || echo "eqcheck $block: RTL of commit $(field "$manifest" commit) in $root"
  args=(--top "$top" --netlist "$folder/$netlist" --out "$out/$block" --params "${params:--}"
    --macros "${macros:-rtl/macros.f}" --wall "$wall" --threads "$threads")
  [ -n "$stages" ] && [ -d "$folder/$stages" ] && args+=(--stages "$folder/$stages")
  # shellcheck disable=SC2086
  (cd "$root" && "$tools/eqcheck.sh" "${args[@]}" $lists)
  status=$?
  [ -f "$out/$block/result.txt" ] && echo "rtl_commit $(field "$manifest" commit)" >> "$out/$block/result.txt"
  result=$(field "$out/$block/result.txt" result 2>/dev/null)
  cells=$(field "$out/$block/result.txt" cells 2>/dev/null)
  seconds=$(field "$out/$block/result.txt" seconds 2>/dev/null)
  golden_x=$(field "$out/$block/result.txt" golden_x 2>/dev/null)
  rows+=("$block $top ${cells:--} ${seconds:-0} ${golden_x:--} ${result:-failed}")
  if [ $status != 0 ]; then
    failed=$((failed + 1))
  else
    passed+=("$cells $manifest")
  fi
done

# Show that a changed gate is found, on the smallest block that passed and has a gate to change
mutant="not run, no block passed"
while read -r _ manifest; do
  [ -n "$manifest" ] || continue
  folder=$(dirname "$manifest")
  block=$(field "$manifest" block)
  args=(--top "$(field "$manifest" top)" --netlist "$folder/$(field "$manifest" "$kind")"
    --out "$out/mutant_$block" --params "$(field "$manifest" parameters)" --wall "$wall" --threads "$threads" --mutate)
  # shellcheck disable=SC2086
  (cd "$(rtl_root "$manifest")" && "$tools/eqcheck.sh" "${args[@]}" $(field "$manifest" lists))
  case $? in
    0) mutant="found in $block"; break ;;
    3) mutant="not run, no passed block has a gate to change" ;;
    *) mutant="NOT found in $block"; failed=$((failed + 1)); break ;;
  esac
done < <(printf '%s\n' "${passed[@]}" | sort -n)
[ ${#passed[@]} -gt 0 ] && [ "${mutant%%,*}" = "not run" ] && failed=$((failed + 1))

# Table of results
echo
echo "eqcheck of the $kind netlists under $dir"
printf '%-24s %-20s %10s %8s  %-10s %s\n' Block Top Cells Seconds "RTL x" Result
for row in "${rows[@]}"; do
  read -r block top cells seconds golden_x result <<< "$row"
  printf '%-24s %-20s %10s %8s  %-10s %s\n' "$block" "$top" "$cells" "$seconds" "$golden_x" "$result"
done
echo "eqcheck: ${#manifests[@]} blocks, $failed failures, mutant $mutant"
[ $failed = 0 ]
