#!/usr/bin/env bash
# Usage: tools/gls.sh   (after tools/synth.sh)
set -euo pipefail
cd "$(dirname "$0")/.."

out=build/gls
mkdir -p "$out"
[[ -f build/synth/alb_pcu.v ]] || { echo "gls: build/synth/alb_pcu.v missing, run make synth"; exit 1; }

# Poppy keeps its scratch folders in the folder it runs in, so it runs in a work folder under
# build/ whose links lead back to the sources.
work=$out/work
mkdir -p "$work"
for name in rtl dv sw build; do
  [[ -L $work/$name ]] || ln -s "$PWD/$name" "$work/$name"
done
logs=$PWD/$out

# The netlist starts from unknown values in four-state simulation, with the
# cell models' specify blocks off.
status=0
: > "$out/summary.txt"
for run in "e2e tb_top +TEST=e2e" "reset_x tb_reset_x"; do
  read -r name top plusargs <<< "$run"
  start=$(date +%s)
  result=passed
  (cd "$work" && PWD=$PWD poppy sim -f dv/tb/netlist.f -nospecify --top "$top" --seed 1 $plusargs) \
    > "$logs/$name.log" 2>&1 || result=failed
  grep -q "TEST PASSED" "$out/$name.log" || result=failed
  [[ $result == passed ]] || status=1
  echo "gls $name: $result, $(( $(date +%s) - start )) s" | tee -a "$out/summary.txt"
done
exit $status
