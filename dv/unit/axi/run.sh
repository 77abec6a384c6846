#!/usr/bin/env bash
# usage: run.sh large|small
set -euo pipefail

build=${1:-large}
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$root/build/axi/unit-$build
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

verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  $jobs --Mdir "$out" --top-module tb -o tb $defines \
  -f dv/unit/axi/files.f > "$out/build.log" 2>&1 || { tail -40 "$out/build.log"; exit 1; }

# the age tracker alone, with its stamp started close to the wrap
verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  $jobs --Mdir "$out/age" --top-module tb_age -o tb_age \
  rtl/pkg/hd_pkg.sv rtl/axi/hd_axi_age.sv dv/unit/axi/tb_age.sv > "$out/build_age.log" 2>&1 || {
  tail -40 "$out/build_age.log"; exit 1; }

for seed in $seeds; do
  echo "seed $seed"
  run_sim "$out/run-$seed.log" "^PASS after" \
    "$out/tb" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 || {
    echo "FAIL $build seed $seed"; exit 1; }
  grep -E "^(mixed|slow|one stream|stray|no retry|safe|held|ARREADY|AWREADY|WREADY|after drain|after reset|long|PASS)" "$out/run-$seed.log"
  run_sim "$out/age-$seed.log" "^PASS after" \
    "$out/age/tb_age" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 || {
    echo "FAIL $build seed $seed (age tracker)"; exit 1; }
  grep -E "^(age tracker|PASS)" "$out/age-$seed.log"
done
echo "PASS $build"
