#!/bin/sh
# model check the read path and the checker pipeline with rumur
set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../build/model}
mkdir -p "$out"
status=0
for name in read_path checker_pipe; do
  rumur --deadlock-detection stuck "$here/$name.m" -o "$out/$name.c"
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if timeout 300 "$out/$name" > "$out/$name.log" 2>&1 && grep -q "No error found" "$out/$name.log"; then
    echo "$name: pass, $(grep 'states,' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')"
  else
    echo "$name: FAIL, see $out/$name.log"
    status=1
  fi
done
exit $status
