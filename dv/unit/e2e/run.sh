#!/bin/sh
# build and run the hd_e2e unit test for one build (large or small)
set -e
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

python3 "$here/gen_objects.py" "$build" "$out/vectors.txt"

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

"$out/obj/tb" +vectors="$out/vectors.txt" +verilator+seed+1 > "$out/run.log" 2>&1 || status=$?
tail -n 20 "$out/run.log"
grep -q "^PASS" "$out/run.log" && [ -z "$status" ]
