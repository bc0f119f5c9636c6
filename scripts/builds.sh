#!/usr/bin/env bash
# List the shipped builds, one line each: top, then its file lists
set -euo pipefail

status=0

for tops in rtl/*/tops; do
  [ -e "$tops" ] || continue
  unit=$(basename "$(dirname "$tops")")
  lists="rtl/base.f"
  # Lists of other units that this unit instantiates
  if [ -f "rtl/$unit/deps" ]; then
    while read -r dep _; do
      case "$dep" in ''|'#'*) continue ;; esac
      lists="$lists $dep"
    done < "rtl/$unit/deps"
  fi
  [ -f "rtl/$unit/$unit.f" ] && lists="$lists rtl/$unit/$unit.f"
  while read -r top _; do
    case "$top" in ''|'#'*) continue ;; esac
    echo "$top $lists"
  done < "$tops"
done

# A unit list without tops would go unchecked
for list in rtl/*/*.f; do
  [ -e "$list" ] || continue
  unit=$(basename "$(dirname "$list")")
  if [ "$list" = "rtl/$unit/$unit.f" ] && [ ! -f "rtl/$unit/tops" ]; then
    echo "scripts/builds.sh: $list has no rtl/$unit/tops" >&2
    status=1
  fi
done

if [ -f rtl/mcx_top.f ]; then
  echo "mcx_top rtl/mcx_top.f"
fi

exit $status
