#!/usr/bin/env bash
# Prove every laid out block equal to its RTL
set -uo pipefail

usage() {
  echo "usage: tools/eqcheck_blocks.sh --dir BLOCKS_DIR --out DIR [--netlist routed|synthesized] [--blocks \"a b\"]" >&2
  echo "       [--wall SECONDS] [--threads N] [--jobs N] [--mutant yes|no]" >&2
  exit 2
}

dir=""
out=""
kind=routed
blocks=""
wall=1800
threads=3
jobs=1
mutant_run=yes
while [ $# -gt 0 ]; do
  case "$1" in
    --dir) dir="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --netlist) kind="$2"; shift 2 ;;
    --blocks) blocks="$2"; shift 2 ;;
    --wall) wall="$2"; shift 2 ;;
    --threads) threads="$2"; shift 2 ;;
    --jobs) jobs="$2"; shift 2 ;;
    --mutant) mutant_run="$2"; shift 2 ;;
    *) usage ;;
  esac
done
[ -n "$dir" ] && [ -n "$out" ] || usage
case "$kind" in routed|synthesized) ;; *) usage ;; esac
case "$mutant_run" in yes|no) ;; *) usage ;; esac
[[ "$jobs" =~ ^[1-9][0-9]*$ ]] || usage
tools=$(cd "$(dirname "$0")" && pwd)
[ -d "$dir" ] && dir=$(cd "$dir" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd -P)

# Each block folder holds rtl.txt: block, top, parameters, lists, macros, and netlists relative to it
field() {
  awk -v key="$2" '$1 == key {$1 = ""; sub(/^ /, ""); print; exit}' "$1"
}

