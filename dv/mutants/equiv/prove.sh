#!/usr/bin/env bash
# usage: prove.sh ID [large|small]
set -euo pipefail

id=$1
build=${2:-small}
case $build in
  large) cfg=HdCfgLarge ;;
  small) cfg=HdCfgSmall ;;
  *) echo "usage: $0 ID large|small" >&2; exit 2 ;;
esac

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${BUILD_DIR:-$root/build/mutants_triage/equiv}/$id-$build
rm -rf "$out"
mkdir -p "$out/gate"

# mutated copy of the sources
cp -r "$root/rtl" "$root/syn" "$out/gate/"
ln -s "$root" "$out/gold"
python3 "$root/dv/mutants/mutants.py" apply "$id" "$out/gate"

sed "s/HdCfgSmall/$cfg/g" "$root/dv/mutants/equiv/$id/$id.eqy" > "$out/$id.eqy"
# under make -j the partitions take their jobs from make's job budget
jobs=(-j "$(nproc)")
[[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && jobs=()
cd "$out"
eqy -f "${jobs[@]}" "$id.eqy" > eqy.log 2>&1 || { tail -20 eqy.log; echo "FAIL $id $build"; exit 1; }
grep -q "Successfully proved designs equivalent" eqy.log || { tail -20 eqy.log; echo "FAIL $id $build"; exit 1; }
echo "PASS $id $build"
