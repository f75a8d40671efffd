#!/usr/bin/env bash
# Layout of one unit: synthesis, the flow, equivalence
#
# usage: pnr_unit.sh UNIT OUTPUT_FOLDER

set -u
unit=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
top=bsm_$unit
root=$(pwd)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cores=${PNR_CORES:-3}
export PNR_CORES=$cores
equiv_wall=${EQUIV_WALL:-3600}
start=$(date +%s)

# Start from an empty folder, so that no report of an earlier run is read
rm -rf "$out"/synth "$out"/flow "$out"/eq "$out"/reports "$out"/registers.log
mkdir -p "$out"/reports

step() {
  echo "pnr: $unit: $1 ($(( $(date +%s) - start )) s)"
}

finish() {
  echo "seconds $(( $(date +%s) - start ))" > "$out"/reports/time.rpt
}

# Check that every safety register has a flop of its own in a netlist:
# netlist, log
check_registers() {
  python3 tools/register_record.py syn/safety_registers.txt "$out"/synth/registers.rpt \
    --unit "$unit" --netlist "$1" > "$2" 2>&1
  local status=$?
  echo "exit $status" > "$out"/reports/registers.rpt
  { grep -E "failed:" "$2" | head -n 10; grep -E "bits checked|not checked:" "$2"; } |
    sed 's/^/  /'
  return $status
}

# Synthesize the unit
step "synthesis of $top"
if ! gatesyn tools/pnr_synth.tcl "$top" rtl/bsm_core.f syn/bsm_core.sdc "$out"/synth \
    > "$out"/synth.log 2>&1; then
  tail -n 20 "$out"/synth.log
  echo "pnr: $unit: synthesis failed"
  exit 1
fi
grep -E "\\[FLOW-040\\]" "$out"/synth.log | sed 's/^/  /'

step "register check of the synthesized netlist"
if ! check_registers "$out/synth/$top.v" "$out"/synth/registers.log; then
  echo "pnr: $unit: register check failed"
  finish
  exit 1
fi

# Place and route with the router under the flow scripts
step "layout"
make --no-print-directory -f "$FLOW_HOME"/Makefile \
  DESIGN_CONFIG="$root"/syn/config.mk WORK_HOME="$out"/flow \
  PNR_UNIT="$unit" PNR_TOP="$top" PNR_NETLIST="$out/synth/$top.v" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" finish > "$out"/layout.log 2>&1
layout_status=$?
results=$out/flow/results/asap7/$unit/base
reports=$out/flow/reports/asap7/$unit/base
for report in signoff.rpt 5_route_drc.rpt; do
  if [ -f "$reports/$report" ]; then cp "$reports/$report" "$out"/reports/; fi
done
if [ $layout_status -ne 0 ] || [ ! -f "$results"/6_final.v ]; then
  tail -n 20 "$out"/layout.log
  echo "pnr: $unit: layout failed"
  finish
  exit 1
fi

step "register check of the routed netlist"
check_registers "$results"/6_final.v "$out"/registers.log
register_status=$?

# Prove the routed netlist equal to the RTL, macros compared at their pins.
# The checker refuses links and inputs in its own folder, so the inputs are
# copied one folder below it.
step "equivalence"
mkdir -p "$out"/eq/in
cp "$out"/synth/ref.v "$out"/synth/ref.v.boxes "$out"/eq/in/
cp "$results"/6_final.v "$out"/eq/in/routed.v
cp -r "$out"/synth/stages "$out"/eq/in/stages
# The reference instantiates the macros as library cells and lists none of
# them in its boxes file, so the checker reads them from their libraries.
libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib* \
  "$lib_dir"/{fakeram_256x64,fakeram7_256x32,fakeregfile_128x64}.lib | sed "s/.*/'&'/" | paste -sd, - | sed 's/,/, /g')
cat > "$out"/eq/job.yaml <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
budget_wall_s: $equiv_wall
threads: $cores
report_json: 'report.json'
EOF
(cd "$out"/eq && eqcheck --config job.yaml > eq.log 2>&1)
equiv_status=$?
grep -E "Verdict" "$out"/eq/eq.log | sed 's/^.*Verdict: /  /'
echo "exit $equiv_status" > "$out"/reports/equivalence.rpt

finish
step "done"
if [ $register_status -ne 0 ]; then
  echo "pnr: $unit: register check of the routed netlist failed"
  exit 1
fi
