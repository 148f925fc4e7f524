#!/usr/bin/env python3
# =============================================================================
# cpr_compare.py : observed log against the reference model
# =============================================================================

import argparse
import bisect
import math
import re
import sys
from collections import defaultdict
from pathlib import Path

# No bytecode cache in the source tree
sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

from cpr_model import (COUNTER_NAMES, GRANT_CYCLES, HOLD_SLACK, INFINITY,  # noqa: E402
                       LOOKUP_MAX, LOOKUP_MIN, NUM_PORTS, NUM_SLOTS, PRESENT_SLACK, REG_ADMIT,
                       REG_OUTPUT_CAP, REG_STATUS, REG_STREAM_CAP, SIZE_BYTES, STAGED_BEATS,
                       WINDOW, Model, Results)
from cpr_packet import (StimulusError, parse_log, parse_stimulus, signed32,  # noqa: E402
                        unwrap)

CYCLE_HZ = 64e6

# Tests whose expected list is not predicted, with the reason. Each is
# listed among the known issues of the README.
PREDICT_SKIPPED = {
    "target4": "the slot bound of the prediction does not settle on the full "
               "1,000-commit run, so this run is checked by the scoreboard alone",
}

# Figures of the requirements
TARGET1_PACKETS   = 20000
TARGET1_GBPS      = 10.0
TARGET2_CYCLES    = 32
FIRST_FILL_CYCLES = 24

# Recovery bound behind a stalled output, at a displacement of three
RECOVERY_BACKLOG      = 4    # lag of a stream from before the stall
RECOVERY_SLICES       = 6    # slices in which the displaced packets arrive late
RECOVERY_RELEASED     = 11   # slots of the output released and not yet free (e)
RECOVERY_ADMIT        = 64
# A slot of another output counts from the header of its packet to this many
# cycles after its last output beat, which covers the read and the free queue
SLOT_FREE_SLACK       = 64
# A release may run ahead of its first output beat by the packet on the wire
# and the one being read, plus the presentation window
RELEASE_AHEAD_PACKETS = 2
# A slot may return to the free list this many ready cycles before the last
# beat of its packet leaves: the output FIFO of 16 beats and the read pipeline
FREE_AHEAD            = 32


# -----------------------------------------------------------------------------
# Target measurements
# -----------------------------------------------------------------------------
def measure_target1(model, results, required_packets):
    sent = defaultdict(int)
    for packet in model.packets:
        if packet.header_cycle is not None:
            sent[packet.port] += 1
    drops = [d for d in model.drops]
    fills = len(model.fill_records)
    results.measures["target 1 packets per input"] = dict(sorted(sent.items()))
    # Offered load: header to header over the run, per input
    for port in range(NUM_PORTS):
        starts = sorted(p.header_cycle for p in model.packets
                        if p.port == port and p.header_cycle is not None)
        if len(starts) < 2:
            results.fail(f"target 1: input {port} carried fewer than two packets")
            continue
        cycles = (starts[-1] - starts[0]) / (len(starts) - 1)
        beats = 1 + SIZE_BYTES[2] // 32
        gbps = beats * 256 * CYCLE_HZ / cycles / 1e9
        results.measures[f"target 1 input {port} load"] = \
            f"{gbps:.3f} Gb/s ({cycles:.2f} cycles per packet)"
        results.check(gbps >= TARGET1_GBPS * 0.999, f"target 1: input {port} carried "
                      f"{gbps:.3f} Gb/s, below {TARGET1_GBPS} Gb/s")
    results.measures["target 1 drops"] = len(drops)
    results.measures["target 1 fills"] = fills
    results.check(all(sent[p] >= required_packets for p in range(NUM_PORTS)),
                  f"target 1: fewer than {required_packets} packets taken on some input: "
                  f"{dict(sent)}")
    results.check(not drops, f"target 1: {len(drops)} packets dropped, first: "
                  + (drops[0][0].name() if drops else ""))
    results.check(fills == 0, f"target 1: {fills} fills sent")


def measure_target2(model, results):
    worst = {}
    count = defaultdict(int)
    # The last output in log order of each stream, position and payload
    sent_as = {}
    for candidate in model.log.outputs:
        owner = model.output_owner.get(id(candidate))
        if owner:
            sent_as[(owner[0].stream, owner[1], candidate.crc)] = candidate
    for packet in model.packets:
        where = packet.fate.get("emitted")
        if where is None:
            continue
        output = sent_as.get((where[0], where[1], packet.crc()))
        if output is None:
            continue
        latency = output.first - packet.last_cycle
        size = SIZE_BYTES[packet.size_code]
        count[size] += 1
        if latency > worst.get(size, (-1,))[0]:
            worst[size] = (latency, packet)
    for size in sorted(worst):
        latency, packet = worst[size]
        results.measures[f"target 2 worst latency, {size}-byte payload"] = \
            f"{latency} cycles over {count[size]} packets (limit {TARGET2_CYCLES})"
        results.check(latency <= TARGET2_CYCLES,
                      f"target 2: {packet.name()} first output beat {latency} cycles after "
                      f"its last input beat (limit {TARGET2_CYCLES})")
    results.check(bool(worst), "target 2: no packet was sent, nothing measured")


