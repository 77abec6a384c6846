#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
for build in ${BUILDS:-small large}; do
  "$here/../prove.sh" M52 "$build"
done
