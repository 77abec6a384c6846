#!/usr/bin/env bash
# The proof is expected to fail at e1_valid_q and nowhere else.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)

for build in ${BUILDS:-small large}; do
  log=${BUILD_DIR:-$root/build/mutants_triage/equiv}/M39-$build/eqy.log
  if "$here/../prove.sh" M39 "$build"; then
    echo "M39 proved equivalent at the processor ports, update the waiver"
    exit 1
  fi
  grep -q "Failed to prove equivalence for 1/" "$log" &&
    grep -q "Failed to prove equivalence of partition hd_qr_proc.e1_valid_q" "$log" || {
    echo "FAIL M39 $build: unexpected partitions failed"
    exit 1
  }
  echo "PASS M39 $build fails only at e1_valid_q"
done