def measure_target3(model, results):
    """First fill beat against the decision window t_due + T x TICK (+128)."""
    worst = None
    earliest = None
    for run, position, output, dec_lo, dec_hi in model.fill_records:
        late = output.first - dec_hi
        if worst is None or late > worst[0]:
            worst = (late, output)
        early = output.first - dec_lo
        if earliest is None or early < earliest[0]:
            earliest = (early, output)
    if worst is None:
        results.fail("target 3: no fill was sent, nothing measured")
        return
    results.measures["target 3 fills"] = len(model.fill_records)
    results.measures["target 3 earliest first fill beat after t_due + T x TICK"] = \
        f"{earliest[0]} cycles (must be 0 or more)"
    results.measures["target 3 latest first fill beat after t_due + T x TICK + 128"] = \
        f"{worst[0]} cycles (limit {FIRST_FILL_CYCLES}, t_due taken as the latest lookup cycle)"
    results.check(worst[0] <= FIRST_FILL_CYCLES,
                  f"target 3: {worst[1].name()} first beat {worst[0]} cycles after the latest "
                  f"allowed decision (limit {FIRST_FILL_CYCLES} at an idle output)")


def measure_target4(model, results):
    longest = 0
    commits = 0
    open_commits = 0
    for period in model.periods:
        for commit in period.commits:
            commits += 1
            if commit.done_hi == INFINITY:
                open_commits += 1
                continue
            longest = max(longest, commit.done_hi - commit.arm)
    seconds = (model.end_cycle or 1) / CYCLE_HZ
    results.measures["target 4 commits"] = commits
    results.measures["target 4 longest commit (cycles, arm to observed completion)"] = longest
    results.measures["target 4 commits per simulated second"] = f"{commits / seconds:.0f}"
    results.check(open_commits == 0, f"target 4: {open_commits} commits never seen complete")


