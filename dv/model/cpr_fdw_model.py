# =============================================================================
# cpr_fdw_model.py : weighting engine transaction-level reference model
# =============================================================================

import bisect
import sys
import zlib
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

import numpy

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cpr_fdw_arith import (delay, sky_frequency, phase, quarter_table, unit_vector,  # noqa: E402,F401
                           weight, weigh_sample, weigh_words, signed)
from cpr_fdw_files import PAYLOAD_BEATS, engine_view, header_checksum  # noqa: E402

MASK32 = 0xFFFFFFFF
INF = 1 << 62
BACK_LIMIT = 4096
CLEAR_CYCLES = 1024
EPOCH_MASK = 0xFFFF

# Slack of the timing windows, in cycles
READ_SLACK = 2          # a change at edge x is surely seen by a read at x + 2
EVENT_SLACK = 6         # counters and causes may register a few edges late
DRAIN_LATENCY = 36      # header in to header out at an idle output, with margin
IDLE_SLACK = 4

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ID_VALUE = 0x46440100
ADDR = {
    "ID": 0x000, "RUN": 0x004, "LAYOUT": 0x008, "SHIFT": 0x00C, "CHANNEL_STEP": 0x010,
    "LAG": 0x014, "JUMP": 0x018, "IDLE": 0x01C, "COMMIT_SEQ": 0x020, "COMMAND": 0x024,
    "STATUS": 0x028, "HIGHEST": 0x02C, "BOUNDARY": 0x030, "INPUT_STOP": 0x034, "IRQ_STATUS": 0x040,
    "IRQ_ENABLE": 0x044, "TABLE_INDEX": 0x080, "TABLE_OP": 0x084,
}
TABLE_DATA = 0x090
COUNTER_BASE = 0x100
NAME_OF = {value: name for name, value in ADDR.items()}
for _word in range(6):
    NAME_OF[TABLE_DATA + 4 * _word] = f"TABLE_DATA{_word}"
COUNTER_NAMES = ["packets in", "packets out", "malformed", "sequence error", "unmapped",
                 "stale", "range error", "saturated", "late commits", "refused"]
for _index in range(10):
    NAME_OF[COUNTER_BASE + 4 * _index] = f"COUNTER{_index}"

RESET_VALUES = {"RUN": 0x0102, "LAYOUT": 0, "SHIFT": 0x11, "CHANNEL_STEP": 0, "LAG": 0x10,
                "JUMP": 0x400, "IDLE": 0x10000, "COMMIT_SEQ": 0, "IRQ_ENABLE": 0,
                "TABLE_INDEX": 0, "INPUT_STOP": 0x100}
WRITE_MASKS = {"RUN": 0xFF03, "LAYOUT": 0x0707, "SHIFT": 0x1F, "CHANNEL_STEP": MASK32,
               "LAG": 0xFFFF, "JUMP": 0xFFFFFF, "IDLE": 0xFFFFFF, "COMMIT_SEQ": MASK32,
               "IRQ_ENABLE": 0x3FF, "TABLE_INDEX": 0x103FF, "INPUT_STOP": 0xFFFF}
LOCKED = ("RUN", "LAYOUT", "SHIFT", "CHANNEL_STEP")
LAG_MAX = 0x7FFF
READ_ONLY = ("ID", "STATUS", "HIGHEST", "BOUNDARY")

# Causes and counters
CAUSE_DONE, CAUSE_REFUSED, CAUSE_LATE, CAUSE_MALFORMED, CAUSE_SEQUENCE, CAUSE_UNMAPPED, \
    CAUSE_STALE, CAUSE_RANGE, CAUSE_SATURATION, CAUSE_STOP = range(10)
CAUSES = 10
C_IN, C_OUT, C_MALFORMED, C_SEQUENCE, C_UNMAPPED, C_STALE, C_RANGE, C_SATURATED, C_LATE, \
    C_REFUSED = range(10)

STATUS_FIELDS = (("busy", 0, 1), ("armed", 1, 1), ("h_valid", 2, 1), ("cleared", 3, 1),
                 ("refused", 4, 1), ("late", 5, 1), ("epoch", 16, 16))


def serial(a, b):
    return signed(a - b, 32)


def strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


# -----------------------------------------------------------------------------
# Timelines
# -----------------------------------------------------------------------------
class Signal:
    """A value that changes at edges known within a window [lo, hi]. A read
    completing at sure or later sees it, hi + READ_SLACK unless given."""

    def __init__(self, value):
        self.changes = [(-INF, -INF, -INF, value)]

    def set(self, lo, hi, value, sure=None):
        self.changes.append((lo, hi, hi + READ_SLACK if sure is None else sure, value))

    def allowed(self, cycle):
        base, maybe = self.changes[0][3], set()
        for lo, hi, sure, value in self.changes[1:]:
            if sure <= cycle:
                base, maybe = value, set()
            elif lo <= cycle - 1:
                maybe.add(value)
        return {base} | maybe


class EventCounter:
    """Counted events, each at an edge within [lo, hi], and clears."""

    def __init__(self, saturate=MASK32):
        self.events = []
        self.clears = [-INF]
        self.bases = {}
        self.saturate = saturate

    def add(self, lo, hi, count=1):
        if count:
            self.events.append((lo, hi + EVENT_SLACK, count))

    def clear(self, cycle):
        self.clears.append(cycle)

    def deposit(self, cycle, value):
        """A value set from the testbench after the edge of cycle."""
        self.clears.append(cycle)
        self.bases[cycle] = value

    def cut(self, start):
        # A reset loses every event not yet made
        self.events = [(lo, min(hi, start), count) for lo, hi, count in self.events if lo < start]

    def range_at(self, cycle):
        last = max(c for c in self.clears if c < cycle)
        low = high = self.bases.get(last, 0)
        for lo, hi, count in self.events:
            if lo > last and hi <= cycle - READ_SLACK:
                low += count
            if hi > last and lo <= cycle - 1:
                high += count
        return min(low, self.saturate), min(high, self.saturate)

    def set_at(self, cycle):
        """(surely set, maybe set) for a sticky cause; an event on the edge of
        a W1C leaves the cause set."""
        last = max(c for c in self.clears if c < cycle)
        sure = maybe = False
        for lo, hi, count in self.events:
            if lo >= last and hi <= cycle - READ_SLACK:
                sure = True
            if hi >= last and lo <= cycle - 1:
                maybe = True
        return sure, maybe or sure


