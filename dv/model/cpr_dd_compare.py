#!/usr/bin/env python3
# =============================================================================
# cpr_dd_compare.py : dedispersion engine log against the reference model
# =============================================================================

import argparse
import itertools
import sys
from collections import defaultdict
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cpr_dd_model as model  # noqa: E402
from cpr_dd_arith import MASK32  # noqa: E402
from cpr_dd_files import attach_strobes, parse_log, read_commands  # noqa: E402
from cpr_dd_model import INF, Engine  # noqa: E402
from cpr_dd_payload import read_packets  # noqa: E402
from cpr_dd_search import (FLAG_SKIPPED, THRESH_MIN, Search, reserved_bits,  # noqa: E402
                           unpack_record)

SHOWN = 12
QUIET = 200             # cycles without packet events before a state register is exact
TIMED_REGISTERS = ("HIGHEST", "BOUNDARY", "NEWEST", "EXPECT", "TABLE_DATA0", "TABLE_DATA1")
CUT_WINDOW = 64
SWEEP_COUNTERS = (model.C_CLAMPED, model.C_SKIPPED, model.C_RECORDS, model.C_DROPS,
                  model.C_DISCARDED_OUTPUTS)
# Interrupt causes of the ingress and the verdicts, timed as their counters
VERDICT_CAUSES = (model.Q_MALFORMED, model.Q_UNMAPPED, model.Q_SEQUENCE, model.Q_LATE,
                  model.Q_DUPLICATE, model.Q_MISSING)
CAUSE_NAMES = {model.Q_MALFORMED: "malformed", model.Q_UNMAPPED: "unmapped",
               model.Q_SEQUENCE: "sequence error", model.Q_LATE: "late",
               model.Q_DUPLICATE: "duplicate", model.Q_MISSING: "missing"}
# A stimulus that races packets against restarts on purpose says so in a
# comment line starting with this mark
RACE_MARK = "# race:"
ORDERINGS_MAX = 128


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.shown = defaultdict(int)
        self.notes = []
        self.lines = []

    def check(self, condition, message, group=None):
        if condition:
            self.passed += 1
            return True
        self.failed += 1
        key = group or (message if isinstance(message, str) else "other")[:40]
        self.shown[key] += 1
        if self.shown[key] <= SHOWN:
            self.lines.append(f"FAIL {message() if callable(message) else message}")
        elif self.shown[key] == SHOWN + 1:
            self.lines.append(f"FAIL ... further failures of this kind not shown ({key})")
        return False

    def fail(self, message, group=None):
        self.check(False, message, group)

    def note(self, text):
        self.notes.append(text)
        self.lines.append(f"note: {text}")

    def show(self):
        for line in self.lines:
            print(line)


# -----------------------------------------------------------------------------
# Running the model over the log
# -----------------------------------------------------------------------------
def stop_edge(engine, packet, waits):
    """Edge at which an open packet is stopped, or None."""
    limit = engine.registers["INPUT_STOP"]
    if not limit:
        return None
    beats = 1 << engine.beats_log2
    for taken, first, last, kind in waits:
        if kind != "w" or not 1 <= taken <= beats:
            continue
        if last - first + 1 >= limit:
            return first + limit - 1
    return None


def build_events(packets, log, moved):
    """Events in edge order. moved gives headers whose lookup is taken on
    the other side of a restart write: index to (edge, rank)."""
    events = []
    for start, end in log.resets:
        events.append((start, 0, "reset", (start, end)))
    for index, (header, last) in log.inputs.items():
        if index in moved:
            events.append((*moved[index], "header", index))
            events.append((last if last >= 0 else header, 3, "end", index))
            continue
        events.append((header, 1, "header", index))
        events.append((last if last >= 0 else header, 3, "end", index))
    for record in log.apb:
        if not record.dump:
            events.append((record.cycle, 2, "apb", record))
    events.sort(key=lambda event: (event[0], event[1]))
    return events


