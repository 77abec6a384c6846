#!/usr/bin/env bash
# Runs every proof task, or those of the .sby files given, and fails unless
# each one passes.
set -u

cd "$(dirname "$0")"
out=${FORMAL_OUT:-../build/formal}
limit=${FORMAL_TIMEOUT:-600}
mkdir -p "$out"

failed=0
for sby_file in ${@:-hd_fv_*.sby}; do
  name=${sby_file%.sby}
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby_file"); do
    log="$out/${name}_${task}.log"
    rm -rf "$out/${name}_${task}"
    timeout "$limit" sby -f --prefix "$out/$name" "$sby_file" "$task" >"$log" 2>&1
    done_line=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*' "$log" | tail -n 1)
    status=$(echo "$done_line" | sed -n 's/DONE (\([A-Z]*\),.*/\1/p')
    code=$(echo "$done_line" | sed -n 's/.*rc=//p')
    # a witness task expects its one assertion to fail, and sby then returns 0
    if [ "$status" = FAIL ] && [ "$code" = 0 ]; then
      if grep -q 'failed assertion .*wrap_witness' "$log"; then
        echo "$name $task: FAIL as expected"
      else
        echo "$name $task: FAIL of another assertion"
        failed=1
      fi
      continue
    fi
    echo "$name $task: ${status:-TIMEOUT}"
    [ "$status" = PASS ] && [ "$code" = 0 ] || failed=1
  done
done

exit $failed
