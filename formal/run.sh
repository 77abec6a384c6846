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
    status=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -d'(' -f2)
    echo "$name $task: ${status:-TIMEOUT}"
    [ "$status" = PASS ] || failed=1
  done
done

exit $failed
