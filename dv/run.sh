#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: dv/run.sh TEST BUILD [SIMULATOR]" >&2
  exit 2
fi

test_name=$1
build=$2
simulator=${3:-verilator}
seed=${SEED:-1}
coverage=${COVERAGE:-0}
netlist=${NETLIST:-}
root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/verif/$build
if [ -n "$netlist" ]; then
  # a synthesized netlist of the small build, with the cell models named in CELL_MODELS
  if [ "$build" != small ] || [ "$simulator" = verilator ] || [ "$coverage" = 1 ]; then
    echo "a netlist runs for the small build only, in a four-state simulator, without coverage" >&2
    exit 2
  fi
  read -r -a cell_models <<< "${CELL_MODELS:-}"
  if [ ${#cell_models[@]} -eq 0 ]; then
    echo "FAIL $test_name $build (CELL_MODELS names no cell models)"
    exit 1
  fi
  for file in "$netlist" "${cell_models[@]}"; do
    [ -f "$file" ] || { echo "FAIL $test_name $build (missing $file)"; exit 1; }
  done
  out=$root/build/gate/$build
fi
cov_flags=()
if [ "$coverage" = 1 ]; then
  if [ "$simulator" != verilator ]; then
    echo "coverage is collected with verilator only" >&2
    exit 2
  fi
  out=$root/build/cov/$build
  cov_flags=(--coverage-line --coverage-user)
  mkdir -p "$out/data"
  rm -f "$out/data/${test_name}_$seed".*
fi
mkdir -p "$out"
cd "$root"

# measurement runs take their scenes from the generator at test time
plusargs=(+TEST="$test_name")
case $test_name in
  throughput | throughput_st | accuracy | mvdr_accuracy | mvdr_accuracy0 | mvdr_throughput | mvdr_mixed)
    # they also run without coverage, which would slow them down, and leave a marker instead
    if [ "$coverage" = 1 ]; then
      touch "$out/data/${test_name}_$seed.measurement"
      if [ "${COVERAGE_ONLY:-0}" = 1 ]; then
        echo "SKIP $test_name $build (measurement test, no coverage)"
        exit 0
      fi
      coverage=0
      cov_flags=()
      out=$root/build/verif/$build
      mkdir -p "$out"
    fi
    case $test_name in
      # the expected weights take about a second a scene in the emulation
      mvdr_accuracy | mvdr_accuracy0) jobs=${JOBS:-200} ;;
      mvdr_mixed) jobs=${JOBS:-800} ;;
      *) jobs=${JOBS:-2000} ;;
    esac
    case $test_name in
      mvdr_throughput | mvdr_mixed)
        # the weights streams cycle through the frame scenes
        plusargs+=(+JOBS="$jobs" +TIMEOUT=$((jobs * 8000 + 500000)))
        ;;
      *)
        scenes=$out/scenes_${test_name}_${jobs}_$seed.txt
        python3 dv/scripts/hd_scene.py --build "$build" --jobs "$jobs" --seed "$seed" --out "$scenes"
        plusargs+=(+CASES="$scenes" +JOBS="$jobs" +TIMEOUT=$((jobs * 5000 + 500000)))
        ;;
    esac
    ;;
esac

# the expected weights of generated scenes, one load_frac drawn from 1 up per scene beside 0
case $test_name in
  mvdr_accuracy | mvdr_accuracy0)
    python3 dv/tests/cases/hd_weights.py --scenes "$scenes" --source run --draw "$seed" \
      --out "$out/weights_${test_name}_${jobs}_$seed.txt"
    plusargs+=(+WEIGHTS="$out/weights_${test_name}_${jobs}_$seed.txt")
    ;;
esac

