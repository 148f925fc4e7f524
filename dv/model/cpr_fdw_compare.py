#!/usr/bin/env python3
# =============================================================================
# cpr_fdw_compare.py : weighting engine log against the reference model
# =============================================================================

import argparse
import sys
from collections import defaultdict
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

from cpr_fdw_files import PAYLOAD_BEATS, StimulusError, parse_log, parse_stimulus  # noqa: E402
from cpr_fdw_model import Engine, record_text  # noqa: E402
from cpr_fdw_stim import COMMITS_SHORT, LOAD_SHORT_PACKETS  # noqa: E402

CYCLE_HZ = 64e6

# Figures of the requirements
LOAD_PACKETS = 20000
LOAD_GBPS = 10.0
LATENCY_CYCLES = 32
COMMITS = 1000
SHOWN = 20
INF_CYCLE = 1 << 62


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.shown = defaultdict(int)
        self.figures = []

    def check(self, condition, message, group=None):
        if condition:
            self.passed += 1
            return True
        self.failed += 1
        key = group or message[:40]
        self.shown[key] += 1
        if self.shown[key] <= SHOWN:
            print(f"FAIL {message() if callable(message) else message}")
        elif self.shown[key] == SHOWN + 1:
            print(f"FAIL ... further failures of this kind not shown ({key})")
        return False

    def fail(self, message, group=None):
        self.check(False, message, group)

    def figure(self, text):
        self.figures.append(text)
        print(text)


# -----------------------------------------------------------------------------
# Packets
# -----------------------------------------------------------------------------
IDENTITY = list(range(0, 9)) + list(range(12, 16)) + list(range(18, 32))


def identity(header):
    return bytes(header[k] for k in IDENTITY)


HEADER_FIELDS = [("version", 0, 1), ("source", 1, 1), ("group", 2, 1), ("size", 3, 1),
                 ("sequence", 4, 4), ("flags", 8, 1), ("byte 9", 9, 1), ("checksum", 10, 2),
                 ("router fields", 12, 4), ("weight epoch", 16, 2), ("reserved", 18, 14)]


def header_diff(expected, seen):
    parts = []
    for name, start, length in HEADER_FIELDS:
        a, b = expected[start:start + length], seen[start:start + length]
        if a != b:
            parts.append(f"{name} expected {a.hex()} seen {b.hex()}")
    return ", ".join(parts)


