#!/usr/bin/env bash
# usage: run.sh large|small
set -euo pipefail

build=${1:-large}
case "$build" in
  large) define="" ;;
  small) define="+define+HD_SMALL" ;;
  *) echo "usage: $0 large|small" >&2; exit 2 ;;
esac
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
out=${E2E_BUILD_DIR:-$root/build/e2e}/$build
mkdir -p "$out"
source "$root/dv/sim_check.sh"

rm -f "$out/vectors.txt"
python3 "$here/gen_objects.py" "$build" "$out/vectors.txt"
need_file "$out/vectors.txt"

# under make -j the compile joins make's job budget
jobs="-j 2"
case ${MAKEFLAGS:-} in *jobserver-auth*) jobs= ;; esac

verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $define \
  $jobs --top-module tb -Mdir "$out/obj" -o tb \
  "$root/rtl/pkg/hd_pkg.sv" \
  "$root/rtl/common/hd_fifo.sv" \
  "$root/rtl/common/hd_ram_sp.sv" \
  "$root/rtl/common/hd_crc32.sv" \
  "$root/rtl/e2e/hd_e2e_check.sv" \
  "$root/rtl/e2e/hd_e2e_slots.sv" \
  "$root/rtl/e2e/hd_e2e_rec.sv" \
  "$root/rtl/e2e/hd_e2e.sv" \
  "$here/tb.sv" > "$out/build.log" 2>&1 || { cat "$out/build.log"; exit 1; }

run_sim "$out/run.log" "^PASS$" "$out/obj/tb" +vectors="$out/vectors.txt" +verilator+seed+1
grep -E "^(e2e unit test|PASS)" "$out/run.log"
