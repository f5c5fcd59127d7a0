#!/bin/bash
# Wait for free memory before a gate-level build

set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: gate_free_memory.sh GIGABYTES SECONDS" >&2
  exit 2
fi
need_kb=$(($1 * 1024 * 1024))
deadline=$((SECONDS + $2))

# Poll MemAvailable once a minute
while true; do
  available_kb=$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo)
  if [ -z "$available_kb" ]; then
    echo "gate_free_memory: MemAvailable not found in /proc/meminfo" >&2
    exit 1
  fi
  if [ "$available_kb" -ge "$need_kb" ]; then
    echo "gate_free_memory: $((available_kb / 1024 / 1024)) GB available, $1 GB needed"
    exit 0
  fi
  if [ "$SECONDS" -ge "$deadline" ]; then
    echo "gate_free_memory: FAIL, $((available_kb / 1024 / 1024)) GB available after $2 s, $1 GB needed" >&2
    exit 1
  fi
  echo "gate_free_memory: $((available_kb / 1024 / 1024)) GB available, waiting for $1 GB"
  sleep 60
done
