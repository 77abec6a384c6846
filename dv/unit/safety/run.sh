#!/usr/bin/env bash
# usage: run.sh [large|small] [seed]
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-large}
seed=${2:-1}

case "$build" in
  large) cfg=HdCfgLarge ;;
  small) cfg=HdCfgSmall ;;
  *) echo "unknown build: $build" >&2; exit 2 ;;
esac

out="$root/build/safety/unit-$build"
mkdir -p "$out"
source "$root/dv/sim_check.sh"

verilator --binary --timing --assert \
  --top-module tb --Mdir "$out" -o tb_safety \
  +define+HD_TB_CFG=hd_pkg::$cfg \
  "$root/rtl/lint.vlt" \
  "$root/rtl/pkg/hd_pkg.sv" \
  "$root/rtl/pkg/hd_reg_pkg.sv" \
  "$root/rtl/common/hd_crc32.sv" \
  "$root/rtl/safety/hd_safety_watchdog.sv" \
  "$root/rtl/safety/hd_safety_st.sv" \
  "$root/rtl/safety/hd_safety.sv" \
  "$root/rtl/alive/hd_alive.sv" \
  "$root/dv/unit/safety/tb_safety.sv" > "$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}

run_sim "$out/run.log" "^PASS: [1-9][0-9]* checks" "$out/tb_safety" +seed="$seed"
grep -E "^(test|PASS)" "$out/run.log"
