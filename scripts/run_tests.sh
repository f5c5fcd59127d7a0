#!/usr/bin/env bash
# Build every testbench and run the tests of one tier as parallel jobs
set -uo pipefail

build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
only=${TESTS:-}
tier=${TIER:-test}
root=$(pwd)
case $build in
  /*) ;;
  *) build="$root/$build" ;;
esac
logs="$build/logs"
known_file=dv/known_failures.txt
weights_file=dv/test_weights.tsv
case $tier in
  test | regress | all) ;;
  *)
    echo "test: FAIL unknown tier '$tier' (test, regress or all)"
    exit 1
    ;;
esac
if [ ! -f "$weights_file" ]; then
  echo "test: FAIL $weights_file missing"
  exit 1
fi
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.rc "$logs"/*.cores "$logs"/*.cpu "$logs"/queue.txt "$logs"/results.txt
source scripts/build_env.sh
run_start=$(date +%s)

# Processor seconds that /usr/bin/time wrote on the last line of a file
cpu_seconds() {
  tail -1 "$1" 2>/dev/null | awk 'NF == 2 && $1 ~ /^[0-9.]+$/ { printf "%d", $1 + $2 + 0.5; ok = 1 } END { if (!ok) print 0 }'
}

# Start one build in the background, with its log, exit status and compile jobs
start_build() {
  local suite=$1 cores=$2
  shift 2
  echo "$cores" > "$logs/build_$suite.cores"
  (
    started=$(date +%s)
    /usr/bin/time -f "%U %S" -o "$logs/build_$suite.cpu" "$@" > "$logs/build_$suite.txt" 2>&1
    rc=$?
    echo "test: built $suite in $(($(date +%s) - started)) s and $(cpu_seconds "$logs/build_$suite.cpu") s of" \
      "processor time, at $(($(date +%s) - run_start)) s"
    echo $rc > "$logs/build_$suite.rc"
  ) &
}

# Build a suite only when the tier holds one of its tests
# Every test that the weights file does not place in regress is in the test
# tier, so a tier other than regress builds every suite.
wanted() {
  [ "$tier" != regress ] && return 0
  awk -F'\t' -v suite="$1" '!/^#/ && $3 == "regress" && index($1, suite "/") == 1 { found = 1 } END { exit !found }' \
    "$weights_file"
}

# Start every build of the tier at once
# One profile-fed top-level build serves every top-level test. It is compiled
# twice with a training run between, and the longest tests wait for it, so it
# gets the most jobs.
tb_jobs=$(( jobs > 2 ? (jobs + 1) / 2 : 1 ))
pending=""
queue_build() {
  local suite=$1
  wanted "$suite" || return 0
  pending="$pending $suite"
  start_build "$@"
}
echo "test: tier $tier, building with $jobs jobs ($tb_jobs for tb), tests start as their builds finish"
queue_build tb "$tb_jobs" make -s -f dv/tb/Makefile BUILD="$build/tb" VARIANT=fast BUILD_JOBS="$tb_jobs" pgo
queue_build model 1 make -s -f dv/model/Makefile.inc CG_MODEL_BUILD="$build/model" "$build/model/model_selftest" \
  "$build/model/loop_model_selftest" "$build/model/snr_model_selftest" "$build/model/acq_model_selftest" \
  "$build/model/fe_model_selftest" "$build/model/pullin_plan_selftest"
queue_build engine_tb 1 make -s -f dv/engine_tb/build.mk ENGINE_TB_BUILD="$build/engine_tb" ENGINE_TB_JOBS=1 \
  engine_tb
queue_build tlp_tb 1 make -s -f dv/tlp_tb/build.mk TLP_TB_BUILD="$build/tlp_tb" TLP_TB_JOBS=1 tlp_tb \
  "$build/tlp_tb/tlp_model_selftest"
queue_build ctrl_tb 1 make -s -f dv/ctrl_tb/build.mk CTRL_TB_BUILD="$build/ctrl_tb" CTRL_TB_JOBS=1 ctrl_tb
queue_build lock_tb 1 make -s -f dv/lock_tb/build.mk LOCK_TB_BUILD="$build/lock_tb" LOCK_TB_JOBS=1 lock_tb
queue_build rec_tb 1 make -s -f dv/rec_tb/build.mk REC_TB_BUILD="$build/rec_tb" REC_TB_JOBS=1 rec_tb
queue_build fe_tb 1 make -s -f dv/fe_tb/build.mk FE_TB_BUILD="$build/fe_tb" FE_TB_JOBS=1 fe_tb
queue_build time_tb 1 make -s -f dv/time_tb/build.mk TIME_TB_BUILD="$build/time_tb" TIME_TB_JOBS=1 time_tb
queue_build acq_tb 1 make -s -f dv/acq_tb/build.mk ACQ_TB_BUILD="$build/acq_tb" ACQ_TB_JOBS=1 acq_tb
queue_build acq_top_tb 1 make -s -f dv/acq_top_tb/build.mk ACQ_TOP_TB_BUILD="$build/acq_top_tb" \
  ACQ_TOP_TB_JOBS=1 acq_top_tb
queue_build acq_search 1 make -s -f dv/acq_tb/build.mk ACQ_SEARCH_BUILD="$build/acq_search" ACQ_TB_JOBS=1 \
  acq_search_tb

# List every test of one built suite, one "suite name [watchdog]" a line
list_suite() {
  case $1 in
    model)
      for name in selftest loop_selftest snr_selftest acq_selftest acq_trials_galileo_42 acq_trials_l1c_42 \
        acq_trials_noise_only acq_rates_galileo_42 acq_rates_l1c_42 acq_trials_review_a1 acq_trials_review_a2 \
        acq_trials_review_a2_notch acq_margins_l1c_42 acq_false_alarm_l1c \
        acq_trials_epoch_in_span acq_trials_l1c_long fe_selftest loop_scale_35 loop_scale_45 loop_study_35_1 loop_study_35_2 \
        loop_study_35_3 loop_loss_galileo_removed loop_loss_galileo_slip loop_loss_l1c_removed loop_loss_l1c_slip \
        pullin_plan_45 pullin_plan_35; do
        echo "model $name"
      done ;;
    tlp_tb)
      echo "tlp_model selftest"
      "$build/tlp_tb/Vtb_tlp" --list | awk '{ print "tlp_tb", $1 }' ;;
    engine_tb) "$build/engine_tb/Vtb_engine" --list | awk '{ print "engine_tb", $1 }' ;;
    acq_tb) "$build/acq_tb/Vtb_acq" --list | awk '{ print "acq_tb", $1 }' ;;
    acq_top_tb) for name in refusals reset preload gap_edges blank_regs galileo l1c; do echo "acq_top_tb $name"; done ;;
    acq_search) "$build/acq_search/Vtb_acq_search" --list | awk '{ print "acq_search", $1 }' ;;
    tb) "$build/tb/cg_tb" --list | awk '{ print "tb", $1, $2 }' ;;
    ctrl_tb) echo "ctrl_tb smoke" ;;
    lock_tb) "$build/lock_tb/Vtb_lock" --list | awk '{ print "lock_tb", $1 }' ;;
    rec_tb) "$build/rec_tb/Vtb_rec_dump_buf" --list | awk '{ print "rec_tb", $1 }' ;;
    fe_tb) printf 'fe_tb %s\n' notch_lobes notch_same notch_watch notch_alone ;;
    time_tb) "$build/time_tb/Vtb_time" --list | awk '{ print "time_tb", $1 }' ;;
  esac
}

# Keep the tests of the tier, and add the extra seeds that the weights file
# names as suite/test@seed
select_tier() {
  awk -v weights="$weights_file" -v tier="$tier" '
    BEGIN {
      while ((getline line < weights) > 0) {
        if (line ~ /^#/ || split(line, field, "\t") < 3) continue
        place[field[1]] = field[3]
        if (field[1] ~ /@/) seeds[field[1]] = 1
      }
    }
    {
      listed[$1 "/" $2] = $0
      key = $1 "/" $2
      if (tier == "all" || (key in place ? place[key] : "test") == tier) print
    }
    END {
      for (key in seeds) {
        base = key
        sub(/@.*/, "", base)
        if (!(base in listed) || !(tier == "all" || place[key] == tier)) continue
        n = split(listed[base], part, " ")
        print part[1], substr(key, index(key, "/") + 1), (n > 2 ? part[3] : "")
      }
    }'
}