# Copy of rtl/ at the commit that rtl.txt names; a block without a known commit has no RTL to compare
rtl_root() {
  local commit sha snapshot
  commit=$(field "$1" commit)
  [ -n "$commit" ] || return 1
  sha=$(git rev-parse --verify --quiet "$commit^{commit}") || return 1
  snapshot=$out/rtl_at/$sha
  if [ ! -d "$snapshot/rtl" ]; then
    rm -rf "$snapshot"
    mkdir -p "$snapshot"
    git archive "$sha" rtl | tar -x -C "$snapshot" || { rm -rf "$snapshot"; return 1; }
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

# Prove one block and leave its row, and the cell count of a pass, in files of their own
check_block() {
  local index=$1 manifest=$2 block=$3 netlist=$4 commit=$5 root=$6 status result cells seconds open_values
  shift 6
  if [ "$jobs" = 1 ]; then
    (cd "$root" && "$tools/eqcheck.sh" "$@")
    status=$?
  else
    (cd "$root" && "$tools/eqcheck.sh" "$@") > "$out/logs/$block.log" 2>&1
    status=$?
    grep -E "^eqcheck [^ ]+: (FAIL|.* after [0-9]+s)" "$out/logs/$block.log"
  fi
  [ -f "$out/$block/result.txt" ] && echo "rtl_commit $(git rev-parse "$commit^{commit}")" >> "$out/$block/result.txt"
  result=$(field "$out/$block/result.txt" result 2>/dev/null)
  cells=$(field "$out/$block/result.txt" cells 2>/dev/null)
  seconds=$(field "$out/$block/result.txt" seconds 2>/dev/null)
  open_values=$(field "$out/$block/result.txt" open_values 2>/dev/null)
  echo "$block $netlist ${commit:0:10} ${cells:--} ${seconds:-0} ${open_values:--} ${result:-failed}" > "$out/rows/$index"
  [ $status = 0 ] && echo "$cells $manifest" > "$out/passed/$index"
}

rm -rf "$out/rows" "$out/passed" "$out/logs"
mkdir -p "$out/rows" "$out/passed" "$out/logs"
[ "$jobs" = 1 ] || echo "eqcheck: ${#manifests[@]} blocks, $jobs at a time, logs in $out/logs"
index=0
for manifest in "${manifests[@]}"; do
  index=$((index + 1))
  row=$out/rows/$(printf '%04d' $index)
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
    echo "${block:-?} - - - 0 - unreadable" > "$row"
    continue
  fi

  if [ ! -s "$folder/$netlist" ]; then
    echo "eqcheck $block: FAIL, $folder/$netlist is missing"
    echo "$block $netlist - - 0 - no-$kind-netlist" > "$row"
    continue
  fi

  # Take the RTL the block was built from, before any job starts, so no two jobs unpack one commit
  commit=$(field "$manifest" commit)
  if [ -z "$commit" ]; then
    echo "eqcheck $block: FAIL, $manifest names no commit, so the RTL of its netlist is unknown"
    echo "$block $netlist - - 0 - no-commit" > "$row"
    continue
  fi
  if ! root=$(rtl_root "$manifest"); then
    echo "eqcheck $block: FAIL, no RTL at commit $commit"
    echo "$block $netlist ${commit:0:10} - 0 - no-rtl-at-commit" > "$row"
    continue
  fi
  echo "eqcheck $block: RTL of commit $commit in $root"
  args=(--top "$top" --netlist "$folder/$netlist" --out "$out/$block" --params "${params:--}"
    --macros "${macros:-rtl/macros.f}" --wall "$wall" --threads "$threads")
  [ -n "$stages" ] && [ -d "$folder/$stages" ] && args+=(--stages "$folder/$stages")

  # Hand the block to the single check, in the background when several run at once
  if [ "$jobs" = 1 ]; then
    # shellcheck disable=SC2086
    check_block "$(basename "$row")" "$manifest" "$block" "$netlist" "$commit" "$root" "${args[@]}" $lists
  else
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
    echo "eqcheck $block: started, log in $out/logs/$block.log"
    # shellcheck disable=SC2086
    check_block "$(basename "$row")" "$manifest" "$block" "$netlist" "$commit" "$root" "${args[@]}" $lists &
  fi
done
wait

# Collect the rows in block order
rows=()
passed=()
failed=0
for row in "$out"/rows/*; do
  rows+=("$(cat "$row")")
  if [ -f "$out/passed/$(basename "$row")" ]; then
    passed+=("$(cat "$out/passed/$(basename "$row")")")
  else
    failed=$((failed + 1))
  fi
done

# Show that a changed gate is found, on the smallest block that passed and has a gate to change
mutant="not run, no block passed"
[ "$mutant_run" = no ] && mutant="not run, --mutant no"
while read -r _ manifest; do
  [ -n "$manifest" ] && [ "$mutant_run" = yes ] || continue
  folder=$(dirname "$manifest")
  block=$(field "$manifest" block)
  root=$(rtl_root "$manifest") || { mutant="not run, no RTL for $block"; break; }
  args=(--top "$(field "$manifest" top)" --netlist "$folder/$(field "$manifest" "$kind")"
    --out "$out/mutant_$block" --params "$(field "$manifest" parameters)" --wall "$wall" --threads "$threads" --mutate)
  # shellcheck disable=SC2086
  (cd "$root" && "$tools/eqcheck.sh" "${args[@]}" $(field "$manifest" lists))
  case $? in
    0) mutant="found in $block"; break ;;
    3) mutant="not run, no passed block has a gate to change" ;;
    *) mutant="NOT found in $block"; failed=$((failed + 1)); break ;;
  esac
done < <(printf '%s\n' "${passed[@]}" | sort -n)
[ "$mutant_run" = yes ] && [ ${#passed[@]} -gt 0 ] && [ "${mutant%%,*}" = "not run" ] && failed=$((failed + 1))

# Table of results
echo
echo "eqcheck of the $kind netlists under $dir"
printf '%-24s %-20s %-10s %10s %8s %12s  %s\n' Block Netlist Commit Cells Seconds "RTL unknowns" Result
for row in "${rows[@]}"; do
  read -r block netlist commit cells seconds open_values result <<< "$row"
  printf '%-24s %-20s %-10s %10s %8s %12s  %s\n' "$block" "$netlist" "$commit" "$cells" "$seconds" "$open_values" "$result"
done
echo "eqcheck: ${#manifests[@]} blocks, $failed failures, mutant $mutant"
[ $failed = 0 ]