def lane_diff(expected, payload):
    words = expected.words.reshape(-1)
    seen = [int.from_bytes(payload[4 * k:4 * k + 4], "little") for k in range(len(payload) // 4)]
    if len(seen) != len(words):
        return f"payload of {len(payload)} bytes, expected {4 * len(words)}"
    parts = []
    for k, value in enumerate(seen):
        if value != int(words[k]):
            parts.append(f"beat {k // 8} lane {k % 8} expected {int(words[k]):08x} seen {value:08x}")
    more = f" and {len(parts) - 6} more lanes" if len(parts) > 6 else ""
    return "; ".join(parts[:6]) + more


def compare_packets(engine, log, results):
    expected_out = [e for e in engine.expected if e.fate == "out"]
    outputs = log.outputs
    matched = {}
    position = 0
    for expected in expected_out:
        record = outputs[position] if position < len(outputs) else None
        name = expected.packet.name()
        if record is not None and identity(record.header) == identity(expected.header):
            matched[id(expected)] = record
            position += 1
            check_output(expected, record, results)
            continue
        if expected.open_reason:
            continue
        # One lost packet should not fail every later one
        ahead = next((k for k in range(position, min(position + 64, len(outputs)))
                      if identity(outputs[k].header) == identity(expected.header)), None)
        if ahead is None:
            results.fail(f"{name}: expected output (epoch {expected.epoch}, CRC "
                         f"{expected.crc:08x}) not seen" +
                         (f"; next output at cycle {record.first} is seq "
                          f"{record.seq:#010x}" if record else ""), "missing")
            continue
        for skipped in outputs[position:ahead]:
            results.fail(f"output at cycle {skipped.first} (log line {skipped.line}, seq "
                         f"{skipped.seq:#010x}) out of order or unexpected", "unexpected")
        record = outputs[ahead]
        matched[id(expected)] = record
        position = ahead + 1
        check_output(expected, record, results)
    for record in outputs[position:]:
        results.fail(f"output at cycle {record.first} (log line {record.line}, seq "
                     f"{record.seq:#010x}) not expected", "unexpected")
    dropped = [e for e in engine.expected if e.fate != "out"]
    results.passed += len(dropped)
    return matched


def check_output(expected, record, results):
    name = expected.packet.name()
    beats = expected.words.shape[0]
    if record.cut:
        results.check(bool(expected.open_reason),
                      f"{name}: output cut at cycle {record.first} without a reset", "cut")
        return
    results.check(record.header == expected.header,
                  lambda: f"{name}: header at cycle {record.first}: "
                          f"{header_diff(expected.header, record.header)}", "header")
    results.check(record.beats == beats + 1,
                  f"{name}: {record.beats} beats, expected {beats + 1}", "beats")
    results.check(record.crc == expected.crc,
                  lambda: f"{name}: payload CRC at cycle {record.first} expected "
                          f"{expected.crc:08x} seen {record.crc:08x}", "payload")
    if record.payload is not None:
        same = record.payload == expected.words.astype("<u4").tobytes()
        results.check(same, lambda: f"{name}: payload at cycle {record.first}: "
                                    f"{lane_diff(expected, record.payload)}", "payload lanes")
    results.check(record.first > expected.header_cycle,
                  f"{name}: output header at {record.first} before the input header", "time")


# -----------------------------------------------------------------------------
# Register port and interrupt
# -----------------------------------------------------------------------------
def compare_apb(engine, results):
    for expect in engine.apb:
        record = expect.record
        text = record_text(record)
        results.check(record.error in expect.errors,
                      f"{text}: pslverr {record.error}, expected "
                      f"{' or '.join(map(str, sorted(expect.errors)))}"
                      + (f" ({expect.note})" if expect.note else ""), "pslverr")
        if record.write or record.error:
            continue
        for label, shift, width, allowed in expect.fields:
            if label == "unlisted bits":
                mask = 0
                for _, other_shift, other_width, _ in expect.fields:
                    if _ != "unlisted bits":
                        mask |= ((1 << other_width) - 1) << other_shift
                value = record.data & ~mask & 0xFFFFFFFF
            else:
                value = (record.data >> shift) & ((1 << width) - 1)
            if isinstance(allowed, range):
                shown = (f"{allowed.start}" if len(allowed) == 1
                         else f"{allowed.start} to {allowed.stop - 1}")
            else:
                shown = " or ".join(f"{v:#x}" for v in sorted(allowed))
            results.check(value in allowed,
                          f"{text}: {label} reads {value:#x}, expected {shown}", "read")


def irq_level(changes, cycle):
    level = 0
    for at, value in changes:
        if at > cycle:
            break
        level = value
    return level


def compare_irq(engine, log, results):
    enable = engine.signals["IRQ_ENABLE"]

    def allowed(cycle):
        sure = maybe = False
        enables = enable.allowed(cycle)
        for bit in range(9):
            cause_sure, cause_maybe = engine.causes[bit].set_at(cycle)
            if cause_sure and all(value >> bit & 1 for value in enables):
                sure = True
            if cause_maybe and any(value >> bit & 1 for value in enables):
                maybe = True
        return {1} if sure else ({0, 1} if maybe else {0})

    def in_reset(cycle):
        return any(start - 1 <= cycle <= end + 1 for start, end in log.resets)

    # irq is gated by rst_n, so it reads low from the first edge of a reset
    for start, end in log.resets:
        high = [at for at, level in log.irq if start <= at < end and level]
        if irq_level(log.irq, start) or high:
            first = start if irq_level(log.irq, start) else high[0]
            results.fail(f"irq high at cycle {first}, inside the reset from {start} to {end}",
                         "irq in reset")
        else:
            results.passed += 1

    points = sorted({at for at, _ in log.irq} | {e.record.cycle for e in engine.apb}
                    | ({log.end} if log.end is not None else set()))
    for cycle in points:
        if in_reset(cycle) or cycle < 0:
            continue
        level = irq_level(log.irq, cycle)
        results.check(level in allowed(cycle),
                      f"irq {level} at cycle {cycle}, expected "
                      f"{' or '.join(map(str, sorted(allowed(cycle))))}", "irq")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def compare_inputs(engine, commands, packets, log, results):
    resets = [start for start, _ in log.resets]
    for packet in packets:
        taken = packet.index in log.inputs
        excused = any(start >= packet.time for start in resets)
        results.check(taken or excused, f"{packet.name()} never taken at the input", "input")
        if taken:
            header, last = log.inputs[packet.index]
            results.check(last == -1 or last >= header, f"{packet.name()}: tlast at {last} before "
                          f"its header at {header}", "input")
    order = sorted(log.inputs.items(), key=lambda item: item[1][0])
    indices = [index for index, _ in order]
    results.check(indices == sorted(indices), "input packets taken out of file order", "order")


# -----------------------------------------------------------------------------
# Rules of the ports checked in every test
# -----------------------------------------------------------------------------
def check_gap_free(engine, matched, log, results):
    """A packet whose input had no cycle without a beat, header to tlast,
    leaves with tvalid high after every cycle with tready high (Weighting
    Engine Interface Specification, section 3.3)."""
    checked = failed = 0
    for expected in engine.expected:
        record = matched.get(id(expected))
        if (record is None or record.cut or expected.last_cycle < 0 or expected.stop
                or expected.packet.index in log.waits):
            continue
        checked += 1
        gaps = log.output_gaps.get(record.first, 0)
        if gaps:
            failed += 1
        results.check(gaps == 0, f"{expected.packet.name()}: input without gaps, output header at "
                      f"{record.first} with {gaps} cycles of tvalid low (section 3.3)", "gap-free")
    results.figure(f"gap-free: {checked} packets with gap-free input, {failed} left with gaps")


def check_input_holds(engine, log, results):
    """With the output surely ready, s_axis_tready is low only while a
    truncated or stopped packet completes, for at most P + 2 cycles
    (section 3.2)."""
    margin = 300
    ends = []
    for expected in engine.expected:
        view = getattr(expected, "view", None)
        if view is None or expected.last_cycle < 0:
            continue
        beats = view.words.shape[0]
        if expected.stop:
            ends.append((expected.stop[0], beats))
        elif view.beats_sent < beats:
            ends.append((expected.last_cycle, beats))
    ends.sort()
    starts = [start for start, _ in log.resets] + [0]
    ready = engine.ready
    checked = 0
    longest = 0
    for first, last in log.holds:
        if any(0 <= first - start <= 4 for start in starts + [end for _, end in log.resets]):
            continue
        if ready.next_window(first - margin, last - first + margin) != first - margin:
            continue
        checked += 1
        length = last - first + 1
        longest = max(longest, length)
        cause = [(end, beats) for end, beats in ends if end < first <= end + beats + 2]
        results.check(bool(cause), f"s_axis_tready low from {first} to {last} with the output "
                      "ready and no truncated or stopped packet before it (section 3.2)", "holds")
        if cause:
            end, beats = cause[-1]
            results.check(last <= end + beats + 2 and length <= beats + 2,
                          f"s_axis_tready low from {first} to {last} after a packet completed at "
                          f"{end}, above P + 2 = {beats + 2} cycles (section 3.2)", "holds")
    results.figure(f"input holds with the output ready: {checked}, longest {longest} cycles")


def check_done_with_busy(engine, log, results):
    """STATUS.busy clears on the edge that sets the commit done cause, so a
    read that sees busy clear is followed by reads of the cause set, and a
    read of the cause set by reads of busy clear (section 7.4). A commit is
    judged only when the cause was cleared after the previous commit was
    seen done, because the cause is sticky."""
    since = None          # cycle of the accepted commit under watch
    busy_clear = None
    cause_set = None
    leftover = False      # the cause of an earlier commit may still be set
    seen_done = True
    checked = 0
    resets = sorted(start for start, _ in log.resets)
    position = 0
    for record in log.apb:
        while position < len(resets) and resets[position] <= record.cycle:
            since = busy_clear = cause_set = None
            leftover, seen_done = False, True
            position += 1
        address = record.address & 0xFFC
        if record.write and address == 0x024 and record.data & 1 and not record.error:
            since, busy_clear, cause_set = record.cycle, None, None
            leftover = leftover or not seen_done
            seen_done = False
            if leftover:
                since = None
            leftover = True
            continue
        if record.write and address == 0x040 and record.data & 1:
            if seen_done:
                leftover = False
            since = busy_clear = cause_set = None
            continue
        if record.write or record.error:
            continue
        if address == 0x028 and not record.data & 1:
            seen_done = True
        if address == 0x040 and record.data & 1:
            seen_done = True
        if since is None:
            continue
        if address == 0x028:
            if not record.data & 1:
                busy_clear = busy_clear or record.cycle
            elif cause_set is not None:
                results.fail(f"{record_text(record)}: busy set after the commit done cause was "
                             f"read set at {cause_set} (section 7.4)", "done and busy")
        elif address == 0x040:
            if record.data & 1:
                cause_set = cause_set or record.cycle
            if busy_clear is not None:
                checked += 1
                results.check(record.data & 1, f"{record_text(record)}: commit done cause clear "
                              f"after busy was read clear at {busy_clear} (section 7.4)",
                              "done and busy")
    results.figure(f"done and busy: {checked} reads of the cause after busy was seen clear")


# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
def bursts(engine):
    """Packets queued at one stimulus time form a burst."""
    groups = defaultdict(list)
    for expected in engine.expected:
        groups[expected.packet.time].append(expected)
    return [groups[time] for time in sorted(groups)]


def target_throughput(engine, matched, results):
    """Lost cycles within bursts of back-to-back packets, the first packet of
    each burst included (section 3.3)."""
    lost_in = lost_out = 0
    for burst in bursts(engine):
        burst.sort(key=lambda e: e.header_cycle)
        for before, after in zip(burst, burst[1:]):
            lost_in += max(0, after.header_cycle - before.last_cycle - 1)
        records = [matched.get(id(e)) for e in burst if e.fate == "out"]
        records = [r for r in records if r is not None and not r.cut]
        for record in records:
            lost_out += max(0, record.last - record.first - (record.beats - 1))
        for before, after in zip(records, records[1:]):
            lost_out += max(0, after.first - before.last - 1)
    results.figure(f"throughput: {lost_in} lost input cycles, {lost_out} lost output cycles "
                   f"within back-to-back bursts, target 0")
    results.check(lost_in == 0, f"throughput: {lost_in} input cycles lost")
    results.check(lost_out == 0, f"throughput: {lost_out} output cycles lost")


def target_latency(engine, matched, results):
    worst = {}
    for expected in engine.expected:
        record = matched.get(id(expected))
        if record is None:
            continue
        size = PAYLOAD_BEATS[expected.run & 3] * 32
        worst[size] = max(worst.get(size, 0), record.first - expected.header_cycle)
    for size in (256, 512, 1024):
        results.check(size in worst, f"latency: no {size}-byte packet measured")
    text = ", ".join(f"{size} B {cycles}" for size, cycles in sorted(worst.items()))
    results.figure(f"latency: worst header in to header out {text} cycles, target "
                   f"{LATENCY_CYCLES}")
    for size, cycles in sorted(worst.items()):
        results.check(cycles <= LATENCY_CYCLES, f"latency: {size}-byte packets took {cycles} "
                      f"cycles, above {LATENCY_CYCLES}")


def target_load(engine, matched, results, wanted=LOAD_PACKETS):
    taken = sorted(e.header_cycle for e in engine.expected)
    full = [e for e in engine.expected if PAYLOAD_BEATS[e.run & 3] == 32]
    exact = sum(1 for e in full if id(e) in matched and not matched[id(e)].cut
                and matched[id(e)].crc == e.crc and matched[id(e)].header == e.header)
    lost = sum(1 for e in full if e.fate != "out")
    gbps = 0.0
    if len(taken) > 1:
        cycles = (taken[-1] - taken[0]) / (len(taken) - 1)
        gbps = 33 * 256 * CYCLE_HZ / cycles / 1e9
    results.figure(f"load: {len(full)} packets of 1,024 bytes at {gbps:.3f} Gb/s, {exact} exact, "
                   f"{lost} not sent, target {wanted} at {LOAD_GBPS} Gb/s, all exact")
    results.check(len(full) >= wanted, f"load: {len(full)} packets taken, below {wanted}")
    results.check(gbps >= LOAD_GBPS * 0.999, f"load: {gbps:.3f} Gb/s below {LOAD_GBPS}")
    results.check(lost == 0 and exact == len(full), f"load: {len(full) - exact} packets not exact")


def target_commits(engine, matched, results, wanted=COMMITS):
    accepted = len(engine.commit_log)
    refused = sum(1 for e in engine.apb if e.record.write and e.record.address == 0x024
                  and e.record.error)
    stale = sum(1 for e in engine.expected if e.fate == "stale")
    out = [e for e in engine.expected if e.fate == "out"]
    exact = sum(1 for e in out if id(e) in matched and matched[id(e)].header == e.header
                and matched[id(e)].crc == e.crc)
    epochs = len({e.epoch for e in out})
    results.figure(f"commits: {accepted} accepted, {refused} refused, {epochs} epochs seen at "
                   f"the output, {stale} stale drops, {exact} of {len(out)} packets exact, "
                   f"target {wanted} commits")
    results.check(accepted >= wanted, f"commits: {accepted} commits, below {wanted}")
    results.check(exact == len(out), f"commits: {len(out) - exact} packets not exact")


def cover_commit_offsets(engine, matched, results):
    """Command edge against the lookup of the header whose sequence is the
    requested boundary, for every commit command."""
    lookups = {}
    for expected in engine.expected:
        seq = expected.packet.seq
        lookups.setdefault(seq, expected.header_cycle + 2)
    requested = None
    covered = defaultdict(int)
    for expect in engine.apb:
        record = expect.record
        if record.write and record.address == 0x020:
            requested = record.data
        if record.write and record.address == 0x024 and record.data & 1 and not record.error:
            if requested in lookups:
                covered[record.cycle - lookups[requested]] += 1
    wanted = range(-4, 5)
    text = " ".join(f"{offset:+d}:{covered[offset]}" for offset in sorted(covered))
    results.figure(f"commit offsets: command edge minus lookup edge (count) {text}")
    for offset in wanted:
        results.check(covered[offset] > 0, f"commit offsets: no commit at offset {offset:+d}")


def target_clear_race(engine, matched, results):
    """The counter clear and the W1C of the cause are swept over one offset
    range against the sequence error's lookup. A clear on the edge of the
    event loses it and a W1C on that edge leaves the cause set (section 7.5),
    so the last W1C offset that leaves the cause set is one past the last
    clear offset that keeps the count."""
    errors = [e.header_cycle for e in engine.expected if e.fate == "sequence"]
    sweeps = {"cause": {}, "counter": {}}
    pending = None
    for record in engine.log.apb:
        address = record.address & 0xFFC
        if record.write and address == 0x040:
            pending = ("cause", record.cycle) if record.data == 1 << 4 else None
        elif record.write and address == 0x10C:
            pending = ("counter", record.cycle)
        elif not record.write and pending is not None and address in (0x040, 0x10C):
            kind, cycle = pending
            header = min(errors, key=lambda h: abs(h - cycle)) if errors else None
            if header is not None:
                value = (record.data >> 4 & 1) if kind == "cause" else record.data
                sweeps[kind][cycle - header] = value
            pending = None
    text = "; ".join(f"{kind} " + " ".join(f"{k:+d}:{v}" for k, v in sorted(sweep.items()))
                     for kind, sweep in sweeps.items())
    results.figure(f"clear race: write edge minus header edge, value read after: {text}")
    kept = [k for k, v in sweeps["counter"].items() if v == 1]
    lost = [k for k, v in sweeps["counter"].items() if v == 0]
    still = [k for k, v in sweeps["cause"].items() if v == 1]
    gone = [k for k, v in sweeps["cause"].items() if v == 0]
    results.check(kept and lost and still and gone, "clear race: a sweep does not straddle the "
                  "event")
    if kept and lost and still and gone:
        results.check(max(kept) < min(lost) and max(still) < min(gone),
                      "clear race: outcomes not ordered by offset")
        results.check(max(still) == max(kept) + 1,
                      f"clear race: last W1C offset leaving the cause set {max(still):+d}, last "
                      f"clear offset keeping the count {max(kept):+d}, expected one apart "
                      "(section 7.5)")


def retiring_packet(engine, start):
    """The commit retired by a lookup last before a reset at start, and the
    packet whose lookup retired it."""
    commits = [c for c in engine.commit_log
               if c.retire is not None and c.retire[0] == c.retire[1] and c.retire[1] < start]
    if not commits:
        return None, None
    commit = max(commits, key=lambda c: c.retire[1])
    packet = next((e for e in engine.expected if e.header_cycle + 2 == commit.retire[0]), None)
    return commit, packet


def target_reset_one_cycle(engine, matched, results, wanted=(2, 40, 115)):
    """Each one-cycle reset is timed from the last beat of the packet that
    retired the commit before it, at the input or at the output, and is
    followed by a STATUS read in the first cycle after it."""
    log = engine.log
    resets = [(start, end) for start, end in log.resets if end - start == 1]
    after_input, after_output = set(), set()
    for start, end in resets:
        commit, packet = retiring_packet(engine, start)
        reads = [r for r in log.apb if not r.write and r.address & 0xFFC == 0x028
                 and end <= r.cycle <= end + 1]
        results.check(bool(reads), f"reset at {start}: no STATUS read completes at {end} or "
                      f"{end + 1}", "reset access")
        if commit is None or packet is None or commit.retire[1] <= commit.arm:
            results.fail(f"reset at {start}: no commit retired by a packet before it",
                         "reset offsets")
            continue
        done = commit.done is not None and commit.done[1] < start
        record = matched.get(id(packet))
        offset_in = start - packet.last_cycle
        text = f"reset at {start}: {offset_in} after the last input beat"
        after_input.add(offset_in)
        if record is not None and not record.cut and record.last < start:
            text += f", {start - record.last} after the last output beat"
            if done:
                after_output.add(start - record.last)
        results.figure(text + (", commit done" if done else ", commit retired, copy-back open"))
    for offset in wanted:
        results.check(offset in after_input, f"reset offsets: no one-cycle reset {offset} "
                      "cycles after the last input beat of a retiring packet")
        results.check(offset in after_output, f"reset offsets: no one-cycle reset {offset} "
                      "cycles after the last output beat of a retiring packet, its commit done")


def target_reset_clear(engine, matched, results, offsets=range(1, 11)):
    """Pairs of two-cycle resets, the second beginning 1 to 10 edges before
    the clear started by the first ends, after a clear that completed. The
    clear ends at the 1,024th edge after the last edge with rst_n low
    (section 7.1), so reads of STATUS after the pair see cleared clear up to
    that edge and set from the edge after it."""
    log = engine.log
    resets = sorted(log.resets)
    status = [r for r in log.apb if not r.write and not r.error and r.address & 0xFFC == 0x028]
    covered = set()
    last_clear, first_set = set(), set()
    for previous, (start, end) in zip(resets, resets[1:]):
        clear_end = previous[1] - 1 + 1024
        offset = clear_end - start
        if offset not in offsets or end - start != 2 or previous[1] - previous[0] != 2:
            continue
        before = [r for r in status if r.cycle < previous[0]]
        results.check(bool(before) and before[-1].data >> 3 & 1,
                      f"reset pair at {previous[0]} and {start}: no clear seen complete before "
                      "the first", "reset clear")
        following = [r for r in resets if r[0] > start]
        limit = following[0][0] if following else INF_CYCLE
        reads = [r for r in status if end <= r.cycle < limit]
        edge = end - 1 + 1024
        wrong = [r for r in reads if (r.data >> 3 & 1) != (r.cycle > edge)]
        results.check(not wrong, lambda: f"reset pair at {previous[0]} and {start}: cleared "
                      f"expected to rise at edge {edge}, read " + ", ".join(
                          f"{r.data >> 3 & 1} at {r.cycle}" for r in wrong[:4]), "reset clear")
        cycles = {r.cycle for r in reads}
        if edge in cycles:
            last_clear.add(offset)
        if edge + 1 in cycles:
            first_set.add(offset)
        if cycles & {edge - 1, edge} and cycles & {edge + 1, edge + 2}:
            covered.add(offset)
    results.figure("reset clear: second reset edges before the first clear ends "
                   + " ".join(str(k) for k in sorted(covered)) + "; STATUS read at the edge "
                   f"the clear ends after {len(last_clear)} pairs, at the edge after it after "
                   f"{len(first_set)}")
    for offset in offsets:
        results.check(offset in covered, f"reset clear: no reset pair {offset} edges before the "
                      "clear ends with STATUS read on both sides of the new clear end")
    results.check(last_clear and first_set, "reset clear: STATUS never read at the edge the "
                  "clear ends and at the edge after it")


# Points the stimulus of a test must reach, as the model saw them
COVER = {
    "fdw_rebase_forget": ["header before a boundary forgotten by a re-base"],
    "fdw_rebase": ["re-base of an armed commit behind sequence errors",
                   "idle retirement behind sequence errors", "re-base behind H"],
    "fdw_stale": ["idle retirement barred by d(B, H) > 1",
                  "lookup on the edge the idle count reaches IDLE"],
    "fdw_input_stop": ["packet stopped by the input stop limit",
                       "wait one cycle short of the input stop limit",
                       "input stop limit changed while a packet waits",
                       "tail of a stopped packet after the stop"],
    "fdw_stop_commit": ["packet stopped by the input stop limit",
                        "tail of a stopped packet after the stop",
                        "busy seen clear inside the commit window"],
    "fdw_idle_arm": ["idle count at IDLE before the arm"],
    "fdw_read_swap": ["active read across a swap"],
    "fdw_apb_rules": ["commit refused more than J ahead", "re-base of an armed commit",
                      "JUMP out of range", "LAG out of range", "unlisted address",
                      "counter clear without all strobes", "COMMAND with bit 0 clear"],
}


def cover_points(name, engine, log, results):
    notes = defaultdict(int)
    for expect in engine.apb:
        if expect.note:
            notes[expect.note] += 1
    for point in COVER.get(name, []):
        count = engine.cover.get(point, 0) + sum(n for note, n in notes.items()
                                                 if note.startswith(point))
        results.figure(f"cover: {point}: {count}")
        results.check(count > 0, f"cover: {point} not reached")
    if name == "fdw_reset_traffic":
        count = sum(1 for start, _ in log.resets if irq_level(log.irq, start - 1))
        results.figure(f"cover: reset begun with irq high: {count}")
        results.check(count > 0, "cover: no reset begun with irq high")


TARGETS = {
    "fdw_throughput": [target_throughput],
    "fdw_latency": [target_latency],
    "fdw_load": [target_load],
    "fdw_commits": [target_commits],
    "fdw_load_short": [lambda e, m, r: target_load(e, m, r, LOAD_SHORT_PACKETS)],
    "fdw_commits_short": [lambda e, m, r: target_commits(e, m, r, COMMITS_SHORT)],
    "fdw_commit_offsets": [cover_commit_offsets],
    "fdw_clear_race": [target_clear_race],
    "fdw_reset_one_cycle": [target_reset_one_cycle],
    "fdw_reset_clear": [target_reset_clear],
}


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name")
    parser.add_argument("--stim", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--opens", action="store_true", help="list every open entry")
    arguments = parser.parse_args()
    results = Results()
    try:
        commands, packets = parse_stimulus(arguments.stim)
    except (OSError, StimulusError) as error:
        results.fail(f"stimulus: {error}")
        print(f"{results.passed} passed, {results.failed} failed")
        return 1
    try:
        log = parse_log(arguments.log)
    except OSError as error:
        results.fail(f"log: {error}")
        print(f"{results.passed} passed, {results.failed} failed")
        return 1
    for number, text, why in log.unparsed:
        results.fail(f"log line {number} not understood ({why}): {text}", "unparsed")
    results.check(log.end is not None, "log has no end line")
    if packets:
        results.check(bool(log.inputs), "log has no input packets although the stimulus has "
                      f"{len(packets)}")
    if any(c.kind.startswith("apb") for c in commands):
        results.check(bool(log.apb), "log has no APB transfers although the stimulus has some")
    for number, text in log.violations:
        results.fail(f"log line {number}: {text}", "violation")
    engine = Engine(commands, packets, log)
    engine.run()
    for problem in engine.problems:
        results.fail(problem, "model")
    compare_inputs(engine, commands, packets, log, results)
    matched = compare_packets(engine, log, results)
    compare_apb(engine, results)
    compare_irq(engine, log, results)
    check_gap_free(engine, matched, log, results)
    check_input_holds(engine, log, results)
    check_done_with_busy(engine, log, results)
    for target in TARGETS.get(arguments.name, []):
        target(engine, matched, results)
    cover_points(arguments.name, engine, log, results)
    fates = defaultdict(int)
    for expected in engine.expected:
        fates[expected.fate] += 1
    print("model: " + ", ".join(f"{count} {fate}" for fate, count in sorted(fates.items())))
    print(f"open entries: {len(engine.opens)}")
    for text in engine.opens[:SHOWN if not arguments.opens else None]:
        print(f"  open: {text}")
    if not arguments.opens and len(engine.opens) > SHOWN:
        print(f"  ... {len(engine.opens) - SHOWN} more")
    print(f"{results.passed} passed, {results.failed} failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