def boundary_resolver(log, results):
    """Picks the boundary of a commit whose arm raced a lookup, from the
    epochs of the records: the first output with the new epoch is at or after
    B, the last with the old one before it."""
    seen = [(record.cycle, unpack_record(record.value)) for record in log.records]

    def resolve(cycle, outcomes, epoch):
        new = (epoch + 1) & 0xFFFF
        first = previous = None
        for when, record in seen:
            if when <= cycle:
                continue
            if record.epoch == new:
                first = record.output_time
                break
            if record.epoch == epoch:
                previous = record.output_time
        fitting = []
        for b in outcomes:
            if b is None:
                good = previous is None
            else:
                good = ((previous is None or model.serial(b, previous) > 0)
                        and (first is None or model.serial(first, b) >= 0))
            if good:
                fitting.append(b)
        if len(fitting) == 1:
            results.note(f"commit at cycle {cycle} raced a lookup: boundary "
                         f"{'immediate' if fitting[0] is None else hex(fitting[0])} taken from "
                         "the record epochs")
            return (fitting[0],)
        return None
    return resolve


def run_model(packets, log, results, ready_always_on, ordering=None):
    """ordering: verdicts held past a restart (index to edge) and headers
    moved across one, for a stimulus that races them on purpose."""
    held, moved = ordering or ({}, {})
    engine = Engine()
    engine.resolver = boundary_resolver(log, results)
    pending = []        # verdicts in arrival order: (edge, packet, lookup)
    restarts = []
    commands = []
    apb_expect = []
    headers = {}
    last_packet_event = -INF
    for cycle, _, kind, item in build_events(packets, log, moved):
        if kind in ("header", "end"):
            last_packet_event = max(last_packet_event, cycle)
        # Verdicts at the hand-over edge, two edges early, the queue ignored
        while pending and pending[0][0] <= cycle and not (pending[0][0] == cycle and kind == "apb"):
            edge, packet, lookup = pending.pop(0)
            engine.verdict(edge, packet, lookup)
        if kind == "reset":
            pending.clear()
            engine.reset(item[1])
        elif kind == "header":
            packet = packets[item]
            headers[item] = cycle
            engine.header(cycle, packet)
        elif kind == "end":
            packet = packets[item]
            header, last = log.inputs[item]
            stop = stop_edge(engine, packet, log.waits.get(item, []))
            lookup = engine.packet_end(cycle, packet, stop, cut=last < 0)
            if lookup is not None:
                edge = max(cycle + model.HANDOVER, held.get(item, -INF))
                pending.append((edge, packet, lookup))
        else:
            record = item
            if record.write:
                before = engine.commit
                expected = engine.write(cycle, record.address, record.data, record.strobe,
                                        record.error)
                apb_expect.append((record, expected, None))
                if record.address == model.ADDR["COMMAND"] and record.data & 2:
                    restarts.append(cycle)
                if (record.address == model.ADDR["CONTROL"] and not engine.enabled
                        and before is not None):
                    pass
            else:
                quiet = cycle - last_packet_event > QUIET and not pending
                apb_expect.append((record, engine.read(cycle, record.address),
                                   snapshot(engine) if quiet else None))
        if kind == "apb" and item.write and item.address == model.ADDR["CONTROL"]:
            restarts.append(cycle)
    for edge, packet, lookup in pending:
        engine.verdict(edge, packet, lookup)
    engine.finish(log.end if log.end is not None else INF)
    return engine, apb_expect, headers


def snapshot(engine):
    return dict(highest=engine.highest, boundary=engine.boundary, running=engine.running,
                tc=engine.tc, expect=engine.expect_of(engine.map_active)
                | engine.expect_of(1 - engine.map_active) << 16,
                status=engine.status_fields(), next_output=engine.next_output,
                armed=engine.map_pending or engine.slope_pending,
                data=(engine.registers["TABLE_DATA0"], engine.registers["TABLE_DATA1"]))