# the self-test object is the first scene, and its signature comes from the emulation
case $test_name in
  selftest | throughput_st | random_full | mvdr_ecc | mvdr_selftest)
    st_scenes=dv/tests/cases/frame_$build.txt
    [ "$test_name" = throughput_st ] && st_scenes=$out/scenes_${test_name}_${jobs}_$seed.txt
    python3 dv/scripts/hd_fixed.py --scenes "$st_scenes" --out "$out/signature_${test_name}_$seed.txt"
    plusargs+=(+ST_SIG="$out/signature_${test_name}_$seed.txt")
    ;;
esac

# file list for the build, from the shipped lists only
filelist=$out/files.f
{
  if [ -n "$netlist" ]; then
    echo "-f dv/gate/hd_gate.f"
    echo "$netlist"
    for file in "${cell_models[@]}"; do echo "-v $file"; done
  elif [ "$build" = small ]; then
    echo "+define+HD_SMALL"
    echo "-f rtl/hd_doa.f"
    echo "rtl/top/hd_doa_small.sv"
    echo "-f dv/tb/hd_tb.f"
  else
    echo "-f rtl/hd_doa.f"
    echo "-f dv/tb/hd_tb.f"
  fi
} > "$filelist.$$"
cmp -s "$filelist.$$" "$filelist" || mv "$filelist.$$" "$filelist"
rm -f "$filelist.$$"

read -r -a extra <<< "${PLUSARGS:-}"
plusargs+=("${extra[@]}")
log=$out/${test_name}_${simulator}_$seed.log

if [ "$simulator" = verilator ]; then
  binary=$out/obj/Vtb
  sources=$(cat rtl/hd_doa.f dv/tb/hd_tb.f | grep -v '^[+-]'; echo rtl/top/hd_doa_small.sv)
  # the stamp is taken before the build, so an edit made during the build still counts as newer,
  # and the lock keeps tests that start together from building the same model twice
  stamp=$out/obj/build.stamp
  mkdir -p "$out/obj"
  # under make -j the compile takes its jobs from make's job budget
  build_jobs=(-j "${BUILD_JOBS:-$(nproc)}")
  [[ ${MAKEFLAGS:-} == *jobserver-auth* ]] && build_jobs=()
  (
    flock 9
    if [ ! -x "$binary" ] || [ ! -f "$stamp" ] ||
      [ -n "$(find $sources rtl/hd_doa.f dv/tb "$filelist" -newer "$stamp" 2>/dev/null | head -1)" ]; then
      touch "$stamp.new"
      verilator --binary --timing --assert "${build_jobs[@]}" --top-module tb -f "$filelist" \
        --x-assign unique --x-initial unique --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
        "${cov_flags[@]}" -Mdir "$out/obj" -o Vtb > "$out/build.log" 2>&1 ||
        { tail -40 "$out/build.log"; exit 1; }
      mv "$stamp.new" "$stamp"
    fi
  ) 9> "$out/build.lock"
  [ "${BUILD_ONLY:-0}" = 1 ] && exit 0
  [ "$coverage" = 1 ] && plusargs+=(+verilator+coverage+file+"$out/data/${test_name}_$seed.dat")
  status=0
  "$binary" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+1000 \
    "${plusargs[@]}" > "$log" 2>&1 || status=$?
else
  # another simulator is called as \$SIM_CMD_<name> FILELIST SEED PLUSARGS...
  command_var=SIM_CMD_$simulator
  if [ -z "${!command_var:-}" ]; then
    echo "set $command_var to run the simulator $simulator" >&2
    exit 2
  fi
  status=0
  ${!command_var} "$filelist" "$seed" "${plusargs[@]}" > "$log" 2>&1 || status=$?
fi

grep -E "^(ERROR|note|accuracy|throughput|latency|TEST)" "$log" | tail -30 || true
# a failed design assertion fails the test, even where the simulator goes on after it
if [ "$status" -ne 0 ] || ! grep -q "^TEST PASSED" "$log" || grep -q "Assertion failed" "$log"; then
  echo "FAIL $test_name $build ($log)"
  exit 1
fi
echo "PASS $test_name $build"
