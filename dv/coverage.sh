#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/cov/small
target=${TARGET:-90}
cd "$root"

# build once, then every small-build test in parallel
rm -rf "$out/data" "$out/logs"
mkdir -p "$out/logs"
tests=$(awk '$2 == "small" { print $1 }' dv/tests.txt)
first=${tests%%$'\n'*}
status=0
COVERAGE=1 bash dv/run.sh "$first" small > "$out/logs/$first.txt" 2>&1 || status=1
printf '%s\n' $tests | tail -n +2 |
  xargs -P "$(nproc)" -I{} sh -c 'COVERAGE=1 bash dv/run.sh {} small > "$1/logs/{}.txt" 2>&1' _ "$out" ||
  status=1
grep -h -E '^(PASS|FAIL)' "$out"/logs/*.txt
[ "$status" -eq 0 ] || echo "note: some tests failed, their coverage is still counted"

# merge and report rtl files only
verilator_coverage --write "$out/merged.dat" "$out"/data/*.dat || { echo "no coverage data"; exit 1; }
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || exit 1

# lines from the lcov file, branches from the data file, each point counted once over instances
{
  awk '/^SF:/ { file = substr($0, 4) } /^DA:/ { split(substr($0, 4), field, ","); print "line", file ":" field[1], field[2] }' \
    "$out/merged.info"
  tr '\001\002' '|=' < "$out/merged.dat" | awk -F'|' '/t=branch/ {
    for (i = 2; i <= NF; i++) { split($i, pair, "="); value[pair[1]] = pair[2] }
    split($NF, tail, "\047 ")
    print "branch", value["f"] ":" value["l"] ":" value["n"] ":" value["o"], tail[2] + 0
  }'
} | awk -v root="$root/" -v target="$target" '
  {
    name = $2
    sub(root, "", name)
    if (name !~ /^rtl\//) next
    key = $1 " " name
    if (!(key in hit)) hit[key] = 0
    if ($3 > 0) hit[key] = 1
  }
  function rate(covered, all) { return all ? 100.0 * covered / all : 100.0 }
  END {
    for (key in hit) {
      split(key, part, " ")
      split(part[2], path, "/")
      unit = path[2]
      units[unit] = 1
      all[part[1], unit]++; all[part[1], "total"]++
      covered[part[1], unit] += hit[key]; covered[part[1], "total"] += hit[key]
    }
    printf "%-8s %20s %20s\n", "unit", "lines", "branches"
    count = 0
    for (unit in units) order[++count] = unit
    for (i = 1; i <= count; i++) for (j = i + 1; j <= count; j++)
      if (order[j] < order[i]) { swap = order[i]; order[i] = order[j]; order[j] = swap }
    order[++count] = "total"
    for (i = 1; i <= count; i++) {
      unit = order[i]
      printf "%-8s %6d/%-6d %6.1f%% %6d/%-6d %6.1f%%\n", unit, covered["line", unit],
        all["line", unit], rate(covered["line", unit], all["line", unit]),
        covered["branch", unit], all["branch", unit],
        rate(covered["branch", unit], all["branch", unit])
    }
    if (rate(covered["line", "total"], all["line", "total"]) < target ||
        rate(covered["branch", "total"], all["branch", "total"]) < target) {
      printf "coverage below %d%%\n", target
      exit 1
    }
  }' || status=2

# cover points of the test plan, from cover properties and covergroups
points=$(tr '\001\002' '|=' < "$out/merged.dat" | awk -F'|' '/t=user/ {
  for (i = 2; i <= NF; i++) { split($i, pair, "="); value[pair[1]] = pair[2] }
  split($NF, tail, "\047 ")
  print "cover", value["h"], value["o"], tail[2] + 0
}')
echo "${points:-no cover points in the data}"

[ "$status" -ne 2 ] || exit 1
exit 0