# -----------------------------------------------------------------------------
# Races that the contract leaves to timing
# -----------------------------------------------------------------------------
def find_races(engine, packets, log, results):
    """Headers and last beats too close to a commit command or a restart for
    the order of events to be known. The stimulus must keep them apart."""
    marks = []
    for record in log.apb:
        if record.dump or not record.write or record.error:
            continue
        if record.address == model.ADDR["COMMAND"] and record.data & 3:
            marks.append((record.cycle, "re-base" if record.data & 2 else "commit"))
        if record.address == model.ADDR["CONTROL"]:
            marks.append((record.cycle, "enable write"))
    races = []
    for cycle, what in marks:
        if what == "commit":
            continue
        for index, (header, last) in log.inputs.items():
            fate = engine.fates.get(index, {})
            if (what != "commit" and fate.get("lookup") is not None
                    and cycle - model.LOOKUP_SLACK <= header <= cycle
                    and fate["lookup"][0] != "seq_error"):
                races.append((cycle, what, index, "lookup"))
            if what == "enable write" and cycle - 1 <= header <= cycle + 1:
                races.append((cycle, what, index, "header"))
            if what != "commit" and fate.get("class") in ("taken", "fill", "late", "duplicate",
                                                          "disabled") \
                    and not fate.get("disabled_at_header") \
                    and cycle - model.VERDICT_SLACK <= last + model.HANDOVER <= cycle:
                races.append((cycle, what, index, "verdict"))
    return races


def orderings(races, log):
    """Every order of the racing events that the specification allows, the
    log order first and then by the number of events moved. At each restart
    the verdicts in the queue are a prefix judged before it and the rest
    after it (then disabled), and a header near it may be looked up on either
    side."""
    by_restart = defaultdict(lambda: ([], []))
    for cycle, what, index, kind in races:
        verdicts, headers = by_restart[cycle]
        if kind == "verdict" and index not in verdicts:
            verdicts.append(index)
        if kind in ("lookup", "header") and index not in headers:
            headers.append(index)
    choices = []
    for cycle, (verdicts, headers) in sorted(by_restart.items()):
        verdicts.sort()
        options = []
        for kept in range(len(verdicts), -1, -1):
            held = {index: cycle + 1 for index in verdicts[kept:]}
            for flips in itertools.product((False, True), repeat=len(headers)):
                moved = {}
                for index, flip in zip(headers, flips):
                    if flip:
                        header = log.inputs[index][0]
                        moved[index] = (cycle, 2.5) if header <= cycle else (cycle, 1.5)
                options.append((len(held) + len(moved), held, moved))
        options.sort(key=lambda option: option[0])
        choices.append(options)
    limit = sum(options[-1][0] for options in choices)
    for moves in range(limit + 1):
        for combination in spread(choices, 0, moves):
            held, moved = {}, {}
            for _, part_held, part_moved in combination:
                held.update(part_held)
                moved.update(part_moved)
            yield held, moved


def spread(choices, first, moves):
    """Combinations of one option per restart from first on, with exactly
    moves events moved in all."""
    if first == len(choices):
        if moves == 0:
            yield ()
        return
    for option in choices[first]:
        if option[0] > moves:
            break
        for rest in spread(choices, first + 1, moves - option[0]):
            yield (option,) + rest


# -----------------------------------------------------------------------------
# Search over the outputs, with the skips and restarts that the log shows
# -----------------------------------------------------------------------------
def settings_choices(engine, due, upper):
    """Settings that the event of an output due at edge due and made
    before edge upper may see, oldest first."""
    choices = [settings_at(engine, due)]
    for edge, _, _ in engine.settings_log:
        if due < edge < upper:
            choices.append(settings_at(engine, edge))
    return choices


def settings_at(engine, cycle):
    registers = dict(model.RESET_VALUES)
    for edge, name, value in engine.settings_log:
        if edge <= cycle:
            registers[name] = value
    thresh = registers["THRESH"]
    thresh = thresh - 0x10000 if thresh & 0x8000 else thresh
    return model.Settings(thresh, registers["RUN_MAX"],
                          tuple(registers[f"SCALE{w}"] for w in range(6)))


class Stream:
    """Observed records consumed in order, drops allowed or not."""

    def __init__(self, records, drops_possible, results):
        self.records = records
        self.position = 0
        self.drops_possible = drops_possible
        self.results = results
        self.made = 0
        self.matched = 0
        # Cycles from the edge at which a record's output was due to the
        # record's transfer, for the latency target
        self.latencies = []
        # Records made before a reset at this edge may be lost with the FIFO
        self.reset_edge = INF

    def peek(self):
        return self.records[self.position] if self.position < len(self.records) else None

    def expect(self, record, where, due=None):
        self.made += 1
        value = record.pack()
        seen = self.peek()
        if seen is not None and seen.value == value:
            self.position += 1
            self.matched += 1
            self.results.passed += 1
            if due is not None and due < INF:
                self.latencies.append(seen.cycle - due)
            return
        got = unpack_record(seen.value) if seen is not None else None
        same_place = (got is not None and got.output_time == record.output_time
                      and got.trial == record.trial)
        if self.drops_possible and not same_place:
            return
        if seen is None or seen.cycle >= self.reset_edge:
            if self.reset_edge < INF:
                return
        if seen is None:
            self.results.fail(f"{where}: expected record {record.text()} not seen", "missing")
            return
        self.results.fail(f"{where}: record at cycle {seen.cycle} (log line {seen.line}) is "
                          f"{got.text()}, expected {record.text()}", "record")
        self.position += 1