# Put each test in front of its expected run time
# A test missing from the weights file is estimated from its watchdog at the
# idle top-level rate of 60,000 core cycles per second, so a newly added long
# run still starts early.
estimate() {
  awk -v weights="$weights_file" '
    BEGIN {
      while ((getline line < weights) > 0) {
        if (line ~ /^#/ || split(line, field, "\t") < 2) continue
        seconds[field[1]] = field[2]
      }
    }
    {
      key = $1 "/" $2
      if (key in seconds) estimate = seconds[key]
      else if ($3 != "") estimate = int($3 / 60000)
      else estimate = 5
      print estimate, $1, $2
    }'
}

# Run one test and keep its log
run_one() {
  local suite=$1 name=$2 estimate=${3:-0} label=$1 started rc
  local log="$logs/$label.$name.log" seed=1
  case $name in
    *@*)
      seed=${name#*@}
      name=${name%@*}
      ;;
  esac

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
  local cpu_file="$logs/$label.$2.cpu"
  timed() { /usr/bin/time -f "%U %S" -o "$cpu_file" timeout "$@"; }
  case $suite in
    model)
      if [ "$name" = loop_selftest ]; then
        timed "$limit" "$build/model/loop_model_selftest" > "$log" 2>&1
      elif [ "${name#loop_scale_}" != "$name" ]; then
        timed "$limit" "$build/model/loop_model_selftest" scale "${name#loop_scale_}" 1 > "$log" 2>&1
      elif [ "${name#loop_study_35_}" != "$name" ]; then
        timed "$limit" "$build/model/loop_model_selftest" study 45 35 "${name#loop_study_35_}" > "$log" 2>&1
      elif [ "${name#loop_loss_}" != "$name" ]; then
        local event=${name#loop_loss_}
        timed "$limit" "$build/model/loop_model_selftest" loss "${event%_*}" "${event#*_}" 1 > "$log" 2>&1
      elif [ "${name#pullin_plan_}" != "$name" ]; then
        timed "$limit" "$build/model/pullin_plan_selftest" "${name#pullin_plan_}" 1 > "$log" 2>&1
      elif [ "$name" = snr_selftest ]; then
        timed "$limit" "$build/model/snr_model_selftest" > "$log" 2>&1
      elif [ "$name" = acq_selftest ]; then
        timed "$limit" "$build/model/acq_model_selftest" units > "$log" 2>&1
      elif [ "${name#acq_}" != "$name" ]; then
        timed "$limit" "$build/model/acq_model_selftest" "${name#acq_}" > "$log" 2>&1
      elif [ "$name" = fe_selftest ]; then
        timed "$limit" "$build/model/fe_model_selftest" > "$log" 2>&1
      else
        timed "$limit" "$build/model/model_selftest" > "$log" 2>&1
      fi ;;
    engine_tb) timed "$limit" "$build/engine_tb/Vtb_engine" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    tb) timed "$limit" "$build/tb/cg_tb" "$name" "$seed" > "$log" 2>&1 ;;
    tlp_model) timed "$limit" "$build/tlp_tb/tlp_model_selftest" > "$log" 2>&1 ;;
    tlp_tb) timed "$limit" "$build/tlp_tb/Vtb_tlp" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    acq_tb) timed "$limit" "$build/acq_tb/Vtb_acq" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    acq_search) timed "$limit" "$build/acq_search/Vtb_acq_search" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    acq_top_tb) timed "$limit" "$build/acq_top_tb/Vtb_acq_top" +verilator+rand+reset+2 "$name" 1 > "$log" 2>&1 ;;
    lock_tb) timed "$limit" "$build/lock_tb/Vtb_lock" +verilator+rand+reset+2 "$name" 1 > "$log" 2>&1 ;;
    ctrl_tb) timed "$limit" "$build/ctrl_tb/Vtb_ctrl" +verilator+rand+reset+2 +verilator+quiet > "$log" 2>&1 ;;
    rec_tb) timed "$limit" "$build/rec_tb/Vtb_rec_dump_buf" +verilator+rand+reset+2 "$name" > "$log" 2>&1 ;;
    time_tb) timed "$limit" "$build/time_tb/Vtb_time" +verilator+rand+reset+2 "$name" 1 > "$log" 2>&1 ;;
    fe_tb)
      timed "$limit" "$build/fe_tb/Vtb_fe_notch" +verilator+rand+reset+2 +vectors="$build/fe_tb/$name.txt" \
        > "$log" 2>&1 ;;
  esac
  rc=$?
  local line
  local timing="$((started - run_start)) $(($(date +%s) - started)) $(cpu_seconds "$cpu_file")"
  if [ $rc -eq 0 ] && tail -5 "$log" | grep -Eq '^[0-9]+ passed, 0 failed'; then
    line="PASS $label/$2 $timing"
  else
    line="FAIL $label/$2 $timing exit $rc"
  fi
  echo "$line"
  echo "$line" >> "$logs/results.txt"
}
base_limit=${TEST_TIMEOUT:-1200}
limit_factor=${TEST_TIMEOUT_FACTOR:-4}
limit_cap=${TEST_TIMEOUT_CAP:-5400}

