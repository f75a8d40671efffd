#!/usr/bin/env bash
# Apply each listed mutant to a copy of the tree and run its catching test
set -u
out=$1
table=$2
units_file=$3
export waivers=dv/mutants/waivers.tsv

# Refuse to run without the simulator and its options, which would make
# every mutant look killed
if [ -z "${SIM:-}" ] || ! command -v ${SIM%% *} >/dev/null || [ -z "${SIM_TOP:-}" ] ||
  [ -z "${SIM_SEED:-}" ]; then
  echo "mutants: the simulator command or its options (SIM, SIM_TOP, SIM_SEED) are not set"
  echo "mutants: 0 passed, 1 failed"
  exit 1
fi
mkdir -p "$out"
out=$(cd "$out" && pwd)
export out

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local copy="$out/$id" log="$out/$id.log" status
  rm -rf "$copy"
  mkdir -p "$copy"
  # Copy every folder a test may read, leaving out the build folder
  for item in *; do
    [ "$item" = build ] || cp -r "$item" "$copy/"
  done

  # Check the drawn line is still there before changing it
  if [ "$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')" != "$old" ]; then
    echo "mutant $id: line $file:$line no longer matches the table" | tee "$out/$id.result"
    rm -rf "$copy"
    return
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  if [ "$test" = "top" ]; then
    (cd "$copy" && make -s top-smoke BUILD="$copy/build") >"$log" 2>&1
    status=$?
  else
    (cd "$copy" && $SIM -f "dv/unit/$test/files.f" $SIM_TOP "tb_$test" $SIM_SEED 1 +SEED=1) >"$log" 2>&1
    status=$?
    [ "$status" -eq 0 ] && ! grep -Eq '^[0-9]+ passed, 0 failed' "$log" && status=1
  fi
  if [ "$status" -eq 126 ] || [ "$status" -eq 127 ]; then
    echo "mutant $id ($file:$line): its test could not be started, which is no kill" | tee "$out/$id.result"
  # A diagnostic of the compiler or the simulator's build means no test ran
  elif [ "$status" -ne 0 ] && { grep -Eqi "syntax error|compil.*error|elaborat.*error|parse error" "$log" ||
    grep -Eq "^[A-Za-z_-]+: error:|^[^ :]+:[0-9]+(:[0-9]+)?: (fatal )?error:" "$log"; }; then
    echo "mutant $id ($file:$line): does not build, which is no kill" | tee "$out/$id.result"
  elif [ "$status" -ne 0 ]; then
    echo "mutant $id ($file:$line): killed by $test" | tee "$out/$id.result"
  elif [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
    echo "mutant $id ($file:$line): survived, waived: $(grep "^$id	" "$waivers" | cut -f2)" | tee "$out/$id.result"
  elif [ -x "dv/mutants/equivalent/$id/run.sh" ]; then
    # A survivor with a proof counts only if the proof passes now
    if bash "dv/mutants/equivalent/$id/run.sh" "$out/$id.proof" >"$out/$id.proof.log" 2>&1 \
      && grep -qx "$id: equivalent" "$out/$id.proof.log"; then
      echo "mutant $id ($file:$line): survived, proved equivalent" | tee "$out/$id.result"
    else
      echo "mutant $id ($file:$line): SURVIVED $test, its equivalence proof failed" | tee "$out/$id.result"
    fi
  else
    echo "mutant $id ($file:$line): SURVIVED $test" | tee "$out/$id.result"
  fi
  rm -rf "$copy"
}
export -f run_one

if [ ! -s "$units_file" ]; then
  echo "mutants: no unit has joined yet"
  echo "mutants: 0 passed, 0 failed"
  exit 0
fi

# Run the rows of joined units in parallel
rm -f "$out"/*.result
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id file line unit class test old new; do
  grep -qx "$unit" "$units_file" && printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -r -n 6 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'run_one "$@"' _

killed=$(cat "$out"/*.result 2>/dev/null | grep -c "killed by\|waived\|proved equivalent")
survived=$(cat "$out"/*.result 2>/dev/null | grep -vc "killed by\|waived\|proved equivalent")
waived=$(cat "$out"/*.result 2>/dev/null | grep -c "waived")
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived waived, more than the two allowed"
  survived=$((survived + waived - 2))
fi
echo "mutants: $killed passed, $survived failed"
[ "$survived" -eq 0 ]
