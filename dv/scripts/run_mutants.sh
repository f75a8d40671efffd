#!/usr/bin/env bash
# Apply each listed mutant to a copy of the tree and run its catching test
set -u
out=$1
table=$2
units_file=$3
waivers=dv/mutants/waivers.tsv
mkdir -p "$out"
killed=0
survived=0
if [ ! -s "$units_file" ]; then
  echo "mutants: no unit has joined yet"
  echo "mutants: 0 passed, 0 failed"
  exit 0
fi
while IFS=$'\t' read -r id file line unit class test old new; do
  case "$id" in id | \#*) continue ;; esac
  grep -qx "$unit" "$units_file" || continue
  copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools Makefile "$copy/"
  # Check the drawn line is still there before changing it
  if [ "$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')" != "$old" ]; then
    echo "mutant $id: line $file:$line no longer matches the table"
    survived=$((survived + 1))
    continue
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  if [ "$test" = "top" ]; then
    (cd "$copy" && make -s test-top-smoke >"../$id.log" 2>&1)
  else
    (cd "$copy" && $SIM -f "dv/unit/$test/files.f" $SIM_TOP "tb_$test" $SIM_SEED 1 +SEED=1 >"../$id.log" 2>&1 \
      && grep -Eq '^[0-9]+ passed, 0 failed' "../$id.log")
  fi
  status=$?
  if grep -Eqi "syntax error|compil.*error|elaborat.*error" "$out/$id.log" && [ "$status" -ne 0 ]; then
    echo "mutant $id ($file:$line): does not build, which is no kill"
    survived=$((survived + 1))
  elif [ "$status" -ne 0 ]; then
    echo "mutant $id ($file:$line): killed by $test"
    killed=$((killed + 1))
  elif [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
    echo "mutant $id ($file:$line): survived, waived ($(grep "^$id	" "$waivers" | cut -f2))"
    killed=$((killed + 1))
  else
    echo "mutant $id ($file:$line): SURVIVED $test"
    survived=$((survived + 1))
  fi
  rm -rf "$copy"
done <"$table"
echo "mutants: $killed passed, $survived failed"
[ "$survived" -eq 0 ]