def minimum_mode(engine, output):
    settings = settings_at(engine, output.due)
    return settings.thresh == THRESH_MIN and settings.run_max == 1


def restart_cut(engine, segment, search, stream):
    """Outputs of a segment finished before its restart, when the records do
    not name every output: the most outputs, of the last CUT_WINDOW due
    ones, whose records with those of the restart equal the records seen.
    Only outputs due before the restart are candidates. Returns the most and
    the fewest outputs that fit."""
    outputs = [output for output in segment.outputs if output.due < segment.end]
    low = max(0, len(outputs) - CUT_WINDOW)
    later = [other.outputs[0].due for other in engine.segments[segment.index + 1:]
             if other.outputs]
    bound = later[0] if later else INF
    state = search.snapshot()
    fitting = []
    for cut in range(len(outputs), low - 1, -1):
        search.restore(state)
        made = []
        for output in outputs[:cut]:
            if output.forced:
                made.extend(search.apply_skip())
                continue
            upper = INF
            if stream.position + len(made) < len(stream.records):
                upper = stream.records[stream.position + len(made)].cycle
            before = search.snapshot()
            for choice in settings_choices(engine, output.due, upper):
                search.restore(before)
                records = search.apply_pass(output.time, output.sums, output.epoch,
                                            output.incomplete, output.clamped, choice)
                if matches(stream, records, len(made)):
                    break
            made.extend(records)
        made.extend(search.apply_restart())
        following = stream.position + len(made)
        complete = (following >= len(stream.records)
                    or stream.records[following].cycle >= bound)
        if complete and matches(stream, made):
            fitting.append(cut)
    search.restore(state)
    if not fitting:
        return len(outputs), len(outputs)
    return max(fitting), min(fitting)


def matches(stream, records, skip=0):
    """The records equal the next ones seen after skip of them, as far as
    any are seen."""
    for offset, record in enumerate(records):
        k = stream.position + skip + offset
        if k >= len(stream.records):
            return True
        if stream.records[k].value != record.pack():
            return False
    return True


def group_of(stream, time32):
    """Observed records from the stream position whose output is time32."""
    records = []
    k = stream.position
    while k < len(stream.records):
        record = unpack_record(stream.records[k].value)
        if record.output_time != time32:
            break
        records.append((stream.records[k], record))
        k += 1
    return records


def unfinished_at_restart(engine, segment, outputs):
    """A commit whose slope swap waits for one of these outputs may still
    be armed at the restart, and is then completed early."""
    times = {output.time for output in outputs}
    for commit in engine.commits:
        if (commit.slope_output is not None and commit.slope_output[0] == segment.index
                and commit.slope_output[1] in times and not commit.early):
            commit.maybe_early = True


