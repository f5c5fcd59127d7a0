#!/usr/bin/env bash
# Elaboration check of the whole design with Yosys
set -euo pipefail

top=${TOP:-cg_top}
filelist=${FILELIST:-rtl/cg_top.f}
out=${OUT:-build/elab}
mkdir -p "$out"
log="$out/elab.log"

# Elaborate the design
echo "elab: reading $filelist with top $top"
if ! yosys -q -l "$log" -p "
  read_verilog -sv syn/fakeram7_2048x39_blackbox.v
  read_verilog -sv syn/fakeram7_64x256_blackbox.v
  read_verilog -sv syn/fakeram7_256x256_blackbox.v
  read_slang --top $top -f $filelist -DSYNTHESIS
  hierarchy -check -top $top
  proc
  flatten
  write_json $out/netlist.json
  tee -q -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  tee -q -o $out/check.txt check
  tee -q -o $out/scc.txt scc
  tee -q -o $out/stat.txt stat
"; then
  echo "elab: FAIL yosys stopped, see $log"
  exit 1
fi

fail=0

# Check latches
latches=$(grep -c . "$out/latches.txt" || true)
echo "elab: $latches latch cells"
if [ "$latches" -ne 0 ]; then
  head -20 "$out/latches.txt"
  fail=1
fi

# Check combinational loops
if ! grep -q 'Found [0-9]* SCCs\.' "$out/scc.txt"; then
  echo "elab: FAIL loop report missing"
  fail=1
elif ! grep -q 'Found 0 SCCs\.' "$out/scc.txt"; then
  echo "elab: FAIL combinational loop"
  grep -m 10 'Found an SCC' "$out/scc.txt" || true
  fail=1
fi
if grep -q 'found logic loop' "$out/check.txt"; then
  echo "elab: FAIL logic loop reported by check"
  grep -m 5 -A4 'found logic loop' "$out/check.txt"
  fail=1
fi

# Check undriven and multiply driven nets
if ! python3 scripts/netcheck.py "$out/netlist.json" "$top"; then
  fail=1
fi
if grep -q 'conflicting drivers\|has no driver' "$out/check.txt"; then
  echo "elab: FAIL driver problem reported by check"
  grep -m 5 -A3 'conflicting drivers\|has no driver' "$out/check.txt"
  fail=1
fi

if [ "$fail" -ne 0 ]; then
  echo "elab: FAIL"
  exit 1
fi
echo "elab: PASS no latch, combinational loop, undriven or multiply driven net"
