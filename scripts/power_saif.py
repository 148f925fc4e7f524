#!/usr/bin/env python3
# =============================================================================
# power_saif.py : net activity per clock cycle from a SAIF file
# =============================================================================

import argparse
import re
import sys

NET_TIMES = re.compile(r"^\((\S+) \(T0 (\d+)\) \(T1 (\d+)\) \(TX (\d+)\) \(TC (\d+)\)\)\s*$")
UNESCAPE = re.compile(r"\\(.)")


class Bad(Exception):
    pass


def scope_nets(text, scope):
    # Net lines of the scope itself, not of instances bound or nested in it
    path = scope.split("/")
    stack = []
    lines = []
    for line in text.splitlines():
        line = line.strip()
        if not line:
            continue
        opened = len(re.findall(r"(?<!\\)\(", line))
        closed = len(re.findall(r"(?<!\\)\)", line))
        if opened and opened == closed:
            if stack == [("SAIFILE", "")] + [("INSTANCE", part) for part in path] + [("NET", "")]:
                lines.append(line)
        elif line.startswith("(INSTANCE "):
            stack.append(("INSTANCE", line.split()[1]))
        elif line.startswith("("):
            stack.append((line[1:].split()[0], ""))
        elif line == ")":
            if not stack:
                raise Bad("unbalanced parentheses")
            stack.pop()
        else:
            raise Bad(f"unparsed line: {line[:80]}")
    if not lines:
        raise Bad(f"no nets in scope {scope}")
    return lines


def activity(lines, clock_net):
    # Cycles of the window from the toggles of the clock net
    clock = [line for line in lines if line.startswith(f"({clock_net} (T0 ")]
    match = NET_TIMES.match(clock[0]) if len(clock) == 1 else None
    if not match:
        raise Bad(f"no clock net {clock_net}")
    cycles = int(match.group(5)) // 2
    if cycles < 1:
        raise Bad(f"clock net {clock_net} does not toggle")

    # Toggles per cycle and share of the known time high, for every net
    rows = []
    unknown = 0
    for line in lines:
        match = NET_TIMES.match(line)
        if not match:
            raise Bad(f"unparsed line: {line[:80]}")
        name = UNESCAPE.sub(r"\1", match.group(1))
        low, high, toggles = int(match.group(2)), int(match.group(3)), int(match.group(5))
        # A net unknown for the whole window holds a level that the
        # simulation cannot tell, so it counts as static at half duty
        if low + high == 0:
            unknown += 1
            rows.append((name, toggles / cycles, 0.5))
            continue
        rows.append((name, toggles / cycles, high / (low + high)))
    return cycles, rows, unknown


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("saif", help="activity file of the simulator")
    parser.add_argument("out", help="table of net, toggles per cycle and duty")
    parser.add_argument("--scope", default="tb_top/u_dut", help="instance path of the design")
    parser.add_argument("--clock", default="clk", help="clock net at the scope of the design")
    args = parser.parse_args()

    try:
        with open(args.saif, encoding="utf-8") as handle:
            cycles, rows, unknown = activity(scope_nets(handle.read(), args.scope), args.clock)
    except (OSError, Bad) as error:
        print(f"power_saif: FAIL, {args.saif}: {error}")
        return 1

    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(f"# {cycles} cycles: net, toggles per cycle, duty\n")
        for name, toggles, duty in rows:
            handle.write(f"{name} {toggles:.6g} {duty:.6g}\n")
    print(f"power_saif: {len(rows)} nets over {cycles} cycles, {unknown} of them unknown throughout")
    return 0


if __name__ == "__main__":
    sys.exit(main())
