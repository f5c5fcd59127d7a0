#!/usr/bin/env bash
# Run the proof harnesses in simulation, then prove them with SymbiYosys
set -uo pipefail

out=${OUT:-build/formal}
budget=${FORMAL_BUDGET:-400}
proofs=${PROOFS:-"dump fifo steps regs tlp rec_axi rec"}
mkdir -p "$out"
summary="$out/summary.txt"
: > "$summary"
failed=0
total=0

# Fail at once on a missing tool
for tool in verilator yosys sby yosys-abc yices-smt2 /usr/bin/time; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

# Add one run's processor seconds to the total
add_seconds() {
  total=$(awk -v a="$total" -v b="$1" 'BEGIN { printf "%.1f", a + b }')
}

# Build and run the simulation bench
echo "formal: building the harness bench"
/usr/bin/time -f "%U %S" -o "$out/tb.time" make -s -f dv/formal/build.mk FORMAL_TB_BUILD="$(pwd)/$out/tb" \
  FORMAL_TB_JOBS="${FORMAL_TB_JOBS:-2}" formal_tb > "$out/tb_build.log" 2>&1
rc=$?
seconds=$(awk '{ printf "%.1f", $1 + $2 }' "$out/tb.time")
add_seconds "$seconds"
if [ $rc -ne 0 ]; then
  echo "formal: bench build failed, see $out/tb_build.log"
  exit 1
fi
echo "formal: running the harness bench"
/usr/bin/time -f "%U %S" -o "$out/tb_run.time" timeout 600 "$out/tb/Vtb_formal" +verilator+rand+reset+2 \
  > "$out/tb_run.log" 2>&1
rc=$?
run_seconds=$(awk '{ printf "%.1f", $1 + $2 }' "$out/tb_run.time")
add_seconds "$run_seconds"
grep '^formal_tb:' "$out/tb_run.log"
if [ $rc -ne 0 ] || ! grep -q '^formal_tb: done' "$out/tb_run.log"; then
  echo "formal: bench FAIL, see $out/tb_run.log"
  failed=1
fi
printf '%-8s %-24s %-8s %6s s\n' bench "build and run" \
  "$([ $failed -eq 0 ] && echo PASS || echo FAIL)" "$(awk -v a="$seconds" -v b="$run_seconds" 'BEGIN { printf "%.1f", a + b }')" \
  >> "$summary"

# Prove each harness within its processor time
# A proof that ends in anything but PASS, including a time-out, fails.
for proof in $proofs; do
  config=dv/formal/$proof.sby
  limit=$(sed -n 's/^# cpu limit //p' "$config")
  mode=$(sed -n 's/^mode //p' "$config")
  depth=$(sed -n 's/^depth //p' "$config")
  engine=$(sed -n '/^\[engines\]/{n;p}' "$config")
  case "$mode:$engine" in
    prove:abc*) form="unbounded" ;;
    prove:smtbmc*) form="unbounded, k=$depth" ;;
    *) form="bounded, depth $depth" ;;
  esac
  echo "formal: proving $proof ($engine, $form, limit ${limit:-300} s)"
  (ulimit -t "${limit:-300}" && /usr/bin/time -f "%U %S" -o "$out/$proof.time" \
    timeout 1800 sby -f "$config" -d "$out/$proof" > "$out/$proof.log" 2>&1)
  seconds=$(tail -n 1 "$out/$proof.time" | awk '{ printf "%.1f", $1 + $2 }')
  add_seconds "$seconds"
  if grep -q 'DONE (PASS' "$out/$proof.log"; then
    result=PASS
  else
    result=FAIL
    failed=1
    grep -E 'failed assertion|DONE' "$out/$proof.log" | sed 's/^/formal:   /'
  fi
  echo "formal: $proof $result in $seconds processor seconds"
  printf '%-8s %-24s %-8s %6s s\n' "$proof" "$form" "$result" "$seconds" >> "$summary"
done

# Report the total against the stage's share of the CI budget
# The share is a plan, as for the other stages, and .ci/run fails on the
# whole run's budget, so a stage over its share is reported here only.
echo "formal: summary"
cat "$summary"
echo "formal: $total processor seconds in all (share $budget)"
if awk -v t="$total" -v b="$budget" 'BEGIN { exit !(t > b) }'; then
  echo "formal: over its share of the CI budget"
fi
if [ $failed -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"
