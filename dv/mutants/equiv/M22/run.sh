#!/usr/bin/env bash
# The proof is expected to fail at gain_vec_q and nowhere else.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
log=${BUILD_DIR:-$root/build/mutants_triage/equiv}/M22-small/eqy.log

if "$here/../prove.sh" M22 small; then
  echo "M22 proved equivalent at the CORDIC ports, update the waiver"
  exit 1
fi
grep -q "Failed to prove equivalence for 1/" "$log" &&
  grep -q "Failed to prove equivalence of partition hd_qr_cordic.gain_vec_q" "$log" || {
  echo "FAIL M22: unexpected partitions failed"
  exit 1
}
echo "PASS M22 fails only at gain_vec_q"
