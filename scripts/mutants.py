#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draw one-line faults into the mutant table, renumber its rows, or run it.

draw: candidate lines of the unit RTL are split into control and data lines,
shuf draws from each pool with a fixed random source, and each drawn line
gets the first operator of OPERATORS that applies to it. Rows are appended,
never rewritten.

list, one, report: make runs one target per row whose unit is enabled. list
prints their ids, one applies row ID to a copy of the repository, runs its
test there and writes BUILD/ID.result, and report reads the results. A row
is killed when the test fails by a check (assertion, comparison or the
testbench's cycle watchdog); a build error or a wall-clock time-out is no
kill.
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

UNIT_FILES = {
    "ingress": r"rtl/cpr_ingress.*\.sv",
    "buffer": r"rtl/cpr_buffer.*\.sv",
    "egress": r"rtl/cpr_egress.*\.sv",
    "stream": r"rtl/cpr_stream.*\.sv",
    "remap": r"rtl/cpr_remap.*\.sv",
    "ctrl": r"rtl/cpr_ctrl.*\.sv",
    "fdw_ingress": r"rtl/cpr_fdw_(ingress|header|fifo).*\.sv",
    "fdw_tables": r"rtl/cpr_fdw_tables.*\.sv",
    "fdw_phase": r"rtl/cpr_fdw_phase.*\.sv",
    "fdw_rotor": r"rtl/cpr_fdw_rotor.*\.sv",
    "fdw_lanes": r"rtl/cpr_fdw_lane.*\.sv",
    "fdw_egress": r"rtl/cpr_fdw_egress.*\.sv",
    "fdw_ctrl": r"rtl/cpr_fdw_ctrl.*\.sv",
    "dd_ingress": r"rtl/cpr_dd_(ingress|header).*\.sv",
    "dd_tables": r"rtl/cpr_dd_tables.*\.sv",
    "dd_bins": r"rtl/cpr_dd_bins.*\.sv",
    "dd_sweep": r"rtl/cpr_dd_(sweep|store).*\.sv",
    "dd_search": r"rtl/cpr_dd_search.*\.sv",
    "dd_report": r"rtl/cpr_dd_report\.sv",
    "dd_ctrl": r"rtl/cpr_dd_ctrl.*\.sv",
}

# Test that must catch a fault of each unit
UNIT_TEST = {
    "ingress": "top_malformed_mix",
    "buffer": "unit_buffer",
    "egress": "top_target3",
    "stream": "unit_stream",
    "remap": "unit_remap_ctrl",
    "ctrl": "unit_remap_ctrl",
    "fdw_ingress": "fdw_malformed",
    "fdw_tables": "fdw_commit_offsets",
    "fdw_phase": "unit_fdw_weight",
    "fdw_rotor": "unit_fdw_weight",
    "fdw_lanes": "fdw_saturation",
    "fdw_egress": "fdw_smoke",
    "fdw_ctrl": "fdw_apb_rules",
    "dd_ingress": "dd_malformed",
    "dd_tables": "unit_dd_tables",
    "dd_bins": "dd_random_1",
    "dd_sweep": "unit_dd_sweep",
    "dd_search": "dd_thresh_min",
    "dd_report": "dd_backpressure",
    "dd_ctrl": "dd_apb_rules",
}

# Fixed operator list, tried in this order
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=[\w\)\]]) \+ 1\b", " + 2"),
    (r"(?<=[\w\)\]]) - 1\b", " - 2"),
    (r"(?<=[\w\)\]]) \+ (?=[\w\(])", " - "),
    (r"(?<=[\w\)\]]) - (?=[\w\(])", " + "),
    (r"(?<=[\s\(])!(?=[\w\(])", ""),
    (r"(?<=[\s\(])~(?=[\w\(])", ""),
    (r"(?<=[\w\)\]]) & (?=[\w\(~])", " | "),
    (r"(?<=[\w\)\]]) \| (?=[\w\(~])", " & "),
    (r" > ", " >= "),
    (r" >= ", " > "),
]

