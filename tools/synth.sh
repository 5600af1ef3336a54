#!/usr/bin/env bash
# Usage: tools/synth.sh [TOP] [OUT_DIR]
set -euo pipefail
cd "$(dirname "$0")/.."

top=${1:-alb_pcu}
out=${2:-build/synth}
lib_cache=build/synth/libs
lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
mkdir -p "$out" "$lib_cache"

# SLOW CORNER LIBRARIES
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{SEQ_RVT_SS_nldm_220123,INVBUF_RVT_SS_nldm_220122,SIMPLE_RVT_SS_nldm_211120,AO_RVT_SS_nldm_211120,OA_RVT_SS_nldm_211120}.lib*; do
  base=$(basename "$lib" .gz)
  if [[ ! -f "$lib_cache/$base" ]]; then
    if [[ "$lib" == *.gz ]]; then gunzip -c "$lib" > "$lib_cache/$base"; else cp "$lib" "$lib_cache/$base"; fi
  fi
  libs+=("$lib_cache/$base")
done
libs+=("$lib_dir/fakeram_256x128.lib" "$lib_dir/fakeram7_128x64.lib" "$lib_dir/fakeram7_2048x39.lib")

# NETLIST AND REFERENCE
start=$(date +%s)
gatesyn tools/synth.tcl "$top" "$out" rtl/alb_pcu_syn.f syn/constraints.sdc "$(nproc)" "${libs[@]}" \
  > "$out/synth.log" 2>&1 || { tail -40 "$out/synth.log"; exit 1; }
lib_args=()
for lib in "${libs[@]}"; do lib_args+=(--lib "$lib"); done
gatesyn ref --top "$top" "${lib_args[@]}" -o "$out/ref.v" --findings "$out/ref.findings" \
  -f rtl/alb_pcu_syn.f > "$out/ref.log" 2>&1 || { tail -40 "$out/ref.log"; exit 1; }
echo "synth $top: $(( $(date +%s) - start )) s" | tee "$out/runtime.txt"
grep -E 'FLOW-04[0-6]|^wns|^tns|worst' "$out/synth.log" || true
