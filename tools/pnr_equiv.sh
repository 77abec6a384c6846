#!/usr/bin/env bash
# eqcheck of one routed netlist against the RTL, with the synthesis stages as hints
set -euo pipefail

top=$1
synth_dir=$2
pnr_dir=$3
lib_dir=$4
shift 4
sources=("$@")

cell_libs=()
for group in SEQ INVBUF SIMPLE AO OA; do
  cell_libs+=($(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*))
done
macro_libs=()
for macro in fakeram7_128x64 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeregfile_128x64; do
  macro_libs+=("$lib_dir/$macro.lib")
done

work=$(realpath "$pnr_dir")/equiv
rm -rf "$work"
mkdir -p "$work/in"

# reference, netlist and hints one folder below the run
lib_options=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  lib_options+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_options[@]}" -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
  "${sources[@]}" > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; exit 1; }
cp "$pnr_dir/results/asap7/$top/base/6_final.v" "$work/in/net.v"
cp -r "$synth_dir/stages" "$work/in/stages"

quoted_libs=$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: ${EQUIV_THREADS:-2}
budget_wall_s: ${EQUIV_WALL_S:-3600}
report_json: 'report.json'
JOB

# only exit 0 is a proof
cd "$work"
status=0
eqcheck --config job.yaml > equiv.log 2>&1 || status=$?
grep -h 'Verdict' equiv.log | sed 's/^.*Verdict/Verdict/' || true
if [ "$status" -ne 0 ]; then
  echo "equivalence of $top: exit $status, not proved"
  exit 1
fi
echo "equivalence of $top: proved"
