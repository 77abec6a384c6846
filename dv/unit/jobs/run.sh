#!/usr/bin/env bash
# Builds the hd_jobs unit testbench with Verilator and runs it on fixed seeds.
# Usage: run.sh large|small
set -euo pipefail

build=${1:-large}
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build/jobs/unit-$build}
seeds=${SEEDS:-"1 2 3"}

case $build in
  large) defines="" ;;
  small) defines="+define+HD_SMALL" ;;
  *) echo "usage: $0 large|small" >&2; exit 2 ;;
esac

mkdir -p "$out"
cd "$root"
source dv/sim_check.sh
# under make -j the compile joins make's job budget
jobs="-j 2"
case ${MAKEFLAGS:-} in *jobserver-auth*) jobs= ;; esac

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  $jobs --Mdir "$out" --top-module tb -o tb $defines \
  -f dv/unit/jobs/files.f > "$out/build.log" 2>&1 || { tail -40 "$out/build.log"; exit 1; }

for seed in $seeds; do
  run_sim "$out/run-$seed.log" "^PASS jobs" "$out/tb" +verilator+seed+"$seed" || {
    echo "FAIL $build seed $seed"; exit 1; }
done
echo "PASS $build"
