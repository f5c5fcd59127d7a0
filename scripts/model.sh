#!/usr/bin/env bash
# Check the Murphi protocol models with Rumur
set -uo pipefail

out=${OUT:-build/model_check}
mkdir -p "$out"
status=0
passed=0
failed=0

for model in dv/murphi/*.m; do
  name=$(basename "$model" .m)
  echo "model: checking $name"

  # Generate and compile the checker
  if ! rumur --output "$out/$name.c" "$model" > "$out/$name.rumur.log" 2>&1; then
    echo "model: FAIL $name, rumur stopped"
    tail -5 "$out/$name.rumur.log"
    failed=$((failed + 1))
    continue
  fi
  if ! cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "model: FAIL $name, checker did not compile"
    tail -5 "$out/$name.cc.log"
    failed=$((failed + 1))
    continue
  fi

  # Run it for at most five minutes
  timeout 300 "$out/$name" --threads 2 > "$out/$name.log" 2>&1
  if grep -q "No error found" "$out/$name.log"; then
    echo "model: PASS $name, $(grep -E 'states, .* rules fired' "$out/$name.log" | sed 's/^[[:space:]]*//')"
    passed=$((passed + 1))
  else
    echo "model: FAIL $name"
    grep -E "failed|error|Deadlock" "$out/$name.log" | head -5
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] || status=1
exit $status
