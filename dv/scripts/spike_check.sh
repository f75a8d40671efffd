#!/bin/sh
# Reference model against Spike

set -eu

if [ $# -lt 1 ]; then
  echo "usage: spike_check.sh PROGRAM.elf [STEPS]" >&2
  exit 2
fi
elf=$1
steps=${2:-20000}
: "${SIM:?SIM must give the simulator command (see tools/tools.mk)}"
SIM_TOP=${SIM_TOP:---top}
SPIKE=${SPIKE:-spike}
work=${WORK:-build/spike_check}
name=$(basename "$elf" .elf)
mkdir -p "$work"

# Convert the program and find its entry and tohost
riscv64-unknown-elf-objcopy -O verilog "$elf" "$work/$name.hex"
entry=$(riscv64-unknown-elf-readelf -h "$elf" | awk '/Entry point/ { print $4 }')
tohost=$(riscv64-unknown-elf-nm "$elf" | awk '$3 == "tohost" { print $1 }')
echo "spike_check: $name, entry $entry, tohost ${tohost:-none}, at most $steps steps"

# Run the reference model
printf '%s\n' rtl/bsm_pkg.sv dv/tb/bsm_ref_pkg.sv dv/tb/bsm_ref_run.sv > "$work/files.f"
plusargs="+IMAGE=$work/$name.hex +BOOT0=${entry#0x} +STEPS=$steps +LOG=$work/$name.model.log"
if [ -n "$tohost" ]; then
  plusargs="$plusargs +TOHOST=$tohost"
fi
echo "spike_check: running the reference model"
# shellcheck disable=SC2086
$SIM -f "$work/files.f" $SIM_TOP bsm_ref_run $plusargs > "$work/$name.model.out" 2>&1 || {
  cat "$work/$name.model.out"
  echo "spike_check: the reference model run failed"
  exit 1
}

# Run Spike. Its boot ROM below 0x80000000 is dropped, and the counter reads
# and CSR write records are masked because the boot ROM and Spike's own CSRs
# make them differ by design.
# Spike's instruction limit also ends the run at the first trap, so a
# program with tohost runs under a time limit instead.
echo "spike_check: running Spike"
if [ -n "$tohost" ]; then
  limit=""
else
  limit="--instructions=$((steps + 5))"
fi
# shellcheck disable=SC2086
timeout 120 "$SPIKE" --isa=rv64ima_zicsr_zifencei_zicntr --priv=mu --log-commits $limit \
  "$elf" 2> "$work/$name.spike.raw" > /dev/null || true

normalize() {
  awk '
    $1 != "core" { next }
    {
      pc = substr($4, 3); if (length(pc) == 16 && substr(pc, 1, 8) == "00000000" && substr(pc, 9, 1) < "8") next
      line = $0
      gsub(/ c[0-9]+_[a-z0-9]+ 0x[0-9a-f]+/, "", line)
      instr = substr($5, 4, 8)
      csr = substr(instr, 1, 3); funct3 = substr(instr, 6, 1); opcode = substr(instr, 7, 2)
      if (opcode == "73" && funct3 != "0" && funct3 != "4" && (csr == "b00" || csr == "b02" || csr == "c00" || csr == "c02"))
        sub(/ 0x[0-9a-f]+$/, " 0xCOUNTER", line)
      print line
    }' "$1"
}

normalize "$work/$name.model.log" > "$work/$name.model.norm"
normalize "$work/$name.spike.raw" > "$work/$name.spike.norm"
count=$(wc -l < "$work/$name.model.norm")
head -n "$count" "$work/$name.spike.norm" > "$work/$name.spike.cut"

if [ "$count" -eq 0 ]; then
  echo "spike_check: the reference model retired nothing"
  echo "0 passed, 1 failed"
  exit 1
fi
if diff "$work/$name.spike.cut" "$work/$name.model.norm" > "$work/$name.diff"; then
  echo "spike_check: $name, $count retirements match"
  echo "1 passed, 0 failed"
else
  head -n 20 "$work/$name.diff"
  echo "spike_check: $name differs, see $work/$name.diff"
  echo "0 passed, 1 failed"
  exit 1
fi
