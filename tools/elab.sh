#!/usr/bin/env bash
# Elaborate one top with the synthesis tool's lint
set -uo pipefail

usage() {
  echo "usage: tools/elab.sh --top TOP --macros MACROS.f --log FILE LIST.f ..." >&2
  exit 2
}

top=""
macros=""
log=""
lists=()
while [ $# -gt 0 ]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --macros) macros="$2"; shift 2 ;;
    --log) log="$2"; shift 2 ;;
    -*) usage ;;
    *) lists+=("$1"); shift ;;
  esac
done
[ -n "$top" ] && [ -n "$macros" ] && [ -n "$log" ] && [ ${#lists[@]} -gt 0 ] || usage
command -v gatesyn >/dev/null || { echo "tools/elab.sh: gatesyn not found" >&2; exit 127; }

# Macro models are trusted and stay black boxes, as synthesis takes them from Liberty
options=(lint --top "$top" --rules chip --no-latches)
while read -r file; do
  case "$file" in ''|'#'*) continue ;; esac
  options+=(--ours "$file")
  for module in $(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$file"); do
    case "$module" in fakeram*|fakeregfile*) options+=(--blackbox "$module") ;; esac
  done
done < "$macros"
for list in "${lists[@]}"; do
  options+=(-f "$list")
done

mkdir -p "$(dirname "$log")"
echo "gatesyn ${options[*]}" > "$log"
gatesyn "${options[@]}" >> "$log" 2>&1
