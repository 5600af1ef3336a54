#!/usr/bin/env bash
# Full-size synthesis of alb_pcu at the ASAP7 slow corner with gatesyn.
set -euo pipefail
cd "$(dirname "$0")/.."
out=build/synth
mkdir -p "$out/libs"
lib_dir="$FLOW_HOME/platforms/asap7/lib/NLDM"
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{SEQ_RVT_SS_nldm_220123,INVBUF_RVT_SS_nldm_220122,SIMPLE_RVT_SS_nldm_211120,AO_RVT_SS_nldm_211120,OA_RVT_SS_nldm_211120}.lib*; do
  base=$(basename "$lib" .gz)
  if [[ "$lib" == *.gz ]]; then gunzip -c "$lib" > "$out/libs/$base"; else cp "$lib" "$out/libs/$base"; fi
  libs+=(--lib "$out/libs/$base")
done
libs+=(--lib "$lib_dir/fakeram_256x128.lib" --lib "$lib_dir/fakeram7_128x64.lib")
gatesyn --top alb_pcu "${libs[@]}" --threads "$(nproc)" --dont-use '*x1p*_ASAP7*' \
  --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' --sdc syn/constraints.sdc \
  --same-polarity -o "$out/alb_pcu.v" $(grep -v '^-f' rtl/alb_pcu_syn.f) \
  $(cat rtl/alb_pcu_units.f) 2>&1 | tee "$out/synth.log"
