# sourced by the unit test scripts

# input files from the models
need_file() {
  [ -s "$1" ] && return 0
  echo "FAIL: $1 is missing or empty"
  return 1
}

# run_sim LOG PASS COMMAND... runs a testbench into LOG with a time limit. It fails on a non-zero
# exit, a time-out, an error or assertion message, or a missing pass line (extended regex PASS).
# The messages are searched as well because the simulator goes on after a failed assertion
# when its error limit is raised.
run_sim() {
  local log=$1
  local pass=$2
  local limit=${SIM_TIMEOUT:-1800}
  local status=0
  shift 2
  timeout "$limit" "$@" > "$log" 2>&1 || status=$?
  if [ "$status" -eq 0 ] && grep -q -E "$pass" "$log" &&
    ! grep -q -E 'Assertion failed|%Error|%Fatal|^ERROR' "$log"; then
    return 0
  fi
  tail -n 30 "$log"
  [ "$status" -eq 124 ] && echo "timed out after $limit s"
  echo "FAIL: $log (exit status $status)"
  return 1
}