def measure_stall(model, results, port=3):
    """Each other output carries its load as in target 1, without a drop or
    a fill through the stall and after it."""
    drops = defaultdict(int)
    for packet, causes, _, _ in model.drops:
        routes = packet.fate.get("routes", [])
        ports = set()
        for period in model.periods:
            for epoch, stream in routes:
                for run in period.runs.get(stream, []):
                    ports.add(run.segments[0].port)
        if ports and port not in ports:
            for other in ports:
                drops[other] += 1
    fills = defaultdict(int)
    for run, _, output, _, _ in model.fill_records:
        fills[output.port] += 1
    # The inputs keep the rate of target 1 only while every packet is taken
    # within one packet time of its start in the stimulus
    spacing = (1 + SIZE_BYTES[2] // 32) * 256 * CYCLE_HZ / (TARGET1_GBPS * 1e9)
    for source in range(NUM_PORTS):
        lags = [(p.header_cycle - p.time, p) for p in model.packets
                if p.port == source and p.header_cycle is not None]
        if not lags:
            continue
        lag, packet = max(lags, key=lambda item: item[0])
        results.measures[f"input {source} largest lag behind its schedule"] = \
            f"{lag} cycles ({packet.name()})"
        results.check(lag <= spacing, f"stall: input {source} took {packet.name()} {lag} "
                      f"cycles after its time, more than a packet time of {spacing:.1f}")
    for other in range(NUM_PORTS):
        if other == port:
            continue
        results.measures[f"output {other} beside the stall"] = \
            f"{drops[other]} drops, {fills[other]} fills"
        results.check(drops[other] == 0,
                      f"stall: {drops[other]} packets of output {other} dropped")
        results.check(fills[other] == 0, f"stall: {fills[other]} fills on output {other}")


def streams_of_output(model, port):
    return {stream for period in model.periods for stream, runs in period.runs.items()
            if any(segment.port == port for run in runs for segment in run.segments)}


def longest_stall(model):
    """(port, first low cycle, first ready cycle) of the longest tready-low run."""
    best = None
    for port in range(NUM_PORTS):
        for first, last in model.ready.low[port]:
            if best is None or last - first > best[2] - best[1] - 1:
                best = (port, first, last + 1)
    return best


def recovery_bound(streams, slice_cycles, beats, stall_cycles, output_cap):
    """t_rec of the Interface Specification, section 7.4, with its terms and
    b_c, or None when the output has no spare rate (condition 1)."""
    busy = streams * (beats + 1)
    if slice_cycles <= busy:
        return None, None, f"S (P + 1) = {busy} cycles, P_s = {slice_cycles:.1f}"
    rate = busy * slice_cycles / (slice_cycles - busy)
    backlog = math.ceil(stall_cycles / slice_cycles) + RECOVERY_BACKLOG
    overrun_end = max(0, backlog - WINDOW + 1) * rate
    cap_lag = (output_cap - RECOVERY_RELEASED) / streams - 1
    refusal_end = max(0, backlog - cap_lag) * rate
    bound = max(overrun_end + RECOVERY_SLICES * slice_cycles, refusal_end)
    terms = (f"S {streams}, P_s {slice_cycles:.1f}, P {beats}, t_s {stall_cycles}, "
             f"R {rate:.0f}, b_0 {backlog}, t_1 {overrun_end:.0f}, e {RECOVERY_RELEASED}, "
             f"b_c {cap_lag:.2f}, t_2 {refusal_end:.0f}")
    return bound, cap_lag, terms


def recovery_conditions(streams, busy, slice_cycles, cap_lag, caps, lags, others,
                        displacement, lag, admit):
    """The conditions of section 7.4 that do not hold, as text."""
    stream_cap, output_cap = caps
    lag_sum, lag_max = lags
    unmet = []
    if slice_cycles <= busy:
        unmet.append(f"1: S (P + 1) = {busy} cycles is not below P_s = {slice_cycles:.1f}")
    if lag_sum is None:
        unmet.append("2 and 3: no load outside the stall and the recovery to measure a_k")
    else:
        if lag_sum / streams > cap_lag:
            unmet.append(f"2: mean a {lag_sum / streams:.2f} is above b_c {cap_lag:.2f}")
        if lag_max + 3 > stream_cap:
            unmet.append(f"3: a_max + 3 = {lag_max + 3} is above STREAM_CAP {stream_cap}")
    if output_cap + others >= NUM_SLOTS:
        unmet.append(f"4: OUTPUT_CAP + O = {output_cap + others} is not below {NUM_SLOTS}")
    if displacement >= lag:
        unmet.append(f"5: displacement {displacement} is not below L = {lag}")
    if admit < RECOVERY_ADMIT:
        unmet.append(f"6: ADMIT {admit} is below {RECOVERY_ADMIT} cycles")
    return unmet


def newest_lags(model, streams, windows):
    """Largest sum over the streams and largest single value of a_k = n_k - NE_k
    inside windows, or (None, None) when no event falls inside them. n_k is the
    newest position whose header was taken and NE_k one past the newest
    position whose first output beat was seen, which overstates a_k by the
    releases not yet on the wire."""
    events = []
    starts = {}
    for period in model.periods:
        for stream in streams:
            for run in period.runs.get(stream, []):
                starts.setdefault(stream, run.start)
                for packet in run.packets:
                    if packet.header_cycle is not None:
                        events.append((packet.header_cycle, 0, stream,
                                       unwrap(packet.seq, run.start)))
                for position, outputs in run.outputs.items():
                    events.append((outputs[0].first, 1, stream, position))
    events.sort()
    newest = {stream: start - 1 for stream, start in starts.items()}
    head = dict(starts)
    total = 0
    best_sum = best_max = None
    for time, kind, stream, position in events:
        before = newest[stream] - head[stream]
        if kind == 0:
            newest[stream] = max(newest[stream], position)
        else:
            head[stream] = max(head[stream], position + 1)
        total += newest[stream] - head[stream] - before
        if any(first <= time < last for first, last in windows):
            best_sum = total if best_sum is None else max(best_sum, total)
            value = newest[stream] - head[stream]
            best_max = value if best_max is None else max(best_max, value)
    return best_sum, best_max


def other_slots(model, streams):
    """Most slots that packets of the other outputs can own at one time: each
    from its header to SLOT_FREE_SLACK cycles after its last output beat, or
    to its latest commit when it was not sent."""
    events = []
    for packet in model.packets:
        routes = packet.fate.get("routes", [])
        if packet.header_cycle is None or not routes or \
                any(stream in streams for _, stream in routes):
            continue
        end = packet.fate["commit"][1] if "commit" in packet.fate else packet.last_cycle
        where = packet.fate.get("emitted")
        if where is not None:
            stream, position = where
            run = model.last_armed(model.period_at(packet.header_cycle), stream,
                                   packet.fate["lookup"][1])
            outputs = run.outputs.get(position) if run is not None else None
            if outputs:
                end = outputs[0].last + SLOT_FREE_SLACK
        events.append((packet.header_cycle, 1))
        events.append((end + 1, -1))
    events.sort()
    best = count = 0
    for _, change in events:
        count += change
        best = max(best, count)
    return best


def largest_displacement(model, streams):
    """Largest number of positions by which a packet of the output's streams
    follows a later sequence of its stream at the inputs."""
    newest = {}
    largest = 0
    for packet in sorted(model.packets, key=lambda p: (p.header_cycle or 0, p.port)):
        if packet.header_cycle is None:
            continue
        for _, stream in packet.fate.get("routes", []):
            if stream not in streams:
                continue
            if stream in newest:
                largest = max(largest, signed32(newest[stream] - packet.seq))
                if signed32(packet.seq - newest[stream]) > 0:
                    newest[stream] = packet.seq
            else:
                newest[stream] = packet.seq
    return largest


class SlotCount:
    """Slots surely held at a cycle: a packet sent on the output holds its
    slot at least from its last input beat until FREE_AHEAD ready cycles
    before its last output beat."""

    def __init__(self, spans):
        self.starts = sorted(first for first, _ in spans)
        self.ends = sorted(last for _, last in spans)

    def low(self, first, last):
        """Fewest slots held at any cycle from first to last."""
        right = bisect.bisect_right
        best = right(self.starts, first) - right(self.ends, first)
        index = right(self.ends, first)
        for cycle in self.ends[index:right(self.ends, last)]:
            held = right(self.starts, cycle) - right(self.ends, cycle)
            best = min(best, held)
        return best


def place(model, packet, streams):
    """Period, stream, run and position of a packet routed to one of streams."""
    period = model.period_at(packet.header_cycle)
    stream = next(s for _, s in packet.fate["routes"] if s in streams)
    run = model.last_armed(period, stream, packet.fate["lookup"][1])
    if run is None:
        return None
    return packet, period, stream, run, unwrap(packet.seq, run.start)


def classify_drops(model, placed, caps):
    """The rule of the specification that each dropped packet surely meets,
    judged from the ports alone, in the order window, cap, decision."""
    stream_cap, output_cap = caps

    # Slots surely held per output and per stream
    spans = defaultdict(list)
    for packet in model.packets:
        where = packet.fate.get("emitted")
        if where is None:
            continue
        stream, position = where
        period = model.period_at(packet.header_cycle)
        run = model.last_armed(period, stream, packet.fate["lookup"][1])
        outputs = run.outputs.get(position) if run is not None else None
        if not outputs:
            continue
        output = outputs[0]
        free = output.last - FREE_AHEAD - \
            model.ready.low_count(output.port, output.first, output.last)
        if free <= packet.last_cycle:
            continue
        span = (packet.last_cycle, free)
        spans[("stream", stream)].append(span)
        spans[("port", outputs[0].port)].append(span)
        spans[("all",)].append(span)
    counts = {key: SlotCount(value) for key, value in spans.items()}

    kinds = defaultdict(int)
    forces = defaultdict(list)
    rest = []
    for packet, period, stream, run, position in sorted(placed, key=lambda x: x[0].last_cycle):
        size = packet.size_code
        ahead = RELEASE_AHEAD_PACKETS * (1 + SIZE_BYTES[size] // 32) + PRESENT_SLACK
        c_lo, c_hi = packet.fate["commit"]
        later = [p for p, outputs in run.outputs.items() if outputs[0].first > c_hi + ahead]
        head_max = min(later) if later else INFINITY
        if not packet.framing_fault and position - head_max >= WINDOW:
            kinds["overrun, beyond the window at its commit"] += 1
            forces[stream].append((c_lo, position + 1))
            continue
        port = run.segment(position).port
        admit = model.register_low(period, REG_ADMIT, packet.header_cycle,
                                   packet.header_cycle + 1)
        first = packet.header_cycle + LOOKUP_MIN
        request_end = packet.header_cycle + LOOKUP_MAX + GRANT_CYCLES
        stream_count = counts.get(("stream", stream))
        port_count = counts.get(("port", port))
        all_count = counts.get(("all",))
        if (port_count and port_count.low(first, request_end) >= output_cap) or \
                (stream_count and stream_count.low(first, request_end) >= stream_cap):
            kinds["no slot, a cap surely reached through its request"] += 1
            continue
        if all_count and all_count.low(first, packet.header_cycle + admit) >= NUM_SLOTS:
            kinds["no slot, the buffer surely full through its admission bound"] += 1
            continue
        dec_lo, dec_hi = model.expiry_window(period, run, position)
        outputs = run.outputs.get(position)
        if dec_hi <= c_lo or (outputs and outputs[0].fill and outputs[0].first < c_lo):
            kinds["late, its position surely decided before its commit"] += 1
            continue
        if any(time <= c_lo and position < point for time, point in forces[stream]):
            kinds["late, below the force point of an earlier overrun"] += 1
            continue
        rest.append(packet)
    if rest:
        kinds["allowed by the timing windows of the model only"] = len(rest)
    return kinds, rest


def measure_recovery(model, results, stim_path):
    """Last drop at the stalled output after it is ready again, against t_rec.
    Returns the stalled output."""
    stall = longest_stall(model)
    if not results.check(stall is not None, "recovery: no output is ever held not ready"):
        return None
    port, stall_first, ready = stall
    streams = streams_of_output(model, port)
    mine = [p for p in model.packets if p.header_cycle is not None and
            any(stream in streams for _, stream in p.fate.get("routes", []))]
    during = sum(1 for p in mine if stall_first <= p.time < ready)
    if not results.check(streams and during, f"recovery: output {port} has no load during "
                         f"its stall, nothing measured"):
        return port
    stall_cycles = ready - stall_first
    slice_cycles = len(streams) * stall_cycles / during
    beats = SIZE_BYTES[mine[0].size_code] // 32
    period = model.period_at(ready)
    stream_cap = model.register_low(period, REG_STREAM_CAP, stall_first, ready)
    output_cap = model.register_low(period, REG_OUTPUT_CAP, stall_first, ready)
    admit = model.register_low(period, REG_ADMIT, stall_first, ready)
    bound, cap_lag, terms = recovery_bound(len(streams), slice_cycles, beats, stall_cycles,
                                           output_cap)
    # a_k is measured under the load without a stall: before it, and from t_rec
    # to the end of that load, which the stimulus may mark before a probe
    first_load = min(p.header_cycle for p in mine)
    load_stop = INFINITY
    with open(stim_path) as handle:
        for line in handle:
            match = re.search(r"check: output (\d+) load ends at cycle (\d+)", line)
            if match and int(match.group(1)) == port:
                load_stop = int(match.group(2))
    windows = [(first_load, stall_first)]
    if bound is not None:
        windows.append((ready + bound, load_stop))
    lags = newest_lags(model, streams, windows)
    others = other_slots(model, streams)
    unmet = recovery_conditions(len(streams), len(streams) * (beats + 1), slice_cycles,
                                cap_lag, (stream_cap, output_cap), lags, others,
                                largest_displacement(model, streams), period.config["lag"],
                                admit)
    if lags[0] is not None:
        terms += f", sum of a_k {lags[0]}, a_max {lags[1]}"
    terms += f", O {others}"

    dropped = set()
    for packet, _, _, _ in model.drops:
        if any(stream in streams for _, stream in packet.fate.get("routes", [])):
            dropped.add(packet.index)
    # A packet not sent whose position never left may still be held at the
    # end of the log, so only positions that left as a fill or another
    # packet count as drops
    after = []
    unsettled = 0
    for packet in mine:
        if packet.index not in dropped or packet.header_cycle < ready:
            continue
        placed = place(model, packet, streams)
        if placed is None or placed[4] not in placed[3].outputs:
            unsettled += 1
            continue
        after.append(placed)
    after_packets = [placed[0] for placed in after]
    last_drop = max((p.header_cycle for p in after_packets), default=None)
    load_end = max(p.header_cycle for p in mine)
    following = [p for p in mine if last_drop is None or p.header_cycle > last_drop]
    clean = len(following)
    # Stopped once every stream of the output has a packet after the last drop
    stopped = {s for p in following for _, s in p.fate.get("routes", [])} >= streams
    name = f"recovery of output {port}"
    results.measures[f"{name}, stall"] = (f"cycles {stall_first} to {ready - 1}, "
                                          f"{len(streams)} streams")
    results.measures[f"{name}, last drop after ready"] = (
        "none" if last_drop is None else
        f"{last_drop - ready} cycles (header of the last dropped packet, cycle {last_drop})")
    results.measures[f"{name}, drops after ready"] = (
        f"{len(after)}, then {clean} packets of the output without a drop to the end of "
        f"its load at cycle {load_end}, drops " + ("stopped" if stopped else "did not stop"))
    results.measures[f"{name}, packets not sent whose position never left"] = unsettled
    kinds, rest = classify_drops(model, after, (stream_cap, output_cap))
    for kind, count in sorted(kinds.items()):
        results.measures[f"{name}, drops after ready, {kind}"] = count
    for packet in rest[:10]:
        results.note(f"recovery: {packet.name()} dropped after output {port} was ready, "
                     f"no rule surely met at the ports")
    # A cycle from which the stimulus expects no drop is reported only
    with open(stim_path) as handle:
        for line in handle:
            match = re.search(r"check: output (\d+) recovered from cycle (\d+)", line)
            if match and int(match.group(1)) == port:
                cycle = int(match.group(2))
                late = sum(1 for p in after_packets if p.header_cycle >= cycle)
                results.measures[f"{name}, drops from cycle {cycle}"] = late
    # The bound is the point of these tests, so a run outside its conditions fails
    if bound is None or unmet:
        results.measures[f"{name}, bound t_rec"] = f"not applicable ({terms})"
        results.fail(f"recovery: the bound of the Interface Specification, section 7.4, "
                     f"does not apply, condition " + "; ".join(unmet))
        return port
    results.measures[f"{name}, bound t_rec"] = f"{bound:.0f} cycles ({terms})"
    if results.check(load_end >= ready + bound,
                     f"recovery: the load of output {port} ends {load_end - ready} cycles "
                     f"after it is ready, before t_rec = {bound:.0f}"):
        results.check(last_drop is None or last_drop - ready <= bound,
                      lambda: f"recovery: last drop at output {port} {last_drop - ready} "
                      f"cycles after it is ready, beyond t_rec = {bound:.0f}")
        results.check(stopped, f"recovery: drops at output {port} did not stop")
    return port


def input_hold(packet):
    """tready-low cycles inside a packet, on a source without gaps."""
    return packet.last_cycle - packet.header_cycle - SIZE_BYTES[packet.size_code] // 32


def measure_admission_full(model, results):
    """Once the stalled output holds every slot, a packet of another output
    that finds no free slot waits ADMIT with its input's tready low and is
    dropped, and a packet of the stalled output is refused at its cap at
    once (Interface Specification, sections 3.2, 5 and 11)."""
    stall = longest_stall(model)
    if not results.check(stall is not None, "admission: no output is ever held not ready"):
        return
    port, stall_first, ready = stall
    streams = streams_of_output(model, port)

    # Each packet sent on the stalled output held its slot from its last
    # input beat until the output was ready again
    held = sorted(p.last_cycle for p in model.packets
                  if p.header_cycle is not None and "emitted" in p.fate and
                  p.fate["emitted"][0] in streams)
    if not results.check(len(held) >= NUM_SLOTS, f"admission: output {port} held "
                         f"{len(held)} slots, never the whole buffer"):
        return
    full = held[NUM_SLOTS - 1] + 1
    period = model.period_at(full)
    admit = model.register_low(period, REG_ADMIT, full, ready)
    results.measures[f"buffer held by output {port}"] = f"cycles {full} to {ready - 1}"

    spans = model.gap_free()
    waited, refused = [], []
    for packet in model.packets:
        header = packet.header_cycle
        if header is None or packet.err or header < full or \
                not any(first <= header and packet.last_cycle < end
                        for first, end in spans[packet.port]):
            continue
        mine = any(stream in streams for _, stream in packet.fate.get("routes", []))
        if mine and header + LOOKUP_MAX + GRANT_CYCLES < ready:
            refused.append(packet)
        elif not mine and header + admit < ready:
            waited.append(packet)

    low, high = admit - STAGED_BEATS - HOLD_SLACK, admit - STAGED_BEATS + HOLD_SLACK
    for packet in waited:
        hold = input_hold(packet)
        results.check("emitted" not in packet.fate,
                      lambda: f"admission: {packet.name()} sent although no slot was free "
                      f"from its header to its admission bound")
        results.check(low <= hold <= high,
                      lambda: f"admission: {packet.name()} held its input {hold} cycles, "
                      f"ADMIT {admit} allows {low} to {high} with no free slot")
    # Dropped at lookup (late) or refused at the cap, neither of which waits
    limit = LOOKUP_MAX + GRANT_CYCLES - STAGED_BEATS + HOLD_SLACK
    for packet in refused:
        hold = input_hold(packet)
        results.check("emitted" not in packet.fate,
                      lambda: f"admission: {packet.name()} sent although output {port} was "
                      f"at its cap")
        results.check(hold <= limit,
                      lambda: f"admission: {packet.name()} held its input {hold} cycles at "
                      f"the cap of output {port}, limit {limit}")
    for name, group in (("of other outputs that waited for a free slot", waited),
                        (f"of output {port} at its cap", refused)):
        holds = [input_hold(p) for p in group]
        results.measures[f"packets {name}"] = (
            f"{len(group)}, input held {min(holds)} to {max(holds)} cycles" if holds else "0")
        results.check(len(group) >= 16, f"admission: only {len(group)} packets {name}")
    results.measures["ADMIT in force"] = f"{admit} cycles"
    results.check(counter(model, 3) >= len(waited),
                  f"admission: no slot counter {counter(model, 3)} below the "
                  f"{len(waited)} packets that waited for a free slot")
    results.check(counter(model, 7) >= len(waited),
                  f"admission: fills counter {counter(model, 7)} below the {len(waited)} "
                  f"positions refused a slot")


def waiting_intervals(model, port):
    """Merged cycles in which some packet of the output surely waited: from
    the cycle its position was surely releasable, plus the first-header
    allowance of target 2, to the cycle before its header."""
    waits = []
    for output in model.log.outputs:
        owner = model.output_owner.get(id(output))
        if output.port != port or output.cut or owner is None:
            continue
        run, position = owner
        start = run.releasable_by.get(position, INFINITY) + PRESENT_SLACK
        if start < output.first:
            waits.append((int(start), output.first - 1))
    merged = []
    for first, last in sorted(waits):
        if merged and first <= merged[-1][1] + 1:
            merged[-1] = (merged[-1][0], max(merged[-1][1], last))
        else:
            merged.append((first, last))
    return merged


def measure_throughput(model, results):
    """While releasable packets wait, every tready cycle moves a beat."""
    ready = model.ready
    measured = False
    for port in range(NUM_PORTS):
        waits = waiting_intervals(model, port)
        if not waits:
            continue
        measured = True
        spans = sorted((o.first, o.last) for o in model.log.outputs
                       if o.port == port and not o.cut)
        # Idle stretches of the output between its packets
        idle = []
        previous = -1
        for first, last in spans:
            if first > previous + 1:
                idle.append((previous + 1, first - 1))
            previous = last
        idle.append((previous + 1, model.end_cycle))

        def high(first, last):
            return last - first + 1 - ready.low_count(port, first, last)

        tready_cycles = sum(high(first, last) for first, last in waits)
        lost = 0
        first_lost = None
        index = 0
        for first, last in waits:
            while index < len(idle) and idle[index][1] < first:
                index += 1
            scan = index
            while scan < len(idle) and idle[scan][0] <= last:
                low, top = max(first, idle[scan][0]), min(last, idle[scan][1])
                count = high(low, top)
                if count and first_lost is None:
                    first_lost = next(c for c in range(low, top + 1) if ready.is_high(port, c))
                lost += count
                scan += 1
        beats = tready_cycles - lost
        share = beats / tready_cycles if tready_cycles else 0.0
        cycles = sum(last - first + 1 for first, last in waits)
        results.measures[f"throughput output {port}"] = (
            f"{beats} beats in {tready_cycles} tready cycles while packets surely waited "
            f"({cycles} cycles in {len(waits)} stretches, cycles {waits[0][0]} to "
            f"{waits[-1][1]}), {share:.4f} beats per tready cycle, "
            f"{lost} lost (limit 0)")
        results.check(lost == 0, lambda: f"throughput: output {port} moved no beat in {lost} "
                      f"tready cycles while a releasable packet waited, first at cycle "
                      f"{first_lost}")
    results.check(measured, "throughput: no output surely had a packet waiting, nothing measured")


# -----------------------------------------------------------------------------
# Cover points: each scenario must reach what it was written for
# -----------------------------------------------------------------------------
def counter(model, index):
    """Largest value read from a counter during the run."""
    return max([value for _, _, c, value, _ in model.counter_reads if c == index] + [0])


def accepted_commits(model):
    return [c for period in model.periods for c in period.commits]


def flushed_and_rebased(model):
    return counter(model, 11) >= 1 and sum(c.rebase for c in accepted_commits(model)) >= 2


def long_output(model, port, cycles):
    return any(o.port == port and o.last - o.first > cycles for o in model.log.outputs)


def one_cycle_resets(model):
    return [(start, end) for start, end in model.log.resets if end - start == 1]


def every_reset(model, condition):
    resets = one_cycle_resets(model)
    return len(resets) >= 2 and all(condition(model, start, end) for start, end in resets)


def inputs_cut(model, start, end):
    """Every input had a packet open when the reset began."""
    return {port for port, header, last, _ in model.log.inputs.values()
            if last == -1 and header < start} >= set(range(4))


def first_cycle_ports(model, start, end):
    """An APB transfer and a header on every input in the first cycle after."""
    headers = {port for port, header, _, _ in model.log.inputs.values() if header == end}
    return headers >= set(range(4)) and any(r.cycle == end for r in model.log.apb)


def armed_at_reset(model):
    """The last STATUS read before some reset saw a commit armed."""
    for start, _ in one_cycle_resets(model):
        reads = [r for r in model.log.apb if not r.write and r.address == REG_STATUS
                 and r.cycle < start]
        if reads and reads[-1].data & 1:
            return True
    return False


def unrouted_each_period(model):
    """Each period after a reset read the four unrouted packets of its first cycle."""
    periods = range(1, len(model.periods))
    return len(periods) >= 2 and all(
        any(p == index and c == 1 and value >= 4 for p, _, c, value, _ in model.counter_reads)
        for index in periods)


COVER = {
    "smoke": [("four packets sent", lambda m: len(m.log.outputs) == 4)],
    "target3": [("three fills and three late packets",
                 lambda m: len(m.fill_records) >= 6 and counter(m, 4) >= 3)],
    "target4": [("1,000 commits armed", lambda m: len(accepted_commits(m)) >= 1000),
                ("200 flushes completed", lambda m: counter(m, 11) >= 200),
                ("late and refused commits", lambda m: counter(m, 9) >= 1 and counter(m, 10) >= 1)],
    "target4_short": [("60 commits armed", lambda m: len(accepted_commits(m)) >= 60),
                      ("12 flushes completed", lambda m: counter(m, 11) >= 12),
                      ("late and refused commits",
                       lambda m: counter(m, 9) >= 1 and counter(m, 10) >= 1)],
    "corner_wrap": [("fills and a late packet across the wrap",
                     lambda m: any(p & 0xFFFFFFFF == 0 for _, p, _, _, _ in m.fill_records)
                     and counter(m, 4) >= 1)],
    "corner_late_commit": [("a late commit", lambda m: counter(m, 9) >= 1 and
                            any(c.late for c in accepted_commits(m)))],
    "corner_fill_then_packet": [("late packets after their fill", lambda m: counter(m, 4) >= 1)],
    "corner_duplicate_held": [("a duplicate and a late copy",
                               lambda m: counter(m, 5) >= 1 and counter(m, 4) >= 1)],
    "corner_refused": [("two packets refused a slot", lambda m: counter(m, 3) >= 2),
                       ("a duplicate of a refused position", lambda m: counter(m, 5) >= 1),
                       ("a late copy after the fill", lambda m: counter(m, 4) >= 1),
                       ("two fills", lambda m: counter(m, 7) >= 2)],
    "corner_stall": [("slots refused at the stalled output", lambda m: counter(m, 3) >= 1)],
    "review_r5_stall": [("slots refused at the stalled output", lambda m: counter(m, 3) >= 1)],
    "review_r5_stall_gaps": [("slots refused at the stalled output",
                              lambda m: counter(m, 3) >= 1)],
    "corner_stall_reset": [("slots refused at the stalled output",
                            lambda m: counter(m, 3) >= 1)],
    "malformed_mix": [("malformed packets counted", lambda m: counter(m, 0) >= 1)],
    "admission": [("no-slot drops filled later",
                   lambda m: counter(m, 3) >= 1 and counter(m, 7) >= 1)],
    "caps": [("slots refused by a cap", lambda m: counter(m, 3) >= 1)],
    "output_disable": [("releases discarded", lambda m: counter(m, 8) >= 1),
                       ("stuck packet completed after 1,000 cycles",
                        lambda m: long_output(m, 2, 1000)),
                       ("the moving commit retired",
                        lambda m: all(c.done_hi != INFINITY for c in accepted_commits(m)))],
    "reset_midtraffic": [("a reset in traffic", lambda m: len(m.log.resets) >= 1),
                         ("packets of the first cycle after reset unrouted",
                          lambda m: counter(m, 1) >= 4)],
    "reset_one_cycle": [("two one-cycle resets with every input in a packet",
                         lambda m: every_reset(m, inputs_cut)),
                        ("an APB transfer and four headers in the first cycle after each reset",
                         lambda m: every_reset(m, first_cycle_ports)),
                        ("a one-cycle reset while a commit is armed", armed_at_reset),
                        ("packets of the first cycle after each reset unrouted",
                         unrouted_each_period)],
    "pause_resync": [("three sequence errors before the resync", lambda m: counter(m, 2) >= 3),
                     ("a resync", lambda m: any(p.fate.get("resync") for p in m.packets))],
    "rebase_lower": [("a completed flush and a re-base", lambda m: flushed_and_rebased(m))],
    "review_r6": [("a completed flush and a re-base", lambda m: flushed_and_rebased(m))],
    "truncated_slot": [("the truncated packet counted", lambda m: counter(m, 0) >= 1)],
    "apb_rules": [("refused commands counted", lambda m: counter(m, 10) >= 1)],
    "review_r1": [("detach-all commit retired",
                   lambda m: any(not c.new_streams and c.done_hi != INFINITY
                                 for c in accepted_commits(m)))],
    "review_r2": [("late commit after an unrouted header",
                   lambda m: counter(m, 9) >= 1 and counter(m, 1) >= 1)],
    "review_r3": [("fills at T = 1,000 us", lambda m: len(m.fill_records) >= 1)],
    "review_r4": [("four holes filled", lambda m: len(m.fill_records) >= 4)],
    "review_r5": [("an overrun moved the force point", lambda m: counter(m, 6) >= 1)],
    "review_r7": [("sequence errors", lambda m: counter(m, 2) >= 1)],
    "tick": [("one packet held and one late at the decision",
              lambda m: counter(m, 4) == 1 and len(m.fill_records) == 1)],
}


def measure_refused(model, results):
    """Fills sent before the earliest timeout of their position, which only a
    refused position allows in a run without overruns and flushes."""
    early = []
    for run, position, output, _, _ in model.fill_records:
        timeout = model.expiry_window(model.period_at(output.first), run, position)[0]
        if output.first < timeout:
            early.append((output, timeout))
    results.measures["fills sent before the earliest timeout of their position"] = \
        ", ".join(f"{output.name()} ({timeout - output.first:.0f} cycles early)"
                  for output, timeout in early) or "none"
    results.check(len(early) >= 2, f"refused: {len(early)} fills sent before their timeout, "
                  f"the two refused positions expected")


def measure_load(model, results):
    """No drop and no fill under load."""
    results.check(not model.drops, lambda: f"load: {len(model.drops)} packets dropped")
    results.check(not model.fill_records, lambda: f"load: {len(model.fill_records)} fills")


RECOVERY_TESTS = ("corner_stall", "review_r5_stall", "review_r5_stall_gaps",
                  "corner_stall_reset")

TARGETS = {
    "admission_full": measure_admission_full,
    "corner_refused": measure_refused,
    "load_256": measure_load,
    "load_512": measure_load,
    "load_256_full": measure_load,
    "target1": lambda m, r: measure_target1(m, r, TARGET1_PACKETS),
    "target1_short": lambda m, r: measure_target1(m, r, TARGET1_PACKETS // 10),
    "target2": measure_target2,
    "target2_256": measure_target2,
    "target2_512": measure_target2,
    "target2_1024": measure_target2,
    "target3": measure_target3,
    "target4": measure_target4,
    "target4_short": measure_target4,
    "throughput": measure_throughput,
}


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Compare an observed log with the model.")
    parser.add_argument("test")
    parser.add_argument("--stim", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--max-messages", type=int, default=40)
    args = parser.parse_args()

    results = Results()
    try:
        commands, packets = parse_stimulus(args.stim)
    except (OSError, StimulusError) as error:
        print(f"cpr_compare: stimulus: {error}")
        print(f"{args.test}: 0 passed, 1 failed")
        return 1
    try:
        log = parse_log(args.log)
    except OSError as error:
        print(f"cpr_compare: log: {error}")
        print(f"{args.test}: 0 passed, 1 failed")
        return 1

    model = Model(commands, packets, log, results)
    try:
        model.run()
        measure = TARGETS.get(args.test)
        if measure is not None:
            measure(model, results)
        if args.test in RECOVERY_TESTS:
            port = measure_recovery(model, results, args.stim)
            if port is not None:
                measure_stall(model, results, port)
        for text, reached in COVER.get(args.test, []):
            results.check(reached(model), f"cover point not reached: {text}")
    except Exception as error:  # a crash of the model is a failed check
        import traceback
        traceback.print_exc(file=sys.stdout)
        results.fail(f"model crashed: {error!r}")

    # Expected packets predicted from the stimulus, compared packet by packet
    if args.test in PREDICT_SKIPPED:
        print(f"predict: not run on {args.test}: {PREDICT_SKIPPED[args.test]}")
    else:
        try:
            from cpr_predict import predict_and_compare
            predict_and_compare(commands, packets, log, args.log, results, args.test)
        except Exception as error:  # a crash of the prediction is a failed check
            import traceback
            traceback.print_exc(file=sys.stdout)
            results.fail(f"prediction crashed: {error!r}")

    sent = sum(1 for p in packets if p.header_cycle is not None)
    emitted = sum(1 for p in packets if "emitted" in p.fate)
    print(f"stimulus: {len(packets)} packets, {sent} taken by the inputs, {emitted} sent, "
          f"{len(model.fill_records)} fills, {len(log.outputs)} output packets")
    last_reads = {}
    for _, time, counter, value, _ in model.counter_reads:
        last_reads[counter] = value
    if last_reads:
        print("counters at the last read: " + ", ".join(
            f"{COUNTER_NAMES[c]} {v}" for c, v in sorted(last_reads.items()) if v))
    causes = defaultdict(int)
    for _, options, _, _ in model.drops:
        causes[" or ".join(COUNTER_NAMES[c] for c in sorted(options))] += 1
    if causes:
        print("model drops: " + ", ".join(f"{k} {v}" for k, v in sorted(causes.items())))
    if model.pending:
        print(f"packets still held at the end or lost in a reset: {len(model.pending)}")
    for name, value in results.measures.items():
        print(f"measure: {name}: {value}")
    for note in results.notes[:args.max_messages]:
        print(f"note: {note}")
    for failure in results.failures[:args.max_messages]:
        print(f"FAIL: {failure}")
    if len(results.failures) > args.max_messages:
        print(f"FAIL: ... {len(results.failures) - args.max_messages} more")
    print(f"{args.test}: {results.passed} passed, {len(results.failures)} failed")
    return 1 if results.failures else 0


if __name__ == "__main__":
    sys.exit(main())
