#!/usr/bin/env bash
# Report throughput over the measurement window
#
# throughput.sh RUN_DIR                 runs every pair, both harts against the target
# throughput.sh ipc RUN_DIR TEST...     reports runs of hart 0 alone
# throughput.sh loss RUN_DIR TEST...    prints the cycle accounting of each run
set -u

# Print the window's cycle accounting of one run, both harts side by side
loss_table() {
  local test=$1 log=$2
  if ! grep -q '^window loss: ' "$log" 2>/dev/null; then
    echo "  $test: no cycle accounting, see $log"
    return 1
  fi
  echo "  $test ($(cat "${log%.log}.result" 2>/dev/null || echo FAIL))"
  printf "    %-40s %9s %9s\n" "" "hart 0" "hart 1"
  sed -n 's/^window loss: \([0-9]*\) \([0-9]*\) \(.*\)$/\1 \2 \3/p' "$log" |
    while read -r hart0 hart1 name; do
      printf "    %-40s %9s %9s\n" "$name" "$hart0" "$hart1"
    done
}

if [ "${1:-}" = loss ]; then
  run_dir=$2
  shift 2
  echo "throughput: cycle accounting over the window"
  broken=0
  for test in "$@"; do
    loss_table "$test" "$run_dir/$test.log" || broken=$((broken + 1))
    [ "$(cat "$run_dir/$test.result" 2>/dev/null)" = PASS ] || broken=$((broken + 1))
  done
  if [ $broken -ne 0 ]; then
    echo "throughput: $broken runs failed or gave no accounting"
    exit 1
  fi
  exit 0
fi
if [ $# -eq 1 ]; then
  mode=split
  run_dir=$1
  echo "throughput: running every pair of kernels"
  ${MAKE:-make} --no-print-directory throughput-runs
  set -- $(${MAKE:-make} --no-print-directory -s print-throughput-tests)
else
  mode=$1
  run_dir=$2
  shift 2
fi
target=1.5
missed=()
broken=0

if [ "$mode" = split ]; then
  echo "throughput: split mode, both harts over the window, target $target IPC per pair"
else
  echo "throughput: single thread, hart 1 idle, hart 0 over the window"
fi
printf "  %-22s %-6s %8s %9s %7s\n" run result cycles retired IPC

for test in "$@"; do
  log="$run_dir/$test.log"
  result=$(cat "$run_dir/$test.result" 2>/dev/null || echo FAIL)
  line=$(grep -m1 '^window: .* cycles, .* retired' "$log" 2>/dev/null)
  if [ "$mode" = split ]; then
    figures=$(echo "$line" | sed -n 's/^window: \([0-9]*\) cycles, \([0-9]*\) retired, IPC \([0-9.]*\)$/\1 \2 \3/p')
  else
    cycles=$(echo "$line" | sed -n 's/^window: \([0-9]*\) cycles.*/\1/p')
    hart=$(grep -m1 '^window hart 0: .* retired, IPC' "$log" 2>/dev/null |
      sed -n 's/^window hart 0: \([0-9]*\) retired, IPC \([0-9.]*\),.*/\1 \2/p')
    figures=$([ -n "$cycles" ] && [ -n "$hart" ] && echo "$cycles $hart")
  fi
  if [ -z "$figures" ]; then
    printf "  %-22s %-6s %8s %9s %7s  no window figures, see %s\n" "$test" "$result" - - - "$log"
    broken=$((broken + 1))
    continue
  fi
  read -r cycles retired ipc <<< "$figures"
  note=""
  if [ "$result" != PASS ]; then
    note="  run failed, see $log"
    broken=$((broken + 1))
  elif [ "$mode" = split ] && ! awk -v ipc="$ipc" -v target="$target" 'BEGIN { exit !(ipc >= target) }'; then
    note="  below target"
    missed+=("$test")
  fi
  printf "  %-22s %-6s %8s %9s %7s%s\n" "$test" "$result" "$cycles" "$retired" "$ipc" "$note"
done

# A missed target is a known issue, a run that failed or gave no figure is not
if [ "$mode" = split ]; then
  if [ ${#missed[@]} -eq 0 ]; then
    echo "throughput: every pair met $target IPC"
  else
    echo "throughput: ${#missed[@]} pairs below $target IPC (known issue): ${missed[*]}"
  fi
fi
if [ $broken -ne 0 ]; then
  echo "throughput: $broken runs failed or gave no figure"
  exit 1
fi
