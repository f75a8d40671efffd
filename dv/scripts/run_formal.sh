#!/usr/bin/env bash
# Run formal proofs and summarize
set -u
mode=$1
out=$2
known=$3
shift 3
mkdir -p "$out"

# Look up the reason of a known failing proof, from rows of proof and reason
known_reason() {
  [ -f "$known" ] && awk -F'\t' -v proof="$1" '$1 == proof { print $2 }' "$known"
}

# Run one proof and count it only when the solver ran to PASS. A second
# argument names a script outside the proof's own file, and FORMAL_CPU_LIMIT
# caps the processor seconds of each process of the run.
run_proof() {
  local proof=$1 script=${2:-dv/formal/$1/$1.sby} log="$out/$1.log" start status verdict
  echo "formal: $proof"
  start=$(date +%s)
  if [ ! -f "$script" ]; then
    echo "formal: $proof FAILED, $script is missing"
    echo FAIL > "$out/$proof.result"
    return
  fi
  rm -f "$out/$proof.cpu"
  (
    [ -n "${FORMAL_CPU_LIMIT:-}" ] && ulimit -t "$FORMAL_CPU_LIMIT"
    timeout "${FORMAL_TIMEOUT:-900}" sby -f -d "$out/$proof" "$script"
    code=$?
    # Sum the user and system time of every finished child of this shell.
    # The builtin writes to a file, because in a pipe it would run in a
    # child of its own, which has no children.
    times > "$out/$proof.times"
    awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); sum += part[1] * 60 + part[2] }
                   printf "%.0f\n", sum }' "$out/$proof.times" > "$out/$proof.cpu"
    exit $code
  ) >"$log" 2>&1
  status=$?
  verdict=$(cut -d' ' -f1 "$out/$proof/status" 2>/dev/null)
  spent="$(($(date +%s) - start)) s ($(cat "$out/$proof.cpu" 2>/dev/null || echo unknown) s processor)"
  if [ "$status" -eq 0 ] && [ "$verdict" = "PASS" ]; then
    echo "formal: $proof passed in $spent"
    echo PASS > "$out/$proof.result"
  else
    [ "$status" -eq 124 ] && verdict="time-out"
    echo "formal: $proof FAILED in $spent (exit $status, status ${verdict:-none}), last lines of $log:"
    tail -n 12 "$log"
    echo FAIL > "$out/$proof.result"
  fi
}

case $mode in
  run)
    run_proof "$@"
    ;;
  summary)
    passed=0
    failed=0
    known_failed=0
    if [ "$#" -eq 0 ]; then
      echo "formal: no proofs found under dv/formal"
      echo "formal: 0 passed, 1 failed"
      exit 1
    fi

    # Count a known issue apart, and name one that now passes
    echo "formal summary:"
    for proof in "$@"; do
      result=$(cat "$out/$proof.result" 2>/dev/null || echo FAIL)
      reason=$(known_reason "$proof")
      note=""
      if [ -n "$reason" ] && [ "$result" = PASS ]; then
        note=" (listed as a known issue, which can be taken off the list)"
      elif [ -n "$reason" ]; then
        note=" (known issue: $reason)"
      fi
      printf "  %-16s %s%s\n" "$proof" "$result" "$note"
      if [ "$result" = PASS ]; then
        passed=$((passed + 1))
      elif [ -n "$reason" ]; then
        known_failed=$((known_failed + 1))
      else
        failed=$((failed + 1))
      fi
    done
    echo "logs in $out"
    echo "formal: $known_failed known issues failed, as $known lists"
    echo "formal: $passed passed, $failed failed"
    [ "$failed" -eq 0 ]
    ;;
  *)
    echo "run_formal.sh: unknown mode $mode"
    exit 1
    ;;
esac
