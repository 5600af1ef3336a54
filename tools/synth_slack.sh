#!/usr/bin/env bash
# Usage: tools/synth_slack.sh [SYNTH_LOG]
set -euo pipefail

log=${1:-build/synth/synth.log}
if [[ ! -f $log ]]; then
  echo "synth slack: FAIL, no timing report at $log"
  exit 1
fi

mapfile -t lines < <(grep -E '^worst slack( |$)' "$log" || true)
if [[ ${#lines[@]} -ne 1 ]]; then
  echo "synth slack: FAIL, ${#lines[@]} 'worst slack' lines in $log where one was expected" \
    "(tools/synth.tcl prints it with report_worst_slack -max)"
  exit 1
fi

value=${lines[0]#worst slack}
value=${value// /}
if [[ $value == none ]]; then
  echo "synth slack: FAIL, no path is timed in $log (worst slack none)"
  exit 1
fi
if [[ ! $value =~ ^[+-]?[0-9]+(\.[0-9]+)?$ ]]; then
  echo "synth slack: FAIL, worst setup slack '$value' in $log is not a figure"
  exit 1
fi
# A minus sign is negative slack, also when the digits shown round to zero
if [[ $value == -* ]]; then
  echo "synth slack: FAIL, worst setup slack $value ps in $log is negative"
  exit 1
fi
echo "synth slack: worst setup slack $value ps in $log, not negative"
