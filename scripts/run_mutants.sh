#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : run each mutant on a copy against its unit test
# =============================================================================
# Usage: scripts/run_mutants.sh <build> [unit ...]   (MUTANT_JOBS, default 2)
set -uo pipefail
build=$(realpath -m "${1:?usage: $0 <build> [unit ...]}")
shift
selected=" $* "
jobs=${MUTANT_JOBS:-2}
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waived.tsv
enabled=dv/mutants/enabled_units.txt

fail() { echo "mutants: $*"; echo "mutants: 0 passed, 1 failed"; exit 1; }
for file in "$table" "$waivers" "$enabled"; do [ -f "$file" ] || fail "$file not found"; done
for tool in verilator timeout awk; do command -v "$tool" >/dev/null || fail "$tool not found"; done

# Snapshot every copy is made from
rm -rf "$build" && mkdir -p "$build/snapshot/dv" "$build/snapshot/sw"
cp -r rtl scripts formal "$build/snapshot/" && cp -r dv/unit dv/bind "$build/snapshot/dv/" &&
  cp -r sw/include "$build/snapshot/sw/"

# Waivers: id and reason, at most two
grep -v '^#' "$waivers" | awk -F'\t' 'NF && $1 != "id"' >"$build/waivers"
awk -F'\t' '$1 !~ /^M[0-9]+$/ || $2 !~ /[a-z]/' "$build/waivers" | grep -q . &&
  fail "waiver without an id or a reason in $waivers"
[ "$(wc -l <"$build/waivers")" -le 2 ] || fail "more than two waivers in $waivers"

# Rows of enabled units, nine columns each
grep -v '^#' "$enabled" | awk 'NF { print $2 }' >"$build/tests"
awk -F'\t' '/^M[0-9]/ && NF != 9 { print "mutants: malformed row " $1; bad = 1 } END { exit bad }' "$table" ||
  fail "malformed rows in $table"
awk -F'\t' -v sel="$selected" 'NR == FNR { on[$1] = 1; next }
  /^M[0-9]/ && on[$9] && (sel == "  " || index(sel, " " $2 " ") || index(sel, " " $9 " "))' \
  "$build/tests" "$table" >"$build/rows.tsv"

# run_copy <folder> <test> <seconds>: run one unit test in a fresh copy
run_copy() {
  local dir=$1 test=$2 limit=$3 start=$SECONDS rc
  (cd "$dir/src" && UNIT_BUILD_JOBS=1 timeout --kill-after=30 "$limit" \
    scripts/run_unit_tests.sh build "$test") >"$dir/unit.log" 2>&1
  rc=$?
  echo $((SECONDS - start)) >"$dir/seconds"
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then echo timeout
  elif grep -q "^PASS $test\$" "$dir/unit.log"; then echo survived
  elif grep -q "^FAIL $test (build" "$dir/unit.log"; then echo no-build
  elif grep -q "^FAIL $test (see" "$dir/unit.log"; then echo killed
  else echo error; fi >"$dir/result"
  grep -h -m1 -E "%Error|%Fatal|FAIL|ERROR|[Mm]ismatch|watchdog" "$dir/src/build/$test/build.log" \
    "$dir/src/build/$test/run.log" 2>/dev/null | head -1 | cut -c1-100 >"$dir/detail"
  rm -rf "$dir/src/build/$test/obj"
}

# run_row <id> <file> <line> <old> <new> <test>: apply one fault and run
run_row() {
  local dir=$build/$1 file=$2 line=$3 old=$4 new=$5 test=$6
  mkdir -p "$dir" && cp -r "$build/snapshot" "$dir/src"
  if ! OLD=$old NEW=$new awk -v at="$line" '
      NR == at { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
      NR == at && text == ENVIRON["OLD"] { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; hit = 1 }
      { print } END { exit !hit }' "$build/snapshot/$file" >"$dir/src/$file" 2>/dev/null; then
    echo "line gone" >"$dir/result"
    grep -nF -- "$old" "$build/snapshot/$file" 2>/dev/null | cut -d: -f1 | paste -sd, |
      sed 's/^./old text now at line &/' >"$dir/detail"
    return
  fi
  run_copy "$dir" "$test" "$(cat "$build/base_$test/limit")"
}
export -f run_copy run_row
export build

# Unchanged copies first, as a kill means nothing when the test fails anyway
cut -f9 "$build/rows.tsv" | sort -u | xargs -P "$jobs" -I{} bash -c '
  mkdir -p "$build/base_{}" && cp -r "$build/snapshot" "$build/base_{}/src" &&
  run_copy "$build/base_{}" {} 3600 && echo $((3 * $(cat "$build/base_{}/seconds") + 300)) >"$build/base_{}/limit"'
while IFS=$'\t' read -r id unit file line class operator old new test; do
  [ "$(cat "$build/base_$test/result")" = survived ] && printf '%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done <"$build/rows.tsv" | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _

# Verdicts
passed=0 failed=0 waived=0
printf 'id\tunit\ttest\tresult\tdetail\n' >"$build/summary.tsv"
while IFS=$'\t' read -r id unit file line class operator old new test; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "baseline $(cat "$build/base_$test/result")")
  detail=$(cat "$build/$id/detail" 2>/dev/null)
  reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$build/waivers")
  if [ "$result" = killed ]; then
    passed=$((passed + 1))
    [ -n "$reason" ] && detail="waiver no longer needed"
  elif [ "$result" = survived ] && [ -n "$reason" ]; then
    result=waived detail=$reason waived=$((waived + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$result" "$detail" >>"$build/summary.tsv"
  printf '%-6s %-10s %-10s %s\n' "$id" "$test" "$result" "${detail:0:100}"
done <"$build/rows.tsv"
off=$(($(grep -c '^M[0-9]' "$table") - $(wc -l <"$build/rows.tsv")))
echo "mutants: $passed passed, $failed failed ($waived waived, $off not run)"
[ "$failed" -eq 0 ] && [ -s "$build/rows.tsv" ]
