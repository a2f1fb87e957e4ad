#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : merged coverage of unit and top-level tests
# =============================================================================
# Usage: scripts/run_coverage.sh [build]   (COVERAGE_JOBS, default 4)
set -uo pipefail
build=$(realpath -m "${1:-build/coverage}")
jobs=${COVERAGE_JOBS:-4}
known=dv/tests/known_failures.list
sessions=64  # full-size build, the default of tmb_pkg

fail() { echo "coverage: FAIL ($*)"; exit 1; }
for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
for file in rtl/tmb.f rtl/macros/macros.f dv/coverage/cover.f dv/coverage/exclusions.txt; do
  [ -f "$file" ] || fail "$file not found"
done
python3 scripts/coverage_report.py --check dv/coverage/exclusions.txt || fail "exclusion file"
rm -rf "$build" && mkdir -p "$build/unit" "$build/top/data"
export build sessions
export VFLAGS="--assert -Wall -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
  --x-assign unique --x-initial unique --coverage-line --coverage-user -Irtl rtl/lint/waivers.vlt"

# =============================================================================
# Unit testbenches, built as the unit tests are
# =============================================================================

unit() {
  local dir=dv/unit/$1 out=$build/unit/$1 top=tb_$1
  local -a mode=(--binary --timing)
  mkdir -p "$out"
  if [ -f "$dir/main.cpp" ]; then
    mode=(--cc --exe --build "$PWD/$dir"/*.cpp "$PWD/dv/coverage/write_coverage.cpp"
      -CFLAGS "-I$PWD/sw/include -I$PWD/$dir")
    top=$(cat "$dir/top")
  fi
  # shellcheck disable=SC2086
  verilator "${mode[@]}" $VFLAGS -f "$dir/files.f" --top-module "$top" -CFLAGS -O1 \
    --build-jobs 1 --Mdir "$out/obj" -o "$out/sim" >"$out/build.log" 2>&1 ||
    { echo "FAIL unit $1 (build, see $out/build.log)"; tail -n 15 "$out/build.log" | sed 's/^/  | /' >&2; return; }
  rm -f "$out"/obj/*.gch
  if (cd "$out" && ./sim +verilator+rand+reset+2 >run.log 2>&1) && grep -q "^PASS" "$out/run.log" &&
    [ -s "$out/coverage.dat" ]; then
    echo "PASS unit $1"
  else
    echo "FAIL unit $1 (see $out/run.log)"
  fi
}

# =============================================================================
# Top-level tests, every list line on one coverage build
# =============================================================================

top_build() {
  # shellcheck disable=SC2086
  verilator --cc --exe --build $VFLAGS -f rtl/tmb.f -f rtl/macros/macros.f -f dv/coverage/cover.f \
    +define+TMB_SESSIONS="$sessions" --top-module tmb_top \
    -CFLAGS "-O1 -std=c++17 -I$PWD/dv/tb -I$PWD/sw/include -DTMB_BUILD_SESSIONS=$sessions" -LDFLAGS -lz \
    --build-jobs 2 --Mdir "$build/top/obj" -o "$build/top/Vtmb_top" \
    "$PWD"/dv/tb/*.cpp "$PWD/dv/coverage/write_coverage.cpp" >"$build/top/build.log" 2>&1
}

top_test() {
  local name=$1 seed=$2 run=$1.$2
  shift 2
  [ $# -gt 0 ] && run=$run.$(printf '%s' "$*" | tr -c 'A-Za-z0-9=_-' '_')
  local log=$build/top/$run.log
  if (cd "$build/top" && ./Vtmb_top +test="$name" +seed="$seed" +run="$run" "$@" \
    +verilator+coverage+file+"data/$run.dat") >"$log" 2>&1 &&
    grep -q "^TEST PASSED" "$log" && [ -s "$build/top/data/$run.dat" ]; then
    echo "PASS top $name seed=$seed"
  elif sed 's/#.*//; s/[[:space:]]*$//; s/^[[:space:]]*//' "$known" 2>/dev/null |
    grep -qx -e "$name" -e "$name $seed"; then
    echo "KNOWN-FAIL top $name seed=$seed"
  else
    echo "FAIL top $name seed=$seed (see $log)"
  fi
}
export -f unit top_test
export known

start=$SECONDS
top_build &
builder=$!
ls dv/unit | xargs -P "$jobs" -I{} bash -c 'unit {}' >"$build/results.txt"
if wait $builder; then
  for list in dv/tests/*.list; do
    [ "$list" != "$known" ] && [ "$list" != dv/tests/reduced.list ] && grep -v '^#' "$list" | grep -v '^[[:space:]]*$'
  done |
    xargs -P "$jobs" -L 1 bash -c 'top_test "$@"' _ >>"$build/results.txt"
else
  echo "FAIL top build (see $build/top/build.log)" >>"$build/results.txt"
  tail -n 15 "$build/top/build.log" | sed 's/^/  | /'
fi
sort "$build/results.txt"
echo "coverage: tests took $((SECONDS - start)) s"
grep -q '^FAIL' "$build/results.txt" && fail "$(grep -c '^FAIL' "$build/results.txt") failing runs"

# =============================================================================
# Merge and report
# =============================================================================

verilator_coverage --write "$build/merged.dat" "$build"/unit/*/coverage.dat "$build"/top/data/*.dat \
  >"$build/merge.log" 2>&1 || fail "merge, see $build/merge.log"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" \
  >"$build/annotate.log" 2>&1 || fail "annotate, see $build/annotate.log"
python3 scripts/coverage_report.py "$build/merged.dat" dv/coverage/exclusions.txt |
  tee "$build/summary.txt"
