#!/usr/bin/env bash
# =============================================================================
# fdw_coverage.sh : line and branch coverage of the weighting engine
# =============================================================================
# Usage: fdw_coverage.sh DIR DATA...
# Merges the data of the engine's runs and measures its RTL files. fdw.mk
# builds and runs each testbench with scripts/coverage.sh, one make target a
# step. A run whose run.status beside its data is not 0 ended with an error,
# and a run without data counts as a failure.
set -euo pipefail
build=$(realpath -m "$1")
shift
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p "$build"

goal=${COVERAGE_GOAL:-90}
python=${PYTHON:-python3}
runs=()
failures=0
missing=0
for run in "$@"; do
  if [[ -f "$run" ]]; then
    runs+=("$run")
  else
    echo "fdw-coverage: no data in $run"
    missing=$((missing + 1))
  fi
  if [[ "$(cat "$(dirname "$run")/run.status" 2> /dev/null)" != 0 ]]; then
    failures=$((failures + 1))
  fi
done

# Excluded files of the engine's list, each with its reason
declare -A excluded=(
  [rtl/cpr_ram_sp.sv]="the router's RAM wrapper, measured by the router's coverage"
  [rtl/cpr_fdw_quarter_table.sv]="generated constant table whose rows count as lines but are data; unit_fdw_weight reads every row and checks it through the weights"
)

if (( ${#runs[@]} > 0 )); then
  verilator_coverage --write "$build/merged.dat" "${runs[@]}" > /dev/null
  verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" > /dev/null
  verilator_coverage --annotate "$build/annotated" "$build/merged.dat" > /dev/null
else
  : > "$build/merged.info"
fi
files=$(grep -v '^-' rtl/cpr_fdw_top.f | grep -v '_if\.sv$' | xargs)
exclusions=$(for file in "${!excluded[@]}"; do printf '%s\t%s\n' "$file" "${excluded[$file]}"; done)
"$python" - "$build/merged.info" "$goal" "$failures" "$files" "$exclusions" "$missing" << 'EOF'
import sys

info, goal, failures, files, exclusions, missing = sys.argv[1:7]
missing = int(missing)
goal = float(goal)
measured = set(files.split())
excluded = dict(line.split("\t", 1) for line in exclusions.splitlines() if line)
per_file = {}
current = None
for text in open(info):
    text = text.strip()
    if text.startswith("SF:"):
        path = text[3:]
        name = next((f for f in measured if path.endswith("/" + f) or path == f), None)
        current = name if name and name not in excluded else None
        if current:
            per_file.setdefault(current, [0, 0, 0, 0])
    elif current and text.startswith("DA:"):
        count = int(text.split(",")[1])
        per_file[current][1] += 1
        per_file[current][0] += count > 0
    elif current and text.startswith("BRDA:"):
        fields = text.split(",")
        if fields[2] == "block":
            continue
        per_file[current][3] += 1
        per_file[current][2] += fields[3] not in ("-", "0")
for path, reason in sorted(excluded.items()):
    print(f"excluded {path}: {reason}")
# A file without statements, such as a top of instances, has no coverage points
empty = sorted(f for f in measured if f not in per_file and f not in excluded)
lines_hit = lines_all = branches_hit = branches_all = 0
for path, (lh, la, bh, ba) in sorted(per_file.items()):
    lines_hit += lh
    lines_all += la
    branches_hit += bh
    branches_all += ba
    print(f"{path.split('rtl/')[-1]:32s} lines {lh:5d}/{la:5d}  branches {bh:5d}/{ba:5d}")
for path in empty:
    print(f"{path.split('rtl/')[-1]:32s} no coverage points")
if lines_all == 0:
    print("fdw-coverage: no RTL lines in the coverage data")
    print(f"fdw-coverage: 0 passed, {1 + missing} failed")
    sys.exit(1)
line_pct = 100.0 * lines_hit / lines_all
branch_pct = 100.0 * branches_hit / branches_all if branches_all else 0.0
print(f"fdw-coverage: lines {line_pct:.1f}% ({lines_hit}/{lines_all}), "
      f"branches {branch_pct:.1f}% ({branches_hit}/{branches_all}), goal {goal:.0f}%")
failed = (line_pct < goal) + (branches_all == 0 or branch_pct < goal)
if int(failures) > 0:
    print(f"fdw-coverage: {failures} runs ended with an error, their data is counted as far as it goes")
print(f"fdw-coverage: {2 - failed} passed, {failed + missing} failed")
sys.exit(1 if failed or missing else 0)
EOF