# Queue each suite's tests once its build is done, longest first, and keep
# the cores that the running builds leave free busy with tests
touch "$logs/queue.txt" "$logs/results.txt"
running=""
queued_total=0
build_failed=0
while :; do
  still=""
  for suite in $pending; do
    if [ ! -f "$logs/build_$suite.rc" ]; then
      still="$still $suite"
      continue
    fi
    if [ "$(cat "$logs/build_$suite.rc")" != "0" ]; then
      echo "test: FAIL build of $suite"
      tail -30 "$logs/build_$suite.txt"
      echo "FAIL $suite/build $(($(date +%s) - run_start)) 0 0" >> "$logs/results.txt"
      build_failed=$((build_failed + 1))
      continue
    fi
    if ! list_suite "$suite" > "$logs/list_$suite.all" || [ ! -s "$logs/list_$suite.all" ]; then
      echo "test: FAIL listing the tests of $suite"
      echo "FAIL $suite/list $(($(date +%s) - run_start)) 0 0" >> "$logs/results.txt"
      continue
    fi
    select_tier < "$logs/list_$suite.all" > "$logs/list_$suite.txt"
    if [ -n "$only" ]; then
      awk -v only="$only" '{ label = $1 "/" $2 } label ~ only' \
        "$logs/list_$suite.txt" > "$logs/list_$suite.only"
      mv "$logs/list_$suite.only" "$logs/list_$suite.txt"
    fi
    count=$(wc -l < "$logs/list_$suite.txt")
    queued_total=$((queued_total + count))
    echo "test: queued $count tests of $suite at $(($(date +%s) - run_start)) s"
    estimate < "$logs/list_$suite.txt" | cat - "$logs/queue.txt" | sort -k1,1nr -s > "$logs/queue.next"
    mv "$logs/queue.next" "$logs/queue.txt"
  done
  pending=$still

  # Count the cores held by builds and by running tests
  build_cores=0
  for suite in $pending; do
    build_cores=$((build_cores + $(cat "$logs/build_$suite.cores")))
  done
  alive=""
  for pid in $running; do
    kill -0 "$pid" 2>/dev/null && alive="$alive $pid"
  done
  running=$alive
  slots=$((jobs - build_cores))
  [ "$slots" -lt 1 ] && slots=1

  # Start the longest waiting tests on the free cores
  set -- $running
  busy=$#
  while [ "$busy" -lt "$slots" ] && [ -s "$logs/queue.txt" ]; do
    read -r seconds suite name < "$logs/queue.txt"
    sed -i 1d "$logs/queue.txt"
    run_one "$suite" "$name" "$seconds" &
    running="$running $!"
    busy=$((busy + 1))
  done

  if [ -z "$pending" ] && [ -z "$running" ] && [ ! -s "$logs/queue.txt" ]; then
    break
  fi
  sleep 1
