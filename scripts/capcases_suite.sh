#!/usr/bin/env bash
# Closed-loop cap cases of the model, one line per family; extra arguments go to every run
set -uo pipefail
bin=${CAPCASES:-build/capcases/capcases}

run() {
  local name=$1
  shift
  printf '%-14s %s\n' "$name" "$("$bin" "$@" | tail -1)"
}

# Gaps in every window, 200 to 260 and 300 to 360 cycles, after a step from 4 to 15 events a cycle
run gap200 --family=gap "$@"
run gap300 --family=gap --gmin=300 --gmax=360 "$@"
run gap200before --family=gap --gaps-before=1 --random=1 "$@"
run gap300before --family=gap --gmin=300 --gmax=360 --gaps-before=1 --random=1 "$@"

# Loads that alternate within a cap tick period
run alt_a --family=alt --l0=15 --l1=7.5 --a=0.3 --h=5 --offset=336 --pair=11 --place=0.16 --seeds=2 "$@"
run alt_b --family=alt --l0=7.5 --l1=15 --a=0.55 --h=5 --offset=151 --floor=3 --pair=4 --place=0.82 --seeds=2 "$@"
run alt_c --family=alt --l0=15 --l1=5.25 --a=0.43 --h=2 --offset=269 --floor=2 --pair=12 --seeds=2 "$@"
run alt_h5 --family=alt --l0=15 --l1=7.5 --a=0.4 --h=5 --random=1 --pair=9 "$@"
run alt_h125 --family=alt --l0=7.5 --l1=15 --a=0.5 --h=0 --random=1 --pair=8 --floor=2 "$@"
run alt_h2 --family=alt --l0=15 --l1=5.25 --a=0.43 --h=2 --random=1 --floor=2 --pair=12 "$@"
run alt_h3 --family=alt --l0=15 --l1=7 --a=0.4 --h=3 --random=1 --floor=2 --pair=10 "$@"
run alt_h4 --family=alt --l0=10 --l1=15 --a=0.5 --h=4 --random=1 --floor=2 --pair=8 "$@"

# Load steps, also with half of the events at a fixed rate
run step_floor2 --family=step --l0=5.25 --l1=15 --floor=2 --policy=0 --budget=7608 --seeds=4 "$@"
run step_down --family=step --l0=15 --l1=7 --floor=2 --policy=0 --pair=6 --random=1 --seeds=6 "$@"
run step_share --family=step --l0=5 --l1=10 --fixed-share=0.5 --floor=2 --policy=0 --pair=7 --random=1 --seeds=6 "$@"

# A 1 us gap every 10 us, from 100 us on
run bubble2 --family=bubble --l0=5.25 --l1=15 --floor=2 --pair=7 --random=1 --seeds=6 "$@"
run bubble3 --family=bubble --l0=5.25 --l1=15 --floor=3 --pair=3 --random=1 --seeds=6 "$@"

# The gapped loads' own 100 us average at P15, against its mean
run gap200_self --family=gap --budget=100000 --self=1 "$@"
run gap300_self --family=gap --gmin=300 --gmax=360 --budget=100000 --self=1 "$@"
