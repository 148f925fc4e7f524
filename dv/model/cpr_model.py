# =============================================================================
# cpr_model.py : transaction-level reference model of Campobasso-PR
# =============================================================================

import bisect
from collections import defaultdict
from operator import itemgetter
from dataclasses import dataclass, field

from cpr_packet import (MASK32, SIZE_BYTES, fill_crc, header_diff, header_words,
                        output_header, payload_word, precompute_crcs, signed32, unwrap)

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
ID_VALUE       = 0x43505201

REG_ID, REG_RUN, REG_TICK, REG_LAG = 0x000, 0x004, 0x008, 0x00C
REG_TIMEOUT, REG_JUMP, REG_ADMIT = 0x010, 0x014, 0x018
REG_STREAM_CAP, REG_OUTPUT_CAP, REG_STALL_LIMIT, REG_OUTPUT_EN = 0x01C, 0x020, 0x024, 0x028
REG_BOUNDARY, REG_COMMAND = 0x030, 0x034
REG_STATUS, REG_STATION_SEQ, REG_ARMED_BOUNDARY = 0x040, 0x044, 0x048
REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_OUTPUT_STALL = 0x050, 0x054, 0x058
REG_COUNTER = 0x080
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
LOCKED = (REG_RUN, REG_TICK, REG_LAG)
ENTRY_MASK = 0xBF03FFFF

# Counter numbers, which are also the drop causes of a packet
MALFORMED, UNROUTED, SEQ_ERROR, NO_SLOT, LATE, DUPLICATE, OVERRUN = range(7)
FILLS, DISCARDED, LATE_COMMITS, REFUSED, FLUSHES = range(7, 12)
COUNTER_NAMES = ["malformed", "unrouted", "sequence error", "no slot", "late", "duplicate",
                 "overrun", "fills", "discarded", "late commits", "refused commands",
                 "flushes completed"]
NUM_COUNTERS = 12

IRQ_COMMIT_DONE, IRQ_REFUSED, IRQ_LATE_COMMIT, IRQ_MALFORMED = 0, 1, 2, 3
IRQ_SEQ_ERROR, IRQ_NO_SLOT, IRQ_OVERRUN, IRQ_STALL = 4, 5, 6, 7
IRQ_OF_CAUSE = {MALFORMED: IRQ_MALFORMED, SEQ_ERROR: IRQ_SEQ_ERROR, NO_SLOT: IRQ_NO_SLOT,
                OVERRUN: IRQ_OVERRUN}

# -----------------------------------------------------------------------------
# Timing tolerances
# -----------------------------------------------------------------------------
# The specification fixes outcomes, not the cycle of every internal step, so
# each step of the model is placed in a window of cycles. An outcome whose
# timing falls inside a window is accepted either way and resolved from the
# observed log. The windows are wider than the design's budgets.
LOOKUP_MIN      = 2     # header handshake to the lookup (G update)
LOOKUP_MAX      = 24
COMMIT_MIN      = 1     # last beat handshake to the commit in the stream pipeline
COMMIT_MAX      = 24
APB_EFFECT_MAX  = 6     # completing PREADY to the effect of a command
RELEASE_LEAD    = 3     # a release precedes its first output beat by at least this
DECISION_SLACK  = 128   # fill decision after t_due + T x TICK
CLEAR_CYCLES    = 1024
CLEAR_SLACK     = 32
COPY_CYCLES     = 4     # per dirty entry, upper bound for the copy-back
RETIRE_SLACK    = 200
DRAIN_MARGIN    = 2000  # positions releasable this long before the end must be out
COUNT_SLACK     = 48    # a counted event this close to a read may or may not show
STALL_SLACK     = 8     # OUTPUT_STALL may lag the stall condition by this
PRESENT_SLACK   = 32    # a header releasable this long waits with tvalid high (target 2)
DISCARD_SLACK   = 512   # a release at a disabled output is picked within this
RELEASE_AHEAD   = 3     # packets, plus PRESENT_MAX ready cycles, a release may precede its header
PRESENT_MAX     = 40
GRANT_CYCLES    = 8     # slot request to grant while a slot is free under the caps
ADMIT_MIN       = 64    # least admission bound the ADMIT register accepts
STAGED_BEATS    = 16    # payload beats an input takes before it waits for a slot
HOLD_SLACK      = 8     # end of a wait to tready high again
FORCE_STEP      = 8     # overrun commit to the decision of the positions below F


# -----------------------------------------------------------------------------
# Result collection
# -----------------------------------------------------------------------------
class Results:

    def __init__(self):
        self.passed = 0
        self.failures = []
        self.notes = []
        self.measures = {}

    def check(self, condition, message):
        """message may be a callable, built only on failure."""
        if condition:
            self.passed += 1
        else:
            self.failures.append(message() if callable(message) else message)
        return condition

    def fail(self, message):
        self.failures.append(message)

    def note(self, message):
        self.notes.append(message)


# -----------------------------------------------------------------------------
# Output tready of the testbench
# -----------------------------------------------------------------------------
def random_start(seed):
    """First state of a random tready, as the testbench seeds it."""
    x = payload_word(seed & MASK32, MASK32)
    return x if x else 1


def stimulus_number(text):
    """Decimal or 0x hexadecimal, as the testbench reads numbers."""
    return int(text, 16) if text.lower().startswith("0x") else int(text, 10)


def next_random(x):
    x ^= (x << 13) & MASK32
    x ^= x >> 17
    x ^= (x << 5) & MASK32
    return x


class ReadyPattern:
    """tready of every output, cycle by cycle, from the ready commands. A
    command at time t sets tready from cycle t. Each output keeps its low
    cycles as sorted, disjoint runs (first, last)."""

    def __init__(self, commands, horizon):
        end = min([c.time for c in commands if c.kind == "end"] + [INFINITY])
        ready = [c for c in commands if c.kind == "ready" and c.time <= end]
        ready.sort(key=lambda c: c.time)
        self.horizon = horizon
        self.modes = {port: [] for port in range(NUM_PORTS)}
        for command in ready:
            port = stimulus_number(command.args[0])
            self.modes[port].append((command.time, command.args[1]))
        self.low = {}
        self.low_firsts = {}
        self.low_before = {}
        for port in range(NUM_PORTS):
            runs = self.make_runs(self.modes[port])
            self.low[port] = runs
            self.low_firsts[port] = [first for first, _ in runs]
            total = 0
            before = []
            for first, last in runs:
                before.append(total)
                total += last - first + 1
            self.low_before[port] = before

    def make_runs(self, modes):
        runs = []

        def add(first, last):
            if runs and runs[-1][1] == first - 1:
                runs[-1] = (runs[-1][0], last)
            else:
                runs.append((first, last))

        for index, (start, mode) in enumerate(modes):
            stop = modes[index + 1][0] if index + 1 < len(modes) else self.horizon
            stop = min(stop, self.horizon)
            if stop <= start:
                continue
            parts = mode.split(":")
            if parts[0] == "on":
                continue
            if parts[0] == "off":
                add(start, stop - 1)
            elif parts[0] == "random":
                percent = stimulus_number(parts[1])
                state = random_start(stimulus_number(parts[2]))
                for cycle in range(start, stop):
                    state = next_random(state)
                    if state % 100 >= percent:
                        add(cycle, cycle)
            elif parts[0] == "pattern":
                bits = parts[1]
                for cycle in range(start, stop):
                    if bits[(cycle - start) % len(bits)] == "0":
                        add(cycle, cycle)
            else:
                raise ValueError(f"unknown ready mode {mode}")
        return runs

    def is_high(self, port, cycle):
        index = bisect.bisect_right(self.low_firsts[port], cycle) - 1
        return index < 0 or self.low[port][index][1] < cycle

    def low_count(self, port, first, last):
        """Low cycles in first..last."""
        return self.low_through(port, last) - self.low_through(port, first - 1)

    def low_through(self, port, cycle):
        index = bisect.bisect_right(self.low_firsts[port], cycle) - 1
        if index < 0:
            return 0
        run_first, run_last = self.low[port][index]
        return self.low_before[port][index] + min(cycle, run_last) - run_first + 1


# -----------------------------------------------------------------------------
# Model records
# -----------------------------------------------------------------------------
@dataclass
class Commit:
    period: int
    arm: int
    boundary: int
    boundary_u: int
    epoch: int
    rebase: bool
    late: bool
    snapshot: list
    old_active: list
    dirty: int
    active_streams: set
    done_lo: int = 0
    done_hi: float = INFINITY
    done: bool = False


@dataclass
class Segment:
    start: int            # first position (unbounded integer)
    epoch: int
    source: int
    group: int
    port: int
    dest: int


@dataclass
class Run:
    period: int
    stream: int
    arm: int
    start: int
    segments: list
    config: dict = field(default_factory=dict)
    end: float = INFINITY      # last position
    detach_arm: float = INFINITY
    packets: list = field(default_factory=list)
    outputs: dict = field(default_factory=dict)

    def segment(self, position):
        """The last segment in list order that starts at or below position."""
        if len(self.segments) != getattr(self, "_indexed", 0):
            starts = [segment.start for segment in self.segments]
            self._starts = starts if starts == sorted(starts) else None
            self._indexed = len(self.segments)
        if self._starts is None:
            chosen = self.segments[0]
            for segment in self.segments:
                if position >= segment.start:
                    chosen = segment
            return chosen
        index = bisect.bisect_right(self._starts, position) - 1
        return self.segments[max(index, 0)]


@dataclass
class Period:
    index: int
    start: int
    end: float
    epochs: dict = field(default_factory=dict)   # epoch -> table snapshot
    runs: dict = field(default_factory=lambda: defaultdict(list))
    g_history: list = field(default_factory=list)  # (t_lo, t_hi, G_u)
    timeout: list = field(default_factory=list)     # (time, T)
    history: dict = field(default_factory=lambda: defaultdict(list))  # live registers
    enables: list = field(default_factory=list)     # (time, OUTPUT_EN)
    flushes: list = field(default_factory=list)     # (time, stream)
    commits: list = field(default_factory=list)
    config: dict = field(default_factory=dict)
    run_arms: dict = field(default_factory=dict)         # stream -> arms of its runs
    run_arms_sorted: dict = field(default_factory=dict)


