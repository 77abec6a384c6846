#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
target=${TARGET:-90}
parallel=${PARALLEL:-$(nproc)}
waivers=dv/coverage_waivers.txt
known=$(bash dv/regress.sh known)
status=0

fail() {
  echo "coverage: $*"
  status=1
}

# data older than any source of the model is run again
newest=$(ls -t $(grep -hv '^[+-]' rtl/hd_doa.f dv/tb/hd_tb.f) rtl/top/hd_doa_small.sv \
  rtl/hd_doa.f dv/tb/hd_tb.f dv/tb/* dv/run.sh dv/tests.txt | head -1)
[ -n "$newest" ] || {
  echo "coverage: no sources found"
  exit 1
}
fresh() {
  [ -f "$1" ] && [ "$1" -nt "$newest" ]
}

echo "line and branch coverage of rtl/ from the top-level tests of dv/tests.txt at seed 1, each"
echo "build on its own, without the unit tests and the measurement tests"

rm -f build/cov/waivers_used.tmp
[ -f "$waivers" ] || fail "no waiver list $waivers"
grep -v -E '^(#|$)' "$waivers" 2> /dev/null | grep -v -E '^(line|branch) rtl/[^ ]+:[0-9]+ .+' |
  while read -r entry; do echo "coverage: unparsed waiver: $entry"; done | grep . && status=1

for build in small large; do
  out=build/cov/$build
  mkdir -p "$out/data"
  tests=$(awk -v build="$build" '!/^#/ && $2 == build { print $1 }' dv/tests.txt)
  [ -n "$tests" ] || fail "no $build-build tests in dv/tests.txt"

  # run the tests whose data a test run of the current sources has not left
  pending=()
  for test in $tests; do
    fresh "$out/data/${test}_1.dat" || fresh "$out/data/${test}_1.measurement" || pending+=("$test")
  done
  if [ ${#pending[@]} -ne 0 ]; then
    echo "running ${pending[*]} ($build)"
    printf '%s\n' "${pending[@]}" |
      xargs -P "$parallel" -I{} sh -c 'SEED=1 COVERAGE=1 COVERAGE_ONLY=1 bash dv/run.sh {} "$1" > "$2/{}.out" 2>&1' _ \
        "$build" "$out"
  fi

  # every test leaves its data or a measurement marker, and only passing tests count
  used=()
  for test in $tests; do
    data=$out/data/${test}_1.dat
    if fresh "$out/data/${test}_1.measurement"; then
      echo "$build $test: measurement test, run without coverage"
    elif ! fresh "$data"; then
      fail "$build $test: no coverage data (crash or build error, see $out/${test}_verilator_1.log)"
    elif grep -q '^TEST PASSED' "$out/${test}_verilator_1.log" 2> /dev/null &&
      ! grep -q 'Assertion failed' "$out/${test}_verilator_1.log"; then
      used+=("$data")
    elif echo "$known" | grep -qx "$test-$build"; then
      echo "$build $test: failed, a known issue, left out"
    else
      fail "$build $test: test failed, left out"
    fi
  done
  echo "$build: coverage from ${#used[@]} tests"
  if [ ${#used[@]} -eq 0 ]; then
    fail "$build: no coverage data"
    continue
  fi

  rm -f "$out/merged.dat" "$out/merged.info"
  verilator_coverage --write "$out/merged.dat" "${used[@]}" > "$out/merge.log" 2>&1 &&
    verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >> "$out/merge.log" 2>&1 ||
    {
      cat "$out/merge.log"
      fail "$build: merging the coverage data failed"
      continue
    }

  # points as KIND FILE:LINE KEY HITS, with a line that neither parser knows reported as such
  {
    awk '
      /^SF:/ { file = substr($0, 4); next }
      /^DA:/ { split(substr($0, 4), field, ","); print "line", file ":" field[1], "-", field[2]; next }
      /^(TN:|FN:|FNDA:|FNF:|FNH:|BRDA:|BRF:|BRH:|LF:|LH:|end_of_record$)/ { next }
      { print "unparsed", FILENAME ":" NR, "-", 0 }
    ' "$out/merged.info"
    tr '\001\002' '|=' < "$out/merged.dat" | awk -F'|' '
      NR == 1 && /^# SystemC::Coverage-3$/ { next }
      !/^C \047\|.*\047 [0-9]+$/ { print "unparsed", "merged.dat:" NR, "-", 0; next }
      {
        count = $0
        sub(/.*\047 /, "", count)
        body = $0
        sub(/\047 [0-9]+$/, "", body)
        fields = split(body, field, "|")
        delete value
        for (i = 2; i <= fields; i++) {
          split(field[i], pair, "=")
          value[pair[1]] = pair[2]
        }
        if (value["t"] == "branch") {
          print "branch", value["f"] ":" value["l"], value["n"] "/" value["o"], count
        } else if (value["t"] == "user" && value["o"] ~ /^cp_/) {
          print "cover", value["o"], "-", count
        }
      }'
  } > "$out/points.txt"

  if grep -q '^unparsed' "$out/points.txt"; then
    grep '^unparsed' "$out/points.txt" | head -5
    fail "$build: coverage data with lines that are not understood"
  fi

  # rtl points only, each counted once over instances, waived points left out
  awk -v root="$root/" -v build="$build" -v target="$target" '
    FILENAME == ARGV[1] {
      if ($0 ~ /^(#|$)/) next
      waived[$1 " " $2] = 1
      next
    }
    $1 == "line" || $1 == "branch" {
      name = $2
      sub(root, "", name)
      if (name !~ /^rtl\//) next
      if (($1 " " name) in waived) { matched[$1 " " name] = 1; next }
      key = $1 " " name " " $3
      if (!(key in hit)) hit[key] = 0
      if ($4 > 0) hit[key] = 1
    }
    function rate(covered, all) { return all ? 100.0 * covered / all : 0.0 }
    END {
      for (key in waived) if (key in matched) print "waiver used", key > "/dev/stderr"
      for (key in hit) {
        split(key, part, " ")
        split(part[2], path, "/")
        unit = path[2]
        units[unit] = 1
        all[part[1], unit]++
        all[part[1], "total"]++
        covered[part[1], unit] += hit[key]
        covered[part[1], "total"] += hit[key]
      }
      printf "%s build\n%-8s %22s %22s\n", build, "unit", "lines", "branches"
      count = 0
      for (unit in units) order[++count] = unit
      for (i = 1; i <= count; i++) for (j = i + 1; j <= count; j++)
        if (order[j] < order[i]) { swap = order[i]; order[i] = order[j]; order[j] = swap }
      order[++count] = "total"
      for (i = 1; i <= count; i++) {
        unit = order[i]
        printf "%-8s %6d of %-6d %6.1f%% %6d of %-6d %6.1f%%\n", unit,
          covered["line", unit], all["line", unit], rate(covered["line", unit], all["line", unit]),
          covered["branch", unit], all["branch", unit],
          rate(covered["branch", unit], all["branch", unit])
      }
      if (all["line", "total"] == 0 || all["branch", "total"] == 0) {
        print "no line or branch points of rtl/ in the data"
        exit 1
      }
      if (rate(covered["line", "total"], all["line", "total"]) < target ||
          rate(covered["branch", "total"], all["branch", "total"]) < target) {
        printf "%s build: coverage below %d%%\n", build, target
        exit 1
      }
    }' <(grep -v -E '^(#|$)' "$waivers" 2> /dev/null) "$out/points.txt" 2> "$out/waivers_used.txt" ||
    status=1
  sed 's/^waiver used //' "$out/waivers_used.txt" >> build/cov/waivers_used.tmp
  awk '$1 == "cover" { print $2, $4 }' "$out/points.txt" > "$out/cover_points.txt"
done

# a waiver must still name a point in one of the builds
grep -v -E '^(#|$)' "$waivers" 2> /dev/null | while read -r kind place reason; do
  grep -qx "$kind $place" build/cov/waivers_used.tmp 2> /dev/null ||
    echo "coverage: waiver $kind $place names no point of either build"
done | grep . && status=1
rm -f build/cov/waivers_used.tmp

# cover points of the test plan, by name, with the hits of each build
echo "cover point                                small      large"
points=$(cat build/cov/small/cover_points.txt build/cov/large/cover_points.txt 2> /dev/null |
  awk '{ print $1 }' | sort -u)
if [ -z "$points" ]; then
  fail "no cover points (cp_<name>) in the data"
fi
for point in $points; do
  small=$(awk -v name="$point" '$1 == name { print $2 }' build/cov/small/cover_points.txt)
  large=$(awk -v name="$point" '$1 == name { print $2 }' build/cov/large/cover_points.txt)
  printf '%-40s %8s %10s\n' "$point" "${small:--}" "${large:--}"
  [ "$((${small:-0} + ${large:-0}))" -gt 0 ] || fail "cover point $point never hit"
done

[ "$status" -eq 0 ] && echo "coverage: pass" || echo "coverage: FAIL"
exit "$status"
