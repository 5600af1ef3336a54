#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

BUILD=build/formal
# The limit only catches a hang. It leaves room for a shared machine, where a job that needs a
# few minutes of processor time passed 1,200 s of wall-clock time under a load average of 30.
JOB_TIMEOUT=${FORMAL_JOB_TIMEOUT:-3600}
PARALLEL=${FORMAL_JOBS:-4}
FILTER=${FORMAL_FILTER:-}  # regular expression on JOB_TASK, empty for every job
SET=${FORMAL_SET:-ci}  # ci, release (the jobs that CI leaves out) or all

# Job, task and expected result, longest first, because the jobs run side by side. An xfail
# group is a known issue, so its counterexample does not fail the run, while an undecided or
# erroring one still does. A job marked release runs in make release and not in CI: the known
# counterexample of linked instances with different PERIODs takes ten minutes to find.
JOBS=(
  "borrow   restart_apart xfail release"
  "borrow   prove_long pass"
  "visit    prove      pass"
  "borrow   prove_direct pass"
  "borrow   cover      pass"
  "patch    cover      pass"
  "evlog    prove      pass"
  "dvfs     prove      pass"
  "trim     prove      pass"
  "patch    prove      pass"
  "dvfs     cover      pass"
  "droop    prove      pass"
  "evlog    drop_rule  pass"
  "evlog    cover      pass"
  "hint     prove      pass"
  "visit    cover      pass"
  "hint     cover      pass"
  "arb      prove      pass"
  "arb      cover      pass"
  "sched    prove      pass"
  "sched    cover      pass"
  "droop    cover      pass"
  "trim     cover      pass"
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

job_name() {
  if [[ $2 == - ]]; then echo "$1"; else echo "$1_$2"; fi
}

# One proof job. Its exit code and time go to NAME.result for the report below.
run_job() {
  local job=$1 task=$2 name
  name=$(job_name "$job" "$task")
  local task_args=()
  [[ $task == - ]] || task_args=("$task")
  local start rc
  start=$(date +%s)
  timeout "$JOB_TIMEOUT" sby -f "formal/$job/$job.sby" -d "$BUILD/$name" "${task_args[@]}" \
    >"$BUILD/$name.log" 2>&1
  rc=$?
  echo "$rc $(($(date +%s) - start))" >"$BUILD/$name.result"
}

picked=()
for entry in "${JOBS[@]}"; do
  read -r _ _ _ stage <<<"$entry"
  case $SET in
    ci) [[ $stage == release ]] || picked+=("$entry") ;;
    release) [[ $stage == release ]] && picked+=("$entry") ;;
    *) picked+=("$entry") ;;
  esac
done
JOBS=("${picked[@]}")

if [[ -n $FILTER ]]; then
  picked=()
  for entry in "${JOBS[@]}"; do
    read -r job task _ <<<"$entry"
    [[ $(job_name "$job" "$task") =~ $FILTER ]] && picked+=("$entry")
  done
  ((${#picked[@]} > 0)) || { echo "formal: no job matches $FILTER"; echo "0 passed, 1 failed"; exit 1; }
  JOBS=("${picked[@]}")
fi

start_all=$(date +%s)
for entry in "${JOBS[@]}"; do
  read -r job task expect _ <<<"$entry"
  rm -f "$BUILD/$(job_name "$job" "$task").result"
  while (($(jobs -rp | wc -l) >= PARALLEL)); do wait -n; done
  run_job "$job" "$task" &
done
wait

passed=0
failed=0

for entry in "${JOBS[@]}"; do
  read -r job task expect _ <<<"$entry"
  sby_file=formal/$job/$job.sby
  name=$(job_name "$job" "$task")

  mode=$(sby_option "$sby_file" "$task" options mode)
  depth=$(sby_option "$sby_file" "$task" options depth)
  engine=$(sby_option "$sby_file" "$task" engines "")
  [[ -n $depth ]] || depth=20

  log=$BUILD/$name.log
  rc=1
  seconds=0
  [[ -f $BUILD/$name.result ]] && read -r rc seconds <"$BUILD/$name.result"

  # Exit code 0 is a decided pass and 2 a counterexample. Anything else (unknown, error,
  # timeout, no result) leaves the group undecided.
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
    grep -E 'failed assertion|ERROR|unreached cover|summary: +[^ ]+\.c_' "$log" | head -n 5 |
      sed 's/^/    /'
  fi
  [[ $status == XFAIL ]] && grep -E 'failed assertion' "$log" | head -n 1 | sed 's/^/    /'
done

echo "formal: $passed passed, $failed failed, $PARALLEL jobs side by side, $(($(date +%s) - start_all)) s"
[[ $failed -eq 0 ]]
