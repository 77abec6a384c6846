#!/usr/bin/env bash
# usage: run.sh large|small
set -euo pipefail

build=${1:-large}
case "$build" in
  large) small=0 ;;
  small) small=1 ;;
  *) echo "usage: $0 large|small" >&2; exit 2 ;;
esac

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build/front/unit-$build}
seeds=${SEEDS:-"1 2"}
mkdir -p "$out"
cd "$root"
source dv/sim_check.sh

common="rtl/pkg/hd_pkg.sv rtl/pkg/hd_reg_pkg.sv rtl/common/hd_fifo.sv rtl/common/hd_ram_sp.sv rtl/common/hd_ram_1r1w.sv rtl/common/hd_secded_enc.sv rtl/common/hd_secded_dec.sv"
status=0
# under make -j the compile joins make's job budget
jobs="-j 2"
case ${MAKEFLAGS:-} in *jobserver-auth*) jobs= ;; esac

for unit in cond cov cb; do
  extra=
  if [ "$unit" = cov ]; then
    extra="rtl/common/hd_add_split.sv rtl/cov/hd_cov_mvdr.sv"
  fi
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module "tb_$unit" -GSmall="$small" $common $extra "rtl/$unit/hd_$unit.sv" \
    "dv/unit/front/tb_$unit.sv" --Mdir "$out/$unit" -o "tb_$unit" $jobs \
    > "$out/build-$unit.log" 2>&1 || { tail -30 "$out/build-$unit.log" >&2; status=1; continue; }
  for seed in $seeds; do
    log=$out/run-$unit-$seed.log
    cases=
    if [ "$unit" = cov ]; then
      # the weights jobs and their matrices come from the emulation
      rm -f "$out/cov-cases-$seed.txt"
      python3 dv/unit/front/cov_cases.py "$build" "$out/cov-cases-$seed.txt" --seed "$seed" ||
        { echo "FAIL tb_cov $build seed $seed: no weights cases"; status=1; continue; }
      cases=+cases=$out/cov-cases-$seed.txt
    fi
    if run_sim "$log" "^PASS tb_$unit: [1-9]" "$out/$unit/tb_$unit" +seed="$seed" +verilator+seed+"$seed" $cases; then
      grep -E "^(PASS|rate|mvdr)" "$log"
    else
      echo "FAIL tb_$unit $build seed $seed"
      status=1
    fi
  done
done
exit $status
