#!/usr/bin/env bash
# Formal proof runner

set -u

# Check the arguments
case ${1:-} in
  task) [ $# -eq 4 ] ;;
  summary) [ $# -ge 3 ] ;;
  *) false ;;
esac || {
  echo "usage: $0 task FOLDER TIMEOUT PROOF:TASK" >&2
  echo "       $0 summary FOLDER PROOF:TASK..." >&2
  exit 2
}
action=$1
build_dir=$2
shift 2

mkdir -p "$build_dir"

# Remove the model of a passed task once its result is written, because
# each one takes up to 200 MB. A failed task keeps all of its folder.
prune() {
  if grep -q '^PASS' "$1.result"; then
    rm -rf "$1/model"
  fi
}

run_one() {
  local run=$1
  local proof=${run%%:*}
  local task=${run#*:}
  local sby_file=formal/$proof/$proof.sby
  local work_dir=$build_dir/$proof-$task
  local log=$work_dir.log
  local mode depth expect start code seconds status result trace

  # Read the mode, depth and expected outcome of the task, through its tags
  local tags tag value
  tags=$(awk -v task="$task" '/^\[/ { in_tasks = ($0 == "[tasks]"); next }
    in_tasks && $1 == task { print }' "$sby_file")
  mode=
  depth=
  expect=
  for tag in $tags; do
    value=$(sed -n "s/^$tag: *mode *//p" "$sby_file" | head -n 1)
    [ -n "$value" ] && [ -z "$mode" ] && mode=$value
    value=$(sed -n "s/^$tag: *depth *//p" "$sby_file" | head -n 1)
    [ -n "$value" ] && [ -z "$depth" ] && depth=$value
    value=$(sed -n "s/^$tag: *expect *//p" "$sby_file" | head -n 1)
    [ -n "$value" ] && [ -z "$expect" ] && expect=$value
  done

  echo "formal: $proof $task ($mode) started"
  start=$(date +%s)

  # Time the task with the shell keyword, which counts the CPU time of sby
  # and of the solvers it starts
  local TIMEFORMAT='%0U %0S' user system cpu
  { time timeout "$limit" sby -f -d "$work_dir" "$sby_file" "$task" >"$log" 2>&1; } 2>"$work_dir.time"
  code=$?
  seconds=$(($(date +%s) - start))
  read -r user system <"$work_dir.time"
  cpu=$((user + system))

  # Count only a PASS status, a missing one fails
  status=MISSING
  if [ -f "$work_dir/status" ]; then
    status=$(awk '{ print $1; exit }' "$work_dir/status")
  fi
  if [ "$code" -eq 124 ]; then
    status=TIMEOUT
  fi

  # Count a planted bug as caught only by a counterexample trace, or by the
  # flop list check of the harness script
  if [ -n "$expect" ]; then
    trace=$(grep -oE "failed assertion [^ ]+ .* step [0-9]+" "$log" | sed 's/ at [^ ]* / /' | head -n 1)
    if [ "$code" -eq 0 ] && [ "$expect" = fail ] && [ "$status" = FAIL ] && [ -n "$trace" ] &&
      ls "$work_dir"/engine_*/trace*.vcd >/dev/null 2>&1; then
      echo "PASS $proof $task: failed as expected, $trace (${seconds} s, ${cpu} s CPU)" >"$work_dir.result"
    elif [ "$code" -eq 0 ] && [ "$expect" = error ] && [ "$status" = ERROR ] &&
      grep -qs "Assertion failed: selection is not empty" "$work_dir/model/design.log"; then
      trace=$(sed -n '/^Selection contains:/{n;p;q}' "$work_dir/model/design.log")
      echo "PASS $proof $task: rejected as expected by the flop list check, $trace (${seconds} s, ${cpu} s CPU)" \
        >"$work_dir.result"
    else
      echo "FAIL $proof $task: expected $expect, got status $status, exit $code (${seconds} s, ${cpu} s CPU)" \
        >"$work_dir.result"
    fi
    prune "$work_dir"
    echo "formal: $(cat "$work_dir.result")"
    return
  fi

  # Name what a pass means for the mode
  if [ "$code" -eq 0 ] && [ "$status" = PASS ]; then
    case $mode in
      prove) result="proved (unbounded)" ;;
      bmc) result="bounded to depth $depth, no failure" ;;
      cover) result="every cover reached within depth $depth" ;;
      *) result="passed" ;;
    esac
    echo "PASS $proof $task: $result (${seconds} s, ${cpu} s CPU)" >"$work_dir.result"
  else
    result="status $status, exit $code (${seconds} s, ${cpu} s CPU)"
    result="$result$(grep -oE "failed assertion [^ ]+ .* step [0-9]+|unreached cover statement [^ ]+" "$log" |
      sed 's/ at [^ ]* / /' | sort -u | sed 's/^/; /' | tr -d '\n')"
    echo "FAIL $proof $task: $result" >"$work_dir.result"
  fi
  prune "$work_dir"
  echo "formal: $(cat "$work_dir.result")"
}

# Run one task. Make starts each task as a job of its own, so that the
# tasks share the job slots of make -j with the other targets.
if [ "$action" = task ]; then
  limit=$1
  run=$2
  rm -f "$build_dir/${run%%:*}-${run#*:}.result"
  run_one "$run"
  exit 0
fi

# Summarise in the order given
passed=0
failed=0
echo "formal: summary"
for run in "$@"; do
  proof=${run%%:*}
  task=${run#*:}
  line="FAIL $proof $task: no result"
  if [ -f "$build_dir/$proof-$task.result" ]; then
    line=$(cat "$build_dir/$proof-$task.result")
  fi
  echo "  $line"
  case $line in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
