#!/usr/bin/env bash
# Build and run the unit testbenches under dv/unit, or only those named.
# UNIT_JOBS testbenches build at once, each with UNIT_BUILD_JOBS compile jobs.
set -uo pipefail
build=${1:-build/unit}
shift || true
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  for dir in dv/unit/*/; do units+=("$(basename "$dir")"); done
fi
jobs=${UNIT_JOBS:-1}
build_jobs=${UNIT_BUILD_JOBS:-$(nproc)}
# UNIT_SESSIONS builds the benches at that session count instead of the default
sessions=${UNIT_SESSIONS:-}

# run_unit <name>: build and run one testbench, print PASS or FAIL
run_unit() {
  local unit=$1 dir=dv/unit/$1 out=$build/$1 top
  local -a mode size=()
  mkdir -p "$out"
  [ -n "$sessions" ] && size=(+define+TMB_SESSIONS="$sessions" -CFLAGS "-DTMB_BUILD_SESSIONS=$sessions")
  # A folder with main.cpp holds a C++ testbench around the module named in top.
  if [ -f "$dir/main.cpp" ]; then
    mode=(--cc --exe --build "$PWD/$dir"/*.cpp -CFLAGS "-I$PWD/sw/include -I$PWD/$dir")
    top=$(cat "$dir/top")
  else
    mode=(--binary --timing)
    top=tb_$unit
  fi
  if ! verilator "${mode[@]}" "${size[@]}" --assert -Wall -Wno-fatal -Wno-DECLFILENAME \
       -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --x-assign unique --x-initial unique \
       -Irtl rtl/lint/waivers.vlt -f "$dir/files.f" --top-module "$top" \
       -CFLAGS "-O1" --build-jobs "$build_jobs" --Mdir "$out/obj" -o "$PWD/$out/sim" \
       >"$out/build.log" 2>&1; then
    echo "FAIL $unit (build, see $out/build.log)"
    tail -n 15 "$out/build.log" | sed 's/^/  | /'
    return
  fi
  # The precompiled headers take about 165 MB a testbench and are not reused.
  rm -f "$out"/obj/*.gch
  if "$out/sim" +verilator+rand+reset+2 >"$out/run.log" 2>&1 && grep -q "^PASS" "$out/run.log"; then
    echo "PASS $unit"
  else
    echo "FAIL $unit (see $out/run.log)"
    tail -5 "$out/run.log"
  fi
  # A seeds file lists further runs, each with its own random seed.
  if [ -f "$dir/seeds" ]; then
    for seed in $(sed 's/#.*//' "$dir/seeds"); do
      if "$out/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$out/run.$seed.log" 2>&1 &&
         grep -q "^PASS" "$out/run.$seed.log"; then
        echo "PASS $unit seed=$seed"
      else
        echo "FAIL $unit seed=$seed (see $out/run.$seed.log)"
        tail -5 "$out/run.$seed.log"
      fi
    done
  fi
}
export -f run_unit
export build build_jobs sessions

mkdir -p "$build"
printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I{} bash -c 'run_unit {}' | tee "$build/results.txt"
passed=$(grep -c "^PASS" "$build/results.txt")
failed=$(grep -c "^FAIL" "$build/results.txt")
echo "unit: $passed passed, $failed failed"
runs=${#units[@]}
for unit in "${units[@]}"; do
  [ -f "dv/unit/$unit/seeds" ] && runs=$((runs + $(sed 's/#.*//' "dv/unit/$unit/seeds" | wc -w)))
done
[ "$failed" -eq 0 ] && [ "$passed" -eq "$runs" ]
