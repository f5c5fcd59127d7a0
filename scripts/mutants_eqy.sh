#!/usr/bin/env bash
# Prove one planted fault equivalent to the original RTL with eqy
#
# Usage: scripts/mutants_eqy.sh DIR MODULE FILELIST
# DIR holds the mutated copy of rtl/; the original is the checkout itself.
set -euo pipefail

dir=$1
module=$2
filelist=$3
root=$(pwd)
work="$dir/eqy"
rm -rf "$work"
mkdir -p "$work"

# Expand a file list into absolute paths under a base folder
expand() {
  local base=$1 list=$2
  while read -r entry rest; do
    case $entry in
      -f) expand "$base" "$base/$rest" ;;
      ''|'#'*|//*) ;;
      *) echo "$base/$entry" ;;
    esac
  done < "$list"
}
expand "$root" "$root/$filelist" > "$work/gold.f"
expand "$dir" "$dir/$filelist" > "$work/gate.f"

# Compare the module of the checkout with the module of the copy
# The copy is read with out-of-range constant indices as warnings. A fault on
# a generate bound can add a stage that writes one element past an array,
# which slang refuses by default while Verilator builds it and drops the write.
# Out-of-range part selects are lowered the same way for faults on a slice
# bound (M68, M69).
cat > "$work/proof.eqy" <<CONFIG
[gold]
read_verilog -sv $root/syn/fakeram7_2048x39_blackbox.v
read_verilog -sv $root/syn/fakeram7_64x256_blackbox.v
read_verilog -sv $root/syn/fakeram7_256x256_blackbox.v
read_slang -DSYNTHESIS --top $module -f $work/gold.f
prep -top $module

[gate]
read_verilog -sv $root/syn/fakeram7_2048x39_blackbox.v
read_verilog -sv $root/syn/fakeram7_64x256_blackbox.v
read_verilog -sv $root/syn/fakeram7_256x256_blackbox.v
read_slang -DSYNTHESIS -Wno-error=index-oob -Wno-error=range-oob --top $module -f $work/gate.f
prep -top $module

[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc yices
CONFIG

cd "$work"
eqy -j "${EQY_JOBS:-2}" -f proof.eqy > eqy.log 2>&1
