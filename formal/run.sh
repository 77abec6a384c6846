#!/usr/bin/env bash
# usage: run.sh list | run NAME/TASK | report
# make formal runs each task as a job of its own and then the report, which
# fails unless every task passed.
set -u

cd "$(dirname "$0")"
out=${FORMAL_OUT:-../build/formal}
limit=${FORMAL_TIMEOUT:-600}

list() {
  for sby_file in hd_fv_*.sby; do
    for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby_file"); do
      echo "${sby_file%.sby}/$task"
    done
  done
}

run() {
  name=${1%/*}
  task=${1#*/}
  log="$out/${name}_${task}.log"
  mkdir -p "$out"
  rm -rf "$out/${name}_${task}" "$out/${name}_${task}.result"
  # each task keeps its own status database, because the tasks of one file run at once.
  # the limit counts processor seconds, so that a loaded machine does not fail a proof, and
  # the clock stops a task that hangs without using the processor
  (
    ulimit -t "$limit"
    timeout $((limit * 4)) sby -f -d "$out/${name}_$task" "$name.sby" "$task"
  ) > "$log" 2>&1
  done_line=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*' "$log" | tail -n 1)
  status=$(echo "$done_line" | sed -n 's/DONE (\([A-Z]*\),.*/\1/p')
  code=$(echo "$done_line" | sed -n 's/.*rc=//p')
  # a witness task expects its one assertion to fail, and sby then returns 0
  if [ "$status" = FAIL ] && [ "$code" = 0 ]; then
    if grep -q 'failed assertion .*wrap_witness' "$log"; then
      result="FAIL as expected"
    else
      result="FAIL of another assertion"
    fi
  elif [ "$status" = PASS ] && [ "$code" != 0 ]; then
    result="PASS with rc=$code"
  else
    result=${status:-TIMEOUT}
  fi
  echo "$result" > "$out/${name}_${task}.result"
  echo "$name $task: $result"
}

report() {
  passed=0
  failed=0
  for entry in $(list); do
    name=${entry%/*}
    task=${entry#*/}
    result=$(cat "$out/${name}_${task}.result" 2> /dev/null || echo "did not run")
    echo "$name $task: $result"
    case $result in
      PASS | "FAIL as expected") passed=$((passed + 1)) ;;
      *) failed=$((failed + 1)) ;;
    esac
  done
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
}

case ${1:-} in
  list) list ;;
  run) run "$2" ;;
  report) report ;;
  *)
    echo "usage: $0 list | run NAME/TASK | report" >&2
    exit 2
    ;;
esac