def stream_map(table):
    result = {}
    for index, word in enumerate(table):
        if word >> 31 & 1:
            stream = (word >> 24) & 0x3F
            result[stream] = (index >> 6, index & 0x3F, (word >> 16) & 3, word & 0xFFFF)
    return result


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class Model:

    def __init__(self, commands, packets, log, results=None):
        self.commands = commands
        self.packets = packets
        self.log = log
        self.results = results or Results()
        self.periods = []
        self.apb_events = []
        self.drops = []             # (packet, causes, t_lo, t_hi)
        self.counted_events = []    # (cause, t_lo, t_hi, certain) for non-packet counters
        self.irq_events = []        # (bit, t_lo, t_hi, certain)
        self.counter_reads = []     # (period, time, counter, value)
        self.irq_reads = []
        self.irq_levels = []        # (time, IRQ_STATUS & IRQ_ENABLE, line)
        self.counter_clears = []    # (period, time, counter)
        self.irq_clears = []        # (period, time, mask)
        self.output_owner = {}      # id(output) -> (run, position)
        self.fill_records = []      # (run, position, output, dec_lo, dec_hi)
        self.discards = []          # (run, position, rel_lo)
        self.pending = []           # held when the log ends or lost in a reset
        self.stall_reads = []       # (period, time, OUTPUT_STALL, line)
        self.stalls = {}            # port -> (certain, possible) lists of (first, last)
        self.stall_kinds = defaultdict(int)
        self.end_cycle = log.end

    # -------------------------------------------------------------------------
    # Entry point
    # -------------------------------------------------------------------------
    def run(self):
        r = self.results
        r.check(not self.log.unparsed, "observed log has unparsed lines: " +
                "; ".join(f"line {n}: {text!r} ({why})" for n, text, why in self.log.unparsed[:5]))
        r.check(not self.log.violations, "protocol violations in the log: " +
                "; ".join(text for _, text in self.log.violations[:5]))
        if not r.check(self.end_cycle is not None, "observed log has no end line"):
            self.end_cycle = max([o.last for o in self.log.outputs] + [0])
        self.attach_inputs()
        self.make_periods()
        self.match_apb()
        self.control_pass()
        precompute_crcs((p.seed, p.size_code) for p in self.packets
                        if p.header_cycle is not None and not p.header_fault)
        self.ready = ReadyPattern(self.commands, self.end_cycle + 1)
        self.stream_pass()
        self.input_hold_pass()
        self.stall_pass()
        self.accounting_pass()
        return r

    # -------------------------------------------------------------------------
    # Observed input timing and reset periods
    # -------------------------------------------------------------------------
    def attach_inputs(self):
        for packet in self.packets:
            entry = self.log.inputs.get(packet.index)
            if entry is None:
                continue
            port, header, last, line = entry
            self.results.check(port == packet.port,
                               lambda: f"{packet.name()} logged on input {port}")
            if last == -1:
                # Cut by a reset: lost inside the block, counted nowhere
                self.results.check(any(start >= header for start, _ in self.log.resets),
                                   lambda: f"{packet.name()} logged as cut with no reset after it")
                packet.cut = True
                continue
            self.results.check(last >= header + (0 if packet.err == "truncate" else 1),
                               lambda: f"{packet.name()} last beat at {last} before its header "
                                       f"at {header}")
            packet.header_cycle = header
            packet.last_cycle = last
        for index in self.log.inputs:
            self.results.check(0 <= index < len(self.packets),
                               lambda: f"log names input packet {index}, which the stimulus lacks")

    def make_periods(self):
        resets = sorted(self.log.resets)
        starts = [0] + [end for _, end in resets]
        ends = [start for start, _ in resets] + [INFINITY]
        for index, (start, end) in enumerate(zip(starts, ends)):
            period = Period(index, start, end)
            period.timeout.append((start, RESET_VALUES[REG_TIMEOUT]))
            period.enables.append((start, RESET_VALUES[REG_OUTPUT_EN]))
            self.periods.append(period)
        stim_resets = [c for c in self.commands if c.kind == "reset"]
        self.results.check(len(stim_resets) == len(resets),
                           lambda: f"stimulus has {len(stim_resets)} resets, log has {len(resets)}")

    def period_at(self, time):
        for period in reversed(self.periods):
            if time >= period.start:
                return period
        return self.periods[0]

    # -------------------------------------------------------------------------
    # APB matching
    # -------------------------------------------------------------------------
    def match_apb(self):
        expected = []
        for command in self.commands:
            if command.kind == "apb_write":
                strobe = int(command.options.get("strb", "f"), 16)
                expected.append([(True, int(command.args[0], 16), int(command.args[1], 16),
                                  strobe, command)])
            elif command.kind == "apb_read":
                expected.append([(False, int(command.args[0], 16), 0, 0, command)])
            elif command.kind == "check_counters":
                group = [(False, REG_COUNTER + 4 * i, 0, 0, command) for i in range(NUM_COUNTERS)]
                group.append((False, REG_IRQ_STATUS, 0, 0, command))
                expected.append(group)
        records = list(self.log.apb)
        position = 0
        resets = sorted(self.log.resets)
        for group in expected:
            pending = list(group)
            while pending:
                record = records[position] if position < len(records) else None
                match = None
                if record is not None:
                    for item in pending:
                        write, address, data, _, _ = item
                        if record.write == write and record.address == address and \
                                (not write or record.data == data):
                            match = item
                            break
                if match is not None:
                    pending.remove(match)
                    self.apb_events.append((record, match))
                    position += 1
                    continue
                command = pending[0][4]
                dropped = any(start >= command.time and
                              (record is None or record.cycle >= start)
                              for start, _ in resets)
                if not dropped:
                    self.results.fail(f"APB transfer of stimulus line {command.line} "
                                      f"({command.text}) missing or out of order in the log"
                                      + (f" (next logged: line {record.line})" if record else ""))
                pending.clear()
        for record in records[position:]:
            self.results.fail(f"log line {record.line}: APB transfer that the stimulus "
                              "never issued")

    # -------------------------------------------------------------------------
    # Control pass: registers, table, commits, G, lookups
    # -------------------------------------------------------------------------
    def reset_state(self, period):
        self.period = period
        self.regs = dict(RESET_VALUES)
        self.shadow = [0] * TABLE_ENTRIES
        self.active = [0] * TABLE_ENTRIES
        self.epoch = 0
        self.commit = None
        self.last_boundary = 0
        self.g = None               # unbounded integer, None while unset
        self.resync_candidate = None
        self.resync_count = 0
        self.dirty = set()
        self.flush_running = None   # (time, stream)
        self.flush_error = False
        self.recent = []
        self.clear_end = period.start + CLEAR_CYCLES
        period.epochs[0] = [0] * TABLE_ENTRIES
        period.config = {"size": 2, "version": 1, "lag": 4, "tick": 64}
        period.g_history = []
        period.g_lows = []
        period.g_span = 0
        period.g_sorted = True

    def control_pass(self):
        events = []
        for record, (write, address, data, strobe, command) in self.apb_events:
            events.append((record.cycle, 0, "apb", (record, address, data, strobe, command)))
        for packet in self.packets:
            if packet.header_cycle is not None and not packet.cut:
                events.append((packet.header_cycle + LOOKUP_MIN, 1 + packet.port, "lookup", packet))
        for index, period in enumerate(self.periods):
            if index > 0:
                events.append((period.start, -1, "reset", period))
        events.sort(key=itemgetter(0, 1))
        self.reset_state(self.periods[0])
        for time, _, kind, item in events:
            if kind == "reset":
                self.reset_state(item)
            elif kind == "apb":
                self.apb(time, *item)
            else:
                self.advance(time)
                self.lookup(time, item)

    # Commit state --------------------------------------------------------------
    def commit_state(self, time):
        """'idle', 'busy' or 'either' for the commit in progress at time."""
        c = self.commit
        if c is None or c.done and c.done_hi <= time:
            return "idle"
        if time <= c.done_lo:
            return "busy"
        if time >= c.done_hi:
            return "idle"
        return "either"

    def resolve_commit(self, time, busy):
        c = self.commit
        if c is None:
            return
        if busy:
            c.done_lo = max(c.done_lo, time)
        else:
            c.done_hi = min(c.done_hi, time)
            self.retire(time)

    def retire(self, time):
        c = self.commit
        if c is None or c.done:
            return
        c.done = True
        self.active = list(c.snapshot)
        self.epoch = c.epoch
        self.dirty = set()

    def advance(self, time):
        c = self.commit
        if c is not None and not c.done and time >= c.done_hi:
            self.retire(time)

    def clear_state(self, time):
        if time < self.clear_end - CLEAR_SLACK:
            return "busy"
        if time > self.clear_end + CLEAR_SLACK:
            return "idle"
        return "either"

    def any_attached(self):
        # The active copy is replaced whole, never changed in place
        if getattr(self, "attached_of", None) is not self.active:
            self.attached_of = self.active
            self.attached = any(word >> 31 for word in self.active)
        return self.attached

    # APB -------------------------------------------------------------------------
    def apb(self, time, record, address, data, strobe, command):
        self.advance(time)
        kind = "write" if record.write else "read"
        where = f"APB {kind} {address:#06x} at cycle {time} (log line {record.line})"
        if record.write:
            self.apb_write(time, record, address, data, strobe, where)
        else:
            self.apb_read(time, record, address, where)

    def expect_error(self, record, allowed, where):
        """allowed: set of acceptable pslverr values. Returns the observed one."""
        self.results.check(record.error in allowed,
                           lambda: f"{where}: pslverr {record.error}, expected {sorted(allowed)}")
        return record.error

    def apb_write(self, time, record, address, data, strobe, where):
        r = self.results
        period = self.period
        if address >= REG_SHADOW and address < REG_SHADOW + 4 * TABLE_ENTRIES and address % 4 == 0:
            self.table_write(time, record, (address - REG_SHADOW) // 4, data, strobe, where)
            return
        if address >= REG_ACTIVE and address < REG_ACTIVE + 4 * TABLE_ENTRIES and address % 4 == 0:
            self.expect_error(record, {1}, where + " (active copy is read only)")
            return
        if REG_COUNTER <= address < REG_COUNTER + 4 * NUM_COUNTERS and address % 4 == 0:
            self.expect_error(record, {0}, where)
            self.counter_clears.append((period.index, time, (address - REG_COUNTER) // 4))
            return
        if address == REG_COMMAND:
            self.command(time, record, data, strobe, where)
            return
        if address == REG_IRQ_STATUS:
            self.expect_error(record, {0}, where)
            mask = data & 0xFF if strobe & 1 else 0
            self.irq_clears.append((period.index, time, mask))
            return
        if address in (REG_ID, REG_STATUS, REG_STATION_SEQ, REG_ARMED_BOUNDARY, REG_OUTPUT_STALL):
            self.expect_error(record, {1}, where + " (read-only register)")
            return
        if address not in FIELD_MASKS:
            self.expect_error(record, {1}, where + " (unmapped)")
            return
        old = self.regs[address]
        merged = old
        for byte in range(4):
            if strobe >> byte & 1:
                mask = 0xFF << (8 * byte)
                merged = (merged & ~mask) | (data & mask)
        merged &= FIELD_MASKS[address]
        error = not self.in_range(address, merged)
        outcomes = {int(error)}
        if address in LOCKED and not error:
            state = self.commit_state(time)
            if state == "either":
                # Unlocked only once the swap leaves no stream attached
                attached = any(word >> 31 for word in self.commit.snapshot)
                outcomes = {1} if attached and self.any_attached() else {0, 1}
            else:
                outcomes = {int(self.any_attached() or state == "busy")}
        seen = self.expect_error(record, outcomes, where)
        if seen == 0 and 0 in outcomes:
            if address in LOCKED and len(outcomes) > 1:
                self.resolve_commit(time, False)
            self.regs[address] = merged
            if address == REG_RUN:
                period.config["size"] = merged & 3
                period.config["version"] = merged >> 8 & 0xFF
            elif address == REG_LAG:
                period.config["lag"] = merged
            elif address == REG_TICK:
                period.config["tick"] = merged
            elif address == REG_TIMEOUT:
                period.timeout.append((time, merged))
            elif address == REG_OUTPUT_EN:
                period.enables.append((time, merged))
            period.history[address].append((time, merged))
        elif seen == 1 and address in LOCKED and len(outcomes) > 1:
            self.resolve_commit(time, True)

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

    def table_write(self, time, record, index, data, strobe, where):
        word = data & ENTRY_MASK
        reasons = []
        if strobe != 0xF:
            reasons.append("strobe")
        if word >> 31:
            stream = (word >> 24) & 0x3F
            port = (word >> 16) & 3
            if stream >= NUM_STREAMS or port >= NUM_PORTS:
                reasons.append("range")
            for other, entry in enumerate(self.shadow):
                if other != index and entry >> 31 and (entry >> 24) & 0x3F == stream:
                    reasons.append(f"stream {stream} already mapped by entry {other}")
                    break
        if reasons:
            self.expect_error(record, {1}, where + " (" + ", ".join(reasons) + ")")
            return
        state = self.commit_state(time)
        clear = self.clear_state(time)
        self.results.check(clear != "busy" or record.cycle >= self.clear_end,
                           lambda: f"{where}: table access served during the table clear")
        outcomes = {1} if state == "busy" else {0} if state == "idle" else {0, 1}
        seen = self.expect_error(record, outcomes, where + f" (commit {state})")
        if len(outcomes) > 1:
            self.resolve_commit(time, seen == 1)
        if seen == 0 and 0 in outcomes:
            self.shadow[index] = word
            self.dirty.add(index)

    def command(self, time, record, data, strobe, where):
        commit = data & 1
        flush = data >> 1 & 1
        if strobe != 0xF or (commit and flush):
            # Not a refused command: it counts nowhere
            self.expect_error(record, {1}, where + " (strobe or both command bits)")
            return
        if commit:
            state = self.commit_state(time)
            clear = self.clear_state(time)
            if state == "busy" or clear == "busy":
                outcomes = {1}
            elif state == "either" or clear == "either":
                outcomes = {0, 1}
            else:
                outcomes = {0}
            seen = self.expect_error(record, outcomes, where + f" (commit {state}, clear {clear})")
            if seen == 1:
                if state == "either" and clear != "busy" and clear != "either":
                    self.resolve_commit(time, True)
                self.counted_events.append((REFUSED, time, time + APB_EFFECT_MAX, True))
                self.irq_events.append((IRQ_REFUSED, time, time + APB_EFFECT_MAX, True))
            elif 0 in outcomes:
                if state == "either":
                    self.resolve_commit(time, False)
                self.arm(time)
        elif flush:
            self.flush_command(time, record, (data >> 8) & 0x3F, where)
        else:
            self.expect_error(record, {0}, where + " (command without a bit)")

    def arm(self, time):
        period = self.period
        boundary = self.regs[REG_BOUNDARY]
        rebase = (not self.any_attached()) or self.g is None
        late = False
        if rebase:
            reference = self.g if self.g is not None else boundary
            boundary_u = unwrap(boundary, reference)
            self.set_g(time, time + APB_EFFECT_MAX, boundary_u - 1)
            self.resync_count = 0
        else:
            # G at the arm is known to a few lookups; B follows the G that the
            # arm met, shown by the next ARMED_BOUNDARY read
            choices = {}
            for g in self.g_candidates(time):
                wanted = unwrap(boundary, g)
                choices[wanted if wanted - g > 0 else g + 1] = g
            nominal = unwrap(boundary, self.g)
            boundary_u = nominal if nominal - self.g > 0 else self.g + 1
            seen = self.next_boundary_read(time)
            if len(choices) > 1:
                picked = [b for b in choices if b & MASK32 == seen]
                if picked:
                    boundary_u = picked[0]
                else:
                    self.results.note(f"commit at cycle {time}: B may be any of "
                                      + ", ".join(f"{b & MASK32:#x}" for b in sorted(choices))
                                      + "; no ARMED_BOUNDARY read settles it")
            late = boundary_u != nominal
            if late:
                self.counted_events.append((LATE_COMMITS, time, time + APB_EFFECT_MAX, True))
                self.irq_events.append((IRQ_LATE_COMMIT, time, time + APB_EFFECT_MAX, True))
        old_maps = stream_map(self.active)
        new_maps = stream_map(self.shadow)
        # A header near the arm at or past B was looked up after it
        self.recent = [p for p in self.recent if p.fate["lookup"][1] >= time]
        for packet in self.recent:
            if packet.fate.get("position", -INFINITY) >= boundary_u and "routes" in packet.fate:
                word = self.shadow[(packet.source << 6) | packet.group]
                stream = (word >> 24) & 0x3F if word >> 31 else None
                packet.fate["routes"] = [(self.epoch + 1, stream)]
        commit = Commit(period.index, time, boundary_u & MASK32, boundary_u, self.epoch + 1,
                        rebase, late, list(self.shadow), list(self.active), len(self.dirty),
                        set(old_maps), done_lo=time)
        commit.new_streams = set(new_maps)
        self.commit = commit
        self.last_boundary = boundary_u & MASK32
        period.commits.append(commit)
        period.epochs[commit.epoch] = commit.snapshot
        for stream, (source, group, port, dest) in new_maps.items():
            segment = Segment(boundary_u, commit.epoch, source, group, port, dest)
            runs = period.runs[stream]
            if stream in old_maps and runs and runs[-1].end == INFINITY:
                runs[-1].segments.append(segment)
            else:
                runs.append(Run(period.index, stream, time, boundary_u, [segment],
                                dict(period.config)))
        for stream in old_maps:
            if stream not in new_maps and period.runs[stream]:
                run = period.runs[stream][-1]
                run.end = boundary_u - 1
                run.detach_arm = time
        if not old_maps:
            # Nothing to retire; the copy-back alone remains
            copy = COPY_CYCLES * max(commit.dirty, 1)
            commit.done_hi = time + APB_EFFECT_MAX + copy + RETIRE_SLACK

    def g_candidates(self, time):
        """Unbounded values G may hold at time, given the lookup windows."""
        certain, maybe = self.g_window(time)
        values = {self.g}
        if certain is not None:
            values.add(certain)
        values.update(maybe)
        return values

    def next_boundary_read(self, time):
        if getattr(self, "apb_cycles", None) is None:
            cycles = [record.cycle for record, _ in self.apb_events]
            self.apb_cycles = cycles if cycles == sorted(cycles) else []
        start = bisect.bisect_right(self.apb_cycles, time)
        for record, (write, address, _, _, _) in self.apb_events[start:]:
            if record.cycle <= time:
                continue
            if write and address == REG_COMMAND:
                return None
            if not write and address == REG_ARMED_BOUNDARY:
                return record.data
        return None

    def flush_command(self, time, record, stream, where):
        maps = stream_map(self.active)
        state = self.commit_state(time)
        attached = stream in maps
        if self.commit is not None and state != "idle":
            attached = attached or stream in stream_map(self.commit.snapshot)
        running = self.flush_running is not None
        # A stream that the commit detaches may already be gone after the swap
        leaving = state == "either" and stream not in stream_map(self.commit.snapshot)
        if not attached or stream >= NUM_STREAMS:
            outcomes = {1}
        else:
            outcomes = {0, 1} if running or leaving else {0}
        seen = self.expect_error(record, outcomes, where + f" (flush stream {stream})")
        if seen == 1:
            self.flush_error = True
            certain = outcomes == {1}
            self.counted_events.append((REFUSED, time, time + APB_EFFECT_MAX, certain))
            self.irq_events.append((IRQ_REFUSED, time, time + APB_EFFECT_MAX, certain))
        elif 0 in outcomes:
            self.flush_error = False
            self.flush_running = (time, stream)
            self.period.flushes.append((time, stream))

    def apb_read(self, time, record, address, where):
        r = self.results
        period = self.period
        expect = None
        error = {0}
        if address == REG_ID:
            expect = {ID_VALUE}
        elif address in FIELD_MASKS:
            expect = {self.regs[address]}
        elif address == REG_COMMAND:
            expect = {0}
        elif address == REG_STATUS:
            self.status_read(time, record, where)
            return
        elif address == REG_STATION_SEQ:
            expect = self.g_values(time)
        elif address == REG_ARMED_BOUNDARY:
            expect = {self.last_boundary}
        elif address == REG_OUTPUT_STALL:
            # Checked against the tready pattern once the outputs are known
            self.stall_reads.append((period.index, time, record.data, record.line))
            expect = None
        elif address == REG_IRQ_STATUS:
            self.irq_reads.append((period.index, time, record.data, record.line))
            self.irq_levels.append((time, record.data & self.regs[REG_IRQ_ENABLE], record.line))
        elif REG_COUNTER <= address < REG_COUNTER + 4 * NUM_COUNTERS and address % 4 == 0:
            self.counter_reads.append((period.index, time, (address - REG_COUNTER) // 4,
                                       record.data, record.line))
        elif REG_SHADOW <= address < REG_SHADOW + 4 * TABLE_ENTRIES and address % 4 == 0:
            expect = {self.shadow[(address - REG_SHADOW) // 4]}
        elif REG_ACTIVE <= address < REG_ACTIVE + 4 * TABLE_ENTRIES and address % 4 == 0:
            index = (address - REG_ACTIVE) // 4
            state = self.commit_state(time)
            expect = {self.active[index]}
            if state == "either":
                expect.add(self.commit.snapshot[index])
        else:
            expect = {0}
            error = {1}
        self.expect_error(record, error, where)
        if expect is not None:
            r.check(record.data in expect, lambda: f"{where}: read {record.data:#010x}, expected "
                    + " or ".join(f"{v:#010x}" for v in sorted(expect)))

    def g_values(self, time):
        """STATION_SEQ values that a read at time may return."""
        certain, maybe = self.g_window(time)
        return {0 if certain is None else certain & MASK32} | {g & MASK32 for g in maybe}

    def status_read(self, time, record, where):
        value = record.data
        state = self.commit_state(time)
        clear = self.clear_state(time)
        checks = []
        in_progress = value & 0x7 != 0
        if state == "either":
            self.resolve_commit(time, in_progress)
            state = "busy" if in_progress else "idle"
        checks.append(("commit in progress", in_progress, state == "busy"))
        if state == "idle":
            checks.append(("epoch", value >> 16, self.epoch & 0xFFFF))
        checks.append(("G valid", value >> 4 & 1, int(self.g is not None)))
        if clear != "either":
            checks.append(("table clear", value >> 5 & 1, int(clear == "busy")))
        if state == "idle":
            checks.append(("stream attached", value >> 6 & 1, int(self.any_attached())))
        checks.append(("last flush refused", value >> 7 & 1, int(self.flush_error)))
        self.expect_error(record, {0}, where)
        for name, seen, expected in checks:
            self.results.check(seen == expected,
                               lambda: f"{where}: STATUS {value:#010x} {name} {seen}, "
                                       f"expected {expected}")
        if self.flush_running is not None and not value >> 3 & 1:
            self.flush_running = None

    # Lookups -----------------------------------------------------------------------
    def set_g(self, t_lo, t_hi, value):
        period = self.period
        self.g = value
        if period.g_lows and t_lo < period.g_lows[-1]:
            period.g_sorted = False
        period.g_history.append((t_lo, t_hi, value))
        period.g_lows.append(t_lo)
        period.g_span = max(period.g_span, t_hi - t_lo)

    def g_window(self, time):
        """G of the last update surely done before time (None if none), and
        the G of every update whose window holds time."""
        period = self.period
        history = period.g_history
        if not period.g_sorted:
            certain = None
            maybe = []
            for t_lo, t_hi, g in history:
                if t_hi < time:
                    certain = g
                elif t_lo <= time:
                    maybe.append(g)
            return certain, maybe
        # Windows start in list order and are at most g_span long, so only
        # the tail that starts within g_span of time can still be open
        index = bisect.bisect_right(period.g_lows, time)
        certain = None
        maybe = []
        while index > 0:
            index -= 1
            t_lo, t_hi, g = history[index]
            if t_hi < time:
                if certain is None:
                    certain = g
                if t_lo < time - period.g_span:
                    break
            else:
                maybe.append(g)
        maybe.reverse()
        return certain, maybe

    def lookup(self, time, packet):
        period = self.period
        config = period.config
        fate = packet.fate
        fate["period"] = period.index
        header = packet.header_cycle
        fate["lookup"] = (header + LOOKUP_MIN, header + LOOKUP_MAX)
        last = packet.last_cycle
        fate["commit"] = (last + COMMIT_MIN, last + COMMIT_MAX)
        if packet.header_fault or packet.version != config["version"] or \
                packet.size_code != config["size"]:
            fate["result"] = "malformed header"
            self.drops.append((packet, {MALFORMED}, header, header + LOOKUP_MAX))
            return
        seq = packet.seq
        jump = self.regs[REG_JUMP]
        if self.g is None:
            position = unwrap(seq, self.last_boundary)
            accepted = True
        else:
            position = unwrap(seq, self.g)
            distance = position - self.g
            accepted = distance <= jump
            if accepted:
                self.resync_count = 0
                if position > self.g:
                    self.set_g(*fate["lookup"], position)
            else:
                c = self.resync_candidate
                if self.resync_count > 0 and 0 <= signed32(seq - (c & MASK32)) <= jump:
                    self.resync_count += 1
                else:
                    self.resync_count = 1
                self.resync_candidate = position
                if self.resync_count >= RESYNC_HEADERS:
                    self.resync_count = 0
                    self.set_g(*fate["lookup"], position)
                    accepted = True
                    fate["resync"] = True
        fate["position"] = position
        if not accepted:
            fate["result"] = "sequence error"
            self.drops.append((packet, {SEQ_ERROR}, *fate["lookup"]))
            self.irq_events.append((IRQ_SEQ_ERROR, *fate["lookup"], True))
            return
        index = (packet.source << 6) | packet.group
        c = self.commit
        if c is None or c.done:
            options = [(self.epoch, self.active[index])]
        elif position >= c.boundary_u:
            options = [(c.epoch, c.snapshot[index])]
        else:
            options = [(c.epoch - 1, c.old_active[index])]
            if self.commit_state(time) == "either":
                options.append((c.epoch, c.snapshot[index]))
        routes = []
        for epoch, word in options:
            if word >> 31 and self.clear_state(time) != "busy":
                routes.append((epoch, (word >> 24) & 0x3F))
            else:
                routes.append((epoch, None))
        if len(routes) > 1:
            routes = sorted(set(routes), key=lambda x: (x[0], -1 if x[1] is None else x[1]))
        fate["routes"] = routes
        fate["result"] = "looked up"
        self.recent.append(packet)


    # -------------------------------------------------------------------------
    # Stream pass
    # -------------------------------------------------------------------------
    def stream_pass(self):
        for period in self.periods:
            self.assign_packets(period)
        self.map_outputs()
        for period in self.periods:
            self.slot_pressure_pass(period)
        for period in self.periods:
            for stream, runs in sorted(period.runs.items()):
                for run in runs:
                    self.walk_run(period, run)
            self.check_commits(period)

    def runs_armed(self, period, stream, time):
        """The runs of stream in list order whose arm is at or before time."""
        runs = period.runs.get(stream, [])
        arms = period.run_arms.get(stream)
        if arms is None or len(arms) != len(runs):
            arms = [run.arm for run in runs]
            period.run_arms[stream] = arms
            period.run_arms_sorted[stream] = arms == sorted(arms)
        if not period.run_arms_sorted[stream]:
            return [run for run in runs if run.arm <= time]
        return runs[:bisect.bisect_right(arms, time)]

    def armed_latest_first(self, period, stream, time):
        """runs_armed in reverse order, without copying the list."""
        runs = period.runs.get(stream, [])
        arms = period.run_arms.get(stream)
        if arms is None or len(arms) != len(runs) or not period.run_arms_sorted[stream]:
            yield from reversed(self.runs_armed(period, stream, time))
            return
        index = bisect.bisect_right(arms, time)
        while index > 0:
            index -= 1
            yield runs[index]

    def last_armed(self, period, stream, time):
        """The last of runs_armed, or None."""
        runs = period.runs.get(stream)
        if not runs:
            return None
        arms = period.run_arms.get(stream)
        if arms is None or len(arms) != len(runs) or not period.run_arms_sorted[stream]:
            armed = self.runs_armed(period, stream, time)
            return armed[-1] if armed else None
        index = bisect.bisect_right(arms, time)
        return runs[index - 1] if index else None

    def assign_packets(self, period):
        """Each looked-up packet joins the run of every stream it may be routed to."""
        for packet in self.packets:
            fate = packet.fate
            if fate.get("period") != period.index or "routes" not in fate:
                continue
            fate.setdefault("options", {})
            for epoch, stream in fate["routes"]:
                if stream is None:
                    fate["options"][("unrouted",)] = {UNROUTED}
                    continue
                run = self.last_armed(period, stream, fate["lookup"][1])
                if run is None:
                    fate["options"][("stream", stream)] = {UNROUTED}
                    continue
                run.packets.append(packet)
                fate["options"][("stream", stream)] = None

    def map_outputs(self):
        r = self.results
        for output in sorted(self.log.outputs, key=lambda o: o.first):
            period = self.period_at(output.first)
            where = output.name
            table = period.epochs.get(output.epoch)
            if not r.check(table is not None,
                           lambda: f"{where()}: epoch {output.epoch} was never committed"):
                continue
            word = table[(output.source << 6) | output.group]
            if not r.check(word >> 31 & 1,
                           lambda: f"{where()}: misrouted, table of epoch {output.epoch} "
                           f"has no valid entry for src {output.source} grp {output.group}"):
                continue
            stream = (word >> 24) & 0x3F
            port = (word >> 16) & 3
            r.check(port == output.port, lambda: f"{where()}: misrouted, epoch {output.epoch} "
                    f"routes stream {stream} to output {port}")
            chosen = None
            for run in self.armed_latest_first(period, stream, output.first):
                position = unwrap(output.seq, run.start)
                if run.start <= position <= run.end:
                    chosen = (run, position)
                    break
            if not r.check(chosen is not None,
                           lambda: f"{where()}: stream {stream} has no run holding "
                           f"this sequence"):
                continue
            run, position = chosen
            run.outputs.setdefault(position, []).append(output)
            self.output_owner[id(output)] = (run, position)

    # Decision window of a position ----------------------------------------------
    def due_time(self, period, run, position):
        """Lookup window of the header that first moved G to position + L."""
        target = position + run.config["lag"]
        index = bisect.bisect_left(period.g_values, target, run.g_index, run.g_end)
        if index >= run.g_end:
            return None
        t_lo, t_hi, _ = period.g_history[index]
        return t_lo, t_hi

    def expiry_window(self, period, run, position):
        cache = run.__dict__.setdefault("expiry", {})
        if position not in cache:
            cache[position] = self.expiry_bounds(period, run, position)
        return cache[position]

    def expiry_bounds(self, period, run, position):
        due = self.due_time(period, run, position)
        if due is None:
            return INFINITY, INFINITY
        t_lo, t_hi = due
        tick = run.config["tick"]
        timeouts = [period.timeout[0][1]]
        for t, value in period.timeout:
            if t <= t_lo:
                timeouts = [value]
        # A TIMEOUT write before the decision moves it
        for t, value in period.timeout:
            if t_lo < t <= t_hi + max(timeouts) * tick + DECISION_SLACK:
                timeouts.append(value)
        return t_lo + min(timeouts) * tick, t_hi + max(timeouts) * tick + DECISION_SLACK

    def disabled_after(self, period, port, time):
        """True if the output may be disabled at some time at or after time."""
        value = period.enables[0][1]
        for t, v in period.enables:
            if t <= time:
                value = v
            elif not v >> port & 1:
                return True
        return not value >> port & 1

    def surely_disabled(self, period, port, first, last):
        """True if the output is disabled in every cycle of first..last."""
        value = period.enables[0][1]
        for t, v in period.enables:
            if t + APB_EFFECT_MAX <= first:
                value = v
            elif t <= last and v >> port & 1:
                return False
        return not value >> port & 1

    # Walk of one run ---------------------------------------------------------------
    def walk_run(self, period, run):
        r = self.results
        # G never falls while the stream is attached, so the history from the
        # arm up to the next re-base is sorted
        if not hasattr(period, "g_values"):
            period.g_values = [g for _, _, g in period.g_history]
            period.g_starts = [t for t, _, _ in period.g_history]
            period.g_falls = [i for i in range(1, len(period.g_values))
                              if period.g_values[i] < period.g_values[i - 1]]
        run.g_index = bisect.bisect_left(period.g_starts, run.arm - APB_EFFECT_MAX)
        falls = [i for i in period.g_falls if i > run.g_index]
        run.g_end = falls[0] if falls else len(period.g_values)
        size = run.config["size"]
        end_limit = min(period.end, self.end_cycle) - DRAIN_MARGIN

        candidates = defaultdict(list)
        for packet in run.packets:
            position = unwrap(packet.seq, run.start)
            key = ("stream", run.stream)
            if position < run.start:
                packet.fate["options"][key] = {LATE}
                packet.fate.setdefault("drop_time", {})[key] = \
                    packet.fate["lookup"][0], packet.fate["commit"][1]
            else:
                candidates[position].append(packet)

        sent_cache = {}

        def sent(packet, position):
            key = (id(packet), position)
            if key not in sent_cache:
                sent_cache[key] = any(self.matches(packet, o, period)
                                      for o in run.outputs.get(position, []))
            return sent_cache[key]

        # Released no later than the first beat of its output
        released = sorted((outputs[0].first - RELEASE_LEAD, position)
                          for position, outputs in run.outputs.items())
        release_times = [t for t, _ in released]
        release_prefix = []
        best = run.start - 1
        for _, position in released:
            best = max(best, position)
            release_prefix.append(best)

        def next_expected_low(time):
            index = bisect.bisect_right(release_times, time)
            return run.start if index == 0 else release_prefix[index - 1] + 1

        # Force points of possible overruns. A packet refused a slot still
        # commits when it ends correctly, so it moves F as well and counts
        # only as no slot.
        force = []
        for position, packets in candidates.items():
            # next_expected_low never falls below the start of the run
            if position - run.start < WINDOW:
                continue
            for packet in packets:
                c_lo = packet.fate["commit"][0]
                if position - next_expected_low(c_lo) < WINDOW:
                    continue
                if packet.framing_fault or sent(packet, position):
                    continue
                force.append((c_lo, position + 1))
                packet.fate.setdefault("overrun", set()).add(run.stream)
        certain_force = self.certain_forces(period, run, candidates, sent, size)

        # Flush points: P from the held positions at the flush step
        flushes = []
        expired = run.start
        expired_at = -INFINITY
        first_commit = None
        later_arms = [other.arm for other in period.runs[run.stream] if other.arm > run.arm]
        next_arm = min(later_arms) if later_arms else INFINITY
        for time, stream in period.flushes:
            # The flush belongs to the latest run armed before it
            if stream != run.stream or not run.arm <= time < next_arm:
                continue
            if first_commit is None:
                # Earliest commit of a whole packet, and earliest commit end of
                # a packet that was sent, per position
                first_commit = {}
                first_sent = {}
                for p, packets in candidates.items():
                    lows = [q.fate["commit"][0] for q in packets if not q.framing_fault]
                    if lows:
                        first_commit[p] = min(lows)
                    highs = [q.fate["commit"][1] for q in packets if sent(q, p)]
                    if highs:
                        first_sent[p] = min(highs)
            possible = [p for p, low in first_commit.items() if low <= time + APB_EFFECT_MAX]
            certain = [p for p, high in first_sent.items() if high < time]
            point_high = max(possible + [next_expected_low(time + APB_EFFECT_MAX) - 1]) + 1
            # A position expired at an earlier flush is expired at this one
            if time < expired_at:
                expired = run.start
            expired_at = time
            while expired <= run.end and self.expiry_window(period, run, expired)[0] <= time:
                expired += 1
            point_high = max(point_high, expired)
            point_low = max(certain + [run.start - 1]) + 1
            for commit in period.commits:
                if not commit.arm <= time <= commit.done_hi:
                    continue
                detaching = run.stream in commit.active_streams and \
                    run.stream not in commit.new_streams
                if detaching:
                    point_high = max(point_high, commit.boundary_u)
                    if time < commit.done_lo:
                        point_low = max(point_low, commit.boundary_u)
            flushes.append((time, point_low, point_high))

        last = max(list(run.outputs) + list(candidates) + [run.start - 1])
        if run.end != INFINITY:
            last = max(last, int(run.end))
        for _, _, point_high in flushes:
            last = max(last, point_high - 1)
        if run.end != INFINITY:
            last = min(last, max(int(run.end), max(run.outputs, default=run.start)))

        required = True
        gap = None
        rel_lo_previous = run.arm
        run.release = {}
        run.releasable_by = {}
        run.discarded_by = {}
        left_by = INFINITY
        period_end = min(period.end, self.end_cycle)
        enabled = [all(value >> port & 1 for _, value in period.enables)
                   for port in range(NUM_PORTS)]

        def where():
            return f"stream {run.stream} seq {position & MASK32:#x}"

        expiry = run.__dict__.setdefault("expiry", {})
        single = run.segments[0] if len(run.segments) == 1 else None
        position = run.start
        while position <= last:
            segment = run.segment(position) if single is None else single
            outputs = run.outputs.get(position, ())
            packets = candidates.get(position, ())
            if len(packets) > 1:
                packets = sorted(packets, key=lambda p: p.fate["commit"][0])
            if position <= run.end:
                window = expiry.get(position)
                if window is None:
                    window = expiry[position] = self.expiry_bounds(period, run, position)
                dec_lo, dec_hi = window
            else:
                dec_lo, dec_hi = INFINITY, INFINITY
            for c_lo, force_point in force:
                if position < force_point:
                    dec_lo = min(dec_lo, c_lo)
            for time, point_low, point_high in flushes:
                if position < point_high:
                    dec_lo = min(dec_lo, time)
                if position < point_low:
                    dec_hi = min(dec_hi, time + APB_EFFECT_MAX + 64)

            # Observed output of this position
            emitted = None
            fill = None
            if len(outputs) > 1:
                r.fail(f"{where()}: sent {len(outputs)} times: " +
                       "; ".join(o.name() for o in outputs))
            if outputs:
                output = outputs[0]
                if output.fill:
                    fill = output
                else:
                    for packet in packets:
                        if not packet.framing_fault and self.matches(packet, output, period) and \
                                "emitted" not in packet.fate:
                            emitted = packet
                            break
                    if emitted is None:
                        r.fail(f"{output.name()}: payload or flags match no packet routed to "
                               f"{where()}")
                self.check_output(period, run, segment, position, output, emitted, size)

            # A packet that surely committed first and before any decision is
            # held, or marks the position refused when it had no slot
            certain_first = None
            for packet in packets:
                fate = packet.fate
                c_hi = fate["commit"][1]
                if packet.framing_fault or len(fate["routes"]) != 1 or c_hi >= dec_lo or \
                        fate.get("overrun"):
                    continue
                if any(q is not packet and not q.framing_fault and q.fate["commit"][0] <= c_hi
                       for q in packets):
                    continue
                certain_first = packet
                break
            certain_holder = certain_first
            if certain_first is not None and certain_first.fate.get("slot_pressure"):
                certain_holder = None

            # A packet that may have been refused a slot may mark the position
            # refused from its commit, and the fill may then leave at once
            refuse_lo = min([p.fate["commit"][0] for p in packets
                             if p.fate.get("slot_pressure") and not p.framing_fault] + [INFINITY])
            if certain_holder is not None:
                refuse_lo = INFINITY
            fill_lo = min(dec_lo, refuse_lo)
            if emitted is not None:
                c_lo, _ = emitted.fate["commit"]
                r.check(c_lo < dec_hi,
                        lambda: f"{emitted.name()}: sent as {where()} although its commit "
                        f"(after cycle {c_lo}) follows the fill decision (by cycle {dec_hi})")
                if certain_first is not None and certain_first is not emitted:
                    r.fail(f"{where()}: {certain_first.name()} should be held, "
                           f"{emitted.name()} was sent instead")
                for c_hi, point, forcing in certain_force:
                    if position < point and c_lo > c_hi + FORCE_STEP:
                        r.fail(f"{emitted.name()}: sent as {where()} although "
                               f"{forcing.name()}, beyond the window at its commit by "
                               f"cycle {c_hi}, moved F past it before this commit")
                        break
                emitted.fate["emitted"] = (run.stream, position)
            if fill is not None:
                if certain_holder is not None:
                    r.fail(f"{where()}: filled, but {certain_holder.name()} committed before "
                           f"the earliest fill decision (cycle {dec_lo})")
                r.check(fill_lo <= fill.first,
                        lambda: f"{fill.name()}: fill sent at cycle {fill.first}, "
                        f"before the earliest decision at cycle {dec_lo}, and no packet "
                        f"refused a slot committed to it before")
                self.fill_records.append((run, position, fill, fill_lo, dec_hi))

            # Release window of the position
            if emitted is not None:
                releasable_lo = emitted.fate["commit"][0]
            elif fill is not None:
                releasable_lo = fill_lo
            else:
                releasable_lo = min([dec_lo] + [p.fate["commit"][0] for p in packets])
            rel_lo = max(rel_lo_previous, releasable_lo)
            rel_hi = outputs[0].first - RELEASE_LEAD if outputs else INFINITY
            releasable_hi = certain_first.fate["commit"][1] if certain_first else dec_hi
            run.release[position] = (rel_lo, rel_hi)
            # Surely releasable once the position before has surely left
            releasable_by = max(left_by, releasable_hi)
            run.releasable_by[position] = releasable_by
            rel_lo_previous = rel_lo
            holder_release = (max(emitted.fate["commit"][0], rel_lo), rel_hi) if emitted else None

            # Drop causes of the other packets
            for packet in packets:
                if packet is emitted:
                    continue
                key = ("stream", run.stream)
                packet.fate.setdefault("drop_time", {})[key] = \
                    packet.fate["lookup"][0], packet.fate["commit"][1]
                refusers = [p.fate["commit"][0] for p in packets if p is not packet and
                            p.fate.get("slot_pressure") and not p.framing_fault]
                packet.fate["options"][key] = self.drop_causes(
                    run, packet, dec_lo, emitted, holder_release,
                    min(refusers + [INFINITY]), rel_lo)

            # Consecutive output and the must-send frontier
            may_discard = not enabled[segment.port] and \
                self.disabled_after(period, segment.port, rel_lo)
            required = required and releasable_hi < end_limit and position <= run.end \
                and not may_discard
            if outputs:
                r.passed += 1
                if gap is not None:
                    r.fail(f"{where()}: sent after a gap at seq {gap & MASK32:#x}")
                    gap = None
            else:
                if may_discard:
                    self.discards.append((run, position, rel_lo))
                    for packet in packets:
                        if not packet.framing_fault and packet.fate["commit"][0] < dec_hi:
                            packet.fate["discarded"] = True
                elif required:
                    r.fail(f"{where()}: never sent although releasable by cycle {releasable_hi}")
                elif gap is None:
                    gap = position
                # Still held when the log ends, or lost in a reset
                for packet in packets:
                    if not packet.framing_fault and packet.fate["commit"][0] < dec_hi:
                        packet.fate["pending"] = True

            # A disabled output picks every release, so a position that was
            # surely releasable there and never sent has surely been discarded
            discard_by = releasable_by + DISCARD_SLACK
            if outputs:
                left_by = rel_hi
            elif may_discard and position <= run.end and discard_by < period_end and \
                    self.surely_disabled(period, segment.port, releasable_by, discard_by):
                left_by = discard_by
                run.discarded_by[position] = discard_by
            else:
                left_by = INFINITY
            position += 1
        run.last_position = last

        # Positions leave in order: on one output the first beats follow the
        # sequence
        previous = {}
        for position in sorted(run.outputs):
            output = run.outputs[position][0]
            before = previous.get(output.port)
            if before is not None:
                r.check(output.first > before.first, lambda: f"{output.name()}: sent before "
                        f"{before.name()}, an earlier sequence of the same stream")
            previous[output.port] = output

        # Completed flushes: NE reaches P
        for time, point_low, point_high in flushes:
            low = run.release.get(point_low - 1, (time, INFINITY))[0]
            high = run.release.get(point_high - 1, (time, INFINITY))[1]
            self.counted_events.append((FLUSHES, max(low, time), high, high != INFINITY))

    def certain_forces(self, period, run, candidates, sent, size):
        """Packets that surely overran: not sent, and W or more positions past
        the first position whose release surely followed their commit. With
        or without a slot, each moves F past its position."""
        if len(run.segments) != 1:
            return []
        port = run.segments[0].port
        epoch = run.segments[0].epoch
        firsts = sorted((outputs[0].first, position) for position, outputs in run.outputs.items())
        starts = [first for first, _ in firsts]
        ahead = RELEASE_AHEAD * (1 + SIZE_BYTES[size] // 32) + PRESENT_MAX
        result = []
        for position, packets in candidates.items():
            if position - run.start < WINDOW or position > run.end:
                continue
            for packet in packets:
                c_hi = packet.fate["commit"][1]
                if packet.framing_fault or sent(packet, position) or c_hi >= period.end or \
                        packet.fate["routes"] != [(epoch, run.stream)]:
                    continue
                # The first position surely released after the commit
                index = bisect.bisect_right(starts, c_hi + ahead)
                while index < len(firsts):
                    first = firsts[index][0]
                    if first - 1 - c_hi - self.ready.low_count(port, c_hi + 1, first - 1) > ahead:
                        break
                    index += 1
                if index < len(firsts) and position - firsts[index][1] >= WINDOW:
                    result.append((c_hi, position + 1, packet))
        return result

    def matches(self, packet, output, period=None):
        if output.fill or output.seq != packet.seq or output.user_flags != packet.flags:
            return False
        if output.cut:
            return True
        return output.crc == packet.crc()

    def check_output(self, period, run, segment, position, output, packet, size):
        r = self.results
        if packet is None and not output.fill:
            return
        flags = packet.flags if packet is not None else 0
        expected = self.expected_header(run.config["version"], segment, size, position & MASK32,
                                        flags, packet is None)
        if output.cut:
            r.check(output.last < period.end + 2 and period.end != INFINITY,
                    lambda: f"{output.name()}: cut short with no reset")
            return
        r.check(output.header == expected,
                lambda: f"{output.name()}: header {header_diff(expected, output.header)}")
        r.check(output.port == segment.port,
                lambda: f"{output.name()}: sent on output {output.port}, "
                f"route of this sequence is output {segment.port}")
        r.check(output.beats == 1 + SIZE_BYTES[size] // 32,
                lambda: f"{output.name()}: {output.beats} beats, "
                        f"expected {1 + SIZE_BYTES[size] // 32}")
        if packet is None:
            r.check(output.crc == fill_crc(size),
                    lambda: f"{output.name()}: fill payload is not zero")

    def expected_header(self, version, segment, size, seq, flags, fill):
        """output_header, from a cached part per route and a ones'-complement
        sum that is folded once at the end, which gives the same checksum."""
        key = (version, segment.source, segment.group, size, segment.dest, segment.epoch)
        cache = self.__dict__.setdefault("header_parts", {})
        if key not in cache:
            template = output_header(*key[:4], 0, 0, 0, *key[4:])
            words = header_words(template)
            words[2] = words[3] = words[4] = words[5] = 0
            cache[key] = (template[:4], template[12:], sum(words))
        head, tail, total = cache[key]
        flag_byte = ((flags & 0x7F) << 1) | int(bool(fill))
        total += (seq >> 16) + (seq & 0xFFFF) + (flag_byte << 8)
        while total > 0xFFFF:
            total = (total & 0xFFFF) + (total >> 16)
        check = (~total) & 0xFFFF
        return head + seq.to_bytes(4, "big") + bytes((flag_byte, 0)) + \
            check.to_bytes(2, "big") + tail

    def drop_causes(self, run, packet, dec_lo, holder, holder_release, refused_lo=INFINITY,
                    rel_lo=INFINITY):
        l_lo, l_hi = packet.fate["lookup"]
        c_lo, c_hi = packet.fate["commit"]
        causes = set()
        check_end = l_hi if packet.framing_fault else c_hi
        if dec_lo < check_end:
            causes.add(LATE)
        # Another packet of the position may have marked it refused first:
        # a duplicate while the mark stands, late once the fill has left
        if refused_lo < check_end:
            causes.add(DUPLICATE)
            if rel_lo < check_end:
                causes.add(LATE)
        if holder is not None:
            rel_lo, rel_hi = holder_release
            if rel_lo < check_end:
                causes.add(LATE)
            if holder.fate["commit"][0] < check_end and rel_hi > l_lo:
                causes.add(DUPLICATE)
        if run.stream in packet.fate.get("overrun", ()):
            causes.add(OVERRUN)
        if packet.fate.get("slot_pressure"):
            causes.add(NO_SLOT)
        if packet.framing_fault:
            causes.add(MALFORMED)
        return causes

    def check_commits(self, period):
        r = self.results
        for commit in period.commits:
            if not commit.active_streams:
                continue
            passed_lo = commit.arm
            passed_hi = commit.arm
            for stream in commit.active_streams:
                runs = self.runs_armed(period, stream, commit.arm)
                if not runs:
                    continue
                run = runs[-1]
                window = run.release.get(commit.boundary_u - 1)
                if commit.boundary_u - 1 < run.start:
                    continue
                if window is None:
                    passed_hi = INFINITY
                    continue
                passed_lo = max(passed_lo, window[0])
                passed_hi = max(passed_hi, window[1])
            where = (f"commit armed at cycle {commit.arm} (B {commit.boundary:#x}, "
                     f"epoch {commit.epoch})")
            r.check(commit.done_hi >= passed_lo - RETIRE_SLACK,
                    lambda: f"{where}: done by cycle {commit.done_hi} before every active stream "
                    f"passed B (cycle {passed_lo} at the earliest)")
            limit = passed_hi + COPY_CYCLES * commit.dirty + RETIRE_SLACK
            r.check(commit.done_lo <= limit, lambda: f"{where}: still in progress at cycle "
                    f"{commit.done_lo}, every active stream passed B by cycle {passed_hi}")
            commit.passed = (passed_lo, passed_hi)

    # Slot pressure -------------------------------------------------------------------
    def register_low(self, period, address, start, end):
        value = RESET_VALUES[address]
        history = period.history.get(address)
        if not history:
            return value
        low = None
        for t, v in history:
            if t <= start:
                value = v
            elif t <= end:
                low = v if low is None else min(low, v)
        return value if low is None else min(value, low)

    def register_high(self, period, address, start, end):
        value = RESET_VALUES[address]
        best = None
        for t, v in period.history.get(address, ()):
            if t <= start:
                value = v
            elif t <= end:
                best = v if best is None else max(best, v)
        return value if best is None else max(value, best)

    def slot_pressure_pass(self, period):
        """Flag packets that may have been refused a slot: the stream or its
        output may have been at its cap at the request, or the whole buffer
        full during the admission bound."""
        # Slot intervals from the lookup to the free, per stream, output and in all
        intervals = {kind: defaultdict(lambda: ([], [])) for kind in ("stream", "port", "all")}
        owners = []
        all_starts, all_ends = intervals["all"][0]
        for stream, runs in period.runs.items():
            stream_starts, stream_ends = intervals["stream"][stream]
            for run in runs:
                single = run.segments[0].port if len(run.segments) == 1 else None
                for packet in run.packets:
                    position = unwrap(packet.seq, run.start)
                    port = run.segment(position).port if single is None else single
                    # Not sent: dropped by the time its position left, or
                    # still held if the position never left
                    outputs = run.outputs.get(position)
                    fate = packet.fate
                    free = INFINITY
                    if outputs:
                        free = fate["commit"][1]
                        for output in outputs:
                            if self.matches(packet, output, period):
                                free = output.last
                    start = fate["lookup"][0]
                    stream_starts.append(start)
                    stream_ends.append(free)
                    port_starts, port_ends = intervals["port"][port]
                    port_starts.append(start)
                    port_ends.append(free)
                    all_starts.append(start)
                    all_ends.append(free)
                    owners.append((packet, stream, port))
        for table in intervals.values():
            for starts, ends in table.values():
                starts.sort()
                ends.sort()
        left = bisect.bisect_left
        right = bisect.bisect_right
        by_stream = intervals["stream"]
        by_port = intervals["port"]
        fixed = not any(period.history.get(address)
                        for address in (REG_STREAM_CAP, REG_OUTPUT_CAP))
        stream_cap = RESET_VALUES[REG_STREAM_CAP]
        output_cap = RESET_VALUES[REG_OUTPUT_CAP]
        for packet, stream, port in owners:
            # A request at a cap is refused at once, and one below the caps
            # that finds a free slot is granted, so every count is taken up
            # to the latest grant. The packet's own interval is among them.
            lookup = packet.fate["lookup"]
            start = lookup[0]
            end = lookup[1] + GRANT_CYCLES
            if not fixed:
                stream_cap = self.register_low(period, REG_STREAM_CAP, start, end)
                output_cap = self.register_low(period, REG_OUTPUT_CAP, start, end)

            # Only a request that may find the buffer full waits and holds its input
            if right(all_starts, end) - left(all_ends, start) > NUM_SLOTS:
                packet.fate["slot_pressure"] = True
                packet.fate["slot_wait"] = True
                continue

            starts, ends = by_stream[stream]
            if right(starts, end) - left(ends, start) > stream_cap:
                packet.fate["slot_pressure"] = True
                continue
            starts, ends = by_port[port]
            if right(starts, end) - left(ends, start) > output_cap:
                packet.fate["slot_pressure"] = True

    # -------------------------------------------------------------------------
    # Input hold: tready low inside a packet
    # -------------------------------------------------------------------------
    def gap_free(self):
        """Per input, the cycle spans in which its source inserts no gap."""
        changes = defaultdict(list)
        for command in self.commands:
            if command.kind == "pace" and command.args[1].startswith("gaps:"):
                percent = int(command.args[1].split(":")[1])
                changes[int(command.args[0])].append((command.time, percent))
        spans = {}
        for port in range(NUM_PORTS):
            free, start = [], 0
            for time, percent in sorted(changes[port]):
                if percent and start is not None:
                    free.append((start, time))
                    start = None
                elif not percent and start is None:
                    start = time + 2
            if start is not None:
                free.append((start, INFINITY))
            spans[port] = free
        return spans

    def input_hold_pass(self):
        """An input may hold tready low after STAGED_BEATS payload beats until
        the slot request is answered. A request at a cap is answered at once,
        and only one that may find the buffer full waits, up to ADMIT from the
        header. Checked on sources without gaps, where every cycle without a
        beat is a tready-low cycle."""
        r = self.results
        spans = self.gap_free()
        longest = {False: None, True: None}
        for packet in self.packets:
            if packet.header_cycle is None or packet.cut or packet.err or \
                    packet.header_keep is not None:
                continue
            header, last = packet.header_cycle, packet.last_cycle
            if not any(first <= header and last < end for first, end in spans[packet.port]):
                continue
            hold = last - header - SIZE_BYTES[packet.size_code] // 32
            waits = bool(packet.fate.get("slot_wait"))
            if waits:
                period = self.period_at(header)
                admit = self.register_high(period, REG_ADMIT, header - APB_EFFECT_MAX, header)
                limit = admit - STAGED_BEATS + HOLD_SLACK
            else:
                limit = LOOKUP_MAX + GRANT_CYCLES - STAGED_BEATS + HOLD_SLACK
            if longest[waits] is None or hold > longest[waits][0]:
                longest[waits] = (hold, packet)
            r.check(hold <= limit,
                    lambda: f"{packet.name()}: input {packet.port} held tready low {hold} "
                    f"cycles inside the packet (header at cycle {header}), limit {limit} for a "
                    + ("request that may wait for a free slot" if waits else
                       "request answered at once"))
        for waits, name in ((False, "answered at once"), (True, "that may wait for a slot")):
            if longest[waits] is not None:
                hold, packet = longest[waits]
                r.measures[f"longest input hold, requests {name}"] = \
                    f"{hold} cycles ({packet.name()})"

    # -------------------------------------------------------------------------
    # Output stall: tready from the stimulus, tvalid from the output packets
    # -------------------------------------------------------------------------
    def stall_pass(self):
        r = self.results
        resets = sorted(self.log.resets)
        for port in range(NUM_PORTS):
            outputs = sorted((o for o in self.log.outputs if o.port == port), key=lambda o: o.first)
            firsts = [o.first for o in outputs]

            # Every beat moves in a tready cycle, and tvalid stays high from
            # the header to tlast, so a packet spans exactly BEATS such cycles
            for output in outputs:
                if output.cut:
                    continue
                high = output.last - output.first + 1 - \
                    self.ready.low_count(port, output.first, output.last)
                r.check(high == output.beats and self.ready.is_high(port, output.first),
                        lambda: f"{output.name()}: {output.beats} beats from cycle "
                        f"{output.first} to {output.last}, which hold {high} cycles of "
                        f"tready high in the stimulus")

            certain, possible = [], []
            for first, last in self.ready.low[port]:
                for a, b in self.outside_resets(first, min(last, self.end_cycle), resets):
                    self.classify_stall(port, a, b, outputs, firsts, certain, possible)
            self.stalls[port] = (certain, possible)
        if self.stall_kinds:
            r.measures["tready low past STALL_LIMIT"] = ", ".join(
                f"{count} {kind}" for kind, count in sorted(self.stall_kinds.items()))
        self.check_stall_reads()

    @staticmethod
    def outside_resets(first, last, resets):
        """first..last split around the reset periods."""
        pieces = []
        for start, end in resets:
            if start > last or end <= first:
                continue
            if start > first:
                pieces.append((first, start - 1))
            first = end
        if first <= last:
            pieces.append((first, last))
        return pieces

    def classify_stall(self, port, a, b, outputs, firsts, certain, possible):
        """Stall of one run a..b of tready low, from tvalid around it. tvalid is
        known high from a when a packet is in progress, and from the cycle its
        header surely waited when the run ends at a header. A tready cycle
        with no beat after the run shows tvalid low in all of the run."""
        period = self.period_at(a)
        limit = RESET_VALUES[REG_STALL_LIMIT]
        limits = []
        for t, value in period.history.get(REG_STALL_LIMIT, []):
            if t + APB_EFFECT_MAX <= a:
                limit = value
            elif t <= b:
                limits.append(value)
        begin = a + min([limit] + limits)
        if begin > b:
            return

        after = b + 1
        index = bisect.bisect_right(firsts, after) - 1
        output = outputs[index] if index >= 0 else None
        in_reset = any(start <= after < end for start, end in self.log.resets)
        valid_from = INFINITY
        if after > self.end_cycle or in_reset or (output is not None and output.cut and
                                                  output.first <= b):
            kind = "open at the end of the log or a reset"
        elif output is None or output.last < after:
            self.stall_kinds["no stall, tvalid low"] += 1
            return
        elif output.first < after:
            kind = "inside a packet"
            valid_from = a
        else:
            kind = "open before a header"
            owner = self.output_owner.get(id(output))
            if owner is not None:
                run, position = owner
                waits = run.releasable_by.get(position, INFINITY) + PRESENT_SLACK
                if waits + limit <= b:
                    kind = "before a header that surely waited"
                    valid_from = max(a, waits)

        possible.append((begin, b))
        certain_begin = valid_from + limit
        if not limits and certain_begin <= b:
            certain.append((certain_begin, b))
            self.irq_events.append((IRQ_STALL, begin, certain_begin + STALL_SLACK, True))
        else:
            if limits:
                kind = "open, STALL_LIMIT written"
            self.irq_events.append((IRQ_STALL, begin, b + STALL_SLACK, False))
        self.stall_kinds[kind] += 1

    def check_stall_reads(self):
        r = self.results
        decided = 0
        for period_index, time, value, line in self.stall_reads:
            where = f"OUTPUT_STALL {value:#x} read at cycle {time} (log line {line})"
            r.check(value >> NUM_PORTS == 0, lambda: f"{where}: bits above the outputs set")
            for port in range(NUM_PORTS):
                certain, possible = self.stalls[port]
                window = (time - STALL_SLACK, time)
                surely = any(first <= window[0] and window[1] <= last for first, last in certain)
                maybe = any(first <= window[1] and window[0] <= last for first, last in possible)
                seen = value >> port & 1
                decided += surely or not maybe
                if surely:
                    r.check(seen, lambda: f"{where}: output {port} clear, but tvalid has been "
                            f"high with tready low for more than STALL_LIMIT cycles")
                elif not maybe:
                    r.check(not seen, lambda: f"{where}: output {port} set, but it cannot "
                            f"have been stalled")
        if self.stall_reads:
            r.measures["OUTPUT_STALL bits fixed by the tready pattern"] = \
                f"{decided} of {NUM_PORTS * len(self.stall_reads)}"

    # -------------------------------------------------------------------------
    # Accounting: every packet sent once or counted, counters and IRQ_STATUS
    # -------------------------------------------------------------------------
    def accounting_pass(self):
        r = self.results
        resets = sorted(self.log.resets)
        for packet in self.packets:
            fate = packet.fate
            if packet.cut:
                continue
            if packet.header_cycle is None:
                dropped_by_reset = any(start >= packet.time for start, _ in resets)
                r.check(dropped_by_reset,
                        lambda: f"{packet.name()}: never taken by input {packet.port}")
                continue
            if fate.get("result") != "looked up":
                continue
            if "emitted" in fate:
                r.check(not packet.framing_fault,
                        lambda: f"{packet.name()}: sent although malformed "
                        f"({packet.err})")
                continue
            causes = set()
            for value in fate.get("options", {}).values():
                if value:
                    causes |= value
            if fate.get("discarded"):
                # Released to a disabled output, or still held, or dropped
                if causes:
                    self.drops.append((packet, causes | {DISCARDED}, fate["lookup"][0], INFINITY))
                continue
            if not causes and fate.get("pending"):
                self.pending.append(packet)
                continue
            if not r.check(causes, lambda: f"{packet.name()}: neither sent nor dropped for any "
                           "allowed cause"):
                continue
            times = list(fate.get("drop_time", {}).values()) or \
                [(fate["lookup"][0], fate["commit"][1])]
            t_lo = min(t for t, _ in times)
            t_hi = max(t for _, t in times)
            if packet.framing_fault:
                t_hi = max(t_hi, packet.last_cycle + COMMIT_MAX)
            if NO_SLOT in causes:
                t_hi = max(t_hi, fate["lookup"][1] + 65536)
            self.drops.append((packet, causes, t_lo, t_hi))
        for output in self.log.outputs:
            if id(output) not in self.output_owner:
                continue
        for record in self.fill_records:
            run, position, output, dec_lo, _ = record
            rel_lo = run.release.get(position, (dec_lo, None))[0]
            self.counted_events.append((FILLS, min(rel_lo, output.first), output.last, True))
        if self.discards:
            fixed = sum(1 for run, position, _ in self.discards
                        if position in run.discarded_by
                        or any(p > position for p in run.outputs))
            self.results.measures["discarded positions counted by a known cycle"] = \
                f"{fixed} of {len(self.discards)}"
        for run, position, rel_lo in self.discards:
            # Certain once a later position of the stream has been sent, or
            # once the position was surely picked at the disabled output
            later = [o[0].first for p, o in run.outputs.items() if p > position]
            if position in run.discarded_by:
                later.append(run.discarded_by[position])
            if later:
                self.counted_events.append((DISCARDED, rel_lo, min(later), True))
            else:
                self.counted_events.append((DISCARDED, rel_lo, INFINITY, False))
        for period in self.periods:
            for commit in period.commits:
                self.irq_events.append((IRQ_COMMIT_DONE, commit.done_lo, commit.done_hi,
                                        commit.done_hi != INFINITY))
        self.check_counters()
        self.check_irq_status()

    def last_clear(self, period_index, time, counter):
        start = self.periods[period_index].start
        for p, t, c in self.counter_clears:
            if p == period_index and c == counter and t < time:
                start = max(start, t)
        return start

    def check_counters(self):
        r = self.results
        groups = defaultdict(dict)
        for period_index, time, counter, value, line in self.counter_reads:
            groups[(period_index, line - counter)][counter] = (time, value, line)
        for (period_index, _), reads in sorted(groups.items()):
            period = self.periods[period_index]
            packet_reads = {c: v for c, v in reads.items() if c <= OVERRUN}
            if packet_reads:
                self.check_packet_counters(period, packet_reads)
            for counter, (time, value, line) in reads.items():
                if counter <= OVERRUN:
                    continue
                since = self.last_clear(period_index, time, counter)
                low = high = 0
                for cause, t_lo, t_hi, certain in self.counted_events:
                    if cause != counter or t_hi < period.start or t_lo >= period.end:
                        continue
                    inside = t_lo > since and t_hi + COUNT_SLACK < time
                    maybe = t_hi > since - COUNT_SLACK and t_lo < time + COUNT_SLACK
                    if inside and certain:
                        low += 1
                        high += 1
                    elif maybe:
                        high += 1
                r.check(low <= value <= high,
                        lambda: f"counter {COUNTER_NAMES[counter]} read {value} at "
                        f"cycle {time} (log line {line}), expected {low}" +
                        (f" to {high}" if high != low else ""))

    def check_packet_counters(self, period, reads):
        """One cause per dropped packet, the totals equal to the counters."""
        r = self.results
        groups = defaultdict(int)
        for packet, causes, t_lo, t_hi in self.drops:
            if packet.fate.get("period") != period.index:
                continue
            options = []
            optional = False
            for cause in sorted(causes):
                if cause not in reads:
                    optional = True
                    continue
                time = reads[cause][0]
                since = self.last_clear(period.index, time, cause)
                if t_lo > since and t_hi + COUNT_SLACK < time:
                    options.append(cause)
                elif t_hi > since - COUNT_SLACK and t_lo < time + COUNT_SLACK:
                    options.append(cause)
                    optional = True
                else:
                    optional = True
            if options:
                groups[(tuple(options), optional)] += 1
        demand = {cause: reads[cause][1] for cause in reads}
        feasible = assignment_exists(groups, demand)
        detail = ", ".join(f"{COUNTER_NAMES[c]} {reads[c][1]}" for c in sorted(reads))
        if not r.check(feasible,
                       lambda: f"drop counters at cycle {min(v[0] for v in reads.values())} "
                       f"({detail}) do not fit the model's drops"):
            summary = defaultdict(lambda: [0, 0])
            for (options, optional), count in groups.items():
                for cause in options:
                    summary[cause][1] += count
                    if len(options) == 1 and not optional:
                        summary[cause][0] += count
            for cause in sorted(reads):
                low, high = summary[cause]
                r.note(f"  {COUNTER_NAMES[cause]}: read {reads[cause][1]}, model {low} certain, "
                       f"{high} possible")

    def check_irq_line(self):
        """irq is the OR of IRQ_STATUS and IRQ_ENABLE, seen at each IRQ_STATUS read."""
        changes = sorted(self.log.irq)
        times = [t for t, _ in changes]
        for time, masked, line in self.irq_levels:
            index = bisect.bisect_right(times, time) - 1
            level = changes[index][1] if index >= 0 else 0
            near = any(abs(t - time) <= 2 for t in times)
            if not near:
                self.results.check(level == int(masked != 0),
                                   lambda: f"irq {level} at cycle {time}, but IRQ_STATUS and "
                                           f"IRQ_ENABLE read there give {masked:#x} "
                                           f"(log line {line})")

    def check_irq_status(self):
        self.check_irq_line()
        r = self.results
        for period_index, time, value, line in self.irq_reads:
            period = self.periods[period_index]
            for bit in range(8):
                since = period.start
                for p, t, mask in self.irq_clears:
                    if p == period_index and t < time and mask >> bit & 1:
                        since = max(since, t)
                certain = False
                possible = False
                events = [(b, lo, hi, c) for b, lo, hi, c in self.irq_events if b == bit]
                for packet, causes, t_lo, t_hi in self.drops:
                    if packet.fate.get("period") != period_index:
                        continue
                    for cause, irq_bit in IRQ_OF_CAUSE.items():
                        if irq_bit == bit and cause in causes:
                            events.append((bit, t_lo, t_hi, causes == {cause}))
                for _, t_lo, t_hi, is_certain in events:
                    if t_hi < period.start or t_lo >= period.end:
                        continue
                    if is_certain and t_lo > since and t_hi + COUNT_SLACK < time:
                        certain = True
                    if t_hi > since - COUNT_SLACK and t_lo < time + COUNT_SLACK:
                        possible = True
                seen = value >> bit & 1
                if certain:
                    r.check(seen,
                            lambda: f"IRQ_STATUS {value:#x} at cycle {time} (log line {line}): "
                            f"bit {bit} clear, an event of it happened")
                elif not possible:
                    r.check(not seen,
                            lambda: f"IRQ_STATUS {value:#x} at cycle {time} (log line {line}): "
                            f"bit {bit} set with no event of it")


# -----------------------------------------------------------------------------
# Assignment of drop causes to counters
# -----------------------------------------------------------------------------
def assignment_exists(groups, demand):
    """groups: {(causes, optional): count}. Each packet takes one of its causes
    (an optional one may take none); every cause must get exactly its demand.
    Solved as a flow with lower bounds."""
    nodes = ["source", "sink", "super_source", "super_sink"]
    group_keys = list(groups)
    nodes += [("group", i) for i in range(len(group_keys))]
    nodes += [("cause", c) for c in demand]
    index = {n: i for i, n in enumerate(nodes)}
    graph = [dict() for _ in nodes]
    excess = [0] * len(nodes)

    def edge(a, b, low, high):
        u, v = index[a], index[b]
        graph[u][v] = graph[u].get(v, 0) + (high - low)
        graph[v].setdefault(u, 0)
        excess[v] += low
        excess[u] -= low

    for i, key in enumerate(group_keys):
        causes, optional = key
        count = groups[key]
        edge("source", ("group", i), 0 if optional else count, count)
        for cause in causes:
            if cause in demand:
                edge(("group", i), ("cause", cause), 0, count)
    for cause, value in demand.items():
        edge(("cause", cause), "sink", value, value)
    edge("sink", "source", 0, 10 ** 9)
    need = 0
    for i, value in enumerate(excess):
        if value > 0:
            graph[index["super_source"]][i] = graph[index["super_source"]].get(i, 0) + value
            graph[i].setdefault(index["super_source"], 0)
            need += value
        elif value < 0:
            graph[i][index["super_sink"]] = graph[i].get(index["super_sink"], 0) - value
            graph[index["super_sink"]].setdefault(i, 0)
    return max_flow(graph, index["super_source"], index["super_sink"]) == need


def max_flow(graph, source, sink):
    total = 0
    while True:
        parent = {source: None}
        queue = [source]
        for u in queue:
            for v, capacity in graph[u].items():
                if capacity > 0 and v not in parent:
                    parent[v] = u
                    queue.append(v)
        if sink not in parent:
            return total
        bottleneck = INFINITY
        v = sink
        while parent[v] is not None:
            bottleneck = min(bottleneck, graph[parent[v]][v])
            v = parent[v]
        v = sink
        while parent[v] is not None:
            u = parent[v]
            graph[u][v] -= bottleneck
            graph[v][u] = graph[v].get(u, 0) + bottleneck
            v = u
        total += bottleneck
