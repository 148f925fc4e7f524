# =============================================================================
# cpr_dd_model.py : dedispersion engine transaction-level reference model
# =============================================================================

import bisect
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cpr_dd_arith import MASK32, delays, normalize, packet_powers, serial  # noqa: E402
from cpr_dd_payload import checksum_ok, SIZE_LOG2  # noqa: E402
from cpr_dd_search import Record, Search, Settings  # noqa: E402,F401

INF = 1 << 62
OPEN_BINS = 4
BACK_LIMIT = 4096
MAP_ENTRIES = 1024
CLEAR_CYCLES = 1024
ENGINE_ID = 0x44440100

# Cycles by which an event may follow the edge that the log gives for it
LOOKUP_SLACK = 4        # header taken to the lookup's effect on H
HANDOVER = 6            # last beat to the packet's entry into the verdict queue
VERDICT_SLACK = 64      # queue entry to the verdict, two edges and the verdict queue
EVENT_SLACK = 4         # event to its counter or cause
COPY_SLACK = 16

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ADDR = {
    "ID": 0x000, "RUN": 0x004, "LAYOUT": 0x008, "PSHIFT": 0x00C, "NSHIFT": 0x010,
    "MEAN_RATE": 0x014, "D0": 0x018, "KLIM": 0x01C, "JUMP": 0x020, "INPUT_STOP": 0x024,
    "THRESH": 0x028, "RUN_MAX": 0x02C, "CONTROL": 0x048, "COMMIT_SEQ": 0x04C,
    "COMMAND": 0x050, "STATUS": 0x054, "HIGHEST": 0x058, "BOUNDARY": 0x05C, "NEWEST": 0x060,
    "NEXT_OUTPUT": 0x064, "EXPECT": 0x068, "IRQ_STATUS": 0x070, "IRQ_ENABLE": 0x074,
    "TABLE_INDEX": 0x080, "TABLE_OP": 0x084, "TABLE_DATA0": 0x088, "TABLE_DATA1": 0x08C,
}
for _width in range(6):
    ADDR[f"SCALE{_width}"] = 0x030 + 4 * _width
COUNTER_BASE = 0x100
COUNTERS = 20
NAME_OF = {value: name for name, value in ADDR.items()}

RESET_VALUES = {
    "RUN": 0x0102, "LAYOUT": 0x0301, "PSHIFT": 8, "NSHIFT": 8, "MEAN_RATE": 8, "D0": 0,
    "KLIM": 480, "JUMP": 0x400, "INPUT_STOP": 0x100, "THRESH": 0x7FFF, "RUN_MAX": 0x20,
    "CONTROL": 0, "COMMIT_SEQ": 0, "IRQ_ENABLE": 0, "TABLE_INDEX": 0, "TABLE_DATA0": 0,
    "TABLE_DATA1": 0,
}
for _width in range(6):
    RESET_VALUES[f"SCALE{_width}"] = 0x1000
WRITE_MASKS = {
    "RUN": 0xFF03, "LAYOUT": 0x0707, "PSHIFT": 0x1F, "NSHIFT": 0x1F, "MEAN_RATE": 0xF,
    "D0": 0xFFF, "KLIM": 0x1FF, "JUMP": 0xFFFF, "INPUT_STOP": 0xFFFF, "THRESH": 0xFFFF,
    "RUN_MAX": 0xFF, "CONTROL": 1, "COMMIT_SEQ": MASK32, "IRQ_ENABLE": 0x3FFF,
    "TABLE_INDEX": 0x303FF, "TABLE_DATA0": MASK32, "TABLE_DATA1": MASK32,
}
for _width in range(6):
    WRITE_MASKS[f"SCALE{_width}"] = 0xFFFF
LOCKED = ("RUN", "LAYOUT", "PSHIFT", "NSHIFT", "MEAN_RATE", "D0", "KLIM", "JUMP")
READ_ONLY = ("ID", "STATUS", "HIGHEST", "BOUNDARY", "NEWEST", "NEXT_OUTPUT", "EXPECT")
SEARCH_SETTINGS = ("THRESH", "RUN_MAX") + tuple(f"SCALE{w}" for w in range(6))

