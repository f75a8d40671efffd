#!/usr/bin/env bash
# Time one CI suite
#
# Runs the command, then prints the suite's wall time and the processor time
# of every process it started and waited for.
set -u
name=$1
shift

# Convert the "1m2.500s" fields of the shell's times report to seconds
seconds() {
  local minutes=${1%%m*}
  local rest=${1#*m}
  awk -v m="$minutes" -v s="${rest%s}" 'BEGIN { printf "%.0f", 60 * m + s }'
}

echo "ci-time: $name started"
start=$(date +%s)
"$@"
status=$?
wall=$(($(date +%s) - start))

# Sum the user and system time of the finished children. The report goes
# through a file, because a subshell would report its own children.
report=$(mktemp)
times >"$report"
read -r user system < <(tail -n 1 "$report")
rm -f "$report"
processor=$(($(seconds "$user") + $(seconds "$system")))
echo "ci-time: $name ended with status $status after $wall s of wall time and $processor s of processor time"
exit "$status"
