#!/usr/bin/env bash
# Coverage of the RTL from the unit and top-level tests
set -uo pipefail

build=${BUILD:-build}
jobs=${JOBS:-2}
root=$(pwd)
case $build in
  /*) ;;
  *) build="$root/$build" ;;
esac
out="$build/coverage"
logs="$out/logs"
runs_file=dv/cover/runs.txt
test_limit=${COVERAGE_TEST_TIMEOUT:-900}
# Take a subset of the suites from SUITES for a partial run
# The report of a partial run counts every unit of the other suites as
# missed, so it fails the targets.
suites=${SUITES:-"tb engine_tb tlp_tb ctrl_tb lock_tb fe_tb acq_tb acq_top_tb acq_search"}
rm -rf "$out/data" "$logs"
mkdir -p "$out/data" "$logs"
source scripts/build_env.sh
run_start=$(date +%s)

# Name the cover-point checkers of each suite's units
# The makefiles run Verilator from the checkout, so the checkers are named by absolute path.
checkers() {
  case $1 in
    tb) echo "$root/dv/cover/cg_cover_engine.sv $root/dv/cover/cg_cover_ctrl.sv $root/dv/cover/cg_cover_acq.sv" ;;
    engine_tb) echo "$root/dv/cover/cg_cover_engine.sv" ;;
    ctrl_tb) echo "$root/dv/cover/cg_cover_ctrl.sv" ;;
    acq_tb | acq_top_tb | acq_search) echo "$root/dv/cover/cg_cover_acq.sv" ;;
  esac
}

# Build one suite with the coverage flags and its checkers
# The run-once code is compiled without optimization, because some of its files take minutes
# at -O1 or -O2 and run only once.
build_suite() {
  local suite=$1 dir="$out/$1"
  local settings=(SLOW_OPT=-O0 VERILATOR="verilator --coverage-line --coverage-user $(checkers "$suite")")
  local make=(/usr/bin/time -f "%U %S" -o "$logs/build_$suite.cpu" make -s)
  case $suite in
    tb) "${make[@]}" -f dv/tb/Makefile BUILD="$dir" BUILD_JOBS="$tb_jobs" CFLAGS_OPT= "${settings[@]}" build ;;
    engine_tb)
      "${make[@]}" -f dv/engine_tb/build.mk ENGINE_TB_BUILD="$dir" ENGINE_TB_JOBS=1 "${settings[@]}" engine_tb ;;
    tlp_tb) "${make[@]}" -f dv/tlp_tb/build.mk TLP_TB_BUILD="$dir" TLP_TB_JOBS=1 "${settings[@]}" tlp_tb ;;
    ctrl_tb) "${make[@]}" -f dv/ctrl_tb/build.mk CTRL_TB_BUILD="$dir" CTRL_TB_JOBS=1 "${settings[@]}" ctrl_tb ;;
    lock_tb) "${make[@]}" -f dv/lock_tb/build.mk LOCK_TB_BUILD="$dir" LOCK_TB_JOBS=1 "${settings[@]}" lock_tb ;;
    fe_tb) "${make[@]}" -f dv/fe_tb/build.mk FE_TB_BUILD="$dir" FE_TB_JOBS=1 "${settings[@]}" fe_tb ;;
    acq_tb) "${make[@]}" -f dv/acq_tb/build.mk ACQ_TB_BUILD="$dir" ACQ_TB_JOBS=1 "${settings[@]}" acq_tb ;;
    acq_top_tb)
      "${make[@]}" -f dv/acq_top_tb/build.mk ACQ_TOP_TB_BUILD="$dir" ACQ_TOP_TB_JOBS=1 "${settings[@]}" acq_top_tb ;;
    acq_search)
      "${make[@]}" -f dv/acq_tb/build.mk ACQ_SEARCH_BUILD="$dir" ACQ_TB_JOBS=1 "${settings[@]}" acq_search_tb ;;
  esac
}

# List every test of a built suite, as make test names them
list_suite() {
  local dir="$out/$1"
  case $1 in
    tb) "$dir/cg_tb" --list | awk '{ print $1 }' ;;
    engine_tb) "$dir/Vtb_engine" --list | awk '{ print $1 }' ;;
    tlp_tb) "$dir/Vtb_tlp" --list | awk '{ print $1 }' ;;
    lock_tb) "$dir/Vtb_lock" --list | awk '{ print $1 }' ;;
    acq_tb) "$dir/Vtb_acq" --list | awk '{ print $1 }' ;;
    acq_search) "$dir/Vtb_acq_search" --list | awk '{ print $1 }' ;;
    acq_top_tb) printf '%s\n' refusals reset preload blank_regs galileo l1c ;;
    ctrl_tb) echo smoke ;;
    fe_tb) printf '%s\n' notch_lobes notch_same notch_watch notch_alone ;;
  esac
}

# Read user and system time from the last line of a time file
cpu_seconds() {
  tail -1 "$1" 2>/dev/null | awk '{ printf "%d", $1 + $2 }'
}

# Run one test with its own data folder
run_test() {
  local suite=$1 name=$2 dir="$out/$1" data="$out/data/$1/$2" log="$logs/$1.$2.log" started rc
  local timed=(/usr/bin/time -f "%U %S" -o "$logs/$suite.$name.cpu" timeout "$test_limit")
  mkdir -p "$data"
  started=$(date +%s)
  case $suite in
    tb) CG_COVERAGE_DIR="$data" "${timed[@]}" "$dir/cg_tb" "$name" 1 ;;
    engine_tb) CG_COVERAGE_DIR="$data" "${timed[@]}" "$dir/Vtb_engine" +verilator+rand+reset+2 "$name" ;;
    tlp_tb) CG_COVERAGE_DIR="$data" "${timed[@]}" "$dir/Vtb_tlp" +verilator+rand+reset+2 "$name" ;;
    lock_tb) CG_COVERAGE_DIR="$data" "${timed[@]}" "$dir/Vtb_lock" +verilator+rand+reset+2 "$name" 1 ;;
    acq_tb) CG_COVERAGE_DIR="$data" "${timed[@]}" "$dir/Vtb_acq" +verilator+rand+reset+2 "$name" ;;
    acq_search)
      CG_COVERAGE_DIR="$data" "${timed[@]}" "$dir/Vtb_acq_search" +verilator+rand+reset+2 "$name" ;;
    acq_top_tb)
      CG_COVERAGE_DIR="$data" "${timed[@]}" "$dir/Vtb_acq_top" +verilator+rand+reset+2 "$name" 1 ;;
    ctrl_tb)
      "${timed[@]}" "$dir/Vtb_ctrl" +verilator+rand+reset+2 +verilator+quiet \
        +verilator+coverage+file+"$data/coverage.dat" ;;
    fe_tb)
      "${timed[@]}" "$dir/Vtb_fe_notch" +verilator+rand+reset+2 +vectors="$dir/$name.txt" \
        +verilator+coverage+file+"$data/coverage.dat" ;;
  esac > "$log" 2>&1
  rc=$?
  local took=$(($(date +%s) - started)) verdict=PASS
  if [ $rc -ne 0 ] || ! tail -5 "$log" | grep -Eq '^[0-9]+ passed, 0 failed'; then
    verdict=FAIL
  elif ! ls "$data"/*.dat > /dev/null 2>&1; then
    verdict=NODATA
  fi
  echo "coverage: $verdict $suite/$name in $took s, $(cpu_seconds "$logs/$suite.$name.cpu") processor seconds"
  echo "$verdict $suite/$name $took" >> "$logs/results.txt"
}

# Build one suite and run its chosen tests one after another
run_suite() {
  local suite=$1 started name
  started=$(date +%s)
  if ! build_suite "$suite" > "$logs/build_$suite.txt" 2>&1; then
    echo "coverage: FAIL build of $suite, log $logs/build_$suite.txt"
    tail -20 "$logs/build_$suite.txt"
    echo "FAIL $suite/build 0" >> "$logs/results.txt"
    return
  fi
  echo "coverage: built $suite in $(($(date +%s) - started)) s," \
    "$(cpu_seconds "$logs/build_$suite.cpu") processor seconds"
  if ! list_suite "$suite" > "$logs/list_$suite.txt"; then
    echo "FAIL $suite/list 0" >> "$logs/results.txt"
    return
  fi
  # Take every test of the suite for a star
  awk -v suite="$suite" '$1 == suite { print $2 }' "$runs_file" > "$logs/chosen_$suite.txt"
  if grep -qx '\*' "$logs/chosen_$suite.txt"; then
    cp "$logs/list_$suite.txt" "$logs/chosen_$suite.txt"
  fi
  for name in $(cat "$logs/chosen_$suite.txt"); do
    if ! grep -qx "$name" "$logs/list_$suite.txt"; then
      echo "coverage: FAIL $suite/$name is not a test of the suite"
      echo "FAIL $suite/$name 0" >> "$logs/results.txt"
      continue
    fi
    run_test "$suite" "$name"
  done
  grep -vxF -f "$logs/chosen_$suite.txt" "$logs/list_$suite.txt" | sed "s|^|$suite/|" >> "$logs/not_run.txt"
}

# Run the suites side by side, the top level first because it takes longest
tb_jobs=$(( jobs > 3 ? jobs / 2 : 1 ))
echo "coverage: building $suites with $jobs jobs, tests from $runs_file"
touch "$logs/results.txt" "$logs/not_run.txt"
for suite in $suites; do
  if ! grep -q "^$suite " "$runs_file"; then
    echo "coverage: FAIL no test of $suite is chosen in $runs_file"
    echo "FAIL $suite/none 0" >> "$logs/results.txt"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_suite "$suite" &
done
wait
echo "coverage: builds and tests done in $(($(date +%s) - run_start)) s"

# Sum the processor time of every build and test, suite by suite
for suite in $suites; do
  build_cpu=$(cpu_seconds "$logs/build_$suite.cpu")
  test_cpu=$(cat "$logs"/"$suite".*.cpu 2> /dev/null | awk 'NF == 2 { sum += $1 + $2 } END { printf "%d", sum }')
  echo "coverage: $suite took ${build_cpu:-0} processor seconds to build and $test_cpu to run"
done
echo "coverage: $(wc -l < "$logs/not_run.txt") tests of make test not run, listed in $logs/not_run.txt"

# Fail on any test that failed or left no data
failed=0
while read -r verdict name _; do
  if [ "$verdict" != PASS ]; then
    echo "coverage: FAIL $name ($verdict)"
    failed=$((failed + 1))
  fi
done < "$logs/results.txt"

# Merge the data of every test and report it per unit
shopt -s nullglob
files=("$out"/data/*/*/*.dat)
if [ ${#files[@]} -eq 0 ]; then
  echo "coverage: FAIL no coverage data"
  exit 1
fi
echo "coverage: merging ${#files[@]} data files"
if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" > "$logs/merge.txt" 2>&1; then
  echo "coverage: FAIL verilator_coverage could not merge the data"
  cat "$logs/merge.txt"
  exit 1
fi
python3 scripts/coverage_report.py "$out/merged.dat" --root "$root" --exclusions dv/cover/exclusions.tsv \
  --covers dv/cover --missed "$out/missed.txt"
report=$?
echo "coverage: done in $(($(date +%s) - run_start)) s"
[ "$failed" -eq 0 ] && [ "$report" -eq 0 ]
