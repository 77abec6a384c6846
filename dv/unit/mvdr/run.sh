#!/bin/bash
# usage: run.sh large|small [seed]
set -euo pipefail

build=${1:-large}
seed=${2:-1}
case "$build" in
  large) small=0 ;;
  small) small=1 ;;
  *) echo "usage: $0 large|small [seed]" >&2; exit 2 ;;
esac

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build/dv/mvdr_$build}
mkdir -p "$out"
cd "$root"
source dv/sim_check.sh

rm -f "$out/cases.txt"
python3 dv/unit/mvdr/mvdr_cases.py "$build" "$out/cases.txt" --seed "$seed"
need_file "$out/cases.txt"

# under make -j the compile joins make's job budget
jobs="-j 2"
case ${MAKEFLAGS:-} in *jobserver-auth*) jobs= ;; esac

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --top-module tb_mvdr -GSmall="$small" -f dv/unit/mvdr/mvdr.f \
  --Mdir "$out/obj" -o tb_mvdr $jobs >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log" >&2
  exit 1
}

run_sim "$out/sim.log" "^tb_mvdr: PASS$" "$out/obj/tb_mvdr" +cases="$out/cases.txt" +seed="$seed"
cat "$out/sim.log"