def search_segments(engine, log, results, drops_possible):
    stream = Stream(log.records, drops_possible, results)
    tallies = dict(clamped=[0, 0], skipped=[0, 0], discarded=[0, 0], made=[0, 0])
    finished_edges = {}
    floor = [-INF]
    for segment in engine.segments:
        search = Search(engine.trials, engine.widths)
        stream.reset_edge = segment.end if segment.end_kind == "reset" else INF
        gap = []
        where_end = segment.end

        def finish_gap(next_output, seen_cycle, flagged, minimum):
            if not gap:
                return
            if flagged or not minimum:
                for output in gap:
                    allowed = output.overwritten < seen_cycle
                    results.check(allowed, f"output {output.time & MASK32:#010x} skipped, but no "
                                           f"bin {engine.ring} or more after it was opened "
                                           f"before cycle {seen_cycle}", "skip allowed")
                for record in search.apply_skip():
                    stream.expect(record, f"skip before output {next_output.time & MASK32:#x}")
                tallies["skipped"][0] += len(gap)
                tallies["skipped"][1] += len(gap)
            else:
                for output in gap:
                    settings = settings_at(engine, output.due)
                    for record in search.apply_pass(output.time, output.sums, output.epoch,
                                                    output.incomplete, output.clamped, settings):
                        stream.expect(record, f"output {output.time & MASK32:#x}", output.due)
                    tallies["clamped"][0] += int(output.clamped.sum())
                    tallies["clamped"][1] += int(output.clamped.sum())
                    tallies["made"][0] += engine.trials
                    tallies["made"][1] += engine.trials
            gap.clear()

        outputs = segment.outputs
        if segment.end_kind == "restart" and outputs and not minimum_mode(engine, outputs[-1]):
            most, least = restart_cut(engine, segment, search, stream)
            outputs = outputs[:most]
            tallies["discarded"][0] += len(segment.outputs) - most
            tallies["discarded"][1] += len(segment.outputs) - least
            # Outputs that may have been discarded rather than finished
            tallies["clamped"][0] -= sum(int(output.clamped.sum())
                                         for output in segment.outputs[least:most])
            unfinished_at_restart(engine, segment, segment.outputs[least:])
        for output in outputs:
            settings = settings_at(engine, output.due)
            minimum = settings.thresh == THRESH_MIN and settings.run_max == 1
            time32 = output.time & MASK32
            seen = stream.peek()
            if minimum:
                group = group_of(stream, time32)
                finished = bool(group) and group[0][0].cycle >= output.due
                if not finished:
                    gap.append(output)
                    continue
                flagged = any(record.flags >> FLAG_SKIPPED & 1 for _, record in group)
                finish_gap(output, group[0][0].cycle, flagged, True)
                results.check(not output.forced, f"output {time32:#010x} finished although its "
                                                 "bins were overwritten when it became due",
                              "forced")
            else:
                if output.forced:
                    gap.append(output)
                    continue
                finish_gap(output, seen.cycle if seen else INF, True, False)
            finished_edges[(segment.index, output.time)] = seen.cycle if seen else INF
            upper = stream.peek().cycle if stream.peek() else INF
            records = None
            choices = settings_choices(engine, max(output.due, floor[0]), upper)
            if len(choices) > 1:
                # The write may come before or after the event: take the
                # oldest settings that give the records seen
                state = search.snapshot()
                for number, choice in enumerate(choices):
                    trial_records = search.apply_pass(output.time, output.sums, output.epoch,
                                                      output.incomplete, output.clamped, choice)
                    if matches(stream, trial_records):
                        records = trial_records
                        if number:
                            floor[0] = [edge for edge, _, _ in engine.settings_log
                                        if edge < upper][-1]
                        break
                    search.restore(state)
            if records is None:
                records = search.apply_pass(output.time, output.sums, output.epoch,
                                            output.incomplete, output.clamped, choices[0])
            for record in records:
                stream.expect(record, f"output {time32:#x}", output.due)
            tallies["clamped"][0] += int(output.clamped.sum())
            tallies["clamped"][1] += int(output.clamped.sum())
            tallies["made"][0] += len(records)
            tallies["made"][1] += len(records)
        # Outputs left at the end of the segment: skipped, or discarded at a
        # restart, or finished with every record dropped
        tail = len(gap)
        if tail and segment.end_kind == "restart":
            unfinished_at_restart(engine, segment, gap)
        if tail:
            clamps = sum(int(output.clamped.sum()) for output in gap)
            tallies["clamped"][1] += clamps
            tallies["made"][1] += engine.trials * tail
            tallies["skipped"][1] += tail
            if segment.end_kind == "restart":
                tallies["discarded"][1] += tail
            gap.clear()
        if segment.end_kind == "restart":
            for record in search.apply_restart():
                stream.expect(record, f"restart at cycle {where_end}")
    engine.finished_edges = finished_edges
    for seen in stream.records[stream.position:]:
        results.fail(f"record at cycle {seen.cycle} (log line {seen.line}) not expected: "
                     f"{unpack_record(seen.value).text()}", "unexpected")
    for seen in stream.records:
        results.check(reserved_bits(seen.value) == 0,
                      f"record at cycle {seen.cycle}: reserved bits set", "reserved")
    return stream, tallies