# Counters
(C_IN, C_TAKEN, C_MALFORMED, C_UNMAPPED, C_SEQUENCE, C_LATE, C_DUPLICATE, C_FILL, C_DISABLED,
 C_MISSING, C_SATURATED, C_CLAMPED, C_SKIPPED, C_RECORDS, C_DROPS, C_LATE_COMMITS, C_REFUSED,
 C_EARLY, C_DISCARDED_BINS, C_DISCARDED_OUTPUTS) = range(COUNTERS)
COUNTER_NAMES = ("packets in", "taken", "malformed", "unmapped", "sequence error", "late",
                 "duplicate", "fill", "disabled", "missing", "saturated", "clamped", "skipped",
                 "records", "record drops", "late commits", "refused", "early commits",
                 "discarded bins", "discarded outputs")

# Causes
(Q_DONE, Q_REFUSED, Q_LATE_COMMIT, Q_MALFORMED, Q_UNMAPPED, Q_SEQUENCE, Q_LATE, Q_DUPLICATE,
 Q_MISSING, Q_SKIP, Q_CLAMP, Q_SATURATION, Q_RECORD, Q_DROP) = range(14)
CAUSES = 14
CAUSE_OF_COUNTER = {C_MALFORMED: Q_MALFORMED, C_UNMAPPED: Q_UNMAPPED, C_SEQUENCE: Q_SEQUENCE,
                    C_LATE: Q_LATE, C_DUPLICATE: Q_DUPLICATE, C_MISSING: Q_MISSING,
                    C_SKIPPED: Q_SKIP, C_CLAMPED: Q_CLAMP, C_SATURATED: Q_SATURATION,
                    C_RECORDS: Q_RECORD, C_DROPS: Q_DROP, C_LATE_COMMITS: Q_LATE_COMMIT,
                    C_REFUSED: Q_REFUSED}


def merge(old, data, strobe):
    for byte in range(4):
        if strobe >> byte & 1:
            old = (old & ~(0xFF << 8 * byte)) | (data & (0xFF << 8 * byte))
    return old & MASK32


# -----------------------------------------------------------------------------
# Counted events with a window of cycles
# -----------------------------------------------------------------------------
class Tally:
    """Events of one counter or cause, each at an unknown edge in [lo, hi]."""

    def __init__(self):
        self.events = []

    def add(self, lo, hi, count=1):
        if count:
            self.events.append((lo, hi, count))

    def bounds(self, start, cycle):
        """Least and most count of events after edge start and before the
        read completing at edge cycle."""
        least = most = 0
        for lo, hi, count in self.events:
            if lo > start and hi + EVENT_SLACK < cycle:
                least += count
            if hi >= start and lo <= cycle:
                most += count
        return least, most


# -----------------------------------------------------------------------------
# Outputs and restarts handed to the search
# -----------------------------------------------------------------------------
@dataclass
class Output:
    segment: int
    time: int               # unwrapped within the segment
    sums: numpy.ndarray
    clamped: numpy.ndarray
    incomplete: bool
    epoch: int
    due: int                # earliest edge at which it was due
    overwritten: int = INF  # earliest edge at which its slot data could be cleared
    forced: bool = False    # due only after its data was cleared: must be skipped


@dataclass
class Segment:
    index: int
    origin: int
    start: int                               # edge of the first verdict
    outputs: list = field(default_factory=list)
    # Edges at which the open window moved, with its newest open bin tc + L.
    # Output t may be skipped once bin t + W has been opened.
    write_edges: list = field(default_factory=list)
    write_highest: list = field(default_factory=list)
    end: int = INF                           # edge of the restart or reset
    end_kind: str = "end"                    # restart, reset or end
    thresh_min: bool = True


@dataclass
class Commit:
    arm: int
    boundary: int
    immediate: bool = False
    early: bool = False
    map_swap: tuple = None                   # edge window of the map swap
    slope_swap: tuple = None
    slope_output: int = None                 # unwrapped output B - 1 whose disposal swaps
    dirty: int = 0
    segment: int = None

    def done_window(self, slope_hi=None):
        """Edges between which the commit may be done."""
        if self.map_swap is None or self.slope_swap is None:
            return INF, INF
        lo = max(self.map_swap[0], self.slope_swap[0]) + 1
        slope_end = self.slope_swap[1] if slope_hi is None else slope_hi
        hi = max(self.map_swap[1], slope_end) + 64 + 4 * self.dirty + COPY_SLACK
        return lo, hi


class ModelError(Exception):
    pass


