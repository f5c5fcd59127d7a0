#!/usr/bin/env bash
# Prove one planted fault equivalent to the original RTL with SymbiYosys
#
# Usage: scripts/mutants_prove.sh DIR PROOF
# DIR holds the mutated copy of rtl/; the original is the checkout itself.
# Both copies are reduced the same way, matched signal by signal into one
# module with an assertion per matched signal, and proved by induction.
set -euo pipefail

dir=$1
proof=$2
root=$(pwd)
work="$dir/prove"
rm -rf "$work"
mkdir -p "$work"

# Pick the unit, its reduction and the signals that may differ
# The register block keeps its 4-bit slot field with two slots, so slot
# numbers 2 to 15 still name missing slots as 10 to 15 do in the full block.
files=""
top=""
reduce=""
blacklist=""
defines=""
method=induction
case $proof in
  regs_commit)
    top=cg_engine_regs
    files="rtl/pkg/cg_pkg.sv rtl/engine/cg_engine_pkg.sv rtl/engine/cg_engine_pick.sv rtl/engine/cg_engine_regs.sv"
    reduce="slots"
    blacklist="commit_write"
    ;;
  regs_answer)
    top=cg_engine_regs_answer
    files="rtl/pkg/cg_pkg.sv rtl/engine/cg_engine_pkg.sv rtl/engine/cg_engine_pick.sv rtl/engine/cg_engine_regs.sv"
    reduce="slots"
    blacklist="u_regs.rsp_error_q u_regs.reg_rsp_o answer"
    defines="-G NumSlots=2"
    ;;
  tlp_factor)
    top=cg_tlp
    files="rtl/pkg/cg_pkg.sv $(grep -v '^ *$' rtl/tlp/tlp.f | tr '\n' ' ') rtl/common/cg_ram_sp.sv"
    reduce="ram"
    ;;
  acq_search)
    # Prove the whole sequencer signal by signal with Yosys, because eqy
    # did not finish partitioning it in 13 minutes.
    top=cg_acq_search
    files="rtl/pkg/cg_pkg.sv rtl/common/cg_ram_sp.sv $(grep -v '^ *$' rtl/acq/acq.f | tr '\n' ' ')"
    reduce="none"
    method=equiv
    ;;
  *)
    echo "prove: unknown proof $proof"
    exit 1
    ;;
esac

# Copy and reduce both sides
for side in gold gate; do
  base=$root
  [ "$side" = gate ] && base=$dir
  mkdir -p "$work/$side"
  list=""
  for file in $files; do
    cp "$base/$file" "$work/$side/"
    list="$list $work/$side/$(basename "$file")"
  done
  if [ "$reduce" = slots ]; then
    sed -i 's/localparam int NumSlots = cg_pkg::NumSlots,/localparam int NumSlots = 2,/' \
      "$work/$side/cg_engine_regs.sv"
    grep -q 'localparam int NumSlots = 2,' "$work/$side/cg_engine_regs.sv"
  fi
  if [ "$proof" = regs_answer ]; then
    list="$list $root/dv/mutants/cg_engine_regs_answer.sv"
  fi
  echo "$list" > "$work/$side.files"
done
printf '%s\n' $blacklist > "$work/blacklist.txt"

# Read one side, cut the RAM macros away and keep the flops as they are
# The RAM outputs become inputs shared by both sides, and its inputs are compared.
read_side() {
  local side=$1
  cat <<SCRIPT
read_verilog -sv $root/syn/fakeram7_2048x39_blackbox.v
read_verilog -sv $root/syn/fakeram7_64x256_blackbox.v
read_verilog -sv $root/syn/fakeram7_256x256_blackbox.v
read_slang -DSYNTHESIS $defines --top $top $(cat "$work/$side.files")
hierarchy -top $top
proc
flatten
$([ "$reduce" = ram ] && echo "expose -evert")
memory_map
opt_clean
async2sync
setundef -zero -init
rename $top $side
design -stash $side
SCRIPT
}

# Build the matched module, one assertion per matched signal
{
  read_side gold
  read_side gate
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "equiv_make -make_assert -blacklist $work/blacklist.txt gold gate matched"
  echo "hierarchy -top matched"
  echo "opt_clean"
  echo "write_rtlil $work/matched.il"
} > "$work/prepare.ys"
echo "prove: $proof on $top, reduced by $reduce"
if [ "$method" = equiv ]; then
  {
    read_side gold
    read_side gate
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make gold gate matched"
    echo "hierarchy -top matched"
    echo "equiv_simple"
    echo "equiv_struct"
    echo "equiv_simple"
    echo "equiv_induct"
    echo "equiv_status -assert"
  } > "$work/equiv.ys"
  # Limit processor time rather than wall time, which stretches when the
  # proofs share a loaded machine with the tests
  (ulimit -t "${PROVE_CPU_LIMIT:-1200}" && timeout "${PROVE_TIMEOUT:-6000}" yosys -q -l "$work/equiv.log" "$work/equiv.ys")
  exit
fi
yosys -q -l "$work/prepare.log" "$work/prepare.ys"

# Prove by induction: equal state stays equal and the outputs agree
cat > "$work/matched.sby" <<CONFIG
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_rtlil matched.il
prep -top matched

[files]
$work/matched.il
CONFIG
cd "$work"
(ulimit -t "${PROVE_CPU_LIMIT:-1200}" && timeout "${PROVE_TIMEOUT:-6000}" sby -f matched.sby > sby.log 2>&1) || true
grep -q 'DONE (PASS' sby.log
