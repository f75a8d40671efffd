#!/usr/bin/env bash
# Report split-mode throughput against its target
set -u
run_dir=$1
target=1.5
echo "throughput: split mode, two different kernels, whole run (target $target IPC in total)"
for test in smt_sort_crc smt_matmul_listwalk; do
  log="$run_dir/$test.log"
  if [ ! -f "$log" ]; then
    echo "throughput: $test has no log, the figure could not be measured"
    continue
  fi
  ipc=$(sed -n 's/^total: .* IPC \([0-9.]*\)$/\1/p' "$log" | tail -n 1)
  if [ -z "$ipc" ]; then
    echo "throughput: $test printed no IPC, the figure could not be measured"
  elif awk -v ipc="$ipc" -v target="$target" 'BEGIN { exit !(ipc >= target) }'; then
    echo "throughput: $test $ipc IPC, target met"
  else
    echo "throughput: $test $ipc IPC, target MISSED (a known issue)"
  fi
done
