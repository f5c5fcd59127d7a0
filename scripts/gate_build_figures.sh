#!/bin/bash
# Figures of a gate-level build from its time reports

set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: gate_build_figures.sh TOTAL_REPORT [PART_REPORT...]" >&2
  exit 2
fi

field() {
  grep -F "$1" "$2" | tail -n 1 | sed 's/.*: //'
}

# Print one report, the first being the whole build
report() {
  local name=$1 file=$2
  if [ ! -s "$file" ]; then
    echo "gate_build_figures: FAIL, $file is missing or empty" >&2
    exit 1
  fi
  local wall user system peak status
  wall=$(field "Elapsed (wall clock) time" "$file")
  user=$(field "User time (seconds)" "$file")
  system=$(field "System time (seconds)" "$file")
  peak=$(field "Maximum resident set size (kbytes)" "$file")
  status=$(field "Exit status" "$file")
  for value in "$wall" "$user" "$system" "$peak" "$status"; do
    if [ -z "$value" ]; then
      echo "gate_build_figures: FAIL, the time report $file is incomplete" >&2
      exit 1
    fi
  done
  if [ "$status" != 0 ]; then
    echo "gate_build_figures: FAIL, $name exited with status $status" >&2
    exit 1
  fi
  printf 'gate_build_figures: %-22s wall %10s  processor %7.0f s  largest process %6d MB\n' \
    "$name" "$wall" "$(awk -v u="$user" -v s="$system" 'BEGIN { print u + s }')" $((peak / 1024))
}

report build "$1"
shift
for file in "$@"; do
  report "$(basename "$file" .time)" "$file"
done
