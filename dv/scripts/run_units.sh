#!/usr/bin/env bash
# Run unit testbenches and summarize
set -u
out=$1
seed=$2
shift 2
mkdir -p "$out"
passed=0
failed=0
for unit in "$@"; do
  # Take the unit's own seed list where the caller gives one
  list_name="UNIT_SEEDS_$unit"
  seeds=${!list_name:-$seed}
  for run_seed in $seeds; do
    log="$out/$unit.log"
    [ "$seeds" = "$run_seed" ] || log="$out/$unit.seed$run_seed.log"
    echo "unit: $unit (seed $run_seed)"
    # Run from the repository root so file lists resolve
    if $SIM -f "dv/unit/$unit/files.f" $SIM_TOP "tb_$unit" $SIM_SEED "$run_seed" "+SEED=$run_seed" \
      >"$log" 2>&1 && grep -Eq '^[0-9]+ passed, 0 failed' "$log"; then
      echo "unit: $unit passed at seed $run_seed ($(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1))"
      passed=$((passed + 1))
    else
      echo "unit: $unit FAILED at seed $run_seed, last lines of $log:"
      tail -n 15 "$log"
      failed=$((failed + 1))
    fi
  done
done
echo "units: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
