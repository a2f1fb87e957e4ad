#!/usr/bin/env bash
# =============================================================================
# gate_step.sh : one timed step of the gate-level test
# =============================================================================
# gate_step.sh <times file> <step> <log> <command...>
set -uo pipefail
times=$1
step=$2
log=$3
shift 3
start=$SECONDS
"$@" >"$log" 2>&1
status=$?
elapsed=$((SECONDS - start))
printf '%-12s %6d s  exit %d\n' "$step" "$elapsed" "$status" >>"$times"
if [ "$status" -ne 0 ]; then
  tail -n 20 "$log"
  echo "gate: $step failed (exit $status, see $log)"
  exit 1
fi
echo "gate: $step done in $elapsed s"
