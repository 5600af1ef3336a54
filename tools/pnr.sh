#!/usr/bin/env bash
# Usage: tools/pnr.sh [UNIT..]
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD

units=("$@")
if [[ ${#units[@]} -eq 0 ]]; then
  units=(alb_est alb_regs alb_cap alb_dvfs alb_arb alb_sched alb_droop alb_quant alb_policy alb_auth alb_btport alb_borrow alb_hint alb_trim alb_visit)
fi
laypnr=${LAYPNR:-$(command -v laypnr)}
lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"

# Corner libraries as the flow reads them. In the PDK the fast SIMPLE library
# of 2021 is a link to the 2025 file, so the 2025 name is left out to read
# that library once.
macro_libs="$lib_dir/fakeram_256x128.lib $lib_dir/fakeram7_128x64.lib $lib_dir/fakeram7_2048x39.lib"
wc_libs="$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_2*.lib* | grep -v 250407) $macro_libs"
bc_libs="$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_FF_nldm_2*.lib* | grep -v 250407) $macro_libs"
status=0

for unit in "${units[@]}"; do
  work="$root/build/pnr/$unit"
  results="$work/results/asap7/$unit/base"
  rm -rf "$work"
  mkdir -p "$results"

  # NETLIST
  start=$(date +%s)
  bash tools/synth.sh "$unit" "$work/synth" > /dev/null
  cp "$work/synth/$unit.v" "$results/1_2_yosys.v"
  cp syn/constraints.sdc "$results/1_2_yosys.sdc"
  synth_time=$(( $(date +%s) - start ))

  # PLACE AND ROUTE
  # The flow's own synthesis step is skipped by marking both of its outputs
  # as up to date.
  start=$(date +%s)
  if ! (cd "$work" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$unit" WORK_HOME="$work" OPENROAD_EXE="$laypnr" \
    NUM_CORES="$(nproc)" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
    > "$work/flow.log" 2>&1); then
    tail -30 "$work/flow.log"
    echo "pnr $unit: flow failed" | tee "$work/summary.txt"
    status=1
    continue
  fi
  pnr_time=$(( $(date +%s) - start ))

  # SIGN-OFF FIGURES
  if ! LAYOUT_RESULTS="$results" LAYOUT_WC_LIBS="$wc_libs" LAYOUT_BC_LIBS="$bc_libs" \
    "$laypnr" -exit syn/layout_check.tcl > "$work/layout_check.log" 2>&1; then
    tail -30 "$work/layout_check.log"
    echo "pnr $unit: sign-off figures failed" | tee "$work/summary.txt"
    status=1
    continue
  fi

  # A missing DRC report, or one with lines but no violation counted, fails
  # the unit rather than reading as zero.
  drc_report="$work/reports/asap7/$unit/base/5_route_drc.rpt"
  if [[ ! -f "$drc_report" ]]; then
    drc=missing
  else
    drc=$(grep -c '^ *violation type' "$drc_report" || true)
    if [[ $drc -eq 0 && -s "$drc_report" ]]; then drc=unparsed; fi
  fi
  echo "pnr $unit: synth ${synth_time} s, layout ${pnr_time} s, router DRC $drc" \
    | tee "$work/summary.txt"
  grep -A6 -E '^result|^corner|_delay/' "$work/layout_check.log" \
    | grep -E '^result|^corner|\(MET\)|\(VIOLATED\)' | tee -a "$work/summary.txt" || true

  # Setup and hold at both corners make four figures
  figures=$(grep -cE '\((MET|VIOLATED)\)$' "$work/summary.txt" || true)
  if [[ $drc != 0 || $figures -ne 4 ]] || grep -q 'VIOLATED' "$work/summary.txt" \
    || ! grep -q 'unrouted 0$' "$work/summary.txt"; then
    status=1
  fi

  # EQUIVALENCE
  bash tools/eqcheck.sh "$unit" | head -1 | tee -a "$work/summary.txt" || true
  grep -q 'exit 0,' "$work/summary.txt" || status=1
done

cat build/pnr/*/summary.txt > build/pnr/summary.txt
exit $status
