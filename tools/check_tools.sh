#!/usr/bin/env bash
# =============================================================================
# check_tools.sh : every tool of the checks is on PATH
# =============================================================================
set -u
missing=0
for tool in poppy gatesyn verilator slang python3 make; do
  if ! command -v "$tool" > /dev/null; then
    echo "check_tools: $tool is not on PATH"
    missing=1
  fi
done
if [[ -z "${PDK_ROOT:-}" || ! -d "$PDK_ROOT/ihp-sg13g2" ]]; then
  echo "check_tools: PDK_ROOT does not hold ihp-sg13g2"
  missing=1
fi
exit $missing
