#!/usr/bin/env bash
# Prove a mutant equivalent to the unchanged design
set -eu
here=$1
shift
id=$(basename "$here")
out=$1
row=$(grep -P "^$id\t" dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ file line _ _ _ old new <<<"$row"

# Stage the unchanged and the mutated sources
echo "$id: staging $file line $line"
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate"
for source in $(grep -o 'gold/[^ ]*\.sv' "$here/proof.ys" | sort -u); do
  cp "rtl/${source#gold/}" "$out/gold/"
  cp "rtl/${source#gold/}" "$out/gate/"
done
python3 - "$out/gate/$(basename "$file")" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if old not in lines[number - 1]:
    sys.exit("line no longer matches the table")
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
cp "$here/proof.ys" "$out/"

# Run the proof
echo "$id: running the equivalence proof"
cd "$out"
yosys -q -l proof.log proof.ys
echo "$id: equivalent"
