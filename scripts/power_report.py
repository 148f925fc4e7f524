#!/usr/bin/env python3
# =============================================================================
# power_report.py : routed power under load and idle, per unit
# =============================================================================

import argparse
import sys

CORNERS = ("slow", "fast")
UNITS = ("cpr_ingress", "cpr_remap", "cpr_stream", "cpr_buffer", "cpr_egress", "cpr_ctrl")


class Missing(Exception):
    pass


def read_report(path, units):
    rows = {}
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise Missing(f"{path}: {error}") from error
    for line in lines[1:]:
        fields = line.split()
        if len(fields) != 6:
            raise Missing(f"{path}: unparsed line {line!r}")
        rows[(fields[0], fields[1])] = tuple(float(value) * 1e3 for value in fields[2:])
    for corner in CORNERS:
        for unit in units:
            if (corner, unit) not in rows:
                raise Missing(f"{path}: no {unit} at corner {corner}")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("load", help="power report of the load window")
    parser.add_argument("idle", help="power report of the idle window")
    parser.add_argument("--units", nargs="+", default=UNITS, help="units of the block")
    args = parser.parse_args()
    units = list(args.units) + ["other", "total"]

    try:
        load = read_report(args.load, units)
        idle = read_report(args.idle, units)
    except Missing as error:
        print(f"power: FAIL, {error}")
        return 1

    width = max(len(unit) for unit in units)
    print(f"{'Corner':<7} {'Unit':<{width}} {'Load (mW)':>10} {'Idle (mW)':>10}   "
          "load internal / switching / leakage")
    for corner in CORNERS:
        for unit in units:
            internal, switching, leakage, total = load[(corner, unit)]
            print(f"{corner:<7} {unit:<{width}} {total:>10.2f} {idle[(corner, unit)][3]:>10.2f}   "
                  f"{internal:.2f} / {switching:.2f} / {leakage:.3f}")
    print("power: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
