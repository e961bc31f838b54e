#!/usr/bin/env bash
# usage: scripts/filelist.sh LIST.f.. (nested -f lists are expanded, each file is kept once)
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
