#!/usr/bin/env bash
# usage: regress.sh list | known | run NAME [SIMULATOR] | verdict NAME [SIMULATOR] |
#   report [SIMULATOR [NAME...]]
# make test runs each listed test as a job of its own and then the report. A run records its
# verdict and succeeds, and verdict fails unless the recorded verdict is a pass.
# Tests listed in doc/known_issues.rst are reported on their own line and do not fail the run.
# Top-level tests run in the coverage build, so that make coverage can use their data,
# except the measurement tests, which dv/run.sh runs in the plain build.
# Another simulator runs the top-level tests only, with their logs in build/logs/SIMULATOR, and
# its report covers the names given or else every top-level test.
set -uo pipefail
cd "$(dirname "$0")/.."

measurements="throughput throughput_st accuracy mvdr_throughput mvdr_mixed mvdr_accuracy mvdr_accuracy0"

list() {
  # longest first: the measurement runs, then the top-level tests, then the unit tests
  for test in $measurements; do
    awk -v test="$test" '!/^#/ && $1 == test { print $1 "-" $2 }' dv/tests.txt
  done
  awk -v skip=" $measurements " '!/^#/ && NF && index(skip, " " $1 " ") == 0 { print $1 "-" $2 }' dv/tests.txt
  for script in dv/unit/*/run.sh; do
    unit=$(basename "$(dirname "$script")")
    echo "unit-$unit-large"
    echo "unit-$unit-small"
  done
}

# the failing tests listed in doc/known_issues.rst, one NAME-BUILD a line
known() {
  sed -n 's/^   \* - ``\([a-z0-9_-]*\)``.*/\1/p' doc/known_issues.rst
}

log_folder() {
  if [ "$1" = verilator ]; then echo build/logs/test; else echo "build/logs/$1"; fi
}

# the names of one simulator's runs
names() {
  if [ "$1" = verilator ]; then list; else list | grep -v '^unit-'; fi
}

run() {
  name=$1
  simulator=$2
  build=${name##*-}
  test=${name%-*}
  logs=$(log_folder "$simulator")
  mkdir -p "$logs"
  rm -f "$logs/$name.result"
  if [[ $test == unit-* ]]; then
    if [ "$simulator" != verilator ]; then
      echo "FAIL $name (the unit tests run in verilator only)"
      return 1
    fi
    command=(bash "dv/unit/${test#unit-}/run.sh" "$build")
  elif [ "$simulator" = verilator ]; then
    command=(env SEED=1 COVERAGE=1 bash dv/run.sh "$test" "$build")
  else
    command=(env SEED=1 bash dv/run.sh "$test" "$build" "$simulator")
  fi
  if "${command[@]}" > "$logs/$name.log" 2>&1; then verdict=PASS; else verdict=FAIL; fi
  echo "$verdict" > "$logs/$name.result"
  echo "$verdict $name"
}

verdict() {
  name=$1
  logs=$(log_folder "$2")
  verdict=$(cat "$logs/$name.result" 2> /dev/null)
  if [ -z "$verdict" ]; then
    echo "FAIL $name (did not run)"
  fi
  [ "$verdict" = PASS ]
}

report() {
  simulator=$1
  logs=$(log_folder "$simulator")
  shift
  chosen=("$@")
  listed_known=$(known)
  passed=0
  listed=0
  unexpected=0
  [ ${#chosen[@]} -gt 0 ] || mapfile -t chosen < <(names "$simulator")
  for name in $(printf '%s\n' "${chosen[@]}" | sort); do
    verdict=$(cat "$logs/$name.result" 2> /dev/null)
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
      echo "PASS $name"
      continue
    fi
    if [ "$verdict" != FAIL ]; then
      echo "FAIL $name (did not run)"
      unexpected=$((unexpected + 1))
    elif echo "$listed_known" | grep -qx "$name"; then
      echo "FAIL $name (known issue)"
      listed=$((listed + 1))
    else
      echo "FAIL $name"
      unexpected=$((unexpected + 1))
    fi
  done
  echo "known issues: $listed listed tests failed (doc/known_issues.rst)"
  echo "$passed passed, $unexpected failed"
  [ "$unexpected" -eq 0 ]
}

case ${1:-} in
  list) list ;;
  known) known ;;
  run) run "$2" "${3:-verilator}" ;;
  verdict) verdict "$2" "${3:-verilator}" ;;
  report) report "${2:-verilator}" "${@:3}" ;;
  *)
    echo "usage: $0 list | known | run NAME [SIMULATOR] | verdict NAME [SIMULATOR] | report [SIMULATOR [NAME...]]" >&2
    exit 2
    ;;
esac