# -----------------------------------------------------------------------------
# Register port
# -----------------------------------------------------------------------------
def compare_apb(engine, apb_expect, log, results):
    for record, expected, state in apb_expect:
        text = (f"APB {'write' if record.write else 'read'} {record.address:#05x} at cycle "
                f"{record.cycle} (log line {record.line})")
        if record.write:
            if expected is not None:
                results.check(record.error == expected,
                              f"{text}: pslverr {record.error}, expected {expected}", "pslverr")
            continue
        results.check(record.error == 0, f"{text}: pslverr on a read", "pslverr")
        name = model.NAME_OF.get(record.address & 0xFFC, "")
        if name in TIMED_REGISTERS and state is None:
            continue
        if isinstance(expected, int):
            results.check(record.data == expected,
                          f"{text}: reads {record.data:#010x}, expected {expected:#010x}", "read")
        elif expected[0] == "status" and state is not None:
            mask = 0xF4
            results.check(record.data & mask == state["status"] & mask,
                          f"{text}: STATUS reads {record.data:#010x}, expected "
                          f"{state['status']:#010x} in bits {mask:#04x}", "read")
        elif expected[0] == "causes":
            check_causes(engine, log, record, text, results)
        elif expected[0] == "counter" and expected[1] not in SWEEP_COUNTERS:
            (least, most), _ = counter_bounds(engine, expected[1], record.cycle)
            results.check(least <= record.data <= most,
                          f"{text}: counter {expected[1]} ({model.COUNTER_NAMES[expected[1]]}) "
                          f"reads {record.data}, expected {least} to {most}", "counter")


def check_causes(engine, log, record, text, results):
    """The verdict causes of an IRQ_STATUS read: set when an event surely
    came after the last reset or W1C of the bit, clear when none could."""
    address = model.ADDR["IRQ_STATUS"]
    for index in VERDICT_CAUSES:
        clears = [edge for edge in engine.cause_clears[index] if edge <= record.cycle]
        clears += [write.cycle for write in log.apb
                   if write.write and not write.dump and (write.address & 0xFFC) == address
                   and write.cycle < record.cycle
                   and model.merge(0, write.data, write.strobe or 0xF) >> index & 1]
        start = max(clears, default=-INF)
        least, most = engine.causes[index].bounds(start, record.cycle)
        seen = record.data >> index & 1
        if least > 0:
            results.check(seen == 1, f"{text}: {CAUSE_NAMES[index]} cause clear after "
                                     f"{least} or more events", "cause")
        elif most == 0:
            results.check(seen == 0, f"{text}: {CAUSE_NAMES[index]} cause set with no "
                                     "event since its last clear", "cause")


def compare_busy(engine, log, results):
    """Commit commands and shadow table operations are refused exactly
    while a commit is in progress, from its arm until it is done."""
    errors = {record.cycle: record.error for record in log.apb
              if not record.dump and record.write}
    for entry in engine.pending_commands:
        kind, cycle, commit = entry[:3]
        refused = kind == "refused commit" or (len(entry) > 3 and entry[3])
        lo, hi = -INF, -INF
        if commit is not None:
            # The slope swap comes no later than the record that follows the
            # finish of output B - 1
            slope_hi = None
            if commit.slope_output is not None:
                slope_hi = getattr(engine, "finished_edges", {}).get(commit.slope_output, INF)
            lo, hi = commit.done_window(slope_hi)
        if refused:
            results.check(commit is not None and cycle <= hi,
                          f"{kind} at cycle {cycle} refused, but no commit was in progress",
                          "busy")
        else:
            results.check(commit is None or cycle >= lo,
                          f"{kind} at cycle {cycle} accepted, but the commit armed at cycle "
                          f"{commit.arm if commit else 0} cannot be done before cycle {lo}",
                          "busy")
    return errors


def counter_bounds(engine, index, cycle):
    clears = [edge for edge in engine.counter_clears[index] if edge < cycle]
    start = clears[-1] if clears else -INF
    return engine.counters[index].bounds(start, cycle), start


