# =============================================================================
# cpr_predict.py : expected output packets predicted from the stimulus
# =============================================================================

import bisect
from collections import defaultdict
from pathlib import Path

from cpr_packet import (MASK32, SIZE_BYTES, fill_crc, header_diff, output_header,
                        payload_crc, precompute_crcs, signed32, unwrap)

INFINITY = float("inf")

# -----------------------------------------------------------------------------
# Sizes and register map
# -----------------------------------------------------------------------------
NUM_PORTS      = 4
NUM_STREAMS    = 64
WINDOW         = 16
NUM_SLOTS      = 256
TABLE_ENTRIES  = 1024
RESYNC_HEADERS = 4

REG_RUN, REG_TICK, REG_LAG, REG_TIMEOUT, REG_JUMP = 0x004, 0x008, 0x00C, 0x010, 0x014
REG_ADMIT, REG_STREAM_CAP, REG_OUTPUT_CAP = 0x018, 0x01C, 0x020
REG_STALL_LIMIT, REG_OUTPUT_EN, REG_BOUNDARY, REG_COMMAND = 0x024, 0x028, 0x030, 0x034
REG_IRQ_STATUS, REG_IRQ_ENABLE = 0x050, 0x054
READ_ONLY   = (0x000, 0x040, 0x044, 0x048, 0x058)
REG_COUNTER = 0x080
NUM_COUNTERS = 12
REG_SHADOW, REG_ACTIVE = 0x1000, 0x2000

RESET_VALUES = {
    REG_RUN: 0x0102, REG_TICK: 64, REG_LAG: 4, REG_TIMEOUT: 100, REG_JUMP: 4,
    REG_ADMIT: 1024, REG_STREAM_CAP: 16, REG_OUTPUT_CAP: 96, REG_STALL_LIMIT: 4096,
    REG_OUTPUT_EN: 0xF, REG_BOUNDARY: 0, REG_IRQ_ENABLE: 0,
}
FIELD_MASKS = {
    REG_RUN: 0xFF03, REG_TICK: 0xFFFF, REG_LAG: 0x1F, REG_TIMEOUT: 0x3FF, REG_JUMP: 0x1F,
    REG_ADMIT: 0xFFFF, REG_STREAM_CAP: 0x1FF, REG_OUTPUT_CAP: 0x1FF, REG_STALL_LIMIT: 0xFFFFF,
    REG_OUTPUT_EN: (1 << NUM_PORTS) - 1, REG_BOUNDARY: MASK32, REG_IRQ_ENABLE: 0xFF,
}
LOCKED     = (REG_RUN, REG_TICK, REG_LAG)
ENTRY_MASK = 0xBF03FFFF

# -----------------------------------------------------------------------------
# Timing windows of the model (Campobasso-PR Verification Plan, section 2.1)
# -----------------------------------------------------------------------------
LOOKUP_MIN     = 2      # header beat taken to the update of G
LOOKUP_MAX     = 24
COMMIT_MIN     = 1      # last beat taken to the commit
COMMIT_MAX     = 24
APB_EFFECT     = 6      # APB completion to its effect
DECISION_SLACK = 128    # fill decision after t_due + T x TICK
DECISION_PIPE  = 8      # flush or overrun step to the decision of the positions below
CLEAR_CYCLES   = 1024
CLEAR_SLACK    = 8
COPY_CYCLES    = 4      # copy-back per dirty entry
RELEASE_PIPE   = 64     # one round-robin turn beyond the packets of the round
PRESENT_MAX    = 40     # release to header presented at a ready output
GRANT_CYCLES   = 8      # request to grant while a slot is free under the caps
ADMIT_MIN      = 64     # least admission bound the ADMIT register accepts
SLOT_HOLD      = 16     # last beat read or drop to the slot back on the free list
ITERATIONS     = 10
SLOT_ROUNDS    = 16

SECTION_DECISION = "sections 7.2, 7.3, 17 and 18"
SECTION_DUPLICATE = "section 17"
SECTION_REFUSED = "sections 5, 8.1 and 8.4"
SECTION_OVERRUN = "sections 7.3 and 8.1"
SECTION_FLUSH = "sections 9 and 17"
SECTION_DISABLE = "sections 12 and 17"
SECTION_RESET = "section 16"
SECTION_END = "section 7.3 (decided or released after the end of the log)"
SECTION_BOUNDARY = "sections 10.3 and 17"

CAUSE_NAMES = ("malformed", "unrouted", "sequence error", "no slot", "late", "duplicate",
               "overrun", "held")


# -----------------------------------------------------------------------------
# Records
# -----------------------------------------------------------------------------
class Arrival:
    """One input packet whose header the block took."""
    __slots__ = ("packet", "period", "header", "last", "l_lo", "l_hi", "c_lo", "c_hi",
                 "framing", "position", "routes", "causes", "run", "slot_risk", "slot_sure",
                 "overrun")

    def __init__(self, packet, period, header, last):
        self.packet = packet
        self.period = period
        self.header = header
        self.last = last
        self.l_lo = header + LOOKUP_MIN
        self.l_hi = header + LOOKUP_MAX
        self.c_lo = last + COMMIT_MIN
        self.c_hi = last + COMMIT_MAX
        self.framing = packet.framing_fault
        self.position = None
        self.routes = []
        self.causes = set()
        self.run = None
        self.slot_risk = False
        self.slot_sure = False
        self.overrun = None


class Commit:
    __slots__ = ("key", "period", "arm", "boundary", "alternatives", "epoch", "rebase", "late",
                 "old_map", "new_map", "new_table", "dirty", "done_lo", "done_hi", "config")

    def __init__(self, key, period, arm):
        self.key = key
        self.period = period
        self.arm = arm
        self.done_lo = arm
        self.done_hi = INFINITY


class Flush:
    __slots__ = ("key", "period", "time", "stream", "detach_boundary", "point_lo", "point_hi",
                 "done_lo", "done_hi", "run")

    def __init__(self, key, period, time, stream, detach_boundary):
        self.key = key
        self.period = period
        self.time = time
        self.stream = stream
        self.detach_boundary = detach_boundary
        self.point_lo = None
        self.point_hi = None
        self.done_lo = time
        self.done_hi = INFINITY
        self.run = None


class Segment:
    __slots__ = ("start", "epoch", "source", "group", "port", "dest", "alternatives")

    def __init__(self, start, epoch, route, alternatives):
        self.start = start
        self.epoch = epoch
        self.source, self.group, self.port, self.dest = route
        self.alternatives = alternatives


class Run:
    __slots__ = ("period", "stream", "arm", "start", "end", "end_alternatives", "segments",
                 "config", "candidates", "entries", "rel_lo", "rel_hi", "forces", "flushes",
                 "late", "g_index", "g_end", "dec_lo", "cache",
                 "rel_lo_own", "segment_starts", "ordered", "overruns")

    def __init__(self, period, stream, arm, start, segment, config):
        self.period = period
        self.stream = stream
        self.arm = arm
        self.start = start
        self.end = INFINITY
        self.end_alternatives = ()
        self.segments = [segment]
        self.segment_starts = [segment.start]
        self.ordered = True
        self.config = config
        self.candidates = defaultdict(list)
        self.entries = []
        self.rel_lo = []
        self.rel_hi = []
        self.forces = []
        self.flushes = []
        self.late = []

    def add_segment(self, segment):
        if segment.start < self.segment_starts[-1]:
            self.ordered = False
        self.segments.append(segment)
        self.segment_starts.append(segment.start)

    def segment(self, position):
        if self.ordered:
            return self.segments[max(0, bisect.bisect_right(self.segment_starts, position) - 1)]
        chosen = self.segments[0]
        for segment in self.segments:
            if position >= segment.start:
                chosen = segment
        return chosen


class Period:
    def __init__(self, index, start, end):
        self.index = index
        self.start = start
        self.end = end
        self.g_history = []      # (t_lo, t_hi, G) in lookup order
        self.commits = []
        self.flushes = []
        self.timeouts = []       # (time, T)
        self.enables = []        # (time, OUTPUT_EN)
        self.caps = defaultdict(list)   # register -> (time, value)
        self.runs = defaultdict(list)
        self.g_values = []
        self.g_falls = []


