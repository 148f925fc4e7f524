#!/usr/bin/env bash
# =============================================================================
# summary.sh : count results, excuse listed known failures
# =============================================================================
# Usage: summary.sh TARGET KNOWN_FAILURES RESULT...
set -u
target=$1
known=$2
shift 2

passed=0
failed=0
excused=0
for result in "$@"; do
  name=$(basename "$result" .result)
  if [[ ! -s "$result" ]]; then
    echo "FAIL ${name} no result"
    failed=$((failed + 1))
    continue
  fi
  verdict=$(head -1 "$result")
  case "$verdict" in
    PASS*) passed=$((passed + 1)) ;;
    *)
      if [[ -f "$known" ]] && grep -qE "^${name}[[:space:]]" "$known"; then
        echo "known failure: ${verdict}"
        excused=$((excused + 1))
      else
        echo "$verdict"
        failed=$((failed + 1))
      fi
      ;;
  esac
done

if (( excused > 0 )); then
  echo "${target}: ${excused} known failures, listed with their reasons in ${known}"
fi
echo "${target}: ${passed} passed, ${failed} failed"
(( failed == 0 ))
