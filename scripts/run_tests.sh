#!/usr/bin/env bash
# Build every testbench and run its tests as parallel jobs
set -uo pipefail

build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
root=$(pwd)
logs="$build/logs"
known_file=dv/known_failures.txt
weights_file=dv/test_weights.tsv
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.rc
source scripts/build_env.sh

# Start one build in the background, with its log and exit status
start_build() {
  local suite=$1
  shift
  (
    started=$(date +%s)
    "$@" > "$logs/build_$suite.txt" 2>&1
    rc=$?
    echo "test: built $suite in $(($(date +%s) - started)) s"
    echo $rc > "$logs/build_$suite.rc"
  ) &
}

# Build the suites side by side
# The top-level bench is by far the largest compile, so it gets most of the jobs.
build_start=$(date +%s)
tb_jobs=$(( jobs > 2 ? jobs - 2 : 1 ))
echo "test: building with $jobs jobs"
start_build model make -s -f dv/model/Makefile.inc CG_MODEL_BUILD="$build/model" "$build/model/model_selftest" \
  "$build/model/loop_model_selftest" "$build/model/snr_model_selftest" "$build/model/acq_model_selftest" \
  "$build/model/fe_model_selftest"
start_build engine_tb make -s -f dv/engine_tb/build.mk ENGINE_TB_BUILD="$root/$build/engine_tb" ENGINE_TB_JOBS=1 engine_tb
start_build tb make -s -f dv/tb/Makefile BUILD="$root/$build/tb" BUILD_JOBS=$tb_jobs build
start_build tlp_tb make -s -f dv/tlp_tb/build.mk TLP_TB_BUILD="$root/$build/tlp_tb" TLP_TB_JOBS=1 tlp_tb \
  "$root/$build/tlp_tb/tlp_model_selftest"
start_build ctrl_tb make -s -f dv/ctrl_tb/build.mk CTRL_TB_BUILD="$root/$build/ctrl_tb" CTRL_TB_JOBS=1 ctrl_tb
start_build fe_tb make -s -f dv/fe_tb/build.mk FE_TB_BUILD="$root/$build/fe_tb" FE_TB_JOBS=1 fe_tb
start_build acq_tb make -s -f dv/acq_tb/build.mk ACQ_TB_BUILD="$root/$build/acq_tb" ACQ_TB_JOBS=1 acq_tb
start_build acq_top_tb make -s -f dv/acq_top_tb/build.mk ACQ_TOP_TB_BUILD="$root/$build/acq_top_tb" ACQ_TOP_TB_JOBS=1 \
  acq_top_tb
suites="model engine_tb tb tlp_tb ctrl_tb fe_tb acq_tb acq_top_tb"
wait

# Build the fast top-level bench only when a test asks for it
if "$build/tb/cg_tb" --list 2>/dev/null | awk '$3 == "fast" { found = 1 } END { exit !found }'; then
  start_build tb_fast make -s -f dv/tb/Makefile BUILD="$root/$build/tb_fast" VARIANT=fast BUILD_JOBS=$jobs pgo
  suites="$suites tb_fast"
  wait
fi
echo "test: builds done in $(($(date +%s) - build_start)) s"

status=0
for suite in $suites; do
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