class Entry:
    """One expected output position of a stream: its allowed outcomes."""
    __slots__ = ("run", "position", "outcomes", "sections")

    def __init__(self, run, position, outcomes, sections):
        self.run = run
        self.position = position
        self.outcomes = outcomes      # list of (kind, segment, arrival or None, note)
        self.sections = sections

    @property
    def open(self):
        return len(self.outcomes) > 1


def stream_map(table):
    result = {}
    for index, word in enumerate(table):
        if word >> 31 & 1:
            result[(word >> 24) & 0x3F] = (index >> 6, index & 0x3F, (word >> 16) & 3,
                                           word & 0xFFFF)
    return result


def merge_strobes(old, data, strobe):
    for byte in range(4):
        if strobe >> byte & 1:
            mask = 0xFF << (8 * byte)
            old = (old & ~mask) | (data & mask)
    return old


def pattern_ready(bits, origin, time):
    """Ready cycles of a tready pattern started at origin, before time."""
    periods, rest = divmod(time - origin, len(bits))
    return periods * bits.count("1") + bits[:rest].count("1")


def pattern_advance(bits, origin, time, work):
    """First cycle by which work ready cycles of the pattern have passed after time."""
    if work <= 0:
        return time
    target = pattern_ready(bits, origin, time) + work
    ones = bits.count("1")
    periods, rest = divmod(target - 1, ones)
    index = [i for i, bit in enumerate(bits) if bit == "1"][rest]
    return origin + periods * len(bits) + index + 1


def peak(intervals):
    """Largest number of closed intervals that share one point."""
    events = sorted([(start, 0) for start, _ in intervals] + [(end, 1) for _, end in intervals])
    best = count = 0
    for _, kind in events:
        count += 1 if kind == 0 else -1
        best = max(best, count)
    return best


def held_steps(spans):
    """Count of half-open spans [low, high) as steps: times and counts from
    each time on."""
    events = sorted([(low, 1) for low, _ in spans] + [(high, -1) for _, high in spans])
    times, counts = [], []
    count = 0
    for time, change in events:
        count += change
        if times and times[-1] == time:
            counts[-1] = count
        else:
            times.append(time)
            counts.append(count)
    return times, counts


def held_min(steps, low, high):
    """Fewest spans held at any cycle from low to high."""
    times, counts = steps
    index = bisect.bisect_right(times, low) - 1
    best = counts[index] if index >= 0 else 0
    end = bisect.bisect_right(times, high)
    for i in range(index + 1, end):
        best = min(best, counts[i])
    return best


