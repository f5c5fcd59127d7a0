#!/usr/bin/env bash
# Apply each planted fault to a copy of the RTL and run the test that should catch it
#
# The table dv/mutants/mutants.tsv holds deliberate test bugs, one per row:
# id, class, unit, file, line, old text, new text, suite/test, in CI (yes/no).
set -uo pipefail

build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
only=${MUTANTS:-ci}
table=${TABLE:-dv/mutants/mutants.tsv}
root=$(pwd)
out="$root/$build/mutants"
rm -rf "$out"
mkdir -p "$out"

if [ ! -f "$table" ]; then
  echo "mutants: FAIL table $table missing"
  exit 1
fi

# Share compiled objects between the builds and with the test builds
source scripts/build_env.sh
[ -n "${OBJCACHE:-}" ] && ccache -z > /dev/null

# Copy the RTL, without the testbench, which every build takes from the checkout
copy_rtl() {
  rm -rf "$1"
  mkdir -p "$1/dv"
  cp -r "$root/rtl" "$1/"
  cp -r "$root/dv/models" "$1/dv/"
}

# Build one testbench from a copy
build_bench() {
  local suite=$1 dir=$2 jobs=$3
  case $suite in
    # Compile the top-level copies at -O1, because their builds cost far
    # more than the short tests that run on them
    tb)
      make -s -f dv/tb/Makefile RTL_ROOT="$dir" BUILD="$dir/obj" BUILD_JOBS="$jobs" CXX_OPT=-O1 build
      ;;
    engine_tb)
      make -s -f dv/engine_tb/build.mk ENGINE_TB_RTL_ROOT="$dir" ENGINE_TB_BUILD="$dir/obj" ENGINE_TB_JOBS="$jobs" \
        engine_tb
      ;;
    tlp_tb)
      make -s -f dv/tlp_tb/build.mk TLP_TB_RTL_ROOT="$dir" TLP_TB_BUILD="$dir/obj" TLP_TB_JOBS="$jobs" tlp_tb
      ;;
    ctrl_tb)
      make -s -f dv/ctrl_tb/build.mk CTRL_TB_RTL_ROOT="$dir" CTRL_TB_BUILD="$dir/obj" CTRL_TB_JOBS="$jobs" ctrl_tb
      ;;
    acq_tb)
      make -s -f dv/acq_tb/build.mk ACQ_TB_RTL_ROOT="$dir" ACQ_TB_BUILD="$dir/obj" ACQ_TB_JOBS="$jobs" acq_tb
      ;;
    acq_top_tb)
      make -s -f dv/acq_top_tb/build.mk ACQ_TOP_TB_RTL_ROOT="$dir" ACQ_TOP_TB_BUILD="$dir/obj" \
        ACQ_TOP_TB_JOBS="$jobs" acq_top_tb
      ;;
    lock_tb)
      make -s -f dv/lock_tb/build.mk LOCK_TB_RTL_ROOT="$dir" LOCK_TB_BUILD="$dir/obj" LOCK_TB_JOBS="$jobs" lock_tb
      ;;
    fe_tb)
      make -s -f dv/fe_tb/build.mk FE_TB_RTL_ROOT="$dir" FE_TB_BUILD="$dir/obj" FE_TB_JOBS="$jobs" fe_tb
      ;;
    *)
      return 1
      ;;
  esac
}

# Command line of one test on a build
bench_command() {
  local suite=$1 dir=$2 name=$3
  case $suite in
    tb) echo "$dir/obj/cg_tb $name 1" ;;
    engine_tb) echo "$dir/obj/Vtb_engine +verilator+rand+reset+2 $name" ;;
    tlp_tb) echo "$dir/obj/Vtb_tlp +verilator+rand+reset+2 $name" ;;
    ctrl_tb) echo "$dir/obj/Vtb_ctrl +verilator+rand+reset+2 +verilator+quiet" ;;
    acq_tb) echo "$dir/obj/Vtb_acq +verilator+rand+reset+2 $name" ;;
    acq_top_tb) echo "$dir/obj/Vtb_acq_top +verilator+rand+reset+2 $name 1" ;;
    lock_tb) echo "$dir/obj/Vtb_lock +verilator+rand+reset+2 $name 1" ;;
    fe_tb) echo "$dir/obj/Vtb_fe_notch +verilator+rand+reset+2 +vectors=$dir/obj/$name.txt" ;;
  esac
}

# Plant one fault alone in its own copy
plant_alone() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 dir="$out/$1" moved
  copy_rtl "$dir"
  echo "$file" > "$dir/file"
  if ! moved=$(python3 "$root/scripts/mutants_apply.py" "$dir/$file" "$line" "$old" "$new"); then
    echo "gone" > "$dir/state"
    return 1
  fi
  [ -n "$moved" ] && echo "mutants: $id $moved of $file"
  echo "planted" > "$dir/state"
}

# Build a copy that holds one fault alone
build_alone() {
  local suite=$6 dir="$out/$1"
  plant_alone "$@" || return
  if build_bench "$suite" "$dir" 1 > "$dir/build.log" 2>&1; then
    echo "built" > "$dir/state"
  else
    echo "nobuild" > "$dir/state"
  fi
}

