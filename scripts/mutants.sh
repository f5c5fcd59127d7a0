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
mkdir -p "$out"

if [ ! -f "$table" ]; then
  echo "mutants: FAIL table $table missing"
  exit 1
fi

# Build and run one mutant in its own copy
run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir="$out/$id" suite=${test%%/*} name=${test#*/}
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$dir/"

  # Report a waived row without running it
  if [ "$suite" = waived ]; then
    echo "WAIVED $id: $(grep -P "^$id\t" "$root/dv/mutants/waivers.tsv" | cut -f2)"
    return
  fi

  # Plant the fault on its line, refusing a line that changed
  if ! python3 "$root/scripts/mutants_apply.py" "$dir/$file" "$line" "$old" "$new"; then
    echo "GONE $id line no longer holds the drawn text"
    return
  fi

  # Build the suite that holds the test
  local bin rc
  export CCACHE_BASEDIR="$dir"
  case $suite in
    engine_tb)
      make -s -C "$dir" -f dv/engine_tb/build.mk ENGINE_TB_BUILD="$dir/obj" ENGINE_TB_JOBS=1 engine_tb \
        > "$dir/build.log" 2>&1
      rc=$?
      bin="$dir/obj/Vtb_engine +verilator+rand+reset+2 $name"
      ;;
    tb)
      make -s -C "$dir" -f dv/tb/Makefile ROOT="$dir" BUILD="$dir/obj" BUILD_JOBS=1 build > "$dir/build.log" 2>&1
      rc=$?
      bin="$dir/obj/cg_tb $name 1"
      ;;
    eqy)
      local filelist=rtl/cg_top.f
      case $file in rtl/tlp/*) filelist=rtl/tlp/tlp_elab.f ;; esac
      if (cd "$root" && scripts/mutants_eqy.sh "$dir" "$name" "$filelist"); then
        echo "EQUIVALENT $id proved by eqy on $name"
      else
        echo "SURVIVED $id not proved equivalent on $name"
      fi
      return
      ;;
    tlp_tb)
      make -s -C "$dir" -f dv/tlp_tb/build.mk TLP_TB_BUILD="$dir/obj" TLP_TB_JOBS=1 tlp_tb > "$dir/build.log" 2>&1
      rc=$?
      bin="$dir/obj/Vtb_tlp +verilator+rand+reset+2 $name"
      ;;
    *)
      echo "NOBUILD $id unknown suite $suite"
      return
      ;;
  esac
  if [ $rc -ne 0 ]; then
    echo "NOBUILD $id"
    return
  fi

  # A failing test or a watchdog stop kills the mutant; a wall-clock stop does not
  timeout "${MUTANT_TIMEOUT:-1200}" $bin > "$dir/run.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "TIMEOUT $id"
  elif [ $rc -ne 0 ] || ! tail -5 "$dir/run.log" | grep -Eq '^[0-9]+ passed, 0 failed'; then
    echo "KILLED $id by $test"
    rm -rf "$dir/obj"
  else
    echo "SURVIVED $id against $test"
  fi
}
export -f run_mutant
export root out

# Share compiled objects between the copies, which differ in one line
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR="$out/ccache" CCACHE_NOHASHDIR=true
fi

# Pick the rows to run
echo "mutants: running rows marked '$only' from $table with $jobs jobs"
awk -F'\t' -v only="$only" '
  /^#/ || NF < 9 { next }
  only == "all" || $9 == "yes" { printf "%s\t%s\t%s\t%s\t%s\t%s\n", $1, $4, $5, $6, $7, $8 }
' "$table" > "$out/rows.tsv"
count=$(wc -l < "$out/rows.tsv")
if [ "$count" -eq 0 ]; then
  echo "mutants: FAIL no rows selected"
  exit 1
fi

while IFS=$'\t' read -r id file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done < "$out/rows.tsv" | xargs -0 -n 6 -P "$jobs" bash -c 'run_mutant "$@"' _ | tee "$out/results.txt"

# Summarize
killed=$(grep -c '^KILLED' "$out/results.txt" || true)
equivalent=$(grep -c '^EQUIVALENT' "$out/results.txt" || true)
waived=$(grep -c '^WAIVED' "$out/results.txt" || true)
other=$((count - killed - equivalent - waived))
grep -v '^KILLED\|^EQUIVALENT\|^WAIVED' "$out/results.txt" | sed 's/^/mutants: not killed: /' || true
echo "mutants: $killed killed, $equivalent proved equivalent, $waived waived, of $count"
killed=$((killed + equivalent + waived))
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