# -----------------------------------------------------------------------------
# Predictor
# -----------------------------------------------------------------------------
class Predictor:

    def __init__(self, commands, packets, log):
        self.commands = commands
        self.packets = packets
        self.log = log
        self.end_cycle = log.end if log.end is not None else INFINITY
        self.problems = []           # stimulus as applied that the model cannot place
        self.apb_pairs = []          # (record, command, address, data, strobe)
        self.apb_expect = {}         # record line -> (allowed pslverr set, reason)
        self.commit_windows = {}     # commit key -> (done_lo, done_hi)
        self.flush_windows = {}      # flush key -> (point_lo, point_hi, done_lo, done_hi)
        self.slot_risks = set()      # packet indices that may get no slot
        self.slot_sure = set()       # packet indices that surely get no slot
        self.solved = {}             # walks of the last pass by everything they read
        self.entries = []
        self.ready = {}

    # -------------------------------------------------------------------------
    # Stimulus as applied
    # -------------------------------------------------------------------------
    def setup(self):
        resets = sorted(self.log.resets)
        starts = [0] + [end for _, end in resets]
        ends = [start for start, _ in resets] + [INFINITY]
        self.periods = [Period(i, s, e) for i, (s, e) in enumerate(zip(starts, ends))]
        self.period_starts = starts
        self.arrivals = []
        for packet in self.packets:
            entry = self.log.inputs.get(packet.index)
            if entry is None:
                continue
            _, header, last, _ = entry
            if last == -1:
                continue
            period = self.period_of(header)
            self.arrivals.append(Arrival(packet, period, header, last))
        self.match_apb()
        self.ready_timeline()

    def period_of(self, time):
        return self.periods[max(0, bisect.bisect_right(self.period_starts, time) - 1)]

    def match_apb(self):
        groups = []
        for command in self.commands:
            if command.kind == "apb_write":
                strobe = int(command.options.get("strb", "f"), 16)
                groups.append([(True, int(command.args[0], 16) & ~3, int(command.args[1], 16),
                                strobe, command)])
            elif command.kind == "apb_read":
                groups.append([(False, int(command.args[0], 16) & ~3, 0, 0, command)])
            elif command.kind == "check_counters":
                group = [(False, REG_COUNTER + 4 * i, 0, 0, command) for i in range(NUM_COUNTERS)]
                group.append((False, REG_IRQ_STATUS, 0, 0, command))
                groups.append(group)
        records = self.log.apb
        position = 0
        resets = [start for start, _ in self.log.resets]
        for group in groups:
            pending = list(group)
            while pending:
                record = records[position] if position < len(records) else None
                match = None
                if record is not None:
                    for item in pending:
                        if record.write == item[0] and record.address & ~3 == item[1] and \
                                (not item[0] or record.data == item[2]):
                            match = item
                            break
                if match is not None:
                    pending.remove(match)
                    self.apb_pairs.append((record, match[4], match[1], match[2], match[3]))
                    position += 1
                    continue
                command = pending[0][4]
                dropped = any(start >= command.time and (record is None or record.cycle >= start)
                              for start in resets)
                if not dropped:
                    self.problems.append(f"APB transfer of stimulus line {command.line} "
                                         f"({command.text}) missing or out of order in the log")
                pending.clear()
        for record in records[position:]:
            self.problems.append(f"log line {record.line}: APB transfer the stimulus never issued")

    def ready_timeline(self):
        """Per output, intervals in which tready may be low: (start, end, bits)
        with bits None where it may be low in any cycle (off or random)."""
        blocked = {port: [] for port in range(NUM_PORTS)}
        since = {port: None for port in range(NUM_PORTS)}
        for command in self.commands:
            if command.kind != "ready":
                continue
            port = int(command.args[0])
            mode = command.args[1]
            if since[port] is not None:
                start, bits = since[port]
                blocked[port].append((start, command.time + 1, bits))
                since[port] = None
            if mode == "on":
                continue
            bits = mode.split(":", 1)[1] if mode.startswith("pattern:") else None
            if bits is not None and "1" not in bits:
                bits = None
            since[port] = (command.time, bits)
        for port in range(NUM_PORTS):
            if since[port] is not None:
                start, bits = since[port]
                blocked[port].append((start, INFINITY, bits))
        self.blocked = blocked

    # -------------------------------------------------------------------------
    # Control pass: registers, table, commits, G, lookups
    # -------------------------------------------------------------------------
    def control_pass(self):
        self.apb_expect = {}
        events = []
        for number, (record, command, address, data, strobe) in enumerate(self.apb_pairs):
            events.append((record.cycle, 0, number, "apb", (record, address, data, strobe)))
        for number, arrival in enumerate(self.arrivals):
            events.append((arrival.l_lo, 1 + arrival.packet.port, number, "lookup", arrival))
        for period in self.periods[1:]:
            events.append((period.start, -1, 0, "reset", period))
        events.sort(key=lambda e: (e[0], e[1], e[2]))
        self.events = events
        self.reset_state(self.periods[0])
        for index, (time, _, _, kind, item) in enumerate(events):
            self.event_index = index
            if kind == "reset":
                self.reset_state(item)
                continue
            self.advance(time)
            if kind == "apb":
                self.apb(time, *item)
            else:
                self.lookup(time, item)

    def reset_state(self, period):
        self.period = period
        period.port_cache = None
        period.g_history = []
        period.commits = []
        period.flushes = []
        period.timeouts = [(period.start, RESET_VALUES[REG_TIMEOUT])]
        period.enables = [(period.start, RESET_VALUES[REG_OUTPUT_EN])]
        period.caps = defaultdict(list)
        for register in (REG_ADMIT, REG_STREAM_CAP, REG_OUTPUT_CAP):
            period.caps[register].append((period.start, RESET_VALUES[register]))
        self.regs = dict(RESET_VALUES)
        self.shadow = [0] * TABLE_ENTRIES
        self.active = [0] * TABLE_ENTRIES
        self.epoch = 0
        self.commit = None
        self.g = None
        self.resync_candidate = None
        self.resync_count = 0
        self.dirty = set()
        self.flush = None
        self.clear_end = period.start + CLEAR_CYCLES
        self.clear_lo = period.start + CLEAR_CYCLES
        self.clear_seen = INFINITY

    def commit_state(self, time):
        c = self.commit
        if c is None:
            return "idle"
        if time <= c.done_lo:
            return "busy"
        if time >= c.done_hi:
            return "idle"
        return "either"

    def advance(self, time):
        c = self.commit
        if c is not None and time >= c.done_hi:
            self.finish_commit()
        f = self.flush
        if f is not None and time >= f.done_hi:
            self.flush = None

    def finish_commit(self):
        c = self.commit
        self.active = list(c.new_table)
        self.epoch = c.epoch
        self.commit = None

    def follow(self, record, allowed, reason):
        """An open pslverr: the log picks the branch, which must be allowed."""
        self.expect(record, allowed, reason)
        return record.error in allowed and record.error == 0

    def clear_state(self, time):
        # A table access that completed shows the clear over
        if time < self.clear_end or time < self.clear_lo:
            return "busy"
        if time > self.clear_end + CLEAR_SLACK or time > self.clear_seen:
            return "idle"
        return "either"

    def any_attached(self):
        return any(word >> 31 for word in self.active)

    def expect(self, record, allowed, reason):
        self.apb_expect[record.line] = (frozenset(allowed), reason)

    # APB ---------------------------------------------------------------------
    def apb(self, time, record, address, data, strobe):
        if not record.write:
            mapped = (address <= 0x058 and address not in (0x02C, 0x038, 0x03C, 0x04C)) or \
                REG_COUNTER <= address < REG_COUNTER + 4 * NUM_COUNTERS or \
                REG_SHADOW <= address < REG_ACTIVE + 4 * TABLE_ENTRIES
            self.expect(record, {0} if mapped else {1}, "read" if mapped else "unmapped read")
            if REG_SHADOW <= address < REG_ACTIVE + 4 * TABLE_ENTRIES:
                self.clear_seen = min(self.clear_seen, time)
            return
        if REG_SHADOW <= address < REG_SHADOW + 4 * TABLE_ENTRIES:
            self.table_write(time, record, (address - REG_SHADOW) // 4, data, strobe)
        elif REG_ACTIVE <= address < REG_ACTIVE + 4 * TABLE_ENTRIES:
            self.expect(record, {1}, "active copy is read only")
        elif REG_COUNTER <= address < REG_COUNTER + 4 * NUM_COUNTERS:
            self.expect(record, {0}, "counter clear")
        elif address == REG_IRQ_STATUS:
            self.expect(record, {0}, "IRQ_STATUS clear")
        elif address == REG_COMMAND:
            self.command(time, record, data, strobe)
        elif address in READ_ONLY:
            self.expect(record, {1}, "read-only register")
        elif address not in FIELD_MASKS:
            self.expect(record, {1}, "unmapped")
        else:
            self.register_write(time, record, address, data, strobe)

    def register_write(self, time, record, address, data, strobe):
        merged = merge_strobes(self.regs[address], data, strobe) & FIELD_MASKS[address]
        if not self.in_range(address, merged):
            self.expect(record, {1}, "out of range")
            return
        if address in LOCKED:
            state = self.commit_state(time)
            if self.any_attached() or state == "busy":
                self.expect(record, {1}, "locked")
                return
            if state == "either":
                attached = any(word >> 31 for word in self.commit.new_table)
                if attached:
                    self.expect(record, {1}, "locked")
                    return
                if not self.follow(record, {0, 1}, "locked while a commit ends"):
                    return
                self.finish_commit()
                self.regs[address] = merged
                return
        self.expect(record, {0}, "register write")
        self.regs[address] = merged
        period = self.period
        if address == REG_TIMEOUT:
            period.timeouts.append((time, merged))
        elif address == REG_OUTPUT_EN:
            period.enables.append((time, merged))
        elif address in (REG_ADMIT, REG_STREAM_CAP, REG_OUTPUT_CAP):
            period.caps[address].append((time, merged))

    def in_range(self, address, value):
        regs = self.regs
        if address == REG_RUN:
            return value & 3 != 3
        if address == REG_TICK:
            return value >= 2
        if address == REG_LAG:
            return 1 <= value <= 16 and value >= regs[REG_JUMP]
        if address == REG_TIMEOUT:
            return 1 <= value <= 1000
        if address == REG_JUMP:
            return 1 <= value <= regs[REG_LAG]
        if address in (REG_STREAM_CAP, REG_OUTPUT_CAP):
            return 1 <= value <= 256
        if address == REG_ADMIT:
            return value >= ADMIT_MIN
        return True

    def table_write(self, time, record, index, data, strobe):
        self.clear_seen = min(self.clear_seen, time)
        word = data & ENTRY_MASK
        if strobe != 0xF:
            self.expect(record, {1}, "table write without all strobes")
            return
        state = self.commit_state(time)
        if state == "busy":
            self.expect(record, {1}, "table write while a commit is in progress")
            return
        if word >> 31:
            stream = (word >> 24) & 0x3F
            for other, entry in enumerate(self.shadow):
                if other != index and entry >> 31 and (entry >> 24) & 0x3F == stream:
                    self.expect(record, {1}, f"stream {stream} already mapped by entry {other}")
                    return
        if state == "either":
            if not self.follow(record, {0, 1}, "table write while a commit may be ending"):
                return
            self.finish_commit()
        else:
            self.expect(record, {0}, "table write")
        self.shadow[index] = word
        self.dirty.add(index)

    def command(self, time, record, data, strobe):
        commit = data & 1
        flush = data >> 1 & 1
        if strobe != 0xF or (commit and flush):
            self.expect(record, {1}, "command with partial strobes or both bits")
            return
        if commit:
            state = self.commit_state(time)
            clear = self.clear_state(time)
            if state == "busy" or clear == "busy":
                self.expect(record, {1}, "commit while a commit is in progress or the clear runs")
            elif state == "either" or clear == "either":
                if self.follow(record, {0, 1}, "commit while a commit or the clear may be ending"):
                    if state == "either":
                        self.finish_commit()
                    self.clear_seen = min(self.clear_seen, time)
                    self.arm(time, record)
            else:
                self.expect(record, {0}, "commit")
                self.arm(time, record)
        elif flush:
            self.flush_command(time, record, (data >> 8) & 0x3F)
        else:
            self.expect(record, {0}, "command without a bit")

    def g_candidates(self, time):
        """Values of G that an arm in [time, time + APB_EFFECT] may meet."""
        values = {self.g}
        history = self.period.g_history
        for t_lo, t_hi, g in reversed(history):
            values.add(g)
            if t_hi < time:
                break
        jump = self.regs[REG_JUMP]
        g = self.g
        for event in self.events[self.event_index + 1:]:
            if event[0] > time + APB_EFFECT:
                break
            if event[3] != "lookup":
                continue
            arrival = event[4]
            position = unwrap(arrival.packet.seq, g)
            if 0 < position - g <= jump:
                g = position
                values.add(g)
        return values

    def arm(self, time, record):
        period = self.period
        boundary = self.regs[REG_BOUNDARY]
        c = Commit((period.index, record.line), period, time)
        c.rebase = self.g is None or not self.any_attached()
        c.late = False
        if c.rebase:
            reference = self.g if self.g is not None else boundary
            c.boundary = unwrap(boundary, reference)
            c.alternatives = ()
            self.g = c.boundary - 1
            period.g_history.append((time, time + APB_EFFECT, self.g))
            self.resync_count = 0
            self.resync_candidate = None
        else:
            def boundary_for(g):
                wanted = unwrap(boundary, g)
                return wanted if wanted - g > 0 else g + 1
            c.boundary = boundary_for(self.g)
            c.late = c.boundary != unwrap(boundary, self.g)
            choices = {boundary_for(g) for g in self.g_candidates(time)}
            c.alternatives = tuple(sorted(choices - {c.boundary}))
        c.epoch = self.epoch + 1
        c.old_map = stream_map(self.active)
        c.new_table = list(self.shadow)
        c.new_map = stream_map(self.shadow)
        c.dirty = len(self.dirty)
        self.dirty = set()
        window = self.commit_windows.get(c.key)
        if window is not None:
            c.done_lo, c.done_hi = window
        elif not c.old_map:
            c.done_lo = time + 1
            c.done_hi = time + APB_EFFECT + COPY_CYCLES * c.dirty + RELEASE_PIPE
        else:
            # First guess: open from the arm on, so that the first pass takes
            # every access that meets the commit from the log. The stream pass
            # gives the window, and the passes repeat until it no longer changes.
            c.done_lo, c.done_hi = time + 1, INFINITY
        self.commit = c
        period.commits.append(c)

    def flush_command(self, time, record, stream):
        c = self.commit
        attached = stream in stream_map(self.active)
        armed = c is not None and self.commit_state(time) != "idle"
        if armed:
            attached = attached or stream in c.new_map
        running = self.flush is not None and time < self.flush.done_hi
        surely_running = running and time <= self.flush.done_lo
        if stream >= NUM_STREAMS or not attached:
            self.expect(record, {1}, f"flush of stream {stream}, which is not attached")
            return
        if surely_running:
            self.expect(record, {1}, "flush while a flush runs")
            return
        if running:
            if not self.follow(record, {0, 1}, "flush while a flush may be ending"):
                return
            self.flush = None
        else:
            self.expect(record, {0}, f"flush of stream {stream}")
        detach = None
        if armed and stream in c.old_map and stream not in c.new_map:
            detach = c.boundary
        f = Flush((self.period.index, record.line), self.period, time, stream, detach)
        window = self.flush_windows.get(f.key)
        if window is not None:
            f.point_lo, f.point_hi, f.done_lo, f.done_hi = window
        else:
            f.done_hi = time + APB_EFFECT
        self.flush = f
        self.period.flushes.append(f)

    # Lookups -----------------------------------------------------------------
    def lookup(self, time, arrival):
        packet = arrival.packet
        arrival.routes = []
        arrival.causes = set()
        arrival.position = None
        run_value = self.regs[REG_RUN]
        if packet.header_fault or packet.version != run_value >> 8 & 0xFF or \
                packet.size_code != run_value & 3:
            arrival.causes = {0}
            return
        if self.g is None:
            arrival.causes = {1}
            return
        seq = packet.seq
        jump = self.regs[REG_JUMP]
        position = unwrap(seq, self.g)
        if position - self.g <= jump:
            self.resync_count = 0
            if position > self.g:
                self.g = position
                self.period.g_history.append((arrival.l_lo, arrival.l_hi, position))
        else:
            candidate = self.resync_candidate
            if self.resync_count > 0 and 0 <= signed32(seq - candidate) <= jump:
                self.resync_count += 1
            else:
                self.resync_count = 1
            self.resync_candidate = seq
            if self.resync_count < RESYNC_HEADERS:
                arrival.causes = {2}
                return
            self.resync_count = 0
            self.g = position
            self.period.g_history.append((arrival.l_lo, arrival.l_hi, position))
        arrival.position = position
        index = (packet.source << 6) | packet.group
        c = self.commit
        if c is not None and position >= c.boundary:
            choices = [(c.epoch, c.new_table[index])]
        else:
            choices = [(self.epoch, self.active[index])]
        clear = self.clear_state(time)
        for epoch, word in choices:
            if word >> 31 and clear != "busy":
                arrival.routes.append((epoch, (word >> 24) & 0x3F))
        if not arrival.routes or clear == "either":
            arrival.causes.add(1)

    # -------------------------------------------------------------------------
    # Stream pass
    # -------------------------------------------------------------------------
    def build_runs(self, period):
        period.runs = defaultdict(list)
        for c in period.commits:
            for stream, route in c.new_map.items():
                segment = Segment(c.boundary, c.epoch, route, c.alternatives)
                runs = period.runs[stream]
                if stream in c.old_map and runs and runs[-1].end == INFINITY:
                    runs[-1].add_segment(segment)
                else:
                    start = c.boundary
                    runs.append(Run(period, stream, c.arm, start, segment, c.config))
            for stream in c.old_map:
                if stream not in c.new_map and period.runs[stream]:
                    run = period.runs[stream][-1]
                    if run.end == INFINITY:
                        run.end = c.boundary - 1
                        run.end_alternatives = tuple(b - 1 for b in c.alternatives)
        # G never falls while a stream is attached, only at a re-base
        period.g_values = [g for _, _, g in period.g_history]
        period.g_starts = [t for t, _, _ in period.g_history]
        period.g_falls = [i for i in range(1, len(period.g_values))
                          if period.g_values[i] < period.g_values[i - 1]]

    def assign(self, period):
        # Runs of a stream are built in arm order
        arms = {stream: [run.arm for run in runs] for stream, runs in period.runs.items()}
        for arrival in self.arrivals:
            arrival.run = None
            arrival.overrun = None
            if arrival.period is not period or not arrival.routes:
                continue
            for epoch, stream in arrival.routes:
                found = bisect.bisect_right(arms.get(stream, ()), arrival.l_hi)
                if not found:
                    arrival.causes.add(1)
                    continue
                run = period.runs[stream][found - 1]
                position = unwrap(arrival.packet.seq, run.start)
                arrival.run = run
                arrival.position = position
                if position < run.start or position > run.end or \
                        run.segment(position).epoch != epoch:
                    arrival.causes.add(4)
                    run.late.append(arrival)
                    continue
                run.candidates[position].append(arrival)

    def stream_pass(self):
        # A packet that may lose its slot leaves a hole that holds the packets
        # behind it longer, so the risks grow until no further packet is
        # flagged. The first packet truly refused is flagged by then, because
        # its bound counts every refusal before it.
        self.slot_risks = set()
        self.slot_sure = set()
        for _ in range(SLOT_ROUNDS):
            self.stream_pass_once()
            risks = self.slot_pressure() | self.slot_risks
            if risks == self.slot_risks:
                break
            self.slot_risks = risks
        else:
            self.slot_unsettled = True
            return
        # Refusals that the surely held slots force. They only narrow the
        # entries of packets already at risk, so the risks stay as they are.
        self.slot_sure = self.slot_refusals() & self.slot_risks
        if self.slot_sure:
            self.stream_pass_once()

    def stream_pass_once(self):
        solved_now = {}
        for period in self.periods:
            self.build_runs(period)
            for run_list in period.runs.values():
                for run in run_list:
                    run.candidates = defaultdict(list)
                    run.late = []
                    self.prepare_run(period, run)
            self.assign(period)
            arms, counts = self.port_table(period)
            context = (tuple(period.g_history), tuple(period.timeouts), tuple(period.enables),
                       period.end, tuple(arms), tuple(counts))
            for stream in sorted(period.runs):
                for run in period.runs[stream]:
                    key = (context, self.run_key(run))
                    solved = self.solved.get(key)
                    if solved is None:
                        self.solve_run(period, run)
                    else:
                        self.reuse_run(run, solved)
                    solved_now[key] = run
        self.solved = solved_now

    def run_key(self, run):
        """Everything the walk of a run reads, so that an unchanged run of a
        later pass takes the result of an earlier one."""
        segments = tuple((seg.start, seg.epoch, seg.source, seg.group, seg.port, seg.dest,
                          seg.alternatives) for seg in run.segments)
        flushes = tuple((f.time, f.point_lo, f.point_hi, f.detach_boundary)
                        for f in run.flushes)
        risks = self.slot_risks
        sure = self.slot_sure
        candidates = tuple((position, tuple((a.packet.index, a.packet.index in risks,
                                             a.packet.index in sure)
                                            for a in items))
                           for position, items in sorted(run.candidates.items()))
        return (run.stream, run.arm, run.start, run.end, run.end_alternatives, segments,
                tuple(sorted(run.config.items())), flushes, candidates)

    def reuse_run(self, run, solved):
        for items in run.candidates.values():
            items.sort(key=lambda a: (a.c_lo, a.packet.index))
            for arrival in items:
                arrival.slot_risk = arrival.packet.index in self.slot_risks
                arrival.slot_sure = arrival.packet.index in self.slot_sure
        for arrival, overrun in solved.overruns:
            arrival.overrun = overrun
        run.entries = solved.entries
        for entry in run.entries:
            entry.run = run
        run.rel_lo, run.rel_hi, run.dec_lo = solved.rel_lo, solved.rel_hi, solved.dec_lo
        run.rel_lo_own, run.forces = solved.rel_lo_own, solved.forces
        run.overruns = solved.overruns

    def prepare_run(self, period, run):
        run.g_index = bisect.bisect_left(period.g_starts, run.arm - APB_EFFECT)
        falls = [i for i in period.g_falls if i > run.g_index]
        run.g_end = falls[0] if falls else len(period.g_values)
        run.flushes = [f for f in period.flushes if f.stream == run.stream and
                       run.arm <= f.time and f.time <= self.run_detach_time(period, run)]
        for f in run.flushes:
            f.run = run

    def run_detach_time(self, period, run):
        later = [other.arm for other in period.runs[run.stream] if other.arm > run.arm]
        return min(later) if later else INFINITY

    # Decision window of one position ---------------------------------------
    def expiry(self, period, run, position):
        target = position + run.config["lag"]
        index = bisect.bisect_left(period.g_values, target, run.g_index, run.g_end)
        if index >= run.g_end:
            return INFINITY, INFINITY
        t_lo, t_hi, _ = period.g_history[index]
        tick = run.config["tick"]
        timeouts = period.timeouts
        current = timeouts[0][1]
        for t, value in timeouts:
            if t <= t_lo:
                current = value
        low = high = current
        if len(timeouts) > 1:
            # A write before the latest decision may move it, a later one cannot
            for t, value in timeouts:
                if t_lo < t <= t_hi + high * tick + DECISION_SLACK:
                    low = min(low, value)
                    high = max(high, value)
        return t_lo + low * tick, t_hi + high * tick + DECISION_SLACK

    # Output timing bounds ------------------------------------------------------
    def out_time(self, port, time, work):
        """Cycle by which work cycles of a ready output have passed after time."""
        if time == INFINITY:
            return INFINITY
        current = time
        for start, end, bits in self.blocked[port]:
            if end <= current:
                continue
            if start >= current + work:
                break
            if start > current:
                work -= start - current
                current = start
            if bits is None:
                current = end
                if current == INFINITY:
                    return INFINITY
                continue
            done = pattern_advance(bits, start, current, work)
            if done <= end:
                return done
            work -= pattern_ready(bits, start, end) - pattern_ready(bits, start, current)
            current = end
        return current + work

    def enabled(self, period, port, t_lo, t_hi):
        """True, False or None (either) for the enable of port over [t_lo, t_hi]."""
        states = set()
        value = period.enables[0][1]
        for t, v in period.enables:
            if t + APB_EFFECT < t_lo:
                value = v
        states.add(value >> port & 1)
        for t, v in period.enables:
            if t_lo <= t + APB_EFFECT and t <= t_hi:
                states.add(v >> port & 1)
        if len(states) > 1:
            return None
        return bool(states.pop())

    def round_cycles(self, run, port, time):
        beats = 1 + SIZE_BYTES[run.config["size"]] // 32
        return self.port_streams(run.period, port, time, beats) * beats + RELEASE_PIPE

    def port_streams(self, period, port, time, beats):
        """Streams that may be routed to port during the round from time: those
        of the old and new copies of every commit in force in that round."""
        arms, counts = self.port_table(period)
        index = max(0, bisect.bisect_right(arms, time) - 1)
        best = counts[index][port]
        horizon = time + NUM_STREAMS * beats + RELEASE_PIPE
        index += 1
        while index < len(arms) and arms[index] <= horizon:
            best = max(best, counts[index][port])
            index += 1
        return max(1, best)

    def port_table(self, period):
        table = period.port_cache
        if table is None:
            def count(routes):
                return tuple(len({k for k, route in routes if route[2] == p})
                             for p in range(NUM_PORTS))

            arms, counts = [period.start], [(0,) * NUM_PORTS]
            commits = period.commits
            for number, c in enumerate(commits):
                arms.append(c.arm)
                counts.append(count(list(c.old_map.items()) + list(c.new_map.items())))
                # Once the commit is surely done only the new copy routes
                following = commits[number + 1].arm if number + 1 < len(commits) else INFINITY
                if c.done_hi < following:
                    arms.append(c.done_hi)
                    counts.append(count(list(c.new_map.items())))
            table = period.port_cache = (arms, counts)
        return table

    # Walk of one run -----------------------------------------------------------
    def solve_run(self, period, run):
        candidates = run.candidates
        for position in candidates:
            candidates[position].sort(key=lambda a: (a.c_lo, a.packet.index))
        for arrival in (a for items in candidates.values() for a in items):
            arrival.slot_risk = arrival.packet.index in self.slot_risks
            arrival.slot_sure = arrival.packet.index in self.slot_sure
        forces = []
        run.entries, run.rel_lo, run.rel_hi, run.dec_lo = [], [], [], []
        run.rel_lo_own = []
        run.cache = {}
        self.walk(period, run, forces)
        # Overruns in commit order: each is judged against the releases that
        # the earlier ones allow, because its own force acts only after it.
        # A packet without a slot commits too and forces in the same way.
        ordered = sorted((a for position, items in candidates.items() for a in items
                          if not a.framing and position - run.start >= WINDOW),
                         key=lambda a: a.c_lo)
        for arrival in ordered:
            limit = arrival.position - WINDOW
            index = limit - run.start
            if index >= len(run.rel_lo):
                certain, possible = True, True
            else:
                # NE at the commit lies in [NE_lo(c_lo), NE_hi(c_hi)]
                certain = run.rel_lo[index] > arrival.c_hi
                possible = run.rel_hi[index] > arrival.c_lo
            if not possible:
                continue
            arrival.overrun = "certain" if certain else "possible"
            forces.append((arrival.c_lo, arrival.c_hi, arrival.position + 1, certain))
            # Walk again from the first position whose decision moves
            first = None
            for index in range(min(arrival.position + 1 - run.start, len(run.dec_lo))):
                if arrival.c_lo < run.dec_lo[index]:
                    first = index
                    break
            if first is None:
                first = len(run.dec_lo)
            self.walk(period, run, forces, first)
        run.forces = forces
        run.overruns = [(a, a.overrun) for items in candidates.values() for a in items
                        if a.overrun is not None]

    def walk(self, period, run, forces, first=0):
        """Entries and release windows of the run from index first on."""
        config = run.config
        beats = 1 + SIZE_BYTES[config["size"]] // 32
        candidates = run.candidates
        del run.entries[first:]
        del run.rel_lo[first:]
        del run.rel_hi[first:]
        del run.dec_lo[first:]
        del run.rel_lo_own[first:]
        last = max(list(candidates) + [run.start - 1])
        if run.g_end > run.g_index:
            last = max(last, period.g_values[run.g_end - 1] - config["lag"])
        for f in run.flushes:
            if f.point_hi is not None and f.point_hi != INFINITY:
                last = max(last, f.point_hi - 1)
            elif f.detach_boundary is not None:
                last = max(last, f.detach_boundary - 1)
        if run.end != INFINITY:
            last = min(last, run.end)
        reset_end = period.end
        rel_lo_prev = run.rel_lo[first - 1] if first else run.arm
        rel_hi_prev = run.rel_hi[first - 1] if first else run.arm
        rel_lo_own_prev = run.rel_lo_own[first - 1] if first else run.arm

        # Forces by point, with the earliest and certain-latest step of those above
        ordered = sorted(forces, key=lambda f: f[2])
        points = [f[2] for f in ordered]
        force_lo = [INFINITY] * (len(ordered) + 1)
        force_hi = [INFINITY] * (len(ordered) + 1)
        for i in range(len(ordered) - 1, -1, -1):
            f_lo, f_hi, _, certain = ordered[i]
            force_lo[i] = min(force_lo[i + 1], f_lo)
            force_hi[i] = min(force_hi[i + 1], f_hi + DECISION_PIPE if certain else INFINITY)
        flushes = []
        for f in run.flushes:
            point_lo = f.point_lo if f.point_lo is not None else run.start
            point_hi = f.point_hi if f.point_hi is not None else INFINITY
            if f.detach_boundary is not None:
                point_lo = max(point_lo, f.detach_boundary)
            flushes.append((f.time, point_lo, point_hi))
        cache = run.cache
        position = run.start + first
        while position <= last:
            fixed = cache.get(position)
            if fixed is None:
                segment = run.segment(position)
                fixed = (segment, segment.port, self.expiry(period, run, position))
                cache[position] = fixed
            segment, port, (dec_lo, dec_hi) = fixed
            sections = []
            if points:
                i = bisect.bisect_right(points, position)
                if force_lo[i] < dec_lo:
                    dec_lo = force_lo[i]
                if force_hi[i] < dec_hi:
                    dec_hi = force_hi[i]
            dec_lo_own = dec_lo
            for time, point_lo, point_hi in flushes:
                if position < point_hi and time < dec_lo:
                    dec_lo = time
                if position < point_lo:
                    dec_hi = min(dec_hi, time + APB_EFFECT + DECISION_PIPE)
            run.dec_lo.append(dec_lo)
            items = candidates.get(position, ())
            possible = [a for a in items if not a.framing and a.overrun != "certain"
                        and a.c_lo < dec_hi]
            # The arrival surely committed first and before any decision is
            # held, or without a slot marks the position refused, and every
            # other arrival is then a duplicate
            first_in = None
            for a in possible:
                if a.c_hi < dec_lo and a.overrun is None and \
                        not any(b is not a and b.c_lo <= a.c_hi for b in possible):
                    first_in = a
                    break
            holder = first_in if first_in is not None and not first_in.slot_risk else None
            if holder is not None:
                choices = [holder]
                fill = False
            elif first_in is not None and first_in.slot_sure:
                choices = []
                fill = True
            elif first_in is not None:
                choices = [first_in]
                fill = True
                sections.append(SECTION_REFUSED)
            else:
                choices = possible
                fill = dec_lo != INFINITY or any(a.slot_risk for a in possible)
                if possible and dec_lo != INFINITY:
                    sections.append(SECTION_DECISION)
                if len(possible) > 1:
                    sections.append(SECTION_DUPLICATE)
                if any(a.slot_risk for a in possible):
                    sections.append(SECTION_REFUSED)
                if any(a.overrun for a in possible):
                    sections.append(SECTION_OVERRUN)
            if not choices and not fill:
                break
            releasable_lo = min([a.c_lo for a in choices + [first_in] if a is not None] +
                                [dec_lo])
            releasable_hi = first_in.c_hi if first_in is not None else dec_hi
            rel_lo = max(rel_lo_prev, releasable_lo)
            # Earliest release without any flush, for the flush point of the next pass
            rel_lo_own = max(rel_lo_own_prev, min([a.c_lo for a in choices + [first_in]
                                                   if a is not None] + [dec_lo_own]))
            run.rel_lo_own.append(rel_lo_own)
            rel_lo_own_prev = rel_lo_own
            start_hi = max(rel_hi_prev, releasable_hi)
            rel_hi = INFINITY if start_hi == INFINITY else \
                self.out_time(port, start_hi, self.round_cycles(run, port, start_hi))
            present_hi = self.out_time(port, rel_hi, PRESENT_MAX)
            run.rel_lo.append(rel_lo)
            run.rel_hi.append(rel_hi)
            rel_lo_prev, rel_hi_prev = rel_lo, rel_hi

            # Sent, discarded at a disabled output, lost in a reset, or not yet out
            absent = []
            enabled = self.enabled(period, port, rel_lo, present_hi)
            if enabled is None:
                absent.append("discarded")
                sections.append(SECTION_DISABLE)
            elif not enabled:
                absent.append("discarded")
            if reset_end != INFINITY and present_hi >= reset_end:
                absent.append("lost in a reset")
                sections.append(SECTION_RESET)
            if present_hi + beats >= self.end_cycle:
                absent.append("not sent by the end of the log")
                sections.append(SECTION_END)
            if position in run.end_alternatives or \
                    any(position < b for b in segment.alternatives if segment is run.segments[0]):
                absent.append("outside the stream for another boundary")
                sections.append(SECTION_BOUNDARY)
            sure_absent = (enabled is False) or rel_lo >= reset_end or rel_lo >= self.end_cycle
            outcomes = []
            if not sure_absent:
                segments = [segment]
                if segment.alternatives and segment is not run.segments[0] and \
                        any(position < b for b in segment.alternatives):
                    segments.append(run.segments[run.segments.index(segment) - 1])
                    sections.append(SECTION_BOUNDARY)
                for seg in segments:
                    for a in choices:
                        outcomes.append(("real", seg, a))
                    if fill:
                        outcomes.append(("fill", seg, None))
            if absent or sure_absent:
                reason = "discarded" if enabled is False else \
                    ("; ".join(absent) if absent else "lost in a reset or after the log")
                outcomes.append(("absent", segment, reason))
            run.entries.append(Entry(run, position, outcomes, sorted(set(sections))))
            position += 1

    # -------------------------------------------------------------------------
    # Feedback between passes: commit and flush ends, slot pressure
    # -------------------------------------------------------------------------
    def release_window(self, run, position):
        index = position - run.start
        if index < 0:
            return run.arm, run.arm
        if index >= len(run.rel_lo):
            return (run.rel_lo[-1] if run.rel_lo else run.arm), INFINITY
        return run.rel_lo[index], run.rel_hi[index]

    def run_at(self, period, stream, time):
        found = None
        for run in period.runs.get(stream, []):
            if run.arm <= time:
                found = run
        return found

    def feedback(self):
        commits = {}
        flushes = {}
        for period in self.periods:
            for c in period.commits:
                if not c.old_map:
                    continue
                low, high = c.arm, c.arm + APB_EFFECT
                boundary = max((c.boundary,) + c.alternatives)
                for stream in c.old_map:
                    run = self.run_at(period, stream, c.arm)
                    if run is None:
                        continue
                    rel_lo, rel_hi = self.release_window(run, boundary - 1)
                    low = max(low, rel_lo)
                    high = max(high, rel_hi)
                commits[c.key] = (low, high + COPY_CYCLES * c.dirty + RELEASE_PIPE)
            for f in period.flushes:
                run = f.run
                if run is None:
                    flushes[f.key] = (None, None, f.time, f.time + APB_EFFECT)
                    continue
                step_lo, step_hi = f.time, f.time + APB_EFFECT
                ne_lo = run.start + bisect.bisect_right(run.rel_hi, step_lo)
                ne_hi = run.start + bisect.bisect_right(run.rel_lo_own, step_hi)
                held_lo = run.start - 1
                held_hi = run.start - 1
                for position, items in run.candidates.items():
                    for a in items:
                        if a.framing or a.overrun == "certain":
                            continue
                        if a.c_lo <= step_hi:
                            held_hi = max(held_hi, position)
                        if a.c_hi < step_lo and not a.slot_risk and a.overrun is None:
                            entry = self.entry_of(run, position)
                            if entry is not None and all(kind != "fill" for kind, _, _ in
                                                         entry.outcomes):
                                held_lo = max(held_lo, position)
                point_lo = max(ne_lo, held_lo + 1)
                point_hi = max(ne_hi, held_hi + 1)
                if f.detach_boundary is not None:
                    point_lo = max(point_lo, f.detach_boundary)
                    point_hi = max(point_hi, f.detach_boundary)
                done_lo = max(step_lo, self.release_window(run, point_lo - 1)[0])
                done_hi = max(step_hi, self.release_window(run, point_hi - 1)[1]) + RELEASE_PIPE
                flushes[f.key] = (point_lo, point_hi, done_lo, done_hi)
        changed = commits != self.commit_windows or flushes != self.flush_windows
        self.commit_windows = commits
        self.flush_windows = flushes
        return changed

    def entry_of(self, run, position):
        index = position - run.start
        if 0 <= index < len(run.entries):
            return run.entries[index]
        return None

    def slot_pressure(self):
        """Packets whose grant is not certain: the slots that may be held
        while they ask reach a cap or the buffer size. A request at a cap is
        refused at once, and only one that finds the buffer full waits."""
        risks = set()
        for period in self.periods:
            intervals = defaultdict(list)
            askers = []
            for stream_runs in period.runs.values():
                for run in stream_runs:
                    beats = 1 + SIZE_BYTES[run.config["size"]] // 32
                    for position, items in run.candidates.items():
                        entry = self.entry_of(run, position)
                        for a in items:
                            port = run.segment(position).port
                            held = entry is not None and any(x is a for _, _, x in entry.outcomes)
                            if held:
                                rel_hi = run.rel_hi[position - run.start]
                                end = self.out_time(port, rel_hi, PRESENT_MAX + beats) + SLOT_HOLD
                            elif entry is None and position >= run.start + len(run.entries):
                                end = INFINITY if not a.framing else a.c_hi + SLOT_HOLD
                            else:
                                end = a.c_hi + SLOT_HOLD
                            record = (a.header, end)
                            intervals[("stream", run.stream)].append(record)
                            intervals[("port", port)].append(record)
                            askers.append((a, run.stream, port))
            tables = {}
            for key, records in intervals.items():
                tables[key] = (sorted(r[0] for r in records), sorted(r[1] for r in records))

            def overlapping(key, low, high):
                starts, ends = tables[key]
                return bisect.bisect_right(starts, high) - bisect.bisect_left(ends, low)

            # Keys whose records never reach the smallest cap need no check per packet
            reach = LOOKUP_MAX + GRANT_CYCLES
            crowded = {key for key, records in intervals.items()
                       if peak([(start - reach, end - LOOKUP_MIN) for start, end in records]) >
                       min(v for _, v in period.caps[REG_STREAM_CAP if key[0] == "stream"
                                                     else REG_OUTPUT_CAP])}
            port_peaks = [peak([(start - reach, end - LOOKUP_MIN) for start, end in records])
                          for key, records in intervals.items() if key[0] == "port"]
            output_cap_max = max(v for _, v in period.caps[REG_OUTPUT_CAP])
            full = sum(min(value, output_cap_max) for value in port_peaks) > NUM_SLOTS

            for a, stream, port in askers:
                if not full and ("stream", stream) not in crowded and \
                        ("port", port) not in crowded:
                    continue
                # A request meets at most three others in the round-robin, so a
                # slot free under both caps when it asks is granted at once
                low, high = a.l_lo, a.l_hi + GRANT_CYCLES
                stream_cap = self.cap_min(period, REG_STREAM_CAP, low, high)
                output_cap = self.cap_min(period, REG_OUTPUT_CAP, low, high)
                # Each count includes the packet itself
                # A port holds no more than its cap, whatever asks for it
                held = sum(min(overlapping(("port", other), low, high), output_cap)
                           for other in range(NUM_PORTS) if ("port", other) in tables)
                if overlapping(("stream", stream), low, high) > stream_cap or \
                        overlapping(("port", port), low, high) > output_cap or \
                        held > NUM_SLOTS:
                    risks.add(a.packet.index)
        return risks

    def slot_refusals(self):
        """Packets surely refused a slot: the slots surely held at their
        stream or their output stay at the cap through their request window,
        or those of the whole buffer stay at its size through their
        admission bound. A packet surely held with a slot keeps it at least
        from its latest commit to its earliest release."""
        sure = set()
        for period in self.periods:
            spans = defaultdict(list)
            askers = []
            for stream_runs in period.runs.values():
                for run in stream_runs:
                    single = len(run.segments) == 1
                    for position, items in run.candidates.items():
                        entry = self.entry_of(run, position)
                        port = run.segment(position).port
                        for a in items:
                            if a.framing:
                                continue
                            if a.slot_risk:
                                if single:
                                    askers.append((a, run.stream, port))
                                continue
                            if entry is None:
                                continue
                            shown = [(kind, segment, x) for kind, segment, x in entry.outcomes
                                     if kind != "absent"]
                            if not shown or any(kind != "real" or x is not a or
                                                segment.port != port
                                                for kind, segment, x in shown):
                                continue
                            low = a.c_hi
                            high = min(run.rel_lo[position - run.start], period.end)
                            if high > low:
                                for key in (("stream", run.stream), ("port", port), ("all",)):
                                    spans[key].append((low, high))
            steps = {key: held_steps(value) for key, value in spans.items()}
            for a, stream, port in askers:
                low, high = a.l_lo, a.l_hi + GRANT_CYCLES
                admit_end = a.header + self.cap_peak(period, REG_ADMIT, a.header, a.header) + \
                    GRANT_CYCLES
                bounds = ((("stream", stream), self.cap_peak(period, REG_STREAM_CAP, low, high),
                           high),
                          (("port", port), self.cap_peak(period, REG_OUTPUT_CAP, low, high), high),
                          (("all",), NUM_SLOTS, admit_end))
                if any(key in steps and held_min(steps[key], low, end) >= cap
                       for key, cap, end in bounds):
                    sure.add(a.packet.index)
        return sure

    def cap_peak(self, period, register, low, high):
        """Largest value of a register from low to high."""
        history = period.caps[register]
        value = history[0][1]
        for t, v in history:
            if t <= low:
                value = v
        best = value
        for t, v in history:
            if low < t <= high:
                best = max(best, v)
        return best

    def cap_min(self, period, register, low, high):
        history = period.caps[register]
        value = history[0][1]
        for t, v in history:
            if t <= low:
                value = v
        best = value
        for t, v in history:
            if low < t <= high:
                best = min(best, v)
        return best

    def cap_max(self, period, register, time):
        history = period.caps[register]
        value = history[0][1]
        for t, v in history:
            if t <= time:
                value = v
        return value

    # -------------------------------------------------------------------------
    # Entry point
    # -------------------------------------------------------------------------
    def run(self):
        self.setup()
        slots = None
        for iteration in range(ITERATIONS):
            self.control_pass()
            self.apply_configs()
            # The slot bound waits until the windows of commits and flushes settle
            if slots is None:
                slots = not any(period.flushes or any(c.old_map for c in period.commits)
                                for period in self.periods)
            self.slot_unsettled = False
            if slots:
                self.stream_pass()
            else:
                self.slot_risks = set()
                self.stream_pass_once()
            self.iterations = iteration + 1
            if not self.feedback():
                if slots:
                    break
                slots = True
        else:
            self.problems.append(f"the model did not settle in {ITERATIONS} iterations")
        if self.slot_unsettled:
            self.problems.append(f"the slot bound did not settle in {SLOT_ROUNDS} rounds")
        self.entries = [entry for period in self.periods for stream in sorted(period.runs)
                        for run in period.runs[stream] for entry in run.entries]
        return self

    def apply_configs(self):
        """The locked registers in force at each arm, taken from a replay of
        the accepted register writes."""
        configs = {}
        for period in self.periods:
            regs = dict(RESET_VALUES)
            writes = sorted((record.cycle, record.line, address, data, strobe)
                            for record, _, address, data, strobe in self.apb_pairs
                            if record.write and period.start <= record.cycle < period.end
                            and address in (REG_RUN, REG_TICK, REG_LAG))
            for c in period.commits:
                for cycle, line, address, data, strobe in writes:
                    if cycle <= c.arm and self.apb_expect.get(line, ({1},))[0] == {0}:
                        regs[address] = merge_strobes(regs[address], data, strobe) & \
                            FIELD_MASKS[address]
                configs[c.key] = {"size": regs[REG_RUN] & 3, "version": regs[REG_RUN] >> 8 & 0xFF,
                                  "lag": regs[REG_LAG], "tick": regs[REG_TICK]}
                c.config = configs[c.key]
        return configs

# -----------------------------------------------------------------------------
# Expected list
# -----------------------------------------------------------------------------
def expected_header(entry, kind, segment, arrival):
    config = entry.run.config
    flags = arrival.packet.flags if kind == "real" else 0
    return output_header(config["version"], segment.source, segment.group, config["size"],
                         entry.position & MASK32, flags, kind == "fill", segment.dest,
                         segment.epoch)


def expected_crc(entry, kind, arrival):
    if kind == "real":
        return payload_crc(arrival.packet.seed, arrival.packet.size_code)
    return fill_crc(entry.run.config["size"])


def outcome_text(entry, outcome):
    kind, segment, item = outcome
    if kind == "absent":
        return f"absent ({item})"
    flags = item.packet.flags if kind == "real" else 0
    text = (f"{kind} dest {segment.dest:#06x} epoch {segment.epoch} src {segment.source} "
            f"grp {segment.group} flags {flags:#04x} crc {expected_crc(entry, kind, item):08x}")
    if kind == "real":
        text += f" pkt {item.packet.index} line {item.packet.line}"
    if segment.port != entry.run.segment(entry.position).port:
        text += f" on output {segment.port}"
    return text


def entry_text(entry):
    run = entry.run
    head = (f"{run.segment(entry.position).port} {run.stream:2d} {entry.position & MASK32:#010x} ")
    body = " | ".join(outcome_text(entry, outcome) for outcome in entry.outcomes)
    if entry.open:
        return head + "open " + body + " ; " + ", ".join(entry.sections or ["section 17"])
    return head + body


def arrival_causes(predictor):
    """Expected classification of every input packet, as a set of names."""
    result = {}
    for arrival in predictor.arrivals:
        causes = set(arrival.causes)
        names = set()
        run = arrival.run
        if run is not None and arrival.position is not None and 4 not in causes:
            entry = predictor.entry_of(run, arrival.position) \
                if run.start <= arrival.position else None
            held = entry is not None and any(x is arrival for _, _, x in entry.outcomes)
            only = held and all(x is arrival for kind, _, x in entry.outcomes if kind != "absent")
            if arrival.framing:
                names.add("malformed")
                # The slot grant is judged before framing
                if arrival.slot_risk:
                    names.add("no slot")
            else:
                if held:
                    names.add("held")
                if not only:
                    names.update(("late", "duplicate"))
                if arrival.overrun:
                    names.add("overrun")
                if arrival.slot_risk:
                    names.add("no slot")
        names.update(CAUSE_NAMES[c] for c in causes)
        if not names:
            names.add("unrouted")
        result[arrival.packet.index] = names
    return result


def write_expected(predictor, path, test):
    lines = [f"# Expected output packets of {test}, predicted from the stimulus",
             "# port stream seq outcome dest epoch src grp flags crc",
             "# an open entry lists every allowed outcome and the sections that allow them"]
    by_port = defaultdict(list)
    for entry in predictor.entries:
        by_port[entry.run.segment(entry.position).port].append(entry)
    for port in range(NUM_PORTS):
        lines.append(f"output {port}")
        for entry in by_port.get(port, []):
            lines.append(entry_text(entry))
    lines.append("inputs")
    for index, names in sorted(arrival_causes(predictor).items()):
        lines.append(f"in {index} {'|'.join(sorted(names))}")
    Path(path).write_text("\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Compare: observed packets against the expected list
# -----------------------------------------------------------------------------
def match_outcome(entry, outcome, output):
    kind, segment, arrival = outcome
    if kind == "absent":
        return False
    if segment.port != output.port:
        return False
    if output.header != expected_header(entry, kind, segment, arrival):
        return False
    beats = 1 + SIZE_BYTES[entry.run.config["size"]] // 32
    if output.cut:
        return output.beats <= beats
    return output.beats == beats and output.crc == expected_crc(entry, kind, arrival)


def compare(predictor, log, results, limit=10):
    index = defaultdict(list)
    loose = defaultdict(list)
    for entry in predictor.entries:
        period = entry.run.period.index
        seq = entry.position & MASK32
        for kind, segment, _ in entry.outcomes:
            if kind == "absent":
                continue
            key = (period, segment.port, segment.source, segment.group, seq)
            if entry not in index[key]:
                index[key].append(entry)
            loose[(period, segment.source, segment.group, seq)].append(entry)
    seen = {}
    unexpected = []
    for output in log.outputs:
        period = predictor.period_of(output.first).index
        key = (period, output.port, output.source, output.group, output.seq)
        entries = index.get(key)
        if not entries:
            unexpected.append(output)
            continue
        chosen, matched = entries[0], False
        for entry in entries:
            if any(match_outcome(entry, outcome, output) for outcome in entry.outcomes):
                chosen, matched = entry, True
                break
        seen.setdefault(id(chosen), []).append((output, matched))

    mismatches = defaultdict(list)
    missing = defaultdict(list)
    twice = []
    for entry in predictor.entries:
        port = entry.run.segment(entry.position).port
        outputs = seen.get(id(entry), [])
        if len(outputs) > 1:
            twice.append((entry, [output for output, _ in outputs]))
        if not outputs:
            if any(kind == "absent" for kind, _, _ in entry.outcomes):
                results.passed += 1
            else:
                missing[port].append(entry)
            continue
        output, matched = outputs[0]
        if matched:
            results.passed += 1
        else:
            mismatches[port].append((entry, output))

    for port in range(NUM_PORTS):
        if mismatches[port]:
            entry, output = mismatches[port][0]
            shown = [o for o in entry.outcomes if o[0] != "absent"]
            diff = ""
            if shown:
                kind, segment, arrival = shown[0]
                diff = header_diff(expected_header(entry, kind, segment, arrival), output.header)
                if not diff and output.crc != expected_crc(entry, kind, arrival):
                    diff = (f"payload crc expected {expected_crc(entry, kind, arrival):08x} "
                            f"seen {output.crc:08x}")
            results.fail(f"predict: output {port}: {len(mismatches[port])} packets differ from "
                         f"the expected list; first: stream {entry.run.stream} seq "
                         f"{entry.position & MASK32:#x}, expected [{entry_text(entry)}], seen "
                         f"{output.name()} ({diff or 'beats differ'})")
        if missing[port]:
            entry = missing[port][0]
            results.fail(f"predict: output {port}: {len(missing[port])} expected packets never "
                         f"came; first: [{entry_text(entry)}]")
    for entry, outputs in twice[:limit]:
        results.fail(f"predict: stream {entry.run.stream} seq {entry.position & MASK32:#x} sent "
                     f"{len(outputs)} times: " + "; ".join(o.name() for o in outputs))
    if unexpected:
        output = unexpected[0]
        period = predictor.period_of(output.first).index
        others = loose.get((period, output.source, output.group, output.seq), [])
        hint = f"; expected as [{entry_text(others[0])}]" if others else ""
        results.fail(f"predict: {len(unexpected)} observed packets not in the expected list; "
                     f"first: {output.name()}{hint}")
    if not unexpected:
        results.passed += 1

    # pslverr of every APB access
    wrong = []
    for record, command, address, _, _ in predictor.apb_pairs:
        allowed, reason = predictor.apb_expect.get(record.line, (None, ""))
        if allowed is None:
            continue
        if record.error in allowed:
            results.passed += 1
        else:
            wrong.append((record, command, allowed, reason))
    for record, command, allowed, reason in wrong[:limit]:
        results.fail(f"predict: APB {'write' if record.write else 'read'} {record.address:#06x} "
                     f"at cycle {record.cycle} (stimulus line {command.line}): pslverr "
                     f"{record.error}, expected {'/'.join(str(v) for v in sorted(allowed))} "
                     f"({reason})")
    for problem in predictor.problems[:limit]:
        results.fail(f"predict: {problem}")


def predict_and_compare(commands, packets, log, log_path, results, test):
    """Predict the expected list, write expected.txt beside the log and
    compare the observed packets with it."""
    predictor = Predictor(commands, packets, log).run()
    precompute_crcs((a.packet.seed, a.packet.size_code) for a in predictor.arrivals
                    if not a.packet.header_fault)
    write_expected(predictor, Path(log_path).parent / "expected.txt", test)
    opened = sum(1 for entry in predictor.entries if entry.open)
    apb_open = sum(1 for allowed, _ in predictor.apb_expect.values() if len(allowed) > 1)
    print(f"predict: {len(predictor.entries)} entries, {opened} open; "
          f"{len(predictor.apb_expect)} APB accesses, {apb_open} open; "
          f"{predictor.iterations} iterations")
    compare(predictor, log, results)
    return predictor
