#!/usr/bin/env bash
# Writes the scene files of this folder with the scene generator and the floating-point model.
set -euo pipefail
cd "$(dirname "$0")/../../.."

scene() {
  python3 dv/scripts/hd_scene.py --build "$1" --kind "$2" --jobs "$3" --seed "$4" \
    --out "dv/tests/cases/$5_$1.txt"
}

scene small random 16 1 frame
scene large random 8 2 frame
scene small fullscale 2 1 fullscale
scene large fullscale 2 1 fullscale
scene small rank 6 3 rank
scene large rank 6 4 rank
scene small corner 8 5 corner
scene large corner 8 6 corner
