#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

BUILD=build/formal
JOB_TIMEOUT=${FORMAL_JOB_TIMEOUT:-300}

# Job, task and expected result. An xfail group is a known issue, so its counterexample does
# not fail the run, while an undecided or erroring one still does.
JOBS=(
  "arb      prove      pass"
  "arb      cover      pass"
  "evlog    prove      pass"
  "evlog    cover      pass"
  "evlog    drop_rule  pass"
  "dvfs     prove      pass"
  "dvfs     cover      pass"
  "sched    prove      pass"
  "sched    cover      pass"
  "droop    prove      pass"
  "droop    cover      pass"
  "borrow   prove_direct pass"
  "borrow   prove_long pass"
  "borrow   cover      pass"
  "hint     prove      pass"
  "hint     prove_lead4 pass"
  "hint     cover      pass"
)

command -v sby >/dev/null || { echo "formal: sby not found"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$BUILD"

# Reads one option of a task from its .sby. A line prefixed with the task name wins over a
# plain one.
sby_option() {
  local file=$1 task=$2 section=$3 key=$4
  awk -v task="$task" -v section="[$section]" -v key="$key" '
    /^\[/ { inside = ($0 == section); next }
    !inside || NF == 0 { next }
    {
      line = $0
      if (line ~ /^[a-z_]+:/) {
        split(line, part, ":")
        if (part[1] != task) next
        line = substr(line, length(part[1]) + 2)
        sub(/^ +/, "", line)
        tagged = 1
      } else {
        tagged = 0
      }
      n = split(line, word, " ")
      if (key == "" || word[1] == key) {
        value = (key == "") ? line : substr(line, length(word[1]) + 2)
        if (tagged || best == "") best = value
      }
    }
    END { print best }' "$file"
}

passed=0
failed=0

for entry in "${JOBS[@]}"; do
  read -r job task expect <<<"$entry"
  sby_file=formal/$job/$job.sby
  if [[ $task == - ]]; then
    name=$job
    task_args=()
  else
    name=${job}_$task
    task_args=("$task")
  fi

  mode=$(sby_option "$sby_file" "$task" options mode)
  depth=$(sby_option "$sby_file" "$task" options depth)
  engine=$(sby_option "$sby_file" "$task" engines "")
  [[ -n $depth ]] || depth=20

  log=$BUILD/$name.log
  start=$(date +%s)
  timeout "$JOB_TIMEOUT" sby -f "$sby_file" -d "$BUILD/$name" "${task_args[@]}" >"$log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))

  # Exit code 0 is a decided pass and 2 a counterexample. Anything else (unknown, error,
  # timeout) leaves the group undecided.
  case $rc in
    0) result=PASS ;;
    2) result=FAIL ;;
    124) result=TIMEOUT ;;
    *) result=UNDECIDED ;;
  esac

  case $mode in
    prove) how="k-induction, depth $depth" ;;
    bmc) how="bmc, depth $depth" ;;
    cover) how="cover, depth $depth" ;;
    *) how="$mode" ;;
  esac
  [[ $engine == abc\ pdr ]] && how="pdr, unbounded"

  status=$result
  if [[ $expect == xfail ]]; then
    case $result in
      FAIL) status=XFAIL ;;
      PASS) status=XPASS ;;
    esac
  fi

  printf '%-9s %-16s %-18s %-28s %4ss\n' "$status" "$name" "$engine" "$how" "$seconds"
  if [[ $status == PASS || $status == XFAIL || $status == XPASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -E 'failed assertion|ERROR' "$log" | head -n 5 | sed 's/^/    /'
  fi
  [[ $status == XFAIL ]] && grep -E 'failed assertion' "$log" | head -n 1 | sed 's/^/    /'
done

echo "formal: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
