#!/usr/bin/env bash
# Prove mutant M20 equivalent to the unmodified load/store unit
set -eu
root=$(cd "$(dirname "$0")/../../../.." && pwd)
work=${1:?usage: run.sh BUILD_DIR}
mkdir -p "$work"
work=$(cd "$work" && pwd)
here=$(cd "$(dirname "$0")" && pwd)

# Copy the unit twice and mutate the gate copy
echo "m20: preparing gold and gate in $work"
rm -rf "$work/gold" "$work/gate" "$work/m20"
mkdir -p "$work/gold" "$work/gate"
for f in bsm_pkg bsm_lsu_pkg bsm_lsu_lq bsm_lsu_sq bsm_lsu_fwd bsm_lsu_ids bsm_lsu_lwp \
  bsm_lsu_order bsm_lsu_wb bsm_lsu; do
  cp "$root/rtl/$f.sv" "$work/gold/"
  cp "$root/rtl/$f.sv" "$work/gate/"
done
row=$(grep -P '^M20\t' "$root/dv/mutants/mutants.tsv")
line=$(echo "$row" | cut -f3)
old=$(echo "$row" | cut -f7)
new=$(echo "$row" | cut -f8)
python3 - "$work/gate/bsm_lsu.sv" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if old not in lines[number - 1]:
    sys.exit("m20: line %d no longer matches the table" % number)
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY

# Run the proof
echo "m20: running the equivalence check"
cd "$work"
eqy -j "$(nproc)" -f "$here/m20.eqy" -d m20
echo "m20: equivalent"
