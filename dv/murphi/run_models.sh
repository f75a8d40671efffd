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
echo "models: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
