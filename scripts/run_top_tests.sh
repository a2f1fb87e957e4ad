#!/usr/bin/env bash
# Run every top-level test named in dv/tests/*.list and report the totals.
# A test named in the known-failures list, alone or with one seed, is reported
# but does not fail the run. Text after # in that list is its reason.
# Lists given after the known-failures list are run instead, so the reduced
# build runs dv/tests/reduced.list, which the full-size run leaves out.
set -uo pipefail
build=$1
known=$2
shift 2
if [ $# -gt 0 ]; then
  lists=("$@")
else
  lists=()
  for list in dv/tests/*.list; do
    [ "$list" = "$known" ] || [ "$list" = dv/tests/reduced.list ] || lists+=("$list")
  done
fi
jobs=${TOP_JOBS:-1}
sim=$build/Vtmb_top
[ -x "$sim" ] || { echo "run_top_tests: $sim missing"; exit 1; }
mkdir -p "$build/logs"

# run_one <name> <seed> [plusargs]: run one test, print its verdict
run_one() {
  local name=$1 seed=$2
  shift 2
  local run=$name.$seed
  [ $# -gt 0 ] && run=$run.$(printf '%s' "$*" | tr -c 'A-Za-z0-9=_-' '_')
  local log=$build/logs/$run.log
  if (cd "$build" && ./Vtmb_top +test="$name" +seed="$seed" +run="$run" "$@") >"$log" 2>&1 \
     && grep -q "^TEST PASSED" "$log"; then
    echo "PASS $name seed=$seed"
  elif sed 's/#.*//; s/[[:space:]]*$//; s/^[[:space:]]*//' "$known" 2>/dev/null |
       grep -qx -e "$name" -e "$name $seed"; then
    echo "KNOWN-FAIL $name seed=$seed (listed in doc/known_issues.rst)"
  else
    echo "FAIL $name seed=$seed (see $log)"
  fi
  grep -h "^target " "$log" | sed "s/^/  $name: /"
}
export -f run_one
export build known

for list in "${lists[@]}"; do
  [ -f "$list" ] || { echo "run_top_tests: $list missing"; exit 1; }
done
for list in "${lists[@]}"; do
  grep -v '^#' "$list" | grep -v '^[[:space:]]*$'
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$build/results.txt"

passed=$(grep -c "^PASS" "$build/results.txt")
failed=$(grep -c "^FAIL" "$build/results.txt")
known_failed=$(grep -c "^KNOWN-FAIL" "$build/results.txt")
echo "top: $known_failed known failures"
echo "top: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