class ReadyTimeline:
    """Output tready modes from the stimulus: on, off or either."""

    def __init__(self, commands):
        self.segments = [(-INF, "on")]
        for command in commands:
            if command.kind == "ready":
                mode = command.args[0]
                bits = mode[8:] if mode.startswith("pattern:") else ""
                if mode in ("on", "random:100") or (bits and set(bits) == {"1"}):
                    state = "on"
                elif mode == "off" or mode.startswith("random:0:") or (bits and set(bits) == {"0"}):
                    state = "off"
                else:
                    state = "maybe"
                self.segments.append((command.time, state))

    def spans(self):
        segments = self.segments
        for position, (begin, state) in enumerate(segments):
            end = segments[position + 1][0] if position + 1 < len(segments) else INF
            yield begin, end, state

    def next_window(self, start, length):
        """First cycle Y >= start with tready surely high over [Y, Y + length]."""
        run_begin = None
        for begin, end, state in self.spans():
            if end <= start:
                continue
            if state != "on":
                run_begin = None
                continue
            if run_begin is None:
                run_begin = max(begin, start)
            if end - run_begin > length:
                return run_begin
        return INF

    def earliest_high(self, start, count):
        """Cycle of the count-th cycle at or after start in which tready may
        be high."""
        for begin, end, state in self.spans():
            if end <= start or state == "off":
                continue
            first = max(begin, start)
            if end - first >= count:
                return first + count - 1
            count -= end - first
        return INF


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
MAP_EMPTY = (0, 0, 0)                 # valid, A0, F0
MODEL_EMPTY = (0, 0, 0, 0, 0)         # g, theta, n0, tau1, tau0


def map_words(entry):
    valid, a0, f0 = entry
    return (f0 & MASK32, ((f0 >> 32) & 0xFF) | (a0 << 16) | (valid << 31), 0, 0, 0, 0)


def model_words(entry):
    gain, theta, n0, tau1, tau0 = entry
    tau0 &= (1 << 44) - 1
    return (gain, theta, n0, tau1 & MASK32, tau0 & MASK32, tau0 >> 32)


def map_entry(words):
    return (words[1] >> 31, (words[1] >> 16) & 0xFF, words[0] | ((words[1] & 0xFF) << 32))


def model_entry(words):
    return (words[0] & 0xFFFF, words[1], words[2], signed(words[3], 32),
            signed(words[4] | ((words[5] & 0xFFF) << 32), 44))


# -----------------------------------------------------------------------------
# Expectations
# -----------------------------------------------------------------------------
@dataclass
class Expected:
    """One input packet's outcome."""
    packet: object
    header_cycle: int
    last_cycle: int
    fate: str = None          # out, malformed, sequence, unmapped, stale, lost
    header: bytes = None
    words: numpy.ndarray = None
    crc: int = None
    epoch: int = None
    finish: int = INF         # cycle by which its last beat has surely left
    open_reason: str = None   # set when the outcome is not certain
    alternatives: tuple = ()
    saturated: int = 0
    range_error: bool = False
    input_end: int = None     # tlast, or the cycle at which the input stop limit ended it
    stop: tuple = None        # (cycle, beats taken) when the limit stopped it


@dataclass
class ApbExpect:
    record: object
    command: object
    errors: set
    fields: list = field(default_factory=list)   # (name, shift, width, allowed values)
    note: str = ""
    open_reason: str = None


@dataclass
class Commit:
    boundary: int
    epoch: int
    arm: int
    changed_map: int
    changed_model: int
    beats: int
    retire: tuple = None
    swap: tuple = None
    done: tuple = None
    marks: list = field(default_factory=list)     # timeline entries made by the retirement
    kept: tuple = None                            # R and the forgotten note before it


class ModelError(Exception):
    pass


