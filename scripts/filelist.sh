#!/usr/bin/env bash
# Flattens file lists (nested -f lines included) into one list with each file once.
set -euo pipefail

expand() {
  local list=$1 line
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    case $line in
      -f\ * | -F\ *) expand "${line#* }" ;;
      *) echo "$line" ;;
    esac
  done < "$list"
}

for list in "$@"; do expand "$list"; done | awk '!seen[$0]++'
