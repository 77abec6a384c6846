#!/usr/bin/env bash
# Runs every unit and top-level test, prints one line per test and the closing count.
# Tests listed in doc/known_issues.rst are reported on their own line and do not fail the run.
# Top-level tests run in the coverage build, so that make coverage can use their data,
# except the measurement tests, which dv/run.sh runs in the plain build.
set -uo pipefail
cd "$(dirname "$0")/.."

logs=build/logs
mkdir -p "$logs"
parallel=${PARALLEL:-$(nproc)}
known=$(sed -n 's/^   \* - ``\([a-z0-9-]*\)``.*/\1/p' doc/known_issues.rst)

list=$(mktemp)
for script in dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$script")")
  for build in large small; do
    echo "unit-$unit-$build bash $script $build" >> "$list"
  done
done
grep -v '^#' dv/tests.txt 2>/dev/null | while read -r test build; do
  [ -n "${test:-}" ] && echo "$test-$build env SEED=1 COVERAGE=1 bash dv/run.sh $test $build" >> "$list"
done

# the first top-level test of each build also builds its model, which the rest then share
first=$(mktemp)
for build in small large; do
  grep -m1 -- "-$build env SEED=1 COVERAGE=1 bash dv/run.sh" "$list" >> "$first"
done
grep -v -x -F -f "$first" "$list" > "$list.rest"

run_one() {
  name=$1; shift
  if "$@" > "build/logs/$name.log" 2>&1; then echo "PASS $name"; else echo "FAIL $name"; fi
}
export -f run_one
# unit tests run beside the two model builds, then the other top-level tests share the models
phase1=$(cat "$first"; grep '^unit-' "$list.rest")
phase2=$(grep -v '^unit-' "$list.rest")
results=$(for phase in "$phase1" "$phase2"; do
  printf '%s\n' "$phase" | grep . | xargs -P "$parallel" -L 1 bash -c 'run_one "$@"' _
done)
rm -f "$list" "$list.rest" "$first"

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

echo "known issues: $listed listed tests failed (doc/known_issues.rst)"
echo "$passed passed, $unexpected failed"
[ "$unexpected" -eq 0 ]