# Run one fault against its test, or prove it equivalent
run_mutant() {
  local id=$1 test=$2 dir=$3 select=$4 started=$(date +%s)
  local suite=${test%%/*} name=${test#*/} rc
  if [ "$(cat "$dir/state" 2>/dev/null)" = gone ]; then
    echo "GONE $id line no longer holds the drawn text"
    return
  fi
  case $suite in
    waived)
      echo "WAIVED $id: $(grep -P "^$id\t" "$root/dv/mutants/waivers.tsv" | cut -f2)"
      return
      ;;
    eqy)
      local filelist=rtl/cg_top.f
      case $(cat "$dir/file") in rtl/tlp/*) filelist=rtl/tlp/tlp_elab.f ;; esac
      if (cd "$root" && scripts/mutants_eqy.sh "$dir" "$name" "$filelist"); then
        echo "EQUIVALENT $id proved by eqy on $name ($(($(date +%s) - started)) s)"
      else
        echo "SURVIVED $id not proved equivalent on $name"
      fi
      return
      ;;
    prove)
      if (cd "$root" && scripts/mutants_prove.sh "$dir" "$name" > "$dir/prove.log" 2>&1); then
        echo "EQUIVALENT $id proved by SymbiYosys on $name ($(($(date +%s) - started)) s)"
      else
        echo "SURVIVED $id not proved equivalent on $name, see $dir/prove"
      fi
      return
      ;;
  esac

  if [ -n "$select" ] && grep -qx "$test" "$out/control_failed"; then
    echo "BROKEN $id: the shared $suite copy fails $test with no fault selected"
    return
  fi
  case $(cat "$dir/state" 2>/dev/null) in
    built) ;;
    gone)
      echo "GONE $id line no longer holds the drawn text"
      return
      ;;
    *)
      echo "NOBUILD $id"
      return
      ;;
  esac

  # A failing test or a watchdog stop kills the mutant; a wall-clock stop does not
  local log="$out/$id.run.log"
  timeout "${MUTANT_TIMEOUT:-1200}" $(bench_command "$suite" "$dir" "$name") $select > "$log" 2>&1
  rc=$?
  local timing="($(($(date +%s) - started)) s)"
  if [ $rc -eq 124 ]; then
    echo "TIMEOUT $id $timing"
  elif [ $rc -ne 0 ] || ! tail -5 "$log" | grep -Eq '^[0-9]+ passed, 0 failed'; then
    echo "KILLED $id by $test $timing"
  else
    echo "SURVIVED $id against $test $timing"
  fi
}
export -f copy_rtl build_bench bench_command plant_alone build_alone run_mutant
export root out

# Pick the rows to run
echo "mutants: running rows marked '$only' from $table with $jobs jobs"
stage_start=$(date +%s)
awk -F'\t' -v only="$only" '
  /^#/ || NF < 9 { next }
  only == "all" || $9 == "yes" { printf "%s\t%s\t%s\t%s\t%s\t%s\n", $1, $4, $5, $6, $7, $8 }
' "$table" > "$out/rows.tsv"
count=$(wc -l < "$out/rows.tsv")
if [ "$count" -eq 0 ]; then
  echo "mutants: FAIL no rows selected"
  exit 1
fi

# Plant the faults of each testbench in one shared copy
# Each fault sits behind its own select, so one build serves them all and a
# run with +mutant=N sees the original RTL except for fault N.
: > "$out/plan.tsv"
for suite in tb engine_tb tlp_tb ctrl_tb lock_tb acq_tb acq_top_tb fe_tb; do
  awk -F'\t' -v suite="$suite" '$6 ~ "^" suite "/"' "$out/rows.tsv" | cut -f1-5 > "$out/$suite.rows"
  [ -s "$out/$suite.rows" ] || continue
  copy_rtl "$out/shared_$suite"
  python3 scripts/mutants_schema.py "$out/shared_$suite" < "$out/$suite.rows" > "$out/$suite.planted"
  while read -r verdict id line; do
    case $verdict in
      planted) echo "mutants: $id planted in the shared $suite copy at line $line" ;;
      alone) echo "mutants: $id built alone, its line cannot carry a select" ;;
    esac
  done < "$out/$suite.planted"
done

# Start the proofs beside the builds, because they need no testbench
# The longest proof takes minutes of one core, which would otherwise come
# after the last build and lengthen the stage. Every xargs here takes -r,
# because a table of a few rows may have no proof or no test, and xargs
# would then run the command once with no row.
awk -F'\t' '$6 ~ /^(eqy|prove|waived)\//' "$out/rows.tsv" > "$out/proof_rows.tsv"
while IFS=$'\t' read -r id file line old new test; do
  case $test in waived/*) ;; *) plant_alone "$id" "$file" "$line" "$old" "$new" >&2 ;; esac
  printf '%s\0%s\0%s\0%s\0' "$id" "$test" "$out/$id" ""
done < "$out/proof_rows.tsv" | xargs -0 -r -n 4 -P "${PROOF_JOBS:-$jobs}" bash -c 'run_mutant "$@"' _ \
  > "$out/proof_results.txt" &
proof_pid=$!

# Build the shared copies and the lone faults side by side, largest first
build_start=$(date +%s)
build_list() {
  for suite in tb engine_tb tlp_tb ctrl_tb lock_tb acq_tb acq_top_tb fe_tb; do
    [ -d "$out/shared_$suite" ] && printf '%s\n' "shared $suite"
  done
  while IFS=$'\t' read -r id file line old new test; do
    case $test in
      tb/* | engine_tb/* | tlp_tb/* | ctrl_tb/* | lock_tb/* | acq_tb/* | acq_top_tb/* | fe_tb/*)
        suite=${test%%/*}
        grep -q "^planted $id " "$out/$suite.planted" || printf '%s\n' "alone $id"
        ;;
    esac
  done < "$out/rows.tsv"
}
build_one() {
  local kind=$1 what=$2 started=$(date +%s)
  if [ "$kind" = shared ]; then
    if build_bench "$what" "$out/shared_$what" "$shared_jobs" > "$out/shared_$what/build.log" 2>&1; then
      echo "built" > "$out/shared_$what/state"
      echo "mutants: built the shared $what copy in $(($(date +%s) - started)) s"
    else
      echo "nobuild" > "$out/shared_$what/state"
      echo "mutants: FAIL build of the shared $what copy, see $out/shared_$what/build.log"
    fi
  else
    IFS=$'\t' read -r id file line old new test < <(grep -P "^$what\t" "$out/rows.tsv")
    build_alone "$id" "$file" "$line" "$old" "$new" "${test%%/*}"
    echo "mutants: built $id alone in $(($(date +%s) - started)) s"
  fi
}
export -f build_one
export shared_jobs=$(( jobs > 2 ? jobs / 2 : 1 ))
build_list | xargs -r -P "$jobs" -L 1 bash -c 'build_one "$0" "$1"'
echo "mutants: builds done in $(($(date +%s) - build_start)) s"
if [ -n "${OBJCACHE:-}" ]; then
  ccache --print-stats | awk '
    $1 == "direct_cache_hit" || $1 == "preprocessed_cache_hit" { hit += $2 }
    $1 == "cache_miss" { miss = $2 }
    END { printf "mutants: compiler cache %d hits and %d misses in the builds\n", hit, miss }'
fi

# Run each test once on its shared copy with no fault selected
# A shared copy that fails here would make every fault in it look killed.
: > "$out/control_failed"
for suite in tb engine_tb tlp_tb lock_tb acq_tb acq_top_tb fe_tb; do
  [ "$(cat "$out/shared_$suite/state" 2>/dev/null)" = built ] || continue
  while read -r verdict id rest; do
    [ "$verdict" = planted ] && awk -F'\t' -v id="$id" '$1 == id { print $6 }' "$out/rows.tsv"
  done < "$out/$suite.planted"
done | sort -u > "$out/controls.txt"
control_one() {
  local test=$1 suite=${1%%/*} log="$out/control.${1//\//.}.log"
  if timeout "${MUTANT_TIMEOUT:-1200}" $(bench_command "$suite" "$out/shared_$suite" "${test#*/}") > "$log" 2>&1 \
    && tail -5 "$log" | grep -Eq '^[0-9]+ passed, 0 failed'; then
    echo "mutants: control $test passed on the shared copy"
  else
    echo "mutants: FAIL control $test on the shared copy, see $log"
    echo "$test" >> "$out/control_failed"
  fi
}
export -f control_one
xargs -r -P "$jobs" -L 1 bash -c 'control_one "$0"' < "$out/controls.txt"