DATA_WORDS = re.compile(
    r"\b\w*(data|seq|slot|epoch|dest|flags|checksum|sum|source|group|word|beat|"
    r"value|address|entry|record|route|index|point)\w*\s*(\[[^]]*\])?\s*(<=|=)",
    re.IGNORECASE)

HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test"]


def unit_of(path):
    for unit, pattern in UNIT_FILES.items():
        if re.fullmatch(pattern, path):
            return unit
    return None


def skip_line(text):
    stripped = text.strip()
    if not stripped or stripped.startswith("//"):
        return True
    if re.match(r"(module|import|parameter|localparam|input|output|logic|"
                r"typedef|`|assert|cover|property|end|begin|default)", stripped):
        return True
    if "$" in stripped or "rst_n" in stripped:
        return True
    return False


def mutate(text):
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            start, end = match.span()
            return text[:start] + replacement + text[end:]
    return None


def candidates(units=None):
    files = subprocess.run(["git", "ls-files", "rtl"], cwd=ROOT, check=True,
                           capture_output=True, text=True).stdout.split()
    pools = {"control": [], "data": []}
    for path in sorted(files):
        unit = unit_of(path)
        if unit is None or (units and unit not in units):
            continue
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                text = text.rstrip("\n")
                if skip_line(text) or mutate(text) is None:
                    continue
                kind = "data" if DATA_WORDS.search(text.split("//")[0]) else "control"
                pools[kind].append(f"{path}:{number}")
    return pools


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(HEADER, fields)))
    return rows


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    pools = candidates(set(args.units.split(",")) if args.units else None)
    source = os.path.join(args.build, "random_source")
    os.makedirs(args.build, exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(bytes((args.seed * 2654435761 + index * 40503) % 256
                           for index in range(1 << 16)))
    added = []
    for kind in ("control", "data"):
        pool = [entry for entry in pools[kind]
                if tuple(entry.rsplit(":", 1)) not in taken]
        drawn = subprocess.run(["shuf", "-n", str(args.count // 2),
                                "--random-source", source],
                               input="\n".join(pool), capture_output=True,
                               text=True, check=True).stdout.split()
        for entry in drawn:
            path, number = entry.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            unit = unit_of(path)
            added.append({"unit": unit, "file": path, "line": number,
                          "kind": kind, "old": text.strip(),
                          "new": mutate(text).strip(), "test": UNIT_TEST[unit]})
    # Rows that left the table keep their numbers, so count on from the highest
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    new_file = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if new_file:
            handle.write("# Deliberate test bugs: each row is a one-line fault applied to a\n")
            handle.write("# copy of the RTL and run against its test. Drawn by scripts/mutants.py.\n")
            handle.write("\t".join(HEADER) + "\n")
        for row in added:
            row["id"] = f"M{next_id:02d}"
            next_id += 1
            handle.write("\t".join(row[key] for key in HEADER) + "\n")
    print(f"mutants: {len(added)} rows drawn")


def apply_row(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_row(row, args):
    tree = os.path.join(args.build, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    # The copy leaves out builds, the build folder of the mutants among them
    top = os.path.relpath(args.build, ROOT).split(os.sep)[0]
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", "build_*", ".git", top))
    if not apply_row(row, tree):
        return "gone", "line has changed, row must leave the table"
    result = os.path.join("build", "test", row["test"] + ".result")
    # The copy runs its own make, free of the calling make's variables and job
    # server, in a session of its own so that a time-out ends all of it
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    command = ["make", "--no-print-directory", "BUILD=build", result]
    if args.test_wall:
        command.insert(2, f"TEST_WALL={args.test_wall}")
    process = subprocess.Popen(command, cwd=tree, env=environment, start_new_session=True,
                               stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    try:
        process.wait(timeout=args.timeout)
        verdict = open(os.path.join(tree, result)).read().strip()
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, 9)
        process.wait()
        verdict = f"TIMEOUT wall-clock limit of {args.timeout} s reached"
    except FileNotFoundError:
        verdict = "NORESULT"
    if verdict.startswith("FAIL") and "build error" not in verdict \
            and "no stimulus" not in verdict and "wall-clock limit" not in verdict:
        return "killed", verdict
    if verdict.startswith("PASS"):
        return "survived", verdict
    return "error", verdict


def enabled_rows(args):
    rows = read_table(args.table)
    enabled = set()
    with open(args.enabled) as handle:
        for text in handle:
            text = text.split("#")[0].strip()
            if text:
                enabled.add(text)
    return rows, [row for row in rows if row["unit"] in enabled]


def one(args):
    rows = [row for row in read_table(args.table) if row["id"] == args.id]
    start = time.time()
    status, verdict = run_row(rows[0], args) if rows else ("error", "no such row")
    # First line: status and verdict; second line: seconds taken
    with open(os.path.join(args.build, args.id + ".result"), "w") as handle:
        handle.write(f"{status}\t{verdict.splitlines()[0] if verdict else ''}\n"
                     f"{time.time() - start:.0f}\n")
    return 0


def report(args):
    rows, chosen = enabled_rows(args)
    for row in rows:
        if row not in chosen:
            print(f"{row['id']} {row['unit']}: unit not enabled")
    waived = read_waivers(args.waivers)
    equivalent = read_waivers(args.equivalent)
    killed = survived = errors = excused = proved = 0
    for row in chosen:
        try:
            with open(os.path.join(args.build, row["id"] + ".result")) as handle:
                status, _, verdict = handle.readline().rstrip("\n").partition("\t")
        except FileNotFoundError:
            status, verdict = "error", "no result"
        if status == "killed":
            killed += 1
        elif status == "survived" and row["id"] in equivalent:
            proved += 1
            status = "survived, proved equivalent: " + equivalent[row["id"]]
        elif status == "survived" and row["id"] in waived:
            excused += 1
            status = "survived, waived: " + waived[row["id"]]
        elif status == "survived":
            survived += 1
            status = "SURVIVED"
        else:
            errors += 1
            status = "no kill (" + verdict + ")"
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']}: {status}")
    print(f"mutants: {killed} killed, {survived} survived, {proved} proved equivalent, "
          f"{excused} waived, {errors} not killed by a check")
    print(f"mutants: {killed + proved + excused} passed, {survived + errors} failed")
    return 0 if survived == 0 and errors == 0 else 1


def read_waivers(path):
    waived = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                text = text.split("#")[0].strip()
                if text:
                    name, _, reason = text.partition(" ")
                    waived[name] = reason
    return waived


def renumber(args):
    # A row follows its line when edits above it move it. The old text must
    # still be there exactly once, or the row is reported and left as it is.
    with open(args.table) as handle:
        lines = handle.read().split("\n")
    moved = unresolved = 0
    for position, text in enumerate(lines):
        fields = text.split("\t")
        if text.startswith("#") or len(fields) != len(HEADER) or fields[0] == "id":
            continue
        row = dict(zip(HEADER, fields))
        with open(os.path.join(ROOT, row["file"])) as handle:
            source = [line.strip() for line in handle.read().split("\n")]
        number = int(row["line"])
        if number <= len(source) and source[number - 1] == row["old"]:
            continue
        matches = [index + 1 for index, line in enumerate(source) if line == row["old"]]
        if len(matches) == 1:
            fields[HEADER.index("line")] = str(matches[0])
            lines[position] = "\t".join(fields)
            moved += 1
        else:
            print(f"{row['id']}: old text found {len(matches)} times in {row['file']}")
            unresolved += 1
    with open(args.table, "w") as handle:
        handle.write("\n".join(lines))
    print(f"mutants: {moved} rows renumbered, {unresolved} unresolved")
    return 1 if unresolved else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "renumber", "list", "one", "report"])
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--id", help="row that one runs")
    parser.add_argument("--enabled", default="dv/mutants/enabled.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default="", help="comma-separated units to draw from")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one row")
    parser.add_argument("--test-wall", type=int, help="TEST_WALL of the make in the copy")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    if args.action == "draw":
        draw(args)
        return 0
    if args.action == "renumber":
        return renumber(args)
    if args.action == "list":
        print("\n".join(row["id"] for row in enabled_rows(args)[1]))
        return 0
    os.makedirs(args.build, exist_ok=True)
    return one(args) if args.action == "one" else report(args)


if __name__ == "__main__":
    sys.exit(main())
