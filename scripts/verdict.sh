#!/usr/bin/env bash
# =============================================================================
# verdict.sh : PASS or FAIL from a test's closing line
# =============================================================================
# Usage: verdict.sh NAME LOG
set -u
name=$1
log=$2

line=$(grep -E "^([A-Za-z0-9_]+: )?[0-9]+ passed, [0-9]+ failed" "$log" | tail -1)
if [[ -z "$line" ]]; then
  echo "FAIL $name no closing line in $log"
  exit 0
fi

passed=$(sed -E 's/.*\b([0-9]+) passed.*/\1/' <<< "$line")
failed=$(sed -E 's/.*, ([0-9]+) failed.*/\1/' <<< "$line")
if (( failed == 0 && passed > 0 )); then
  echo "PASS $name $passed checks"
else
  echo "FAIL $name $passed passed, $failed failed (see $log)"
fi
