#!/usr/bin/env bash
# Writes the scene files of this folder with the scene generator and the floating-point model,
# and the expected weights with the emulation.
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

# expected weights of the MVDR tests, from the emulation of the MVDR chain
weights() {
  local build=$1 shapes=()
  shift
  for shape in "$@"; do shapes+=(--shape "$shape"); done
  python3 dv/tests/cases/hd_weights.py --scenes "dv/tests/cases/frame_$build.txt" --source frame \
    --loads 0,0x148,0x1000 "${shapes[@]}" --out "dv/tests/cases/weights_$build.txt"
  python3 dv/tests/cases/hd_weights.py --scenes "dv/tests/cases/rank_$build.txt" --source rank \
    --loads 0,0x148 --append --out "dv/tests/cases/weights_$build.txt"
}

# N = P - 2, P and P + 1, and Kb = 2 at the largest N
weights small 2,2 4,2 5,2 8,2
weights large 6,4 8,4 9,4 16,2
