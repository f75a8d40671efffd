#!/usr/bin/env bash
# Check the protocol models
set -u
out=$1
mkdir -p "$out"

# Checker threads, all hardware threads unless MODEL_THREADS is set
threads=${MODEL_THREADS:-0}
passed=0
failed=0
for model in dv/murphi/*.m; do
  name=$(basename "$model" .m)
  echo "model: $name"
  if ! rumur --deadlock-detection stuck --threads "$threads" --output "$out/$name.c" "$model" >"$out/$name.gen.log" 2>&1 \
    || ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    echo "model: $name did not build"
    failed=$((failed + 1))
    continue
  fi
  # A model that runs past five minutes has to be cut down
  if timeout 300 "$out/$name" >"$out/$name.log" 2>&1 && grep -q "No error found" "$out/$name.log"; then
    echo "model: $name $(grep -E 'states, [0-9]+ rules fired' "$out/$name.log" | tail -n 1 | tr -s ' \t' ' ')"
    passed=$((passed + 1))
  else
    echo "model: $name FAILED, see $out/$name.log"
    grep -A3 "error trace for the error" "$out/$name.log"
    failed=$((failed + 1))
  fi
done

# Check that each faulted copy of a model reports its error
for fault in dv/murphi/faults/*/*.patch; do
  [ -e "$fault" ] || continue
  model=$(basename "$(dirname "$fault")")
  name=$model.$(basename "$fault" .patch)
  echo "fault: $name"
  if ! patch -s -o "$out/$name.m" "dv/murphi/$model.m" "$fault" >"$out/$name.patch.log" 2>&1 \
    || ! rumur --deadlock-detection stuck --threads "$threads" --output "$out/$name.c" "$out/$name.m" >"$out/$name.gen.log" 2>&1 \
    || ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    echo "fault: $name did not build"
    failed=$((failed + 1))
    continue
  fi
  expected=$(sed -n 's/^Expected error: //p' "$fault" | head -n 1)
  timeout 300 "$out/$name" >"$out/$name.log" 2>&1
  status=$?
  found=$(grep -A2 "error trace for the error" "$out/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ "$status" -ne 0 ] && [ "$status" -ne 124 ] && [ -n "$found" ] && [ "$found" = "${expected:-$found}" ]; then
    echo "fault: $name found: $found"
    passed=$((passed + 1))
  else
    echo "fault: $name MISSED (expected: ${expected:-any error}, got: ${found:-none}), see $out/$name.log"
    failed=$((failed + 1))
  fi
done

echo "checks: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
