#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures and sign-off checks from flow reports
# =============================================================================

import argparse
import glob
import json
import math
import os
import re
import sys

CORNERS = ("slow", "fast")
LIMITS = ("slew", "capacitance", "fanout")


class Missing(Exception):
    pass


def one_folder(work, kind):
    found = [path for path in glob.glob(os.path.join(work, kind, "*", "*", "*"))
             if os.path.isdir(path)]
    if len(found) != 1:
        raise Missing(f"{kind}: expected one flow folder under {work}, found {len(found)}")
    return found[0]


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"{path}: not found")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def metric(metrics, name, source):
    if name not in metrics:
        raise Missing(f"{source}: no {name}")
    value = metrics[name]
    if not isinstance(value, (int, float)) or isinstance(value, bool) or math.isnan(value):
        raise Missing(f"{source}: {name} is not a number ({value!r})")
    return value


def worst_paths(text, source):
    # Each corner has a setup and a hold block from report_checks -format summary
    row = re.compile(r"^(\S+)\s+\((\S+)\)\s+(\S+)\s+\((\S+)\)\s+(-?\d+\.\d+)\s*$")
    paths = {}
    blocks = re.split(r"^corner (\S+) (setup|hold)\s*$", text, flags=re.M)
    for index in range(1, len(blocks) - 2, 3):
        corner, check, body = blocks[index], blocks[index + 1], blocks[index + 2]
        # One row per path group, of which the least slack counts
        for line in body.splitlines():
            match = row.match(line.strip())
            if match:
                path = (match.group(1), match.group(3), float(match.group(5)))
                if (corner, check) not in paths or path[2] < paths[(corner, check)][2]:
                    paths[(corner, check)] = path
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in paths:
                raise Missing(f"{source}: no {check} path at corner {corner}")
    unrouted = re.search(r"^unrouted nets (\d+)\s*$", text, flags=re.M)
    if not unrouted:
        raise Missing(f"{source}: no unrouted net count")
    return paths, int(unrouted.group(1))


def limit_violations(text, source):
    # One count per corner and limit from the final checks
    counts = {}
    for corner, kind, count in re.findall(
            r"^corner (\S+) max (slew|capacitance|fanout) violations (\d+)\s*$", text, flags=re.M):
        counts[(corner, kind)] = int(count)
    for corner in CORNERS:
        for kind in LIMITS:
            if (corner, kind) not in counts:
                raise Missing(f"{source}: no max {kind} count at corner {corner}")
    return counts


def reference_clock(text, source):
    # Rising clock arrival at the register that the port delays refer to
    arrivals = {}
    for corner, name, early, late in re.findall(
            r"^corner (\S+) reference (\S+)\s*\n\(\S+ \^\) r (-?[\d.]+):(-?[\d.]+)", text, flags=re.M):
        arrivals[corner] = (name, float(early), float(late))
    for corner in CORNERS:
        if corner not in arrivals:
            raise Missing(f"{source}: no reference clock arrival at corner {corner}")
    return arrivals


def corner_power(text, source):
    section = text.split("finish report_power", 1)
    if len(section) != 2:
        raise Missing(f"{source}: no report_power section")
    power = {}
    number = r"(-?\d+\.\d+e[-+]\d+)"
    for corner, body in re.findall(r"^Corner: (\S+)\n(.*?)(?=^Corner: |\Z)", section[1],
                                   flags=re.M | re.S):
        match = re.search(rf"^Total\s+{number}\s+{number}\s+{number}\s+{number}", body, flags=re.M)
        if match:
            power[corner] = tuple(float(value) for value in match.groups())
    for corner in CORNERS:
        if corner not in power:
            raise Missing(f"{source}: no power total at corner {corner}")
    return power


def boxes(text, source):
    found = {}
    for name in ("Die", "Core"):
        match = re.search(rf"{name} BBox:\s*\(\s*([\d.]+)\s+([\d.]+)\s*\)\s*\(\s*([\d.]+)\s+([\d.]+)\s*\)",
                          text)
        if not match:
            raise Missing(f"{source}: no {name} BBox")
        x0, y0, x1, y1 = (float(value) for value in match.groups())
        found[name] = (x1 - x0, y1 - y0)
    return found


