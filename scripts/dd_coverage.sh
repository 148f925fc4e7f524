#!/usr/bin/env bash
# =============================================================================
# dd_coverage.sh : line and branch coverage of the dedispersion engine
# =============================================================================
# Usage: dd_coverage.sh BUILD_DIR
set -euo pipefail
build=$(realpath -m "$1")
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p "$build"

goal=${COVERAGE_GOAL:-90}
jobs=${JOBS:-2}
seed=${SEED:-1}
python=${PYTHON:-python3}
# The C++ is compiled without optimization. The engine's tables and channel
# loops give single generated files of several megabytes, which take hours to
# compile at the default level and minutes at -O0.
verilator_flags=(--binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style
                 -O2 --x-assign unique --x-initial unique -j "$jobs"
                 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
runs=()
failures=0

# The bound checkers are left out of these builds, as in the weighting
# engine's coverage: Verilator evaluates $past at the first clock tick before
# any reset edge. The checkers run in every make dd-test run.
sed '/^-f rtl\/check\//d' dv/tb/dd_tb.f > "$build/dd_tb.f"

# Excluded files of the engine's list, each with its reason
declare -A excluded=(
  [rtl/cpr_ram_sp.sv]="the router's RAM wrapper, measured by the router's coverage"
  [rtl/cpr_fdw_pkg.sv]="the weighting engine's package, measured by its coverage"
  [rtl/cpr_apb_pkg.sv]="the shared APB package, measured by the router's coverage"
)

# -----------------------------------------------------------------------------
# Unit testbenches of the tables and the sweep
# -----------------------------------------------------------------------------
for unit in dd_tables dd_sweep; do
  obj="$build/unit_$unit"
  mkdir -p "$obj"
  grep -v '^rtl/check/' "dv/unit/$unit/tb.f" > "$obj/tb.f"
  verilator "${verilator_flags[@]}" -f "$obj/tb.f" --top-module "tb_$unit" -Mdir "$obj" \
    > "$obj/build.log" 2>&1 \
    || { echo "coverage: unit $unit build failed, see $obj/build.log"; exit 1; }
  (cd "$obj" && "./Vtb_$unit" +verilator+seed+"$seed" +verilator+rand+reset+2 > run.log 2>&1) \
    || { echo "coverage: unit $unit failed, see $obj/run.log"; failures=$((failures + 1)); }
  runs+=("$obj/coverage.dat")
done

# -----------------------------------------------------------------------------
# Top-level testbench, one build for every stimulus
# -----------------------------------------------------------------------------
obj="$build/top"
verilator "${verilator_flags[@]}" -f "$build/dd_tb.f" --top-module tb_dd_top -Mdir "$obj" \
  > "$build/top.build.log" 2>&1 \
  || { echo "coverage: top build failed, see $build/top.build.log"; exit 1; }

run_top() {
  local name=$1
  local dir="$build/$name"
  mkdir -p "$dir"
  if [[ -f "dv/tests/cases/$name.stim" ]]; then
    cp "dv/tests/cases/$name.stim" "$dir/test.stim"
  else
    "$python" dv/model/cpr_dd_stim.py "$name" --out "$dir/test.stim" > "$dir/stim.log" 2>&1 || true
  fi
  (cd "$dir" && "$obj/Vtb_dd_top" +stim=test.stim +log=observed.log +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > run.log 2>&1) || { echo "coverage: $name failed, see $dir/run.log"; return 1; }
  # The run counts only when its log also passes the compare
  "$python" dv/model/cpr_dd_compare.py "$name" --stim "$dir/test.stim" --log "$dir/observed.log" \
    > "$dir/compare.log" 2>&1 \
    || { echo "coverage: $name failed the compare, see $dir/compare.log"; return 1; }
}

pids=()
for name in $(sed -e 's/#.*//' dv/tests/dd_tests.txt | xargs); do
  run_top "$name" &
  pids+=($!)
  runs+=("$build/$name/coverage.dat")
  while (( $(jobs -rp | wc -l) >= jobs )); do
    wait -n || true
  done
done
for pid in "${pids[@]}"; do
  wait "$pid" || failures=$((failures + 1))
done
# A run that stopped without writing its data is a failure, and the data of
# the other runs is still merged so that the holes can be listed
present=()
missing=0
for run in "${runs[@]}"; do
  if [[ -f "$run" ]]; then
    present+=("$run")
  else
    echo "coverage: no data in $run"
    missing=$((missing + 1))
  fi
done
(( ${#present[@]} > 0 )) || { echo "coverage: no data at all"; exit 1; }

# -----------------------------------------------------------------------------
# Merge and measure the engine's RTL files only
# -----------------------------------------------------------------------------
verilator_coverage --write "$build/merged.dat" "${present[@]}" > /dev/null
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" > /dev/null
verilator_coverage --annotate "$build/annotated" "$build/merged.dat" > /dev/null
files=$(grep -v '^-' rtl/cpr_dd_top.f | grep -v '_if\.sv$' | xargs)
exclusions=$(for file in "${!excluded[@]}"; do printf '%s\t%s\n' "$file" "${excluded[$file]}"; done)
"$python" - "$build/merged.info" "$goal" "$failures" "$files" "$exclusions" \
  "$build/uncovered.txt" "$missing" << 'EOF'
import sys

info, goal, failures, files, exclusions, holes_path, missing = sys.argv[1:8]
goal = float(goal)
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
    print("dd-coverage: 0 passed, 1 failed")
    sys.exit(1)
line_pct = 100.0 * lines_hit / lines_all
branch_pct = 100.0 * branches_hit / branches_all if branches_all else 0.0
print(f"dd-coverage: lines {line_pct:.1f}% ({lines_hit}/{lines_all}), "
      f"branches {branch_pct:.1f}% ({branches_hit}/{branches_all}), goal {goal:.0f}%")
failed = (line_pct < goal) + (branches_all == 0 or branch_pct < goal)
if int(failures) > 0 or int(missing) > 0:
    print(f"dd-coverage: {failures} runs ended with an error and {missing} left no data, and "
          "the data that was written is counted as far as it goes")
    failed += 1
print(f"dd-coverage: {3 - failed} passed, {failed} failed")
sys.exit(1 if failed else 0)
EOF