# -----------------------------------------------------------------------------
# Engine
# -----------------------------------------------------------------------------
class Engine:
    def __init__(self, commands, packets, log):
        self.commands = commands
        self.packets = packets
        self.log = log
        self.ready = ReadyTimeline(commands)
        self.expected = []
        self.apb = []
        self.problems = []
        self.opens = []
        self.counters = [EventCounter() for _ in range(10)]
        self.causes = [EventCounter() for _ in range(CAUSES)]
        self.stops = {}
        self.signals = {}
        self.commit_log = []
        self.cover = defaultdict(int)
        self.weight_cache = {}
        self.delay_cache = {}
        self.images = {}
        self.reset_state(0, initial=True)

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------
    def signal(self, name, lo, hi, value, sure=None):
        if name not in self.signals:
            self.signals[name] = Signal(value)
        self.signals[name].set(lo, hi, value, sure)

    def reset_state(self, cycle, initial=False, start=None):
        """cycle is the first edge with rst_n high and start the first with
        it low. Reads from cycle on see the reset values, and the clear ends
        at edge cycle + 1,023."""
        self.registers = dict(RESET_VALUES)
        self.staging = {tuple([0] * 6)}
        self.causes_clear = cycle
        clear_end = cycle - 1 + CLEAR_CYCLES
        self.clear_done = (clear_end, clear_end + 1)
        self.highest = None
        self.retired = None
        self.forgotten = None
        self.epoch = 0
        self.boundary = 0
        self.commit = None
        self.last_lookup = cycle
        self.idle_written = cycle
        self.idle_open = None
        self.errors_since_restart = 0
        self.edge_of_highest = None
        self.highest_before = None
        self.shadow_map = [MAP_EMPTY] * 1024
        self.shadow_model = [MODEL_EMPTY] * 256
        self.dirty_map = set()
        self.dirty_model = set()
        self.images = {0: (list(self.shadow_map), list(self.shadow_model))}
        self.inflight = {}       # latest drain bound of the accepted packets of an epoch
        self.reset_cycle = cycle
        lo = hi = start if start is not None else cycle
        sure = cycle
        if initial:
            lo = hi = sure = -INF
        for name, value in self.registers.items():
            self.signal(name, lo, hi, value, sure)
        for name in ("busy", "armed", "h_valid", "cleared", "refused", "late", "epoch",
                     "HIGHEST", "BOUNDARY"):
            self.signal(name, lo, hi, 0, sure)
        self.signal("cleared", clear_end, clear_end, 1, clear_end + 1)
        for counter in self.counters + self.causes:
            counter.clear(lo)

    # -------------------------------------------------------------------------
    # Drain bound
    # -------------------------------------------------------------------------
    def drain_bounds(self, takes):
        """Per packet in header order, the cycle by which its last beat has
        left. The bound rests on one beat per cycle and the 32-cycle latency
        of an idle output, with margin, and holds only while tready is high."""
        previous = -INF
        bounds = {}
        for index, header, last in takes:
            if last < 0:
                bounds[index] = INF
                continue
            beats = PAYLOAD_BEATS.get(self.packets[index].size_code, 32)
            span = DRAIN_LATENCY + beats
            start = self.ready.next_window(max(header, last), span)
            finish = start + span if start < INF else INF
            if previous > last:
                if previous == INF:
                    finish = INF
                else:
                    quick = beats + 1
                    begin = self.ready.next_window(previous, quick)
                    follow = previous + quick if begin == previous else (
                        self.ready.next_window(previous, span) + span)
                    finish = max(finish, follow)
            bounds[index] = finish
            previous = finish
        return bounds

    # -------------------------------------------------------------------------
    # Commit state
    # -------------------------------------------------------------------------
    def in_progress(self, cycle):
        """True, False or None (not certain) for busy before an edge. Busy
        is taken before the edge, so a request on the edge at which it clears
        still sees it set."""
        commit = self.commit
        if commit is None:
            return False
        if commit.done is None:
            # Inside the idle window the commit may have retired at its start
            # and be done one edge later
            if self.idle_open is not None and cycle >= self.idle_open[0] + 2:
                return None
            return True
        if cycle <= commit.done[0]:
            return True
        if cycle >= commit.done[1] + 1:
            return False
        return None

    def retire(self, lo, hi):
        commit = self.commit
        commit.retire = (lo, hi)
        commit.kept = (self.retired, self.forgotten)
        self.retired = commit.boundary
        self.forgotten = None
        swap_hi = max(hi, self.inflight.get(self.epoch, -INF))
        commit.swap = (lo, swap_hi)
        copy = 16 + 2 * commit.changed_map + (commit.beats + 1) * commit.changed_model
        commit.done = (lo + 1, swap_hi + copy + 2 if swap_hi < INF else INF)
        commit.marks = []
        for name, start, end, value in (("armed", lo, hi, 0),
                                        ("epoch", lo, swap_hi, commit.epoch & EPOCH_MASK),
                                        ("busy", commit.done[0], commit.done[1], 0)):
            self.signal(name, start, end, value)
            commit.marks.append((self.signals[name].changes, self.signals[name].changes[-1]))
        self.causes[CAUSE_DONE].add(commit.done[0], commit.done[1])
        events = self.causes[CAUSE_DONE].events
        commit.marks.append((events, events[-1]))

    def unretire(self):
        """Take back a retirement made by a lookup on the edge of a re-base,
        which is judged on the state before the edge."""
        commit = self.commit
        for entries, entry in commit.marks:
            entries.remove(entry)
        commit.marks = []
        commit.retire = commit.swap = commit.done = None
        self.retired, self.forgotten = commit.kept

    def extend_copy(self, cycles):
        """A dropped header-only packet takes the map from the copy-back."""
        commit = self.commit
        lo, hi = commit.done
        commit.done = (lo, hi + cycles)
        busy = self.signals["busy"].changes
        events = self.causes[CAUSE_DONE].events
        for position, (entries, entry) in enumerate(commit.marks):
            if entries is busy:
                replacement = (entry[0], entry[1] + cycles, entry[2] + cycles, entry[3])
            elif entries is events:
                replacement = (entry[0], entry[1] + cycles, entry[2])
            else:
                continue
            entries[entries.index(entry)] = replacement
            commit.marks[position] = (entries, replacement)

    def close_commit(self, cycle):
        """A request was accepted, so the commit is done before this edge."""
        if self.commit.retire is None:
            lo, hi = self.idle_open
            self.retire(lo, min(hi, cycle - 2))
        self.finish_commit()

    def finish_commit(self):
        self.epoch = self.commit.epoch
        self.inflight = {self.epoch: self.inflight.get(self.epoch, -INF)}
        self.commit = None

    def advance(self, cycle):
        """Idle retirement and commit completion up to an edge. Returns a
        reason when the idle retirement may or may not have happened."""
        commit = self.commit
        if commit is None:
            return None
        uncertain = None
        self.idle_open = None
        near = self.highest is not None and serial(commit.boundary, self.highest) <= 1
        if commit.retire is None and self.registers["IDLE"] and near:
            idle = self.registers["IDLE"]
            # The count runs from the last lookup that was not a sequence
            # error, before the arm as well, and stays at IDLE once there, so
            # an arm after a quiet spell retires at once. B and H change only
            # at the arm and at lookups that restart the count, so d(B, H)
            # holds over the whole window.
            busy_until = max(self.inflight.get(self.epoch, -INF), self.last_lookup)
            lo = max(self.last_lookup + idle, commit.arm + 1, self.idle_written + 1)
            hi = INF
            if busy_until < INF:
                hi = max(busy_until + idle, commit.arm, self.idle_written) + IDLE_SLACK
            if hi < cycle:
                if lo == commit.arm + 1:
                    self.cover["idle count at IDLE before the arm"] += 1
                self.retire(lo, hi)
                if self.errors_since_restart:
                    self.cover["idle retirement behind sequence errors"] += 1
            elif lo < cycle:
                uncertain = "idle retirement window (section 7.4)"
                self.idle_open = (lo, hi)
        elif (commit.retire is None and self.registers["IDLE"] and not near
              and cycle > max(self.last_lookup, commit.arm) + self.registers["IDLE"]):
            self.cover["idle retirement barred by d(B, H) > 1"] += 1
        if commit.done is not None and cycle >= commit.done[1] + 1:
            self.finish_commit()
        return uncertain

    # -------------------------------------------------------------------------
    # Header and lookup
    # -------------------------------------------------------------------------
    def layout(self):
        value = self.registers["LAYOUT"]
        return value & 7, (value >> 8) & 7

    def header_taken(self, expected):
        cycle = expected.header_cycle
        run = self.registers["RUN"]
        expected.run = run
        expected.layout = self.layout()
        expected.shift = self.registers["SHIFT"]
        expected.step = signed(self.registers["CHANNEL_STEP"], 32)
        view = engine_view(expected.packet, run)
        expected.view = view
        stop = self.stops.get(expected.packet.index)
        if stop is not None:
            # Payload beats from the one that did not come are zero
            stop_cycle, beats = stop
            payload = beats - 1
            if payload < view.words.shape[0]:
                view.words[payload:] = 0
                view.faulty = True
                view.beats_sent = min(view.beats_sent, payload)
            self.causes[CAUSE_STOP].add(stop_cycle, stop_cycle + 2)
        self.counters[C_IN].add(cycle, cycle)
        if not view.header_ok:
            expected.fate = "malformed"
            self.counters[C_MALFORMED].add(cycle, cycle + 4)
            self.causes[CAUSE_MALFORMED].add(cycle, cycle + 4)

    def choose_copy(self, seq):
        commit = self.commit
        if commit is not None and serial(seq, commit.boundary) >= 0:
            return commit.epoch
        return self.epoch

    def lookup(self, expected, cycle):
        uncertain = self.advance(cycle)
        view = expected.view
        seq = int.from_bytes(view.header[4:8], "big")
        index = ((view.header[1] & 0xF) << 6) | (view.header[2] & 0x3F)
        jump = self.registers["JUMP"]
        if self.edge_of_highest != cycle:
            self.edge_of_highest = cycle
            self.highest_before = self.highest
        if self.highest is not None and (serial(seq, self.highest) > jump or
                                         serial(seq, self.highest) < -BACK_LIMIT):
            expected.fate = "sequence"
            self.counters[C_SEQUENCE].add(cycle, cycle)
            self.causes[CAUSE_SEQUENCE].add(cycle, cycle)
            self.header_only(expected, cycle)
            self.errors_since_restart += 1
            return
        commit = self.commit
        reaches = self.last_lookup + self.registers["IDLE"]
        if (commit is not None and commit.retire is None and self.registers["IDLE"]
                and serial(commit.boundary, self.highest) <= 1
                and cycle == reaches and reaches > commit.arm):
            self.cover["lookup on the edge the idle count reaches IDLE"] += 1
        self.last_lookup = cycle
        self.errors_since_restart = 0
        stale = self.retired is not None and serial(seq, self.retired) < 0
        epoch = self.choose_copy(seq)
        entries, models = self.images[epoch]
        valid, a0, f0 = entries[index]
        log_antennas, log_channels = expected.layout
        clearing = cycle < self.clear_done[1]
        if clearing and cycle >= self.clear_done[0] - 2:
            expected.open_reason = "lookup at the end of the table clear (section 7.1)"
        if stale:
            expected.fate = "stale"
        elif clearing or not valid or a0 + (1 << log_antennas) > 256:
            expected.fate = "unmapped"
        else:
            expected.fate = "out"
        if uncertain and serial(seq, self.commit.boundary if self.commit else seq) < 0:
            expected.open_reason = uncertain
        if self.highest is None or serial(seq, self.highest) > 0:
            self.highest = seq
            self.signal("HIGHEST", cycle, cycle, seq)
        self.signal("h_valid", cycle, cycle, 1)
        if self.retired is not None and serial(self.highest, self.retired) > BACK_LIMIT:
            self.retired = None
        if self.forgotten is not None and serial(self.highest, self.forgotten[0]) > BACK_LIMIT:
            self.forgotten = None
        if expected.fate == "stale":
            self.counters[C_STALE].add(cycle, cycle)
            self.causes[CAUSE_STALE].add(cycle, cycle)
            self.header_only(expected, cycle)
        elif expected.fate == "unmapped":
            self.counters[C_UNMAPPED].add(cycle, cycle)
            self.causes[CAUSE_UNMAPPED].add(cycle, cycle)
            self.header_only(expected, cycle)
        else:
            self.weigh(expected, seq, epoch, a0, f0, models)
            self.inflight[epoch] = max(self.inflight.get(epoch, -INF), expected.finish)
            if (self.forgotten is not None and epoch == self.forgotten[1]
                    and serial(seq, self.forgotten[0]) < 0):
                self.cover["header before a boundary forgotten by a re-base"] += 1
        commit = self.commit
        if (commit is not None and commit.retire is None
                and serial(seq, commit.boundary) >= self.registers["LAG"]):
            self.retire(cycle, cycle)

    def header_only(self, expected, cycle):
        commit = self.commit
        if (expected.view.beats_sent == 0 and commit is not None and commit.swap is not None
                and commit.swap[0] <= cycle <= commit.done[1]):
            self.extend_copy(1)

    def weigh(self, expected, seq, epoch, a0, f0, models):
        view = expected.view
        cycle = expected.header_cycle + 2
        log_antennas, log_channels = expected.layout
        beats = view.words.shape[0]
        log_beats = beats.bit_length() - 1
        antennas = 1 << log_antennas
        step = expected.step
        range_error = False
        delays = []
        for number in range(a0, a0 + antennas):
            entry = models[number]
            key = (entry, seq)
            if key not in self.delay_cache:
                self.delay_cache[key] = delay(entry[4], entry[3], entry[2], seq)
            tau, out_of_range = self.delay_cache[key]
            delays.append(tau)
            range_error |= out_of_range
        w_re = numpy.zeros(beats, dtype=numpy.int64)
        w_im = numpy.zeros(beats, dtype=numpy.int64)
        for beat in range(beats):
            antenna = beat >> (log_beats - log_antennas)
            channel = (beat >> (log_beats - log_antennas - log_channels)) & ((1 << log_channels) - 1)
            entry = models[a0 + antenna]
            frequency = sky_frequency(f0, channel, step)
            key = (entry[0], entry[1], frequency, delays[antenna])
            parts = self.weight_cache.get(key)
            if parts is None:
                parts = weight(entry[0], phase(entry[1], frequency, delays[antenna]))
                self.weight_cache[key] = parts
            w_re[beat], w_im[beat] = parts
        words, saturated = weigh_words(view.words, w_re, w_im, expected.shift)
        header = bytearray(view.header)
        header[9] |= 1
        header[16:18] = (epoch & EPOCH_MASK).to_bytes(2, "big")
        header[10:12] = header_checksum(header).to_bytes(2, "big")
        expected.header = bytes(header)
        expected.words = words
        expected.crc = zlib.crc32(words.astype("<u4").tobytes()) & MASK32
        expected.epoch = epoch & EPOCH_MASK
        expected.saturated = saturated
        expected.range_error = range_error
        finish = expected.finish
        self.counters[C_OUT].add(expected.input_end + 1, finish)
        if view.faulty:
            self.counters[C_MALFORMED].add(cycle - 2, finish)
            self.causes[CAUSE_MALFORMED].add(cycle - 2, finish)
        if range_error:
            self.counters[C_RANGE].add(cycle, finish)
            self.causes[CAUSE_RANGE].add(cycle, finish)
        if saturated:
            self.counters[C_SATURATED].add(cycle, finish, saturated)
            self.causes[CAUSE_SATURATION].add(cycle, finish)

    # -------------------------------------------------------------------------
    # Register port
    # -------------------------------------------------------------------------
    def held(self, cycle):
        """(surely, maybe) a packet held before an edge. A header taken on
        the edge itself is not held yet."""
        sure = maybe = False
        for expected in self.taken:
            if expected.header_cycle >= cycle:
                break
            if expected.header_cycle < self.reset_cycle:
                continue
            end = expected.finish if expected.fate == "out" else expected.last_cycle + DRAIN_LATENCY
            if expected.last_cycle < 0:
                end = INF
            if expected.fate == "out":
                beats = expected.words.shape[0] + 1
                leave = max(expected.last_cycle + 1,
                            self.ready.earliest_high(expected.header_cycle + 1, beats))
            else:
                leave = expected.last_cycle
            # A stopped packet stays held until the tlast of its tail
            leave = max(leave, expected.last_cycle)
            end = max(end, expected.last_cycle) if expected.last_cycle >= 0 else end
            if leave >= cycle and expected.last_cycle >= 0:
                sure = True
            if end >= cycle:
                maybe = True
        return sure, maybe

    def apb_event(self, expect, cycle):
        command = expect.command
        record = expect.record
        uncertain = self.advance(cycle)
        address = record.address & 0xFFC
        name = NAME_OF.get(address)
        if record.write:
            self.apb_write(expect, cycle, name, command.data, command.strobe)
        else:
            self.apb_read(expect, cycle, name)
            # busy read clear ends a commit whose end the windows leave
            # open, so a later active read must see the new copy (section 9.3)
            if (name == "STATUS" and not record.error and not record.data & 1
                    and self.commit is not None and self.in_progress(cycle) is None):
                self.close_commit(cycle)
                self.cover["busy seen clear inside the commit window"] += 1
        if uncertain and name == "STATUS":
            expect.open_reason = expect.open_reason or uncertain

    def refuse(self, expect, why):
        expect.errors = {1}
        expect.note = why

    def decide(self, expect, sure, maybe, why):
        """pslverr from a rule that holds surely, maybe, or not. An open
        answer follows the observed one."""
        if sure:
            self.refuse(expect, why)
            return True
        if maybe:
            expect.errors = {0, 1}
            expect.open_reason = f"{why}: not certain at this cycle"
            return expect.record.error == 1
        return False

    def apb_write(self, expect, cycle, name, data, strobe):
        expect.errors = {0}
        full = strobe == 0xF
        if name is None:
            expect.note = "unlisted address, write ignored (section 9.4)"
            return
        if name in READ_ONLY:
            self.refuse(expect, "read-only register (section 9.4)")
            return
        if name == "COMMAND":
            if not full:
                self.refuse(expect, "COMMAND without all strobes (section 9.4)")
            elif cycle <= self.clear_done[0]:
                self.problems.append(f"{record_text(expect.record)}: COMMAND completed before "
                                     "the table clear finished (section 9.4)")
            elif data & 1:
                self.command(expect, cycle, data)
            else:
                expect.note = "COMMAND with bit 0 clear has no effect (section 7.3)"
            return
        if name == "TABLE_OP":
            if not full:
                self.refuse(expect, "TABLE_OP without all strobes (section 9.4)")
            else:
                if cycle <= self.clear_done[0]:
                    self.problems.append(f"{record_text(expect.record)}: table operation "
                                         "completed before the table clear finished "
                                         "(section 9.4)")
                self.table_op(expect, cycle, data & 3)
            return
        if name.startswith("COUNTER"):
            if not full:
                self.refuse(expect, "counter clear without all strobes (section 9.4)")
            else:
                self.counters[int(name[7:])].clear(cycle)
            return
        if name == "IRQ_STATUS":
            bits = data & strobe_mask(strobe) & ((1 << CAUSES) - 1)
            for bit in range(CAUSES):
                if bits >> bit & 1:
                    self.causes[bit].clear(cycle)
            return
        if name.startswith("TABLE_DATA"):
            word = int(name[10:])
            mask = strobe_mask(strobe)
            self.staging = {tuple((value & ~mask) | (data & mask) if k == word else value
                                  for k, value in enumerate(words)) for words in self.staging}
            return
        mask = strobe_mask(strobe)
        merged = (self.registers[name] & ~mask) | (data & mask)
        merged &= WRITE_MASKS[name]
        if name in LOCKED:
            progress = self.in_progress(cycle)
            held_sure, held_maybe = self.held(cycle)
            if self.decide(expect, progress is True or held_sure,
                           progress is None or held_maybe,
                           f"{name} locked while a commit is in progress or a packet is held "
                           "(section 9.4)"):
                return
            if progress is None:
                self.close_commit(cycle)
        if (name == "JUMP" and merged < 1) or (name == "LAG" and merged > LAG_MAX):
            expect.errors = {1}
            expect.open_reason = None
            expect.note = f"{name} out of range (section 9.4)"
            return
        if name in ("RUN", "LAYOUT"):
            run = merged if name == "RUN" else self.registers["RUN"]
            layout = merged if name == "LAYOUT" else self.registers["LAYOUT"]
            size = run & 3
            if size == 3 or (layout & 7) + ((layout >> 8) & 7) > size + 3:
                expect.errors = {1}
                expect.open_reason = None
                expect.note = "RUN and LAYOUT out of range (section 9.4)"
                return
        self.registers[name] = merged
        self.signal(name, cycle, cycle, merged)
        if name == "IDLE":
            self.idle_written = cycle

    def command(self, expect, cycle, data):
        rebase = bool(data & 2)
        target = self.registers["COMMIT_SEQ"]
        commit = self.commit

        # Every rule is judged on the state before the edge. A lookup on the
        # edge moves H and may retire the commit, and neither counts here.
        highest = self.highest_before if self.edge_of_highest == cycle else self.highest
        armed = commit is not None and (commit.retire is None or commit.retire[0] >= cycle)

        # Re-base of an armed commit
        if rebase and armed:
            if commit.retire is None and self.idle_open is not None:
                lo, hi = self.idle_open
                if self.decide(expect, False, True, "re-base while the idle rule may have "
                               "retired the commit (section 7.3)"):
                    self.retire(lo, min(hi, cycle - 1))
                    self.refused_command(cycle)
                    return
            self.replace(cycle, target)
            self.cover["re-base of an armed commit"] += 1
            if self.errors_since_restart:
                self.cover["re-base of an armed commit behind sequence errors"] += 1
            return

        # Any other command
        progress = self.in_progress(cycle)
        far = not rebase and highest is not None and serial(target, highest) > self.registers["JUMP"]
        why = ("commit more than J ahead of H (section 7.3)" if far and progress is not True
               else "commit command while a commit is in progress (section 7.3)")
        if self.decide(expect, progress is True or far, progress is None, why):
            self.refused_command(cycle)
            if far and progress is not True:
                self.cover["commit refused more than J ahead"] += 1
            return
        if rebase and highest is not None and serial(target, highest) <= 0:
            self.cover["re-base behind H"] += 1
        if self.commit is not None:
            self.close_commit(cycle)
        late = False
        if rebase or self.highest is None:
            boundary = target
            self.highest = (target - 1) & MASK32
            self.signal("HIGHEST", cycle, cycle, self.highest)
            self.signal("h_valid", cycle, cycle, 1)
            if rebase:
                self.forget_boundary()
        elif serial(target, self.highest) > 0:
            boundary = target
        else:
            boundary = (self.highest + 1) & MASK32
            late = True
        if late:
            self.counters[C_LATE].add(cycle, cycle)
            self.causes[CAUSE_LATE].add(cycle, cycle)
        self.signal("late", cycle, cycle, int(late))
        self.signal("refused", cycle, cycle, 0)
        self.signal("busy", cycle, cycle, 1)
        self.signal("armed", cycle, cycle, 1)
        self.signal("BOUNDARY", cycle, cycle, boundary)
        beats = PAYLOAD_BEATS.get(self.registers["RUN"] & 3, 32)
        commit = Commit(boundary, self.epoch + 1, cycle, len(self.dirty_map),
                        len(self.dirty_model), beats)
        self.images[commit.epoch] = (list(self.shadow_map), list(self.shadow_model))
        self.dirty_map, self.dirty_model = set(), set()
        self.commit = commit
        self.commit_log.append(commit)

    def forget_boundary(self):
        """A re-base forgets R. The boundary and the epoch of its commit are
        kept to note the packets before it that this lets through."""
        if self.retired is not None:
            self.forgotten = (self.retired, self.epoch)
        self.retired = None

    def refused_command(self, cycle):
        self.counters[C_REFUSED].add(cycle, cycle)
        self.causes[CAUSE_REFUSED].add(cycle, cycle)
        self.signal("refused", cycle, cycle, 1)

    def replace(self, cycle, target):
        """Re-base of an armed commit: new boundary, H = N - 1, R forgotten,
        same epoch and shadow copies. Table writes are refused while armed,
        so the image taken at the arm still holds."""
        commit = self.commit
        if commit.retire is not None:
            self.unretire()
        commit.boundary = target
        commit.arm = cycle
        self.highest = (target - 1) & MASK32
        self.forget_boundary()
        self.signal("HIGHEST", cycle, cycle, self.highest)
        self.signal("h_valid", cycle, cycle, 1)
        self.signal("late", cycle, cycle, 0)
        self.signal("refused", cycle, cycle, 0)
        self.signal("BOUNDARY", cycle, cycle, target)

    def table_op(self, expect, cycle, op):
        index_value = self.registers["TABLE_INDEX"]
        is_model = index_value >> 16 & 1
        index = index_value & 0x3FF
        if is_model and index > 255:
            self.refuse(expect, "model index above 255 (section 9.3)")
            return
        if op == 0:
            return
        if op in (1, 3):
            progress = self.in_progress(cycle)
            if self.decide(expect, progress is True, progress is None,
                           "shadow operation while a commit is in progress (section 9.3)"):
                return
            if self.commit is not None:
                self.close_commit(cycle)
        if op == 1:
            if len(self.staging) != 1:
                expect.open_reason = "table write of staging words read while copies swapped"
            words = sorted(self.staging)[0]
            if is_model:
                self.shadow_model[index] = model_entry(words)
                self.dirty_model.add(index)
            else:
                self.shadow_map[index] = map_entry(words)
                self.dirty_map.add(index)
            return
        if op == 3:
            entry = self.shadow_model[index] if is_model else self.shadow_map[index]
            self.staging = {model_words(entry) if is_model else map_words(entry)}
            return
        epochs = {self.epoch}
        commit = self.commit
        if commit is not None and commit.swap is not None and cycle > commit.swap[0]:
            if cycle >= commit.swap[1] + 2:
                epochs = {commit.epoch}
            else:
                epochs.add(commit.epoch)
                self.cover["active read across a swap"] += 1
        staging = set()
        for epoch in epochs:
            maps, models = self.images[epoch]
            staging.add(model_words(models[index]) if is_model else map_words(maps[index]))
        self.staging = staging

    def apb_read(self, expect, cycle, name):
        expect.errors = {0}
        if name is None:
            expect.note = "unlisted address reads 0 (section 9.4)"
            expect.fields = [("data", 0, 32, {0})]
            return
        expect.read_name = name
        expect.read_cycle = cycle
        self.deferred_reads.append((expect, cycle, name, set(self.staging)))

    def resolve_read(self, expect, cycle, name, staging):
        if name == "ID":
            fields = [("ID", 0, 32, {ID_VALUE})]
        elif name in ("COMMAND", "TABLE_OP"):
            fields = [(name, 0, 32, {0})]
        elif name == "STATUS":
            fields = [(label, shift, width, self.signals[label].allowed(cycle))
                      for label, shift, width in STATUS_FIELDS]
            fields.append(("unlisted bits", 0, 32, {0}))
        elif name in ("HIGHEST", "BOUNDARY"):
            fields = [(name, 0, 32, self.signals[name].allowed(cycle))]
        elif name == "IRQ_STATUS":
            fields = []
            for bit in range(CAUSES):
                sure, maybe = self.causes[bit].set_at(cycle)
                fields.append((f"cause {bit}", bit, 1, {1} if sure else ({0, 1} if maybe else {0})))
            fields.append(("unlisted bits", 0, 32, {0}))
        elif name.startswith("TABLE_DATA"):
            word = int(name[10:])
            fields = [(name, 0, 32, {words[word] for words in staging})]
        elif name.startswith("COUNTER"):
            low, high = self.counters[int(name[7:])].range_at(cycle)
            fields = [(COUNTER_NAMES[int(name[7:])], 0, 32, range(low, high + 1))]
        else:
            fields = [(name, 0, 32, self.signals[name].allowed(cycle))]
        expect.fields = fields
        if any(len(allowed) != 1 for _, _, _, allowed in fields if _ != "unlisted bits"):
            expect.open_reason = expect.open_reason or "value changes near the read"

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    def match_apb(self):
        """Pair logged APB transfers with stimulus commands in file order."""
        pending = [c for c in self.commands if c.kind in ("apb_write", "apb_read")]
        position = 0
        pairs = []
        for record in self.log.apb:
            found = None
            for probe in range(position, len(pending)):
                command = pending[probe]
                if ((command.kind == "apb_write") == record.write
                        and command.address & 0xFFC == record.address & 0xFFC
                        and (not record.write or command.data == record.data)):
                    found = probe
                    break
            if found is None:
                self.problems.append(f"{record_text(record)}: no stimulus command matches")
                continue
            for skipped in pending[position:found]:
                if not any(start >= skipped.time for start, _ in self.log.resets):
                    self.problems.append(f"stimulus line {skipped.line} ({skipped.text}) never "
                                         "completed")
            pairs.append((record, pending[found]))
            position = found + 1
        for skipped in pending[position:]:
            if not any(start >= skipped.time for start, _ in self.log.resets):
                self.problems.append(f"stimulus line {skipped.line} ({skipped.text}) never "
                                     "completed")
        return pairs

    # -------------------------------------------------------------------------
    # Input stop limit
    # -------------------------------------------------------------------------
    def stop_limits(self, pairs):
        """Edges at which INPUT_STOP changes: a write applies from the edge
        after it completes, and a reset restores the reset value."""
        changes = [(-INF, RESET_VALUES["INPUT_STOP"])]
        value = RESET_VALUES["INPUT_STOP"]
        events = [(start, 0, None) for start, _ in self.log.resets]
        for record, command in pairs:
            if record.write and not record.error and record.address & 0xFFC == ADDR["INPUT_STOP"]:
                events.append((record.cycle, 1, command))
        for cycle, _, command in sorted(events, key=lambda item: (item[0], item[1])):
            if command is None:
                value = RESET_VALUES["INPUT_STOP"]
            else:
                mask = strobe_mask(command.strobe)
                value = ((value & ~mask) | (command.data & mask)) & WRITE_MASKS["INPUT_STOP"]
            changes.append((cycle + 1, value))
        return changes

    def find_stops(self, takes, changes):
        """Stop cycle and beats taken for every packet that the limit stops.
        The wait count restarts at every beat taken, counts cycles with
        tvalid low and tready high, and holds in cycles with tready low."""
        starts = [edge for edge, _ in changes]
        for index, header, last in takes:
            runs = self.log.waits.get(index)
            if not runs:
                continue
            payload = PAYLOAD_BEATS.get(self.packets[index].size_code, 32)
            count, counted_beats, first_limit = 0, None, None
            for beats, first, final, kind in runs:
                if beats > payload or index in self.stops:
                    break
                if beats != counted_beats:
                    count, counted_beats = 0, beats
                if kind != "w":
                    continue
                for cycle in range(first, final + 1):
                    count += 1
                    limit = changes[bisect.bisect_right(starts, cycle) - 1][1]
                    if count == 1:
                        first_limit = limit
                    if limit and count == limit - 1:
                        self.cover["wait one cycle short of the input stop limit"] += 1
                    if limit != first_limit:
                        self.cover["input stop limit changed while a packet waits"] += 1
                        first_limit = limit
                    if limit and count >= limit:
                        self.stops[index] = (cycle, beats)
                        self.cover["packet stopped by the input stop limit"] += 1
                        if last > cycle + 1:
                            self.cover["tail of a stopped packet after the stop"] += 1
                        break

    def run(self):
        takes = sorted((header, index, last) for index, (header, last) in self.log.inputs.items())
        for index in self.log.inputs:
            if index >= len(self.packets):
                self.problems.append(f"input log names packet {index}, beyond the stimulus")
        takes = [(index, header, last) for header, index, last in takes if index < len(self.packets)]
        pairs = self.match_apb()
        self.find_stops(takes, self.stop_limits(pairs))
        ends = {index: self.stops[index][0] if index in self.stops else last
                for index, _, last in takes}
        finish = self.drain_bounds([(index, header, ends[index]) for index, header, _ in takes])
        self.taken = []
        events = []
        for index, header, last in takes:
            expected = Expected(self.packets[index], header, last, finish=finish[index])
            expected.input_end = ends[index]
            expected.stop = self.stops.get(index)
            self.taken.append(expected)
            # A locked write on the edge of a header applies to it, a LAG,
            # JUMP or IDLE write or a command on the edge of a lookup does not
            events.append((header, 3, "header", expected))
            events.append((header + 2, 1, "lookup", expected))
        for record, command in pairs:
            expect = ApbExpect(record, command, {0})
            self.apb.append(expect)
            events.append((record.cycle, 2, "apb", expect))
        for cycle, counter, value in self.log.deposits:
            events.append((cycle, 4, "deposit", (counter, value)))
        for start, end in self.log.resets:
            events.append((start, -2, "reset_start", (start, end)))
            events.append((end, -1, "reset_end", (start, end)))
        events.sort(key=lambda item: (item[0], item[1]))
        self.deferred_reads = []
        resetting = None
        for cycle, _, kind, item in events:
            if kind == "reset_start":
                resetting = item
                self.cut_by_reset(item[0])
                continue
            if kind == "reset_end":
                resetting = None
                self.reset_state(item[1], start=item[0])
                continue
            if resetting is not None:
                if kind == "apb":
                    self.problems.append(f"{record_text(item.record)}: completed during reset")
                continue
            if kind == "deposit":
                self.counters[item[0]].deposit(cycle, item[1])
                continue
            if kind == "header":
                if item.header_cycle < self.reset_cycle:
                    continue
                self.header_taken(item)
            elif kind == "lookup":
                if item.header_cycle < self.reset_cycle or item.fate is not None:
                    continue
                self.lookup(item, cycle)
            else:
                self.apb_event(item, cycle)
        for expect, cycle, name, staging in self.deferred_reads:
            self.resolve_read(expect, cycle, name, staging)
        for expected in self.taken:
            if expected.fate is None:
                expected.fate = "lost"
        self.expected = self.taken
        for expected in self.taken:
            if expected.open_reason:
                self.opens.append(f"{expected.packet.name()}: {expected.open_reason}")
        for expect in self.apb:
            if expect.open_reason:
                self.opens.append(f"{record_text(expect.record)}: {expect.open_reason}")

    def cut_by_reset(self, start):
        for counter in self.counters + self.causes:
            counter.cut(start)
        for expected in self.taken:
            if expected.header_cycle >= start:
                break
            if expected.header_cycle < self.reset_cycle:
                continue
            if expected.fate == "out" and expected.finish >= start - 1:
                expected.open_reason = "in the engine when a reset began (section 10)"
                expected.alternatives = ("cut", "absent")
            elif expected.fate is None:
                expected.fate = "lost"
            if expected.last_cycle < 0 and expected.fate == "out":
                expected.alternatives = ("cut", "absent")
                expected.open_reason = expected.open_reason or "input cut by a reset"


def record_text(record):
    kind = "W" if record.write else "R"
    return f"apb at cycle {record.cycle} ({kind} {record.address:03x} {record.data:08x}, log line {record.line})"