def run_time(logs):
    total = 0.0
    stages = sorted(glob.glob(os.path.join(logs, "[0-9]_*.log")))
    if not stages:
        raise Missing(f"{logs}: no stage logs")
    for path in stages:
        times = re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec", read(path), flags=re.M)
        if not times:
            raise Missing(f"{path}: no elapsed time")
        for stamp in times:
            seconds = 0.0
            for part in stamp.split(":"):
                seconds = seconds * 60 + float(part)
            total += seconds
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", help="work folder of the flow (WORK_HOME)")
    args = parser.parse_args()

    try:
        logs = one_folder(args.work, "logs")
        reports = one_folder(args.work, "reports")

        final_json = os.path.join(logs, "6_report.json")
        final = json.loads(read(final_json))
        route_json = os.path.join(logs, "5_2_route.json")
        route = json.loads(read(route_json))
        read(os.path.join(reports, "5_route_drc.rpt"))

        cells = metric(final, "finish__design__instance__count__stdcell", final_json)
        macros = metric(final, "finish__design__instance__count__macros", final_json)
        cell_area = metric(final, "finish__design__instance__area__stdcell", final_json)
        macro_area = metric(final, "finish__design__instance__area__macros", final_json)
        utilisation = metric(final, "finish__design__instance__utilization", final_json)
        drc = metric(route, "detailedroute__route__drc_errors", route_json)
        slew = metric(final, "finish__timing__drv__max_slew", final_json)
        capacitance = metric(final, "finish__timing__drv__max_cap", final_json)

        checks_path = os.path.join(reports, "6_corner_checks.rpt")
        checks = read(checks_path)
        paths, unrouted = worst_paths(checks, checks_path)
        limits = limit_violations(checks, checks_path)
        reference = reference_clock(checks, checks_path)
        read(os.path.join(reports, "6_limit_violations.rpt"))
        finish_path = os.path.join(reports, "6_finish.rpt")
        power = corner_power(read(finish_path), finish_path)
        floorplan_log = os.path.join(logs, "2_1_floorplan.log")
        size = boxes(read(floorplan_log), floorplan_log)
        seconds = run_time(logs)
    except (Missing, json.JSONDecodeError) as error:
        print(f"pnr: FAIL, {error}")
        return 1

    rows = [
        ("Standard cells", f"{cells:,}"),
        ("Macros", f"{macros:,}"),
        ("Cell area", f"{cell_area / 1e6:.3f} mm2"),
        ("Macro area", f"{macro_area / 1e6:.3f} mm2"),
        ("Die", f"{size['Die'][0]:.1f} x {size['Die'][1]:.1f} um"),
        ("Core", f"{size['Core'][0]:.1f} x {size['Core'][1]:.1f} um"),
        ("Utilisation", f"{utilisation * 100:.1f} %"),
    ]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            start, end, slack = paths[(corner, check)]
            rows.append((f"Worst {check}, {corner}", f"{slack:.3f} ns  {start} -> {end}"))
    for corner in CORNERS:
        _, early, late = reference[corner]
        rows.append((f"Port reference clock, {corner}", f"{early:.3f} to {late:.3f} ns"))
    rows += [
        ("Route DRC violations", f"{drc}"),
        ("Unrouted nets", f"{unrouted}"),
    ]
    for corner in CORNERS:
        rows.append((f"Limit violations, {corner}",
                     ", ".join(f"{limits[(corner, kind)]} max {kind}" for kind in LIMITS)))
    rows.append(("Limit violations, flow metrics", f"{slew} max slew, {capacitance} max capacitance"))
    for corner in CORNERS:
        internal, switching, leakage, total = power[corner]
        rows.append((f"Power, {corner}",
                     f"{internal * 1e3:.1f} internal, {switching * 1e3:.1f} switching, "
                     f"{leakage * 1e3:.3f} leakage, {total * 1e3:.1f} total mW"))
    rows.append(("Run time of the stages", f"{seconds / 60:.1f} min"))

    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    failures = []
    if drc:
        failures.append(f"{drc} route DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    for (corner, check), (start, end, slack) in sorted(paths.items()):
        if slack < 0:
            failures.append(f"{check} slack {slack:.3f} ns at {corner}, {start} -> {end}")
    for corner in CORNERS:
        for kind in LIMITS:
            if limits[(corner, kind)]:
                failures.append(f"{limits[(corner, kind)]} max {kind} violations at {corner}")
    if slew or capacitance:
        failures.append(f"flow metrics count {slew} max slew and {capacitance} max capacitance violations")
    if failures:
        print("pnr: FAIL, " + "; ".join(failures))
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
