#!/usr/bin/env bash
# Runs every unit and top-level test, prints one line per test and the closing count.
# Tests named in dv/known_issues.txt are reported on their own line and do not fail the run.
set -uo pipefail
cd "$(dirname "$0")/.."

logs=build/logs
mkdir -p "$logs"
jobs=${JOBS:-$(nproc)}
known=$(grep -v '^#' dv/known_issues.txt 2>/dev/null | awk '{print $1}')

list=$(mktemp)
for script in dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$script")")
  for build in large small; do
    echo "unit-$unit-$build bash $script $build" >> "$list"
  done
done
grep -v '^#' dv/tests.txt 2>/dev/null | while read -r test build; do
  [ -n "${test:-}" ] && echo "$test-$build bash dv/run.sh $test $build" >> "$list"
done

# top-level models are built once per build before the tests share them
for build in small large; do
  if ! bash dv/run.sh --build-only "$build" > "$logs/build-$build.log" 2>&1; then
    echo "FAIL build-$build"
  fi
done

run_one() {
  name=$1; shift
  if "$@" > "build/logs/$name.log" 2>&1; then echo "PASS $name"; else echo "FAIL $name"; fi
}
export -f run_one
results=$(xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$list")
rm -f "$list"

passed=0; listed=0; unexpected=0
while read -r verdict name; do
  [ -z "${name:-}" ] && continue
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1)); echo "PASS $name"
  else
    if echo "$known" | grep -qx "$name"; then echo "FAIL $name (known issue)"; listed=$((listed + 1))
    else echo "FAIL $name"; unexpected=$((unexpected + 1)); fi
  fi
done <<< "$(sort -k2 <<< "$results")"

echo "known issues: $listed listed tests failed (dv/known_issues.txt)"
echo "$passed passed, $unexpected failed"
[ "$unexpected" -eq 0 ]