def compare_dump(engine, log, results, stream, tallies, drops_possible):
    dump = [record for record in log.apb if record.dump]
    if log.dump is None:
        results.fail("no final register dump in the log", "dump")
        return
    values = {record.address: record for record in dump}
    wanted = [model.COUNTER_BASE + 4 * i for i in range(model.COUNTERS)] + [
        model.ADDR[name] for name in ("STATUS", "IRQ_STATUS", "HIGHEST", "BOUNDARY", "NEWEST",
                                      "NEXT_OUTPUT", "EXPECT")]
    for address in wanted:
        if not results.check(address in values, f"dump: {address:#05x} not read", "dump"):
            return
    sweep = {model.C_CLAMPED: "clamped", model.C_SKIPPED: "skipped",
             model.C_DISCARDED_OUTPUTS: "discarded"}
    first_sweep = min((output.due for segment in engine.segments for output in segment.outputs),
                      default=INF)
    for index in range(model.COUNTERS):
        record = values[model.COUNTER_BASE + 4 * index]
        (least, most), start = counter_bounds(engine, index, record.cycle)
        if index in sweep or index in (model.C_RECORDS, model.C_DROPS):
            if start > first_sweep:
                continue
            if index in sweep:
                least, most = tallies[sweep[index]]
            elif index == model.C_RECORDS:
                least = most = len(log.records)
            else:
                least = max(tallies["made"][0] - len(log.records), 0)
                most = max(tallies["made"][1] - len(log.records), 0) if drops_possible else 0
                if not drops_possible:
                    least = 0
        if index in (model.C_SKIPPED, model.C_DISCARDED_OUTPUTS):
            least = min(least, tallies["skipped"][0])
        if index == model.C_EARLY:
            most += sum(1 for commit in engine.commits
                        if getattr(commit, "maybe_early", False) and commit.arm > start)
        results.check(least <= record.data <= most,
                      f"dump: counter {index} ({model.COUNTER_NAMES[index]}) reads {record.data}, "
                      f"expected {least if least == most else f'{least} to {most}'}", "counter")
    check_causes(engine, log, values[model.ADDR["IRQ_STATUS"]], "dump", results)
    status = values[model.ADDR["STATUS"]].data
    expected = engine.status_fields()
    mask = 0xFFFF00F4
    if engine.commits and getattr(engine.commits[-1], "maybe_early", False):
        mask &= ~(1 << 6)
    results.check(status & mask == expected & mask,
                  f"dump: STATUS reads {status:#010x}, expected {expected:#010x} in bits "
                  f"{mask:#010x}", "status")
    results.check(status >> 3 & 1 == 1, "dump: STATUS.cleared is 0", "status")
    armed = engine.map_pending or engine.slope_pending
    results.check(status >> 1 & 1 == int(armed),
                  f"dump: STATUS.armed reads {status >> 1 & 1}, expected {int(armed)}", "status")
    results.check(status & 1 == int(armed),
                  f"dump: STATUS.busy reads {status & 1}, expected {int(armed)}", "status")
    for name, value in (("HIGHEST", engine.highest or 0), ("BOUNDARY", engine.boundary),
                        ("NEWEST", engine.tc & MASK32 if engine.running else 0),
                        ("NEXT_OUTPUT", engine.next_output & MASK32 if engine.running else 0),
                        ("EXPECT", engine.expect_of(engine.map_active)
                         | engine.expect_of(1 - engine.map_active) << 16)):
        seen = values[model.ADDR[name]].data
        results.check(seen == value, f"dump: {name} reads {seen:#010x}, expected {value:#010x}",
                      "dump register")


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("name", nargs="?", default="dd_compare", help="test name")
    parser.add_argument("--stim", required=True)
    parser.add_argument("--log", required=True)
    arguments = parser.parse_args()
    results = Results()
    try:
        packets = read_packets(arguments.stim)
        stim = read_commands(arguments.stim)
    except (OSError, ValueError) as error:
        print(f"FAIL stimulus: {error}")
        print(f"{arguments.name}: 0 passed, 1 failed")
        return 1
    try:
        log = parse_log(arguments.log)
    except OSError as error:
        print(f"FAIL observed log: {error}")
        print(f"{arguments.name}: 0 passed, 1 failed")
        return 1
    for number, text, reason in log.unparsed:
        results.fail(f"log line {number} not parsed ({reason}): {text}", "unparsed")
    for number, text in log.violations:
        results.fail(f"log line {number}: {text}", "violation")
    results.check(log.end is not None, "no end line in the log", "end")
    for record in attach_strobes(stim, log):
        results.fail(f"APB transfer at cycle {record.cycle} (log line {record.line}) matches "
                     "no stimulus command", "apb order")
    for index in log.inputs:
        results.check(0 <= index < len(packets), f"input {index} is not a packet of the stimulus",
                      "inputs")
    ready_modes = {mode for _, mode in stim.ready}
    drops_possible = bool(ready_modes - {"on"})
    with open(arguments.stim) as handle:
        racing = any(line.startswith(RACE_MARK) for line in handle)
    base = (results.passed, results.failed, dict(results.shown), list(results.lines))
    first = compare_once(packets, log, base, drops_possible, None)
    chosen, tried = first, 1
    races = first[1]
    if racing and first[0].failed > base[1] and races:
        for ordering in itertools.islice(orderings(races, log), 1, None):
            tried += 1
            attempt = compare_once(packets, log, base, drops_possible, ordering)
            if attempt[0].failed == base[1]:
                chosen = attempt
                attempt[0].note(f"the log fits an order of the racing events that the "
                                f"specification allows ({tried} orders tried)")
                break
        else:
            first[0].note(f"no order of the racing events fits the log ({tried} tried)")
    results = chosen[0]
    check_targets(arguments.name, log, results)
    results.show()
    print(f"{arguments.name}: {results.passed} passed, {results.failed} failed")
    return 0 if results.failed == 0 else 1