done
wait
echo "test: $queued_total tests of tier $tier and the builds done in $(($(date +%s) - run_start)) s"
build_cpu=0
for file in "$logs"/build_*.cpu; do
  [ -f "$file" ] && build_cpu=$((build_cpu + $(cpu_seconds "$file")))
done
test_cpu=$(awk '$2 !~ /\/(build|list)$/ { sum += $5 } END { printf "%d", sum }' "$logs/results.txt")
echo "test: processor time $build_cpu s in builds and $test_cpu s in tests"

# Show the longest runs as they happened
grep -v '/build \|/list ' "$logs/results.txt" | sort -k4,4nr | head -8 \
  | awk '{ printf "test: took %-32s %4d s from %4d s, %4d s of processor time\n", $2, $4, $3, $5 }'

# Failed parts of a test whose every error lies in a part listed as a known
# issue (suite/test:part), one a line; nothing when any error lies elsewhere
# A test with parts prints "part NAME: FAIL with N errors" for each, and the
# errors of its final line must add up to those of the failed parts. A
# failed assertion of the design never counts as a known part.
known_parts() {
  local name=$1 log="$logs/${1/\//.}.log" total parts part count sum=0
  [ -f "$known_file" ] && [ -f "$log" ] || return 1
  grep -q 'Assertion failed' "$log" && return 1
  total=$(grep -oE "^\[${name#*/}\] FAIL: [0-9]+ errors" "$log" | tail -1 | awk '{ print $3 }')
  parts=$(grep -oE 'part [A-Za-z0-9_]+: FAIL with [0-9]+ errors' "$log" | awk '{ sub(/:$/, "", $2); print $2, $5 }')
  [ -n "$total" ] && [ -n "$parts" ] || return 1
  while read -r part count; do
    grep -q "^$name:$part " "$known_file" || return 1
    sum=$((sum + count))
  done <<< "$parts"
  [ "$sum" -eq "$total" ] || return 1
  echo "$parts" | awk '{ print $1 }'
}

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
  elif parts=$(known_parts "$name"); then
    known=$((known + 1))
    for part in $parts; do
      echo "test: known issue $name:$part: $(grep "^$name:$part " "$known_file" | cut -d' ' -f2-)"
    done
  else
    failed=$((failed + 1))
    case $name in
      */build) echo "test: unexpected failure $name, log $logs/build_${name%/build}.txt" ;;
      *) echo "test: unexpected failure $name, log $logs/${name/\//.}.log" ;;
    esac
  fi
done < "$logs/results.txt"

# Report every known issue that now passes
if [ -f "$known_file" ]; then
  while read -r name reason; do
    case $name in ''|'#'*) continue ;; esac
    if grep -q "^PASS $name " "$logs/results.txt"; then
      echo "test: $name is listed as a known issue but passes"
    fi
    case $name in
      *:*)
        test_name=${name%%:*}
        if grep -q "^PASS $test_name " "$logs/results.txt" \
          || grep -q "part ${name#*:}: PASS" "$logs/${test_name/\//.}.log" 2>/dev/null; then
          echo "test: part $name is listed as a known issue but passes"
        fi ;;
    esac
  done < "$known_file"
fi

echo "test: $known known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
