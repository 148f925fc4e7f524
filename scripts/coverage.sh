#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line and branch coverage of the RTL in Verilator
# =============================================================================
# Usage: coverage.sh BUILD_DIR
set -euo pipefail
build=$(realpath -m "$1")
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
mkdir -p "$build"

goal=${COVERAGE_GOAL:-90}
jobs=${JOBS:-$(nproc)}
seed=${SEED:-1}
verilator_flags=(--binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style
                 -O2 --x-assign unique --x-initial unique -j "$jobs")
runs=()

# Unit testbenches
for unit in buffer stream remap_ctrl; do
  obj="$build/unit_$unit"
  verilator "${verilator_flags[@]}" -f "dv/unit/$unit/tb.f" --top-module "tb_$unit" \
    -Mdir "$obj" > "$build/unit_$unit.build.log" 2>&1
  (cd "$obj" && "./Vtb_$unit" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    > "$build/unit_$unit.run.log" 2>&1) || echo "coverage: unit $unit failed, see $build/unit_$unit.run.log"
  runs+=("$obj/coverage.dat")
done

# Top-level testbench, one build for every stimulus
obj="$build/top"
verilator "${verilator_flags[@]}" -f dv/tb/tb.f --top-module tb_top -Mdir "$obj" \
  > "$build/top.build.log" 2>&1
run_top() {
  local name=$1
  local dir="$build/top_$name"
  mkdir -p "$dir"
  if [[ -f "dv/tests/cases/$name.stim" ]]; then
    cp "dv/tests/cases/$name.stim" "$dir/test.stim"
  else
    python3 dv/model/cpr_stim.py "$name" --out "$dir/test.stim" > "$dir/stim.log" 2>&1
  fi
  (cd "$dir" && "$obj/Vtb_top" +stim=test.stim +log=observed.log +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > run.log 2>&1) || echo "coverage: top $name failed, see $dir/run.log"
}
for name in $(sed -e 's/#.*//' dv/tests/top_tests.txt | xargs); do
  run_top "$name" &
  while (( $(jobs -rp | wc -l) >= jobs )); do
    wait -n
  done
  runs+=("$build/top_$name/coverage.dat")
done
wait

# Merge and measure the RTL only (checkers and testbenches excluded)
verilator_coverage --write "$build/merged.dat" "${runs[@]}" > /dev/null
verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" > /dev/null
verilator_coverage --annotate "$build/annotated" "$build/merged.dat" > /dev/null
python3 - "$build/merged.info" "$goal" << 'EOF'
import re
import sys

info, goal = sys.argv[1], float(sys.argv[2])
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
    print("coverage: 0 passed, 1 failed")
    sys.exit(1)
line_pct = 100.0 * lines_hit / lines_all
branch_pct = 100.0 * branches_hit / branches_all if branches_all else 0.0
print(f"coverage: lines {line_pct:.1f}% ({lines_hit}/{lines_all}), "
      f"branches {branch_pct:.1f}% ({branches_hit}/{branches_all}), goal {goal:.0f}%")
failed = (line_pct < goal) + (branches_all == 0 or branch_pct < goal)
print(f"coverage: {2 - failed} passed, {failed} failed")
sys.exit(1 if failed else 0)
EOF