# -----------------------------------------------------------------------------
# Engine
# -----------------------------------------------------------------------------
class Engine:
    def __init__(self, channels=256, banks=32, trials=64, ring=512, widths=6, klim_max=480):
        self.channels = channels
        self.banks = banks
        self.trials = trials
        self.ring = ring
        self.widths = widths
        self.klim_max = klim_max
        self.counters = [Tally() for _ in range(COUNTERS)]
        self.causes = [Tally() for _ in range(CAUSES)]
        self.counter_clears = [[-INF] for _ in range(COUNTERS)]
        self.cause_clears = [[] for _ in range(CAUSES)]
        self.segments = []
        self.commits = []
        self.settings_log = []      # (edge, name, value)
        self.races = []
        self.resolver = None
        self.problems = []
        self.restarts = []          # (edge, kind)
        self.resets = []
        self.status_log = []
        self.apb_checks = []        # (cycle, text, allowed values or None, seen)
        self.pending_commands = []  # commit and table checks decided after the run
        self.stopped = {}
        self.fates = {}
        self.reset(-INF, first=True)

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------
    def reset(self, cycle, first=False):
        if not first:
            self.end_segment(cycle, "reset")
            self.resets.append(cycle)
            for tally in self.counter_clears:
                tally.append(cycle)
            for index in range(CAUSES):
                self.cause_clears[index].append(cycle)
        self.registers = dict(RESET_VALUES)
        self.irq_written = []
        self.clear_done = cycle + CLEAR_CYCLES if not first else CLEAR_CYCLES
        self.reset_cycle = cycle
        channels = self.channels
        self.map_valid = [numpy.zeros(MAP_ENTRIES, dtype=bool) for _ in range(2)]
        self.map_base = [numpy.zeros(MAP_ENTRIES, dtype=numpy.int64) for _ in range(2)]
        self.gain = [numpy.zeros(channels, dtype=numpy.int64) for _ in range(2)]
        self.gain_restart = [numpy.zeros(channels, dtype=bool) for _ in range(2)]
        self.slope = [numpy.zeros(channels, dtype=numpy.int64) for _ in range(2)]
        self.slope_version = [0, 0]
        self.version_counter = 0
        self.map_active = 0
        self.slope_active = 0
        self.dirty = {"map": set(), "gain": set(), "slope": set()}
        self.highest = None
        self.highest_log = [(cycle, None)]
        self.boundary = 0
        self.epoch = 0
        self.map_pending = False
        self.slope_pending = False
        self.commit = None
        self.status_refused = 0
        self.status_late = 0
        self.status_early = 0
        self.inflight = [0, 0]
        # Bins
        self.running = False
        self.tc = 0
        self.origin = 0
        self.open = {}
        self.mean = numpy.zeros(channels, dtype=numpy.int64)
        self.primed = numpy.zeros(channels, dtype=bool)
        self.restartable = numpy.zeros(channels, dtype=bool)
        self.store = numpy.zeros((self.ring, channels), dtype=numpy.int64)
        self.incomplete = numpy.zeros(self.ring, dtype=bool)
        self.next_output = 0
        self.segment = None
        self.delay_cache = {}
        self.open_packets = {}
        self.restart_count = 0

    # -------------------------------------------------------------------------
    # Helpers
    # -------------------------------------------------------------------------
    def count(self, index, lo, hi, amount=1):
        if amount:
            self.counters[index].add(lo, hi, amount)
            if index in CAUSE_OF_COUNTER:
                self.causes[CAUSE_OF_COUNTER[index]].add(lo, hi)

    def cause(self, index, lo, hi):
        self.causes[index].add(lo, hi)

    @property
    def enabled(self):
        return self.registers["CONTROL"] & 1

    @property
    def klim(self):
        return self.registers["KLIM"]

    @property
    def layout(self):
        value = self.registers["LAYOUT"]
        return value & 7, (value >> 8) & 7

    @property
    def beats_log2(self):
        return SIZE_LOG2[self.registers["RUN"] & 3]

    def expect_of(self, copy):
        return int(self.map_valid[copy].sum())

    def shadow_for(self, t32):
        return self.map_pending and serial(t32, self.boundary) >= 0

    def settings(self):
        registers = self.registers
        thresh = registers["THRESH"]
        thresh = thresh - 0x10000 if thresh & 0x8000 else thresh
        return Settings(thresh, registers["RUN_MAX"],
                        tuple(registers[f"SCALE{w}"] for w in range(6)))

    # -------------------------------------------------------------------------
    # Ingress
    # -------------------------------------------------------------------------
    def header(self, cycle, packet):
        """Header beat of a packet taken at edge cycle."""
        fate = {"header": cycle, "disabled_at_header": not self.enabled}
        self.fates[packet.index] = fate
        if fate["disabled_at_header"]:
            return
        header = packet.header()
        run = self.registers["RUN"]
        ok = (checksum_ok(header) and header[0] == (run >> 8) & 0xFF
              and (header[3] & 3) == (run & 3) and packet.header_keep < 0
              and not (packet.err == "truncate" and packet.err_args[0] == 0))
        fate["header_ok"] = ok
        if ok:
            fate["lookup"] = self.lookup(cycle, packet)

    def lookup(self, cycle, packet):
        n = packet.seq
        if self.highest is not None:
            ahead = serial(n, self.highest)
            if ahead > self.registers["JUMP"] or ahead < -BACK_LIMIT:
                return ("seq_error",)
        if self.highest is None or serial(n, self.highest) > 0:
            self.highest = n
            self.highest_log.append((cycle, n))
        copy = self.map_active
        if self.map_pending and serial(n, self.boundary) >= 0:
            copy = 1 - self.map_active
        index = packet.map_index
        base = int(self.map_base[copy][index])
        channels = 1 << self.layout[1]
        if (not self.map_valid[copy][index] or base % channels or base + channels > self.channels
                or cycle < self.clear_done):
            return ("unmapped",)
        # A packet behind B looked up once bin B - 1 has closed can only be
        # late, so it does not hold the map swap
        if (self.map_pending and self.running and serial(n, self.boundary) < 0
                and serial(self.tc & MASK32, (self.boundary - 1) & MASK32) >= 0):
            return ("accepted", base, None, self.restart_count)
        self.inflight[copy] += 1
        return ("accepted", base, copy, self.restart_count)

    def packet_end(self, cycle, packet, stop=None, cut=False):
        """Last beat of a packet on the wire at edge cycle, or its stop."""
        fate = self.fates.get(packet.index)
        if fate is None or cut:
            return None
        lo, hi = fate["header"], cycle + 2
        self.count(C_IN, lo, hi)
        lookup = fate.get("lookup")
        accepted = lookup is not None and lookup[0] == "accepted"
        if fate["disabled_at_header"]:
            fate["class"] = "disabled"
            self.count(C_DISABLED, lo, hi)
            return None
        framing = (not fate["header_ok"] or stop is not None
                   or packet.wire_beats != (1 << self.beats_log2)
                   or packet.err == "keep")
        if framing:
            fate["class"] = "malformed"
            self.count(C_MALFORMED, lo, hi)
            if accepted:
                self.release(lookup[2])
            return None
        if lookup[0] != "accepted":
            fate["class"] = "sequence error" if lookup[0] == "seq_error" else "unmapped"
            self.count(C_SEQUENCE if lookup[0] == "seq_error" else C_UNMAPPED, lo, hi)
            return None
        return lookup

    def packet_powers(self, packet):
        i, q = packet.samples(1 << self.beats_log2)
        words = ((i & 0xFFFF) | ((q & 0xFFFF) << 16)).astype(numpy.uint32)
        a, c = self.layout
        return packet_powers(words, self.beats_log2, a, c, self.registers["PSHIFT"])

    def release(self, copy):
        if copy is not None:
            self.inflight[copy] -= 1

    # -------------------------------------------------------------------------
    # Bins
    # -------------------------------------------------------------------------
    def verdict(self, cycle, packet, lookup):
        """Verdict of a packet that passed the ingress, at edge cycle, its
        entry into the verdict queue. The engine judges it two edges later
        when the queue is empty, and the queue is ignored."""
        fate = self.fates[packet.index]
        lo, hi = cycle, cycle + VERDICT_SLACK
        _, base, copy, generation = lookup
        n = packet.seq
        if generation != self.restart_count:
            # Looked up before a restart and judged after it
            result = "disabled"
        else:
            result = self.judge(cycle, packet, n, base)
        fate["class"] = result
        counter = {"disabled": C_DISABLED, "late": C_LATE, "duplicate": C_DUPLICATE,
                   "fill": C_FILL, "taken": C_TAKEN}[result]
        self.count(counter, lo, hi)
        self.release(copy)
        self.check_swaps(cycle)

    def judge(self, cycle, packet, n, base):
        if not self.enabled:
            return "disabled"
        if not self.running:
            self.start_running(cycle, n)
        t = self.tc + serial(n, self.tc & MASK32)
        if t <= self.tc:
            return "late"
        if t - self.tc > OPEN_BINS:
            self.close_through(cycle, t - OPEN_BINS)
        channels = 1 << self.layout[1]
        bin_state = self.open.setdefault(t, {"count": 0, "written": numpy.zeros(self.channels,
                                                                                 dtype=bool),
                                              "first": False})
        span = slice(base, base + channels)
        if bin_state["written"][span].any():
            return "duplicate"
        if not bin_state["first"]:
            bin_state["first"] = True
            self.clear_slot(cycle, t)
        bin_state["written"][span] = True
        bin_state["count"] += 1
        if packet.fill:
            result = "fill"
        else:
            self.normalize_into(cycle, t, base, channels, packet)
            result = "taken"
        self.cascade(cycle)
        return result

    def start_running(self, cycle, n):
        self.running = True
        self.origin = n
        self.tc = n - 1
        self.next_output = n
        self.open = {}
        segment = Segment(len(self.segments), n, cycle)
        self.segments.append(segment)
        self.segment = segment
        self.open_window(cycle, n - 1)
        self.check_swaps(cycle)

    def open_window(self, cycle, tc):
        """The window moves so that tc + L is its newest open bin."""
        segment = self.segment
        top = tc + OPEN_BINS
        if segment.write_highest and top <= segment.write_highest[-1]:
            return
        segment.write_edges.append(cycle)
        segment.write_highest.append(top)

    def clear_slot(self, cycle, t):
        """First write or background clear of bin t's slot."""
        self.store[t % self.ring] = 0
        self.incomplete[t % self.ring] = False

    def normalize_into(self, cycle, t, base, channels, packet):
        power, power_saturated = self.packet_powers(packet)
        shadow = self.shadow_for(t & MASK32)
        copy = 1 - self.map_active if shadow else self.map_active
        index = numpy.arange(base, base + channels)
        gain = self.gain[copy][index]
        uses_commit = (not self.map_pending) or shadow
        restart = numpy.zeros(channels, dtype=bool)
        if uses_commit:
            restart = self.restartable[index] & self.gain_restart[copy][index]
            self.restartable[index] = False
        x, mean, clipped = normalize(power, self.mean[index], self.primed[index], gain, restart,
                                     self.registers["NSHIFT"], self.registers["MEAN_RATE"])
        self.mean[index] = mean
        self.primed[index] = True
        self.store[t % self.ring, index] = x
        saturated = int((clipped | power_saturated).sum())
        self.count(C_SATURATED, cycle, cycle + VERDICT_SLACK + 16, saturated)

    def cascade(self, cycle):
        while True:
            t = self.tc + 1
            state = self.open.get(t)
            if state is None or state["count"] < 1 or state["count"] < self.expect_for(t):
                return
            self.close_bin(cycle, t)

    def expect_for(self, t):
        copy = 1 - self.map_active if self.shadow_for(t & MASK32) else self.map_active
        return self.expect_of(copy)

    def close_through(self, cycle, last):
        """Push: every bin up to last closes in order."""
        first = self.tc + 1
        self.open_window(cycle, last)
        skip_to = max(first, last + OPEN_BINS - self.ring + 1)
        for t in range(first, last + 1):
            if t < skip_to and t not in self.open:
                # Its slot may hold an open bin, so the walker passes it over
                # and the outputs that read it are skipped
                self.count(C_MISSING, cycle, cycle + VERDICT_SLACK, self.expect_for(t))
                self.incomplete[t % self.ring] = self.expect_for(t) > 0
                self.tc = t
                self.make_due(cycle)
                continue
            self.close_bin(cycle, t)

    def close_bin(self, cycle, t):
        state = self.open.pop(t, None)
        count = state["count"] if state else 0
        expect = self.expect_for(t)
        self.count(C_MISSING, cycle, cycle + VERDICT_SLACK, max(expect - count, 0))
        if state is None or not state["first"]:
            self.clear_slot(cycle, t)
        self.incomplete[t % self.ring] = count < expect
        self.tc = t
        self.open_window(cycle, t)
        self.make_due(cycle)

    # -------------------------------------------------------------------------
    # Sweep
    # -------------------------------------------------------------------------
    def slope_table(self, shadow):
        copy = 1 - self.slope_active if shadow else self.slope_active
        key = (self.slope_version[copy], self.registers["D0"], self.klim)
        if key not in self.delay_cache:
            self.delay_cache[key] = delays(self.slope[copy], self.registers["D0"], self.trials,
                                           self.klim)
        return self.delay_cache[key]

    def make_due(self, cycle):
        klim = self.klim
        rows = numpy.arange(self.channels)
        while self.tc - self.next_output >= klim:
            t = self.next_output
            shadow = self.slope_pending and serial(t & MASK32, self.boundary) >= 0
            k, clamped = self.slope_table(shadow)
            highest = self.segment.write_highest
            newest = highest[-1] if highest else -INF
            if newest >= t + self.ring:
                # Its slots hold newer bins already, so it can only be skipped
                sums = numpy.zeros(self.trials, dtype=numpy.int64)
                incomplete = False
            else:
                sums = self.store[(t + k) % self.ring, rows[None, :]].sum(axis=1)
                slots = (t + numpy.arange(klim + 1)) % self.ring
                incomplete = bool(self.incomplete[slots].any())
            output = Output(self.segment.index, t, sums, clamped.copy(), incomplete,
                            (self.epoch + int(shadow)) & 0xFFFF, cycle)
            self.segment.outputs.append(output)
            self.next_output = t + 1
            self.check_swaps(cycle)

    def settle_segment(self, segment):
        """Edge at which each output's slots could first be taken by newer
        bins, and whether that came no later than the output was due."""
        for output in segment.outputs:
            place = bisect.bisect_left(segment.write_highest, output.time + self.ring)
            if place < len(segment.write_edges):
                output.overwritten = segment.write_edges[place]
            output.forced = output.overwritten <= output.due

    # -------------------------------------------------------------------------
    # Commits
    # -------------------------------------------------------------------------
    def command(self, cycle, data, refused_seen):
        """COMMAND write completing at edge cycle. refused_seen: pslverr of
        the log, which decides whether a commit was refused."""
        if data & 2:
            self.restart(cycle, "re-base")
        if data & 1:
            if refused_seen:
                self.status_refused = 1
                self.count(C_REFUSED, cycle, cycle + 2)
                self.pending_commands.append(("refused commit", cycle, self.commit))
            else:
                self.pending_commands.append(("accepted commit", cycle, self.commit))
                self.arm(cycle)
        if data & 4:
            for index in range(COUNTERS):
                self.counter_clears[index].append(cycle)

    def highest_choices(self, cycle):
        """Values of H that a commit arm at edge cycle may see: lookups of
        headers taken up to LOOKUP_SLACK edges before it may come either side."""
        choices = []
        for edge, value in reversed(self.highest_log):
            choices.append(value)
            # No lookup before a restart or reset can reach past it
            if edge < cycle - LOOKUP_SLACK or value is None:
                break
        return choices

    def arm(self, cycle):
        n = self.registers["COMMIT_SEQ"]
        commit = Commit(cycle, n)
        choices = self.highest_choices(cycle)
        outcomes = {None if h is None else (n if serial(n, h) > 0 else (h + 1) & MASK32)
                    for h in choices}
        if len(outcomes) > 1:
            chosen = self.resolver(cycle, outcomes, self.epoch) if self.resolver else None
            self.races.append((cycle, sorted(outcomes, key=lambda b: -1 if b is None else b),
                               chosen))
            if chosen is not None:
                for h in choices:
                    b = None if h is None else (n if serial(n, h) > 0 else (h + 1) & MASK32)
                    if b == chosen[0]:
                        # The arm sees h, and H ends as the lookups leave it
                        saved = self.highest
                        self.highest = h
                        self.arm_with(cycle, commit, n)
                        self.highest = saved
                        return
        self.arm_with(cycle, commit, n)

    def arm_with(self, cycle, commit, n):
        commit.dirty = sum(len(entries) for entries in self.dirty.values())
        self.status_refused = 0
        self.status_early = 0
        self.status_late = 0
        self.restartable[:] = True
        if self.highest is None:
            commit.immediate = True
            self.boundary = n
            self.swap_map(cycle, commit, (cycle, cycle))
            self.swap_slopes(cycle, commit, (cycle, cycle))
        else:
            if serial(n, self.highest) > 0:
                self.boundary = n
            else:
                self.boundary = (self.highest + 1) & MASK32
                self.status_late = 1
                self.count(C_LATE_COMMITS, cycle, cycle + 2)
            commit.boundary = self.boundary
            self.map_pending = True
            self.slope_pending = True
        self.commit = commit
        self.commits.append(commit)
        self.check_swaps(cycle)

    def swap_map(self, cycle, commit, window):
        self.map_active = 1 - self.map_active
        self.map_pending = False
        commit.map_swap = window
        new, old = self.map_active, 1 - self.map_active
        for index in self.dirty["map"]:
            self.map_valid[old][index] = self.map_valid[new][index]
            self.map_base[old][index] = self.map_base[new][index]
        for index in self.dirty["gain"]:
            self.gain[old][index] = self.gain[new][index]
            self.gain_restart[old][index] = self.gain_restart[new][index]
        self.dirty["map"] = set()
        self.dirty["gain"] = set()

    def swap_slopes(self, cycle, commit, window):
        self.slope_active = 1 - self.slope_active
        self.slope_pending = False
        self.epoch = (self.epoch + 1) & 0xFFFF
        commit.slope_swap = window
        new, old = self.slope_active, 1 - self.slope_active
        for index in self.dirty["slope"]:
            self.slope[old][index] = self.slope[new][index]
        if self.dirty["slope"]:
            self.version_counter += 1
            self.slope_version[old] = self.version_counter
        self.dirty["slope"] = set()

    def check_swaps(self, cycle):
        commit = self.commit
        if commit is None or not self.running:
            return
        if (self.map_pending and serial(self.tc & MASK32, (self.boundary - 1) & MASK32) >= 0
                and self.inflight[self.map_active] == 0):
            self.swap_map(cycle, commit, (cycle, cycle + VERDICT_SLACK))
        if self.slope_pending and serial(self.next_output & MASK32, self.boundary) >= 0:
            # The swap waits for output B - 1 to be finished or skipped
            commit.slope_output = (self.segment.index, self.next_output - 1)
            self.swap_slopes(cycle, commit, (cycle, INF))

    # -------------------------------------------------------------------------
    # Restart
    # -------------------------------------------------------------------------
    def restart(self, cycle, kind):
        self.restarts.append((cycle, kind))
        self.restart_count += 1
        self.highest = None
        self.highest_log.append((cycle, None))
        commit = self.commit
        if commit is not None and (self.map_pending or self.slope_pending):
            commit.early = True
            if self.map_pending:
                self.swap_map(cycle, commit, (cycle, cycle))
            if self.slope_pending:
                self.swap_slopes(cycle, commit, (cycle, cycle))
            self.status_early = 1
            self.count(C_EARLY, cycle, cycle + 2)
        discarded = sum(1 for state in self.open.values() if state["count"] >= 1)
        self.count(C_DISCARDED_BINS, cycle, cycle + 2, discarded)
        self.end_segment(cycle, "restart")
        self.running = False
        self.open = {}
        self.primed[:] = False
        self.next_output = 0

    def end_segment(self, cycle, kind):
        if self.segment is not None and self.segment.end == INF:
            self.segment.end = cycle
            self.segment.end_kind = kind
            self.settle_segment(self.segment)
        self.segment = None

    def finish(self, cycle):
        self.end_segment(cycle, "end")

    # -------------------------------------------------------------------------
    # Register port
    # -------------------------------------------------------------------------
    def layout_ok(self, run, layout):
        p = SIZE_LOG2[run & 3]
        a, c = layout & 7, (layout >> 8) & 7
        return run & 3 != 3 and a + c <= p and c <= p - 2

    def write(self, cycle, address, data, strobe, error_seen):
        """APB write completing at edge cycle. Returns the expected pslverr,
        or None when it rests on timing (then the log decides)."""
        address &= 0xFFC
        if address >= COUNTER_BASE and address < COUNTER_BASE + 4 * COUNTERS:
            if strobe != 0xF:
                return 1
            self.counter_clears[(address - COUNTER_BASE) // 4].append(cycle)
            return 0
        name = NAME_OF.get(address)
        if name is None:
            return 0
        if name in READ_ONLY:
            return 1
        if name == "COMMAND":
            if strobe != 0xF:
                return 1
            self.command(cycle, data, error_seen)
            return None if data & 1 else 0
        if name == "TABLE_OP":
            if strobe != 0xF:
                return 1
            return self.table_op(cycle, data & 3, error_seen)
        if name == "IRQ_STATUS":
            self.irq_written.append((cycle, data & merge(0, MASK32, strobe) & 0x3FFF))
            return 0
        value = merge(self.registers[name], data, strobe) & WRITE_MASKS[name]
        if name in LOCKED and self.enabled:
            return 1
        run = value if name == "RUN" else self.registers["RUN"]
        layout = value if name == "LAYOUT" else self.registers["LAYOUT"]
        if name in ("RUN", "LAYOUT") and not self.layout_ok(run, layout):
            return 1
        if (name == "KLIM" and value > self.klim_max) or (name in ("JUMP", "RUN_MAX")
                                                           and value == 0):
            return 1
        old = self.registers[name]
        self.registers[name] = value
        if name in SEARCH_SETTINGS and value != old:
            self.settings_log.append((cycle, name, value))
        if name == "CONTROL" and old & 1 and not value & 1:
            self.restart(cycle, "disable")
        return 0

    def table_op(self, cycle, op, error_seen):
        table = (self.registers["TABLE_INDEX"] >> 16) & 3
        index = self.registers["TABLE_INDEX"] & 0x3FF
        if op == 0:
            return 0
        if (op in (1, 3) and table == 3) or (table != 0 and index >= self.channels):
            return 1
        if op in (1, 3):
            # Refused while a commit is in progress, which rests on timing
            self.pending_commands.append(("table " + ("write" if op == 1 else "read"), cycle,
                                          self.commit, error_seen))
            if error_seen:
                return None
        data0, data1 = self.registers["TABLE_DATA0"], self.registers["TABLE_DATA1"]
        shadow = 1 - self.map_active
        slope_shadow = 1 - self.slope_active
        if op == 1:
            if table == 0:
                self.map_valid[shadow][index] = bool(data0 >> 31 & 1)
                self.map_base[shadow][index] = data0 & 0xFF
                self.dirty["map"].add(index)
            elif table == 1:
                self.gain[shadow][index] = data0 & 0xFFFF
                self.gain_restart[shadow][index] = bool(data0 >> 16 & 1)
                self.dirty["gain"].add(index)
            else:
                self.slope[slope_shadow][index] = data0 & 0xFFFF
                self.version_counter += 1
                self.slope_version[slope_shadow] = self.version_counter
                self.dirty["slope"].add(index)
            return None
        copy_map = self.map_active if op == 2 else shadow
        copy_slope = self.slope_active if op == 2 else slope_shadow
        if table == 0:
            words = ((int(self.map_valid[copy_map][index]) << 31)
                     | int(self.map_base[copy_map][index]), 0)
        elif table == 1:
            words = ((int(self.gain_restart[copy_map][index]) << 16)
                     | int(self.gain[copy_map][index]), 0)
        elif table == 2:
            words = (int(self.slope[copy_slope][index]), 0)
        else:
            mean = int(self.mean[index])
            words = (mean & MASK32, (mean >> 32) & 0xFF | int(self.primed[index]) << 31)
        self.registers["TABLE_DATA0"], self.registers["TABLE_DATA1"] = words
        return None if op == 3 else 0

    def read(self, cycle, address):
        """Expected value of an APB read completing at edge cycle: an int, a
        set of ints, or None when it rests on timing alone."""
        address &= 0xFFC
        if COUNTER_BASE <= address < COUNTER_BASE + 4 * COUNTERS:
            return ("counter", (address - COUNTER_BASE) // 4)
        name = NAME_OF.get(address)
        if name is None or name in ("COMMAND", "TABLE_OP"):
            return 0
        if name == "ID":
            return ENGINE_ID
        if name in self.registers:
            return self.registers[name]
        if name == "HIGHEST":
            return self.highest or 0
        if name == "BOUNDARY":
            return self.boundary
        if name == "NEWEST":
            return self.tc & MASK32 if self.running else 0
        if name == "EXPECT":
            return self.expect_of(self.map_active) | self.expect_of(1 - self.map_active) << 16
        if name == "IRQ_STATUS":
            return ("causes",)
        if name == "NEXT_OUTPUT":
            return ("next_output",)
        if name == "STATUS":
            return ("status",)
        return None

    def status_fields(self):
        """STATUS bits that the order of events fixes: h_valid, refused, late,
        early, running and the epoch."""
        return ((int(self.highest is not None) << 2) | (self.status_refused << 4)
                | (self.status_late << 5) | (self.status_early << 6)
                | (int(self.running) << 7) | (self.epoch << 16))
