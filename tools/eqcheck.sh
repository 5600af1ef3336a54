#!/usr/bin/env bash
# Usage: tools/eqcheck.sh TOP [SYNTH_DIR] [NETLIST]
set -euo pipefail
cd "$(dirname "$0")/.."

top=$1
synth=$(readlink -f "${2:-build/pnr/$top/synth}")
netlist=$(readlink -f "${3:-build/pnr/$top/results/asap7/$top/base/6_final.v}")

# The checker refuses inputs in its own folder and paths through links, so
# everything is copied one folder below a real working folder.
eq="$synth/eq"
rm -rf "$eq"
mkdir -p "$eq/in"
cp "$synth/ref.v" "$synth/ref.v.boxes" "$eq/in/"
cp "$netlist" "$eq/in/net.v"
cp -r "$synth/stages" "$eq/in/stages"
libs=""
for lib in "$PWD"/build/synth/libs/*.lib "$FLOW_HOME"/platforms/asap7/lib/NLDM/{fakeram_256x128,fakeram7_128x64,fakeram7_2048x39}.lib; do
  libs="${libs:+$libs, }'$lib'"
done

cat > "$eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: 1200
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

start=$(date +%s)
status=0
(cd "$eq" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
echo "eqcheck $top: exit $status, $(( $(date +%s) - start )) s" | tee "$eq/summary.txt"
grep -o 'Verdict: [A-Z ]*' "$eq/run.log" | tail -1 || tail -5 "$eq/run.log"
exit $status
