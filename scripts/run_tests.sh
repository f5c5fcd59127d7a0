#!/usr/bin/env bash
# Build every testbench and run its tests as parallel jobs
set -uo pipefail

build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
root=$(pwd)
logs="$build/logs"
known_file=dv/known_failures.txt
mkdir -p "$logs"
rm -f "$logs"/*.log

# Build the suites side by side
echo "test: building with $jobs jobs"
build_jobs=$(( jobs > 3 ? jobs / 3 : 1 ))
(make -s -f dv/model/Makefile.inc CG_MODEL_BUILD="$build/model" "$build/model/model_selftest" \
  "$build/model/loop_model_selftest" \
  > "$logs/build_model.txt" 2>&1; echo $? > "$logs/build_model.rc") &
(make -s -f dv/engine_tb/build.mk ENGINE_TB_BUILD="$root/$build/engine_tb" ENGINE_TB_JOBS=$build_jobs engine_tb \
  > "$logs/build_engine_tb.txt" 2>&1; echo $? > "$logs/build_engine_tb.rc") &
(make -s -f dv/tb/Makefile BUILD="$root/$build/tb" BUILD_JOBS=$build_jobs build \
  > "$logs/build_tb.txt" 2>&1; echo $? > "$logs/build_tb.rc") &
(make -s -f dv/tlp_tb/build.mk TLP_TB_BUILD="$root/$build/tlp_tb" TLP_TB_JOBS=1 tlp_tb "$root/$build/tlp_tb/tlp_model_selftest" \
  > "$logs/build_tlp_tb.txt" 2>&1; echo $? > "$logs/build_tlp_tb.rc") &
(make -s -f dv/ctrl_tb/build.mk CTRL_TB_BUILD="$root/$build/ctrl_tb" CTRL_TB_JOBS=1 ctrl_tb \
  > "$logs/build_ctrl_tb.txt" 2>&1; echo $? > "$logs/build_ctrl_tb.rc") &
wait
status=0
for suite in model engine_tb tb tlp_tb ctrl_tb; do
  if [ "$(cat "$logs/build_$suite.rc")" != "0" ]; then
    echo "test: FAIL build of $suite"
    tail -30 "$logs/build_$suite.txt"
    status=1
  fi
done
if [ "$status" -ne 0 ]; then
  echo "0 passed, 1 failed"
  exit 1
fi

# List the tests of every suite
: > "$logs/tests.txt"
echo "model selftest" >> "$logs/tests.txt"
echo "model loop_selftest" >> "$logs/tests.txt"
echo "tlp_model selftest" >> "$logs/tests.txt"
"$build/tlp_tb/Vtb_tlp" --list | awk '{print "tlp_tb " $1}' >> "$logs/tests.txt"
"$build/engine_tb/Vtb_engine" --list | awk '{print "engine_tb " $1}' >> "$logs/tests.txt"
"$build/tb/cg_tb" --list | awk '{print "tb " $1}' >> "$logs/tests.txt"
echo "ctrl_tb smoke" >> "$logs/tests.txt"
total=$(wc -l < "$logs/tests.txt")
echo "test: running $total tests on $jobs jobs"

# Run one test and keep its log
run_one() {
  local suite=$1 name=$2 log="$logs/$1.$2.log"
  case $suite in
    model)
      if [ "$name" = loop_selftest ]; then
        timeout "$limit" "$build/model/loop_model_selftest" > "$log" 2>&1
      else
        timeout "$limit" "$build/model/model_selftest" > "$log" 2>&1
      fi ;;
    engine_tb) timeout "$limit" "$build/engine_tb/Vtb_engine" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    tb) timeout "$limit" "$build/tb/cg_tb" "$name" 1 > "$log" 2>&1 ;;
    tlp_model) timeout "$limit" "$build/tlp_tb/tlp_model_selftest" > "$log" 2>&1 ;;
    tlp_tb) timeout "$limit" "$build/tlp_tb/Vtb_tlp" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    ctrl_tb) timeout "$limit" "$build/ctrl_tb/Vtb_ctrl" +verilator+rand+reset+2 > "$log" 2>&1 ;;
  esac
  local rc=$?
  if [ $rc -eq 0 ] && tail -5 "$log" | grep -Eq '^[0-9]+ passed, 0 failed'; then
    echo "PASS $suite/$name"
  else
    echo "FAIL $suite/$name (exit $rc)"
  fi
}
export -f run_one
limit=${TEST_TIMEOUT:-1200}
export build logs limit
xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' < "$logs/tests.txt" | tee "$logs/results.txt"

# Sort out known issues
passed=0
failed=0
known=0
while read -r verdict name rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif [ -f "$known_file" ] && grep -q "^$name " "$known_file"; then
    known=$((known + 1))
    echo "test: known issue $name: $(grep "^$name " "$known_file" | cut -d' ' -f2-)"
  else
    failed=$((failed + 1))
    echo "test: unexpected failure $name, log $logs/${name/\//.}.log"
  fi
done < "$logs/results.txt"

# Report every known issue that now passes
if [ -f "$known_file" ]; then
  while read -r name reason; do
    case $name in ''|'#'*) continue ;; esac
    if grep -q "^PASS $name\$" "$logs/results.txt"; then
      echo "test: $name is listed as a known issue but passes"
    fi
  done < "$known_file"
fi

echo "test: $known known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
