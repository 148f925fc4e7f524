#!/usr/bin/env bash
# =============================================================================
# fdw_coverage.sh : line and branch coverage of the weighting engine
# =============================================================================
# Usage: fdw_coverage.sh BUILD_DIR
set -euo pipefail
build=$(realpath -m "$1")
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p "$build"

goal=${COVERAGE_GOAL:-90}
jobs=${JOBS:-2}
seed=${SEED:-1}
python=${PYTHON:-python3}
verilator_flags=(--binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style
                 -O2 --x-assign unique --x-initial unique -j "$jobs")
runs=()
failures=0

# The bound checkers are left out of these builds. Verilator evaluates $past
# at the first clock tick before any reset edge, where a_reset_empty of the
# FIFO checker fails, and the checkers run in every make fdw-test run.
sed '/^-f rtl\/check\//d' dv/tb/fdw_tb.f > "$build/fdw_tb.f"
sed '/^-f rtl\/check\//d' dv/unit/fdw_weight/tb.f > "$build/fdw_weight.f"

# Excluded files of the engine's list, each with its reason
declare -A excluded=(
  [rtl/cpr_ram_sp.sv]="the router's RAM wrapper, measured by the router's coverage"
  [rtl/cpr_fdw_quarter_table.sv]="generated constant table whose rows count as lines but are data; unit_fdw_weight reads every row and checks it through the weights"
)

# -----------------------------------------------------------------------------
# Unit testbench of the weight path
# -----------------------------------------------------------------------------
obj="$build/unit_fdw_weight"
mkdir -p "$obj"
verilator "${verilator_flags[@]}" -f "$build/fdw_weight.f" --top-module tb_fdw_weight \
  -Mdir "$obj" > "$build/unit_fdw_weight.build.log" 2>&1 \
  || { echo "coverage: unit build failed, see $build/unit_fdw_weight.build.log"; exit 1; }
"$python" dv/model/cpr_fdw_vectors.py --out "$obj/vectors.txt" > "$obj/vectors.log" 2>&1
(cd "$obj" && ./Vtb_fdw_weight +vectors=vectors.txt +verilator+seed+"$seed" \
  +verilator+rand+reset+2 > run.log 2>&1) \
  || { echo "coverage: unit fdw_weight failed, see $obj/run.log"; failures=$((failures + 1)); }
runs+=("$obj/coverage.dat")

# -----------------------------------------------------------------------------
# Top-level testbench, one build for every stimulus
# -----------------------------------------------------------------------------
obj="$build/top"
verilator "${verilator_flags[@]}" -f "$build/fdw_tb.f" --top-module tb_fdw_top -Mdir "$obj" \
  > "$build/top.build.log" 2>&1 \
  || { echo "coverage: top build failed, see $build/top.build.log"; exit 1; }

run_top() {
  local name=$1
  local dir="$build/$name"
  mkdir -p "$dir"
  if [[ -f "dv/tests/cases/$name.stim" ]]; then
    cp "dv/tests/cases/$name.stim" "$dir/test.stim"
  else
    "$python" dv/model/cpr_fdw_stim.py "$name" --out "$dir/test.stim" > "$dir/stim.log" 2>&1 || true
  fi
  (cd "$dir" && "$obj/Vtb_fdw_top" +stim=test.stim +log=observed.log +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > run.log 2>&1) || { echo "coverage: $name failed, see $dir/run.log"; return 1; }
}

pids=()
for name in $(sed -e 's/#.*//' dv/tests/fdw_tests.txt | xargs); do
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
for run in "${runs[@]}"; do
  [[ -f "$run" ]] || { echo "coverage: no data in $run"; exit 1; }
done

# -----------------------------------------------------------------------------
# Merge and measure the engine's RTL files only
# -----------------------------------------------------------------------------
verilator_coverage --write "$build/merged.dat" "${runs[@]}" > /dev/null
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" > /dev/null
verilator_coverage --annotate "$build/annotated" "$build/merged.dat" > /dev/null
files=$(grep -v '^-' rtl/cpr_fdw_top.f | grep -v '_if\.sv$' | xargs)
exclusions=$(for file in "${!excluded[@]}"; do printf '%s\t%s\n' "$file" "${excluded[$file]}"; done)
"$python" - "$build/merged.info" "$goal" "$failures" "$files" "$exclusions" << 'EOF'
import sys

info, goal, failures, files, exclusions = sys.argv[1:6]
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
    print("fdw-coverage: 0 passed, 1 failed")
    sys.exit(1)
line_pct = 100.0 * lines_hit / lines_all
branch_pct = 100.0 * branches_hit / branches_all if branches_all else 0.0
print(f"fdw-coverage: lines {line_pct:.1f}% ({lines_hit}/{lines_all}), "
      f"branches {branch_pct:.1f}% ({branches_hit}/{branches_all}), goal {goal:.0f}%")
failed = (line_pct < goal) + (branches_all == 0 or branch_pct < goal)
if int(failures) > 0:
    print(f"fdw-coverage: {failures} runs ended with an error, their data is counted as far as it goes")
print(f"fdw-coverage: {2 - failed} passed, {failed} failed")
sys.exit(1 if failed else 0)
EOF