# Record latency of the specification's performance table, from the edge at
# which the output that made the record was due, which is at or after the
# closing of its last bin
LATENCY_LIMIT = 2048


def check_targets(name, log, results):
    """Target figures: the record latency of every test, which dd_latency
    bounds, and no skip and no input stall in the throughput runs."""
    stream = getattr(results, "stream", None)
    if stream is not None and stream.latencies:
        worst = max(stream.latencies)
        results.note(f"record latency: worst {worst} cycles over {len(stream.latencies)} records")
        if name.startswith("dd_latency"):
            results.check(worst <= LATENCY_LIMIT, f"record latency {worst} cycles exceeds "
                                                  f"{LATENCY_LIMIT}", "latency")
    elif name.startswith("dd_latency"):
        results.fail("no record to measure the latency on", "latency")
    if name.startswith("dd_throughput"):
        stalls = sum(1 for waits in log.waits.values() for wait in waits if wait[3] == "h")
        results.check(stalls == 0, f"{stalls} spells of tready low at the input", "throughput")
        skipped = [record.data for record in log.apb
                   if record.dump and record.address == model.COUNTER_BASE + 4 * model.C_SKIPPED]
        results.check(skipped == [0], f"skipped outputs read {skipped} at the end, expected 0",
                      "throughput")


def compare_once(packets, log, base, drops_possible, ordering):
    """Every check of the log against the model with one order of the
    racing events. Returns the results and the races found."""
    results = Results()
    results.passed, results.failed, shown, lines = base
    results.shown.update(shown)
    results.lines = list(lines)
    engine, apb_expect, _ = run_model(packets, log, results, not drops_possible, ordering)
    for cycle, outcomes, chosen in engine.races:
        results.check(chosen is not None,
                      f"race: the boundary of the commit at cycle {cycle} depends on the order "
                      f"of a lookup and the arm (B one of "
                      f"{', '.join('immediate' if b is None else hex(b) for b in outcomes)}), "
                      "and the records do not tell which", "race")
    races = find_races(engine, packets, log, results)
    stream, tallies = search_segments(engine, log, results, drops_possible)
    compare_apb(engine, apb_expect, log, results)
    compare_busy(engine, log, results)
    compare_dump(engine, log, results, stream, tallies, drops_possible)
    results.stream = stream
    # A race that the stimulus does not declare is a fault of the stimulus
    # when any check fails, because the order of events is then unknown
    for cycle, what, index, kind in races:
        text = (f"race: packet {index} ({kind}) within the timing window of the {what} at "
                f"cycle {cycle}, so the order of events is not known")
        if results.failed and ordering is None:
            results.fail(text, "race")
        else:
            results.note(text)
    return results, races


if __name__ == "__main__":
    sys.exit(main())
