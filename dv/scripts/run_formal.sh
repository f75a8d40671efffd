#!/usr/bin/env bash
# Run every formal proof and summarize
set -u
out=$1
shift
mkdir -p "$out"
passed=0
failed=0
if [ "$#" -eq 0 ]; then
  echo "formal: no proofs found under dv/formal"
  echo "formal: 0 passed, 1 failed"
  exit 1
fi
for proof in "$@"; do
  script="dv/formal/$proof/$proof.sby"
  log="$out/$proof.log"
  echo "formal: $proof"
  start=$(date +%s)
  if [ ! -f "$script" ]; then
    echo "formal: $proof FAILED, $script is missing"
    failed=$((failed + 1))
    continue
  fi

  # Count a proof only when the solver ran to PASS
  timeout "${FORMAL_TIMEOUT:-900}" sby -f -d "$out/$proof" "$script" >"$log" 2>&1
  status=$?
  verdict=$(cut -d' ' -f1 "$out/$proof/status" 2>/dev/null)
  if [ "$status" -eq 0 ] && [ "$verdict" = "PASS" ]; then
    echo "formal: $proof passed in $(($(date +%s) - start)) s"
    passed=$((passed + 1))
  else
    echo "formal: $proof FAILED (exit $status, status ${verdict:-none}), last lines of $log:"
    tail -n 12 "$log"
    failed=$((failed + 1))
  fi
done
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
