#!/usr/bin/env bash
# =============================================================================
# dd_coverage.sh : line and branch coverage of the dedispersion engine
# =============================================================================
# Usage: dd_coverage.sh build DIR FILELIST TOP [LEVEL]  Verilator build of TOP into DIR/sim
#        dd_coverage.sh run DIR BINARY [TEST]            one run in DIR, its data DIR/coverage.dat
#        dd_coverage.sh report DIR DATA...               the engine's RTL in the merged data
# dd.mk runs each build and each run as one make target on make's job server.
# A build compiles on one processor (-j 1), and a run uses one. A top-level
# run takes DIR/test.stim and counts only when its log also passes the
# compare of TEST. Each run leaves its status in DIR/run.status, and a step
# that fails prints one line.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mode=${1:-}
build=$(realpath -m "${2:-}")
mkdir -p "$build"

goal=${COVERAGE_GOAL:-90}
seed=${SEED:-1}
python=${PYTHON:-python3}
# Wall-clock limit of one run, TEST_WALL of the Makefile
wall=${COVERAGE_WALL:-1800}
# LEVEL optimizes the C++ of every time step, -O0 unless given, and the code
# that runs once at the start is always compiled at -O0. The latter holds the
# engine's tables and channel loops in generated files of several megabytes,
# which alone took 8 minutes of the top-level build at -O1.
level=${5:--O0}
verilator_flags=(--binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style
                 -O2 --x-assign unique --x-initial unique -j 1
                 -MAKEFLAGS "OPT_FAST=$level OPT_SLOW=-O0 OPT_GLOBAL=$level")

case "$mode" in
  build)
    verilator "${verilator_flags[@]}" -f "$3" --top-module "$4" -Mdir "$build" -o sim \
      > "$build.build.log" 2>&1 || echo "dd-coverage: build of $4 failed, see $build.build.log"
    exit 0
    ;;
  run)
    binary=$(realpath -m "$3")
    test=${4:-}
    arguments=()
    [[ -n "$test" ]] && arguments=(+stim=test.stim +log=observed.log)
    status=0
    (cd "$build" && timeout --kill-after=30 "$wall" "$binary" "${arguments[@]}" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 > run.log 2>&1) || status=$?
    if (( status == 124 )); then
      echo "dd-coverage: $(basename "$build") wall-clock limit of $wall s reached"
    elif (( status != 0 )); then
      echo "dd-coverage: $(basename "$build") failed, see $build/run.log"
    elif [[ -n "$test" ]]; then
      "$python" dv/model/cpr_dd_compare.py "$test" --stim "$build/test.stim" \
        --log "$build/observed.log" > "$build/compare.log" 2>&1 || status=$?
      if (( status != 0 )); then
        echo "dd-coverage: $test failed the compare, see $build/compare.log"
      fi
    fi
    echo "$status" > "$build/run.status"
    exit 0
    ;;
  report) shift 2 ;;
  *)
    echo "usage: $0 build DIR FILELIST TOP | run DIR BINARY [TEST] | report DIR DATA..." >&2
    exit 2
    ;;
esac

# -----------------------------------------------------------------------------
# Merge and measure the engine's RTL files only
# -----------------------------------------------------------------------------
# A run whose status is not 0 ended with an error, and a run without data
# counts as a failure. The data that was written is still merged so that the
# holes can be listed.
runs=()
failures=0
missing=0
for run in "$@"; do
  if [[ -f "$run" ]]; then
    runs+=("$run")
  else
    echo "dd-coverage: no data in $run"
    missing=$((missing + 1))
  fi
  if [[ "$(cat "$(dirname "$run")/run.status" 2> /dev/null)" != 0 ]]; then
    failures=$((failures + 1))
  fi
done

# Excluded files of the engine's list, each with its reason
declare -A excluded=(
  [rtl/cpr_ram_sp.sv]="the router's RAM wrapper, measured by the router's coverage"
  [rtl/cpr_fdw_pkg.sv]="the weighting engine's package, measured by its coverage"
  [rtl/cpr_apb_pkg.sv]="the shared APB package, measured by the router's coverage"
)

if (( ${#runs[@]} > 0 )); then
  verilator_coverage --write "$build/merged.dat" "${runs[@]}" > /dev/null
  verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" > /dev/null
  verilator_coverage --annotate "$build/annotated" "$build/merged.dat" > /dev/null
else
  : > "$build/merged.info"
fi
files=$(grep -v '^-' rtl/cpr_dd_top.f | grep -v '_if\.sv$' | xargs)
exclusions=$(for file in "${!excluded[@]}"; do printf '%s\t%s\n' "$file" "${excluded[$file]}"; done)
"$python" - "$build/merged.info" "$goal" "$failures" "$files" "$exclusions" \
  "$build/uncovered.txt" "$missing" << 'EOF'
import sys

info, goal, failures, files, exclusions, holes_path, missing = sys.argv[1:8]
goal = float(goal)
failures = int(failures)
missing = int(missing)
measured = set(files.split())
excluded = dict(line.split("\t", 1) for line in exclusions.splitlines() if line)
per_file = {}
missed_lines = {}
missed_branches = {}
current = None
for text in open(info):
    text = text.strip()
    if text.startswith("SF:"):
        path = text[3:]
        name = next((f for f in measured if path.endswith("/" + f) or path == f), None)
        current = name if name and name not in excluded else None
        if current:
            per_file.setdefault(current, [0, 0, 0, 0])
            missed_lines.setdefault(current, set())
            missed_branches.setdefault(current, set())
    elif current and text.startswith("DA:"):
        number, count = (int(field) for field in text[3:].split(",")[:2])
        per_file[current][1] += 1
        per_file[current][0] += count > 0
        if count == 0:
            missed_lines[current].add(number)
    elif current and text.startswith("BRDA:"):
        fields = text.split(",")
        if fields[2] == "block":
            continue
        per_file[current][3] += 1
        per_file[current][2] += fields[3] not in ("-", "0")
        if fields[3] in ("-", "0"):
            missed_branches[current].add(int(fields[0][5:]))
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


# Uncovered lines and branch lines of each file, as ranges
def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans) or "none"


with open(holes_path, "w") as holes:
    for path in sorted(per_file):
        holes.write(f"{path}\n  lines: {ranges(missed_lines[path])}\n"
                    f"  branches: {ranges(missed_branches[path])}\n")
print(f"uncovered lines and branches by file: {holes_path}")
if lines_all == 0:
    print("dd-coverage: no RTL lines in the coverage data")
    print(f"dd-coverage: 0 passed, {2 + missing} failed")
    sys.exit(1)
line_pct = 100.0 * lines_hit / lines_all
branch_pct = 100.0 * branches_hit / branches_all if branches_all else 0.0
print(f"dd-coverage: lines {line_pct:.1f}% ({lines_hit}/{lines_all}), "
      f"branches {branch_pct:.1f}% ({branches_hit}/{branches_all}), goal {goal:.0f}%")
failed = (line_pct < goal) + (branches_all == 0 or branch_pct < goal)
# Every run must end cleanly, and its data is counted as far as it goes
print(f"dd-coverage: {failures} runs ended with an error, {missing} left no data")
print(f"dd-coverage: {3 - failed - (failures > 0)} passed, {failed + (failures > 0) + missing} failed")
sys.exit(1 if failed or failures or missing else 0)
EOF