# Run every row, each against its own test
while IFS=$'\t' read -r id file line old new test; do
  suite=${test%%/*}
  dir="$out/$id"
  select=""
  case $suite in
    tb | engine_tb | tlp_tb | ctrl_tb | lock_tb | acq_tb | acq_top_tb | fe_tb)
      if grep -q "^planted $id " "$out/$suite.planted"; then
        dir="$out/shared_$suite"
        select="+mutant=$((10#${id#M}))"
      fi
      ;;
    prove | eqy | waived)
      continue
      ;;
  esac
  printf '%s\0%s\0%s\0%s\0' "$id" "$test" "$dir" "$select"
done < "$out/rows.tsv" | xargs -0 -r -n 4 -P "$jobs" bash -c 'run_mutant "$@"' _ | tee "$out/results.txt"

# Collect the proofs
wait "$proof_pid"
tee -a "$out/results.txt" < "$out/proof_results.txt"

# Summarize
killed=$(grep -c '^KILLED' "$out/results.txt" || true)
equivalent=$(grep -c '^EQUIVALENT' "$out/results.txt" || true)
waived=$(grep -c '^WAIVED' "$out/results.txt" || true)
other=$((count - killed - equivalent - waived))
grep -v '^KILLED\|^EQUIVALENT\|^WAIVED' "$out/results.txt" | sed 's/^/mutants: not killed: /' || true
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, of $count, in $(($(date +%s) - stage_start)) s"
killed=$((killed + equivalent + waived))
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
