#!/usr/bin/env bash
# eqcheck of one routed netlist against the RTL, module by module where synthesis kept units apart
set -euo pipefail

top=$1
synth_dir=$2
pnr_dir=$3
lib_dir=$4
shift 4
sources=("$@")
read -r -a kept <<< "${SYNTH_KEEP_MODULES:-}"

cell_libs=()
for group in SEQ INVBUF SIMPLE AO OA; do
  cell_libs+=($(ls "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*))
done
macro_libs=()
for macro in fakeram7_128x64 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 fakeregfile_128x64; do
  macro_libs+=("$lib_dir/$macro.lib")
done
lib_options=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  lib_options+=(--lib "$lib")
done
quoted_libs=$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}")

netlist=$(realpath "$pnr_dir/results/asap7/$top/base/6_final.v")
work=$(realpath "$pnr_dir")/equiv
verdicts=$work/verdicts.txt
rm -rf "$work"
mkdir -p "$work"
: > "$verdicts.partial"

# one line a proof in the verdict file: name, verdict, cells, seconds
record() {
  echo "$1 $2 $3 $4" >> "$verdicts.partial"
  echo "equivalence of $1: $2 ($3 cells, $4 s)"
}

# the text of one module of a netlist
module_text() {
  awk -v name="$1" '
    $1 == "module" { split($2, head, "("); inside = (head[1] == name) }
    inside { print }
    inside && $1 == "endmodule" { inside = 0 }
  ' "$2"
}

# library cells and macros, without the instances of kept modules
count_cells() {
  grep -c -E '^ *([A-Za-z0-9_]+_ASAP7_[A-Za-z0-9_]+|fake[a-z0-9_]+) ' "$1" || true
}

# prove REF_TOP NET_TOP NET_FILE REFERENCE_SOURCES... in a folder of its own, with the reference
# and netlist one folder below, since eqcheck refuses inputs in its working folder
prove() {
  ref_top=$1
  net_top=$2
  net_file=$3
  shift 3
  name=${net_top#\\}
  run=$work/proof/$(echo "$name" | tr -c 'A-Za-z0-9_\n' '_')
  mkdir -p "$run/in"
  if ! gatesyn ref --top "$ref_top" "${lib_options[@]}" -o "$run/in/ref.v" --findings "$run/in/findings.txt" \
    "$@" > "$run/ref.log" 2>&1; then
    tail -5 "$run/ref.log"
    record "$name" refused 0 0
    return
  fi
  cp "$net_file" "$run/in/net.v"
  cells=$(count_cells "$run/in/net.v")
  cp -r -l "$synth_dir/stages" "$run/in/stages"
  cat > "$run/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$ref_top'
verilog_design2_top: '$name'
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
  start=$(date +%s)
  status=0
  (cd "$run" && eqcheck --config job.yaml > equiv.log 2>&1) || status=$?
  seconds=$(($(date +%s) - start))
  # only exit 0 is a proof
  case $status in
    0) verdict=proved ;;
    1) verdict=different ;;
    2) verdict=undecided ;;
    *) verdict=refused-$status ;;
  esac
  record "$name" "$verdict" "$cells" "$seconds"
}

if [ ${#kept[@]} -eq 0 ]; then
  prove "$top" "$top" "$netlist" "${sources[@]}"
else
  # the references of the kept modules come from the design elaborated with its hierarchy, in
  # which each module has the parameters of its place
  mkdir -p "$work/elab"
  gatesyn elab --keep-hier --top "$top" "${lib_options[@]}" -o "$work/elab/design.v" "${sources[@]}" \
    > "$work/elab/elab.log" 2>&1 || { tail -5 "$work/elab/elab.log"; exit 1; }
  # smallest first, so that a run cut short has proved most of the modules
  mapfile -t modules < <(awk '
    $1 == "module" { split($2, head, "("); name = head[1]; order[name] = 0 }
    /^ *([A-Za-z0-9_]+_ASAP7_[A-Za-z0-9_]+|fake[a-z0-9_]+) / { order[name]++ }
    END { for (name in order) print order[name], name }
  ' "$netlist" | sort -n | cut -d ' ' -f 2)
  mapfile -t references < <(awk '$1 == "module" { split($2, head, "("); print head[1] }' "$work/elab/design.v")
  boxes=()
  for module in "${modules[@]}"; do
    [ "$module" = "$top" ] && continue

    # a copy that layout made of a kept module is named after the module and its place
    reference=""
    for candidate in "${references[@]}"; do
      case ${module#\\} in
        "$candidate" | "${candidate}_"*) [ ${#candidate} -gt ${#reference} ] && reference=$candidate ;;
      esac
    done
    if [ -z "$reference" ]; then
      record "${module#\\}" unknown 0 0
      continue
    fi
    printf '%s\n' "${boxes[@]}" | grep -qx -- "$reference" || boxes+=(--blackbox "$reference")
    module_text "$module" "$netlist" > "$work/net.v"
    prove "$reference" "$module" "$work/net.v" "$work/elab/design.v"
  done

  # the top's own logic, with the kept modules as boxes
  for module in "${kept[@]}"; do
    printf '%s\n' "${modules[@]}" | grep -qx -- "$module" || record "$module" missing 0 0
  done
  module_text "$top" "$netlist" > "$work/$top.net.v"
  prove "$top" "$top" "$work/$top.net.v" "${boxes[@]}" "$work/elab/design.v"
fi

# the verdict file appears only once every proof has ended
mv "$verdicts.partial" "$verdicts"
if grep -v -q ' proved ' "$verdicts"; then
  echo "equivalence of $top: not proved"
  exit 1
fi
echo "equivalence of $top: proved"
