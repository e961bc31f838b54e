#!/usr/bin/env bash
# usage: scripts/one_cpu.sh LOCK_DIR COMMAND [ARG...]
# Runs COMMAND held to one processor of those this process may run on: the first one whose lock
# in LOCK_DIR no other command started by this script holds. The lock stays held until COMMAND and
# its children have exited. When every processor is held, it waits for one of them.
set -euo pipefail

lock_dir=$1
shift
mkdir -p "$lock_dir"

# processors this process may run on, from a list such as 0-3,6
list=$(taskset -cp $$ | sed 's/.*: *//')
cpus=$(echo "$list" | tr ',' '\n' | awk -F- '{ last = (NF == 2) ? $2 : $1; for (c = $1; c <= last; c++) print c }')

for cpu in $cpus; do
  exec {fd}> "$lock_dir/$cpu"
  if flock -n "$fd"; then
    exec taskset -c "$cpu" "$@"
  fi
  exec {fd}>&-
done

# every processor is held: wait for one, spread by process number
count=$(echo "$cpus" | wc -l)
cpu=$(echo "$cpus" | sed -n "$(($$ % count + 1))p")
exec {fd}> "$lock_dir/$cpu"
flock "$fd"
exec taskset -c "$cpu" "$@"
