#!/usr/bin/env bash
# Unit test runs
set -u

if [ $# -lt 6 ]; then
  echo "usage: $0 TARGET FOLDER TIMEOUT FILTER 'BUILD...' COMMAND..." >&2
  echo "  {} in COMMAND stands for the build, whose log is FOLDER/<build>.log" >&2
  exit 2
fi
target=$1
folder=$2
limit=$3
filter=$4
builds=$5
shift 5

pass=0
fail=0
for name in $builds; do
  echo "$target: $name started"
  log=$folder/$name.log
  command=()
  for word in "$@"; do
    command+=("${word//'{}'/$name}")
  done

  # Run under the wall-clock limit, showing the filtered lines as they come.
  # Line buffering keeps the output before a stop by the limit in the log.
  mkdir -p "$folder"
  timeout "$limit" stdbuf -oL -eL "${command[@]}" 2>&1 | tee "$log" | grep --line-buffered -E "$filter"
  status=${PIPESTATUS[0]}

  # Take the counts of a summary that reports failures. A summary of no
  # failures stands only with a zero exit and no error from the simulator.
  summary=$(grep -a -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  read -r passed _ failed _ <<< "${summary:-x x x x}"
  if [ -n "$summary" ] && { [ "$failed" -ne 0 ] || { [ "$status" -eq 0 ] &&
      ! grep -a -q -E '%Error|%Fatal|Assertion failed' "$log"; }; }; then
    echo "$target: $name $summary"
    pass=$((pass + passed))
    fail=$((fail + failed))

    # Fail a build that made no check
    if [ "$passed" -eq 0 ] && [ "$failed" -eq 0 ]; then
      echo "$target: $name made no check"
      fail=$((fail + 1))
    fi
  else
    echo "$target: $name did not finish cleanly (exit $status), last lines of $log:"
    tail -n 8 "$log" | sed 's/^/  /'
    if [ "$status" -eq 124 ]; then
      echo "$target: $name stopped by the wall-clock limit of $limit s"
    fi
    fail=$((fail + 1))
  fi
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
