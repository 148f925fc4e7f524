#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line and branch coverage in Verilator, one step at a time
# =============================================================================
# Usage: coverage.sh build DIR FILELIST TOP   Verilator build of TOP into DIR/sim
#        coverage.sh run DIR BINARY [ARG...]  one run in DIR, its data DIR/coverage.dat
#        coverage.sh report DIR DATA...       the router's RTL in the merged data
# make coverage and make ci run each build and each run as one make target on
# make's job server. A build verilates on one thread (-j 1), and the make that
# Verilator then starts takes its compiler jobs from that job server, one a
# slot. A run uses one processor. A failed step prints one line and leaves no
# data, which the report counts as a failure.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mode=${1:-}
build=$(realpath -m "${2:-}")
mkdir -p "$build"

goal=${COVERAGE_GOAL:-90}
seed=${SEED:-1}
# Wall-clock limit of one run, TEST_WALL of the Makefile
wall=${COVERAGE_WALL:-1800}
verilator_flags=(--binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style
                 -O2 --x-assign unique --x-initial unique -j 1)

case "$mode" in
  build)
    verilator "${verilator_flags[@]}" -f "$3" --top-module "$4" -Mdir "$build" -o sim \
      > "$build.build.log" 2>&1 || echo "coverage: build of $4 failed, see $build.build.log"
    exit 0
    ;;
  run)
    binary=$(realpath -m "$3")
    shift 3
    status=0
    (cd "$build" && timeout --kill-after=30 "$wall" "$binary" "$@" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 > run.log 2>&1) || status=$?
    echo "$status" > "$build/run.status"
    if (( status == 124 )); then
      echo "coverage: $(basename "$build") wall-clock limit of $wall s reached"
    elif (( status != 0 )); then
      echo "coverage: $(basename "$build") failed, see $build/run.log"
    fi
    exit 0
    ;;
  report) shift 2 ;;
  *)
    echo "usage: $0 build DIR FILELIST TOP | run DIR BINARY [ARG...] | report DIR DATA..." >&2
    exit 2
    ;;
esac

# Merge and measure the RTL only (checkers and testbenches excluded). A run
# without data counts as a failure.
runs=()
missing=0
for run in "$@"; do
  if [[ -f "$run" ]]; then
    runs+=("$run")
  else
    echo "coverage: no data in $run"
    missing=$((missing + 1))
  fi
done
if (( ${#runs[@]} > 0 )); then
  verilator_coverage --write "$build/merged.dat" "${runs[@]}" > /dev/null
  verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" > /dev/null
  verilator_coverage --annotate "$build/annotated" "$build/merged.dat" > /dev/null
else
  : > "$build/merged.info"
fi
python3 - "$build/merged.info" "$goal" "$missing" << 'EOF'
import re
import sys

info, goal, missing = sys.argv[1], float(sys.argv[2]), int(sys.argv[3])
lines_hit = lines_all = branches_hit = branches_all = 0
per_file = {}
current = None
for text in open(info):
    text = text.strip()
    if text.startswith("SF:"):
        path = text[3:]
        keep = re.search(r"(^|/)rtl/cpr_[^/]*\.sv$", path) is not None
        current = path if keep else None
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
        taken = fields[3]
        per_file[current][3] += 1
        per_file[current][2] += taken not in ("-", "0")
for path, (lh, la, bh, ba) in sorted(per_file.items()):
    lines_hit += lh
    lines_all += la
    branches_hit += bh
    branches_all += ba
    print(f"{path.split('rtl/')[-1]:32s} lines {lh:5d}/{la:5d}  branches {bh:5d}/{ba:5d}")
if lines_all == 0:
    print("coverage: no RTL lines in the coverage data")
    print(f"coverage: 0 passed, {1 + missing} failed")
    sys.exit(1)
line_pct = 100.0 * lines_hit / lines_all
branch_pct = 100.0 * branches_hit / branches_all if branches_all else 0.0
print(f"coverage: lines {line_pct:.1f}% ({lines_hit}/{lines_all}), "
      f"branches {branch_pct:.1f}% ({branches_hit}/{branches_all}), goal {goal:.0f}%")
failed = (line_pct < goal) + (branches_all == 0 or branch_pct < goal)
print(f"coverage: {2 - failed} passed, {failed + missing} failed")
failed += missing
sys.exit(1 if failed else 0)
EOF
