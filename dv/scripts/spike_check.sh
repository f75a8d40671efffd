#!/bin/sh
# Reference model against Spike

set -eu

if [ $# -lt 1 ]; then
  echo "usage: spike_check.sh PROGRAM.elf [HART] [STEPS]" >&2
  exit 2
fi
elf=$1
hart=${2:-0}
steps=${3:-1000000}
: "${SIM:?SIM must give the simulator command (see tools/tools.mk)}"
SIM_TOP=${SIM_TOP:---top}
SPIKE=${SPIKE:-spike}
SPIKE_TIMEOUT=${SPIKE_TIMEOUT:-60}
work=${WORK:-build/spike_check}
name=$(basename "$elf" .elf).hart$hart
mkdir -p "$work"

symbol() {
  riscv64-unknown-elf-nm "$1" | awk -v name="$2" '$3 == name { print $1 }'
}

# Stop at the program's tohost, or else at the hart's exit register. Spike
# finds its tohost and fromhost by symbol, so these are added to a copy.
# fromhost is placed in an unused word of the device region.
tohost=$(symbol "$elf" tohost)
run_elf=$elf
if [ -z "$tohost" ]; then
  tohost=$(printf '%016x' $((0x10000000 + 8 * hart)))
  run_elf=$work/$name.elf
  riscv64-unknown-elf-objcopy --add-symbol "tohost=0x$tohost" --add-symbol fromhost=0x10000ff8 \
    "$elf" "$run_elf"
fi

# Find the hart's entry and convert the program
if [ "$hart" -eq 0 ]; then
  entry=$(riscv64-unknown-elf-readelf -h "$elf" | awk '/Entry point/ { sub(/^0x/, "", $4); print $4 }')
else
  entry=$(symbol "$elf" "_start$hart")
fi
if [ -z "$entry" ]; then
  echo "spike_check: $name, no entry for hart $hart"
  echo "0 passed, 1 failed"
  exit 1
fi
riscv64-unknown-elf-objcopy -O verilog "$elf" "$work/$name.hex"
echo "spike_check: $name, entry $entry, tohost $tohost, at most $steps steps"

# Run the reference model. Each stream writes a file list of its own, because
# the streams run in parallel in one folder.
printf '%s\n' rtl/bsm_pkg.sv dv/tb/bsm_ref_pkg.sv dv/tb/bsm_ref_run.sv > "$work/$name.files.f"
plusargs="+IMAGE=$work/$name.hex +HART=$hart +BOOT=$entry +STEPS=$steps +TOHOST=$tohost"
plusargs="$plusargs +LOG=$work/$name.model.log"
echo "spike_check: running the reference model"
# shellcheck disable=SC2086
$SIM -f "$work/$name.files.f" $SIM_TOP bsm_ref_run $plusargs > "$work/$name.model.out" 2>&1 || {
  cat "$work/$name.model.out"
  echo "spike_check: the reference model run failed"
  echo "0 passed, 1 failed"
  exit 1
}
grep '^bsm_ref_run: .*retired' "$work/$name.model.out" || true
if ! grep -q '^bsm_ref_run: stopped at the tohost write' "$work/$name.model.out"; then
  echo "spike_check: the reference model did not reach the tohost write in $steps steps"
  echo "0 passed, 1 failed"
  exit 1
fi
if ! grep -q '^bsm_ref_run: 0 errors' "$work/$name.model.out"; then
  grep -i 'error' "$work/$name.model.out" | head -n 10
  echo "spike_check: the reference model reported errors"
  echo "0 passed, 1 failed"
  exit 1
fi

# Describe one hart with the device region as plain memory. The hart number
# comes from the device tree, and leaving out the UART, CLINT and PLIC frees
# the device region and keeps mip at zero, as in the model's run.
cat > "$work/$name.dts" <<EOF
/dts-v1/;

/ {
  #address-cells = <2>;
  #size-cells = <2>;
  compatible = "ucbbar,spike-bare-dev";
  model = "ucbbar,spike-bare";

  cpus {
    #address-cells = <1>;
    #size-cells = <0>;
    timebase-frequency = <10000000>;

    cpu@$hart {
      device_type = "cpu";
      reg = <$hart>;
      status = "okay";
      compatible = "riscv";
      riscv,isa = "rv64ima_zicsr_zifencei_zicntr_zihpm";
    };
  };

  memory@10000000 {
    device_type = "memory";
    reg = <0x0 0x10000000 0x0 0x1000>;
  };

  memory@80000000 {
    device_type = "memory";
    reg = <0x0 0x80000000 0x0 0x1000000>;
  };

  htif {
    compatible = "ucb,htif0";
  };
};
EOF
dtc -q -I dts -O dtb -o "$work/$name.dtb" "$work/$name.dts"

# Run Spike until the tohost write. Its commit log goes to a file, which takes
# a quarter of the processor time of a log on stderr. The boot ROM below
# 0x80000000 is dropped, and the counter reads and CSR write records are
# masked because the boot ROM and Spike's own CSRs make them differ by design.
# Zihpm is named so that hpmcounter3-31 read 0 in M mode, as in the core.
echo "spike_check: running Spike"
status=0
timeout "$SPIKE_TIMEOUT" "$SPIKE" --isa=rv64ima_zicsr_zifencei_zicntr_zihpm --priv=mu \
  -m0x10000000:0x1000,0x80000000:0x1000000 --dtb="$work/$name.dtb" --pc="0x$entry" \
  --log="$work/$name.spike.raw" --log-commits "$run_elf" > "$work/$name.spike.out" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  tail -n 3 "$work/$name.spike.out"
  echo "spike_check: Spike ended with status $status, not at a passing tohost write"
fi

normalize() {
  awk '
    BEGIN { hex = "0123456789abcdef" }
    $1 != "core" { next }
    {
      pc = substr($4, 3); if (length(pc) == 16 && substr(pc, 1, 8) == "00000000" && substr(pc, 9, 1) < "8") next
      line = $0
      gsub(/ c[0-9]+_[a-z0-9]+ 0x[0-9a-f]+/, "", line)
      instr = substr($5, 4, 8)
      csr = substr(instr, 1, 3)
      funct3 = (index(hex, substr(instr, 5, 1)) - 1) % 8
      opcode = ((index(hex, substr(instr, 7, 1)) - 1) * 16 + index(hex, substr(instr, 8, 1)) - 1) % 128
      if (opcode == 115 && funct3 != 0 && funct3 != 4 && (csr == "b00" || csr == "b02" || csr == "c00" || csr == "c02"))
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
if ! diff "$work/$name.spike.cut" "$work/$name.model.norm" > "$work/$name.diff"; then
  head -n 20 "$work/$name.diff"
  echo "spike_check: $name differs, see $work/$name.diff"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ "$status" -ne 0 ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "spike_check: $name, $count retirements match"
echo "1 passed, 0 failed"