# List the tests of every suite with their expected run time
# A test missing from the weights file is estimated from its watchdog at the
# slowest top-level rate, so a newly added long run still starts early.
{
  echo "model selftest"
  echo "model loop_selftest"
  echo "model snr_selftest"
  echo "model acq_selftest"
  echo "model acq_trials_galileo_42"
  echo "model acq_trials_l1c_42"
  echo "model acq_trials_review_a1"
  echo "model acq_trials_review_a2"
  echo "model acq_trials_epoch_in_span"
  echo "model acq_trials_l1c_long"
  echo "model fe_selftest"
  echo "tlp_model selftest"
  "$build/tlp_tb/Vtb_tlp" --list | awk '{ print "tlp_tb", $1 }'
  "$build/engine_tb/Vtb_engine" --list | awk '{ print "engine_tb", $1 }'
  "$build/acq_tb/Vtb_acq" --list | awk '{ print "acq_tb", $1 }'
  for name in refusals reset preload galileo l1c; do echo "acq_top_tb $name"; done
  "$build/tb/cg_tb" --list | awk '{ print ($3 == "fast" ? "tb_fast" : "tb"), $1, $2 }'
  echo "ctrl_tb smoke"
  echo "fe_tb notch_lobes"
  echo "fe_tb notch_same"
} | awk -v weights="$weights_file" '
  BEGIN {
    while ((getline line < weights) > 0) {
      if (line ~ /^#/ || split(line, field, "\t") < 2) continue
      seconds[field[1]] = field[2]
    }
  }
  {
    suite = $1 == "tb_fast" ? "tb" : $1
    key = suite "/" $2
    if (key in seconds) estimate = seconds[key]
    else if ($3 != "") estimate = int($3 / 60000)
    else estimate = 5
    print estimate, $1, $2
  }' | sort -k1,1nr -s > "$logs/tests.txt"
total=$(wc -l < "$logs/tests.txt")

# Show the planned order and the finish time of a longest-first schedule
awk -v jobs="$jobs" '
  {
    best = 0
    for (slot = 1; slot < jobs; slot++) if (free[slot] < free[best]) best = slot
    start = free[best]
    free[best] += $1
    if (free[best] > span) span = free[best]
    if (NR <= 8) printf "test: plan %-32s %4d s from %4d s\n", $2 "/" $3, $1, start
  }
  END { printf "test: plan %d tests on %d jobs, about %d s\n", NR, jobs, span }
' "$logs/tests.txt"
echo "test: running $total tests on $jobs jobs"

# Run one test and keep its log
run_one() {
  local suite=$1 name=$2 estimate=${3:-0} label=${1%_fast} started rc
  local log="$logs/$label.$name.log"

  # Give a long test a time limit that scales with its estimate, because
  # the closed-loop runs take tens of minutes on a loaded machine
  # The cap keeps a run that never ends on its own within the CI budget.
  local limit=$base_limit
  if [ $((estimate * limit_factor)) -gt "$limit" ]; then
    limit=$((estimate * limit_factor))
  fi
  if [ "$limit" -gt "$limit_cap" ]; then
    limit=$limit_cap
  fi
  started=$(date +%s)
  case $suite in
    model)
      if [ "$name" = loop_selftest ]; then
        timeout "$limit" "$build/model/loop_model_selftest" > "$log" 2>&1
      elif [ "$name" = snr_selftest ]; then
        timeout "$limit" "$build/model/snr_model_selftest" > "$log" 2>&1
      elif [ "$name" = acq_selftest ]; then
        timeout "$limit" "$build/model/acq_model_selftest" units > "$log" 2>&1
      elif [ "${name#acq_}" != "$name" ]; then
        timeout "$limit" "$build/model/acq_model_selftest" "${name#acq_}" > "$log" 2>&1
      elif [ "$name" = fe_selftest ]; then
        timeout "$limit" "$build/model/fe_model_selftest" > "$log" 2>&1
      else
        timeout "$limit" "$build/model/model_selftest" > "$log" 2>&1
      fi ;;
    engine_tb) timeout "$limit" "$build/engine_tb/Vtb_engine" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    tb) timeout "$limit" "$build/tb/cg_tb" "$name" 1 > "$log" 2>&1 ;;
    tb_fast) timeout "$limit" "$build/tb_fast/cg_tb" "$name" 1 > "$log" 2>&1 ;;
    tlp_model) timeout "$limit" "$build/tlp_tb/tlp_model_selftest" > "$log" 2>&1 ;;
    tlp_tb) timeout "$limit" "$build/tlp_tb/Vtb_tlp" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    acq_tb) timeout "$limit" "$build/acq_tb/Vtb_acq" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    acq_top_tb) timeout "$limit" "$build/acq_top_tb/Vtb_acq_top" +verilator+rand+reset+2 "$name" 1 > "$log" 2>&1 ;;
    ctrl_tb) timeout "$limit" "$build/ctrl_tb/Vtb_ctrl" +verilator+rand+reset+2 +verilator+quiet > "$log" 2>&1 ;;
    fe_tb)
      timeout "$limit" "$build/fe_tb/Vtb_fe_notch" +verilator+rand+reset+2 +vectors="$build/fe_tb/$name.txt" \
        > "$log" 2>&1 ;;
  esac
  rc=$?
  local timing="$((started - run_start)) $(($(date +%s) - started))"
  if [ $rc -eq 0 ] && tail -5 "$log" | grep -Eq '^[0-9]+ passed, 0 failed'; then
    echo "PASS $label/$name $timing"
  else
    echo "FAIL $label/$name $timing exit $rc"
  fi
}
export -f run_one
base_limit=${TEST_TIMEOUT:-1200}
limit_factor=${TEST_TIMEOUT_FACTOR:-4}
limit_cap=${TEST_TIMEOUT_CAP:-3600}
run_start=$(date +%s)
export build logs base_limit limit_factor limit_cap run_start
awk '{ print $2, $3, $1 }' "$logs/tests.txt" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2"' \
  | tee "$logs/results.txt"
echo "test: tests done in $(($(date +%s) - run_start)) s"

# Show the longest runs as they happened
sort -k4,4nr "$logs/results.txt" | head -8 | awk '{ printf "test: took %-32s %4d s from %4d s\n", $2, $4, $3 }'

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
    if grep -q "^PASS $name " "$logs/results.txt"; then
      echo "test: $name is listed as a known issue but passes"
    fi
  done < "$known_file"
fi

echo "test: $known known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
