#!/bin/bash
# usage: run.sh large|small [seed]
set -euo pipefail

build=${1:-large}
seed=${2:-1}
latencies=${LATENCIES:-"2 3 4"}
case "$build" in
  large) small=0 ;;
  small) small=1 ;;
  *) echo "usage: $0 large|small [seed]" >&2; exit 2 ;;
esac

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build/dv/match_$build}
mkdir -p "$out"
cd "$root"
source dv/sim_check.sh

rm -f "$out/jobs.txt" "$out/codebook.hex"
python3 dv/unit/match/match_model.py "$build" "$out" --seed "$seed"
need_file "$out/jobs.txt"
need_file "$out/codebook.hex"

# under make -j the compile joins make's job budget
jobs="-j 2"
case ${MAKEFLAGS:-} in *jobserver-auth*) jobs= ;; esac

# the codebook read latency is swept over the range the bank RAMs may take
for latency in $latencies; do
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb_match -GSmall="$small" -GReadLatency="$latency" -f dv/unit/match/match.f \
    --Mdir "$out/obj_$latency" -o tb_match $jobs >"$out/build_$latency.log" 2>&1 || {
    tail -30 "$out/build_$latency.log" >&2
    exit 1
  }
  run_sim "$out/sim_$latency.log" "^tb_match: PASS$" "$out/obj_$latency/tb_match" +cases="$out" +seed="$seed"
  cat "$out/sim_$latency.log"
done
