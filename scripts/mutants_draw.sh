#!/usr/bin/env bash
# Draw mutant lines from the RTL and pick each one's fault
#
# Usage: scripts/mutants_draw.sh COUNT SEED [FILE...] >> dv/mutants/mutants.tsv
# Without files the lines are drawn from the whole shipped RTL. Half of the
# rows are drawn from control lines and half from datapath lines. The table keeps every earlier row, so run this only to add rows.
set -euo pipefail

count=${1:?count}
seed=${2:?seed}
shift 2
half=$((count / 2))
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Expand the shipped file list, or take the files given
expand() {
  while read -r entry rest; do
    case $entry in
      -f) expand < "$rest" ;;
      ''|'#'*|//*) ;;
      *) echo "$entry" ;;
    esac
  done
}
if [ $# -gt 0 ]; then
  printf '%s\n' "$@" | sort -u > "$work/files.txt"
else
  {
    expand < rtl/cg_top.f
    expand < rtl/tlp/tlp.f
  } | grep -v -e 'cg_pkg.sv' -e 'cg_tlp_atan_pkg.sv' | sort -u > "$work/files.txt"
fi

# List candidate lines with an operator from the fixed list
while read -r file; do
  awk -v file="$file" '
    /`ifndef SYNTHESIS/ { skip = 1 }
    /function automatic int [a-z_]*faults/ { skip = 1 }
    skip && /`endif|endfunction/ { skip = 0; next }
    skip { next }
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*(logic|wire|reg|bit|int|genvar|for|localparam)[[:space:]]/ { next }
    /^[[:space:]]*[A-Za-z_][A-Za-z0-9_:]*_[te][[:space:]]/ { next }
    /\|->|\|=>|: gen_/ { next }
    /assert|assume|cover|\$error|\$fatal|localparam|parameter|typedef|import|module|input|output|`/ { next }
    { print file "\t" FNR "\t" $0 }' "$file"
done < "$work/files.txt" | python3 scripts/mutants_pick.py --candidates > "$work/all.tsv"

# Split control and datapath lines
grep -P '\t.*(\bif\b|\bcase\b|valid|ready|state|pending|enable|_en\b|full|empty|busy|grant|req\b|ack)' "$work/all.tsv" > "$work/control.tsv" || true
grep -v -P '\t.*(\bif\b|\bcase\b|valid|ready|state|pending|enable|_en\b|full|empty|busy|grant|req\b|ack)' "$work/all.tsv" > "$work/data.tsv" || true

# Draw with a fixed random source
{ yes "$seed" || true; } | head -c 65536 > "$work/random"
shuf -n "$half" --random-source="$work/random" "$work/control.tsv" | sed 's/^/control\t/' > "$work/drawn.tsv"
shuf -n "$((count - half))" --random-source="$work/random" "$work/data.tsv" | sed 's/^/datapath\t/' >> "$work/drawn.tsv"

# Pick the first operator of the fixed list that the line holds
python3 scripts/mutants_pick.py < "$work/drawn.tsv"
