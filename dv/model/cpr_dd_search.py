# =============================================================================
# cpr_dd_search.py : dedispersion engine boxcar search and records
# =============================================================================

from dataclasses import dataclass

import numpy

from cpr_dd_arith import MASK32, figures

THRESH_MIN = -32768
FIGURE_FLOOR = -(1 << 20)
RUN_MASK = 0xFF

# Record flag bits above bit 120
FLAG_CLAMPED = 0
FLAG_INCOMPLETE = 1
FLAG_SKIPPED = 2
FLAG_CUT_SKIP = 3
FLAG_CUT_REBASE = 4
FLAG_RUN_MAX = 5
FLAG_NAMES = ("clamped", "incomplete", "skipped", "cut_skip", "cut_rebase", "run_max")


@dataclass
class Settings:
    thresh: int = 0x7FFF
    run_max: int = 0x20
    scales: tuple = (0x1000,) * 6


@dataclass
class Record:
    output_time: int
    figure: int
    boxcar: int
    epoch: int
    run_length: int
    trial: int
    width_code: int
    flags: int

    def pack(self):
        return ((self.output_time & MASK32)
                | (self.figure & 0xFFFF) << 32
                | (self.boxcar & MASK32) << 48
                | (self.epoch & 0xFFFF) << 80
                | (self.run_length & 0xFF) << 96
                | (self.trial & 0x3F) << 104
                | (self.width_code & 0x7) << 112
                | (self.flags & 0x3F) << 120)

    def text(self):
        names = [name for bit, name in enumerate(FLAG_NAMES) if self.flags >> bit & 1]
        return (f"output {self.output_time:#010x} trial {self.trial} width {1 << self.width_code} "
                f"figure {self.figure} boxcar {self.boxcar} epoch {self.epoch} length "
                f"{self.run_length} flags {'+'.join(names) or '-'}")


def unpack_record(value):
    def field(shift, bits, signed=False):
        raw = (value >> shift) & ((1 << bits) - 1)
        return raw - (1 << bits) if signed and raw >> (bits - 1) else raw
    return Record(field(0, 32), field(32, 16, True), field(48, 32, True), field(80, 16),
                  field(96, 8), field(104, 6), field(112, 3), field(120, 6))


def reserved_bits(value):
    """Bits of a record that must be 0."""
    mask = (0x3 << 126) | (0x1F << 115) | (0x3 << 110)
    return value & mask


class Search:
    """Per-trial history, depth, runs and the sticky skipped bit."""

    def __init__(self, trials=64, widths=6):
        self.trials = trials
        self.widths = widths
        self.hist_depth = (1 << (widths - 1)) - 1
        self.width_list = numpy.array([1 << w for w in range(widths)])
        self.history = numpy.zeros((trials, self.hist_depth), dtype=numpy.int64)
        # h_1 + ... + h_(w-1) per width, kept as the history shifts
        self.partial = numpy.zeros((trials, widths), dtype=numpy.int64)
        self.leaving = self.width_list[1:] - 2
        self.eligible_depth = (self.width_list - 1)[None, :]
        self.rows = numpy.arange(trials)
        self.depth = numpy.zeros(trials, dtype=numpy.int64)
        self.sticky = numpy.zeros(trials, dtype=bool)
        self.clear_runs()

    def clear_runs(self):
        trials = self.trials
        self.run_length = numpy.zeros(trials, dtype=numpy.int64)
        self.open = numpy.zeros(trials, dtype=bool)
        self.peak_time = numpy.zeros(trials, dtype=numpy.int64)
        self.peak_figure = numpy.zeros(trials, dtype=numpy.int64)
        self.peak_boxcar = numpy.zeros(trials, dtype=numpy.int64)
        self.peak_width = numpy.zeros(trials, dtype=numpy.int64)
        self.peak_epoch = numpy.zeros(trials, dtype=numpy.int64)
        self.peak_flags = numpy.zeros(trials, dtype=numpy.int64)

    def snapshot(self):
        return {name: getattr(self, name).copy() for name in
                ("history", "partial", "depth", "sticky", "run_length", "open", "peak_time", "peak_figure",
                 "peak_boxcar", "peak_width", "peak_epoch", "peak_flags")}

    def restore(self, state):
        for name, value in state.items():
            setattr(self, name, value.copy())

    def record(self, trial, flags):
        flags |= int(self.peak_flags[trial])
        if self.sticky[trial]:
            flags |= 1 << FLAG_SKIPPED
        self.sticky[trial] = False
        return Record(int(self.peak_time[trial]) & MASK32, int(self.peak_figure[trial]),
                      int(self.peak_boxcar[trial]), int(self.peak_epoch[trial]) & 0xFFFF,
                      int(self.run_length[trial]) & RUN_MASK, trial, int(self.peak_width[trial]),
                      flags)

    # -------------------------------------------------------------------------
    # Events
    # -------------------------------------------------------------------------
    def evaluate(self, sums, scales):
        """Best figure, its boxcar and width code per trial."""
        boxcars = sums[:, None] + self.partial
        values = figures(boxcars, scales[:self.widths])
        eligible = self.depth[:, None] >= self.eligible_depth
        masked = numpy.where(eligible, values, FIGURE_FLOOR)
        best = numpy.argmax(masked, axis=1)
        rows = self.rows
        return masked[rows, best], boxcars[rows, best], best

    def apply_pass(self, output_time, sums, epoch, incomplete, clamped, settings):
        """PASS event. Returns the records made, trials ascending."""
        sums = numpy.asarray(sums, dtype=numpy.int64)
        figure, boxcar, best = self.evaluate(sums, settings.scales)
        hit = figure >= settings.thresh
        records = []
        if hit.any() or self.open.any():
            flags_now = (numpy.asarray(clamped, dtype=numpy.int64) << FLAG_CLAMPED) | (
                int(bool(incomplete)) << FLAG_INCOMPLETE)
            ended = self.open & ~hit
            starting = hit & ~self.open
            growing = hit & self.open
            new_peak = starting | (growing & (figure > self.peak_figure))
            for trial in numpy.flatnonzero(ended):
                records.append(self.record(int(trial), 0))
            self.open[ended] = False
            self.run_length[ended] = 0
            self.run_length[starting] = 1
            self.run_length[growing] = (self.run_length[growing] + 1) & RUN_MASK
            self.open |= starting
            self.peak_time[new_peak] = output_time
            self.peak_figure[new_peak] = figure[new_peak]
            self.peak_boxcar[new_peak] = boxcar[new_peak]
            self.peak_width[new_peak] = best[new_peak]
            self.peak_epoch[new_peak] = epoch
            self.peak_flags[new_peak] = flags_now[new_peak]
            full = hit & (self.run_length >= settings.run_max)
            for trial in numpy.flatnonzero(full):
                records.append(self.record(int(trial), 1 << FLAG_RUN_MAX))
            self.open[full] = False
            if len(records) > 1:
                records.sort(key=lambda record: record.trial)
        self.partial[:, 1:] += sums[:, None] - self.history[:, self.leaving]
        self.history[:, 1:] = self.history[:, :-1]
        self.history[:, 0] = sums
        self.depth = numpy.minimum(self.depth + 1, self.hist_depth)
        return records

    def apply_skip(self):
        records = []
        for trial in range(self.trials):
            if self.open[trial]:
                self.sticky[trial] = True
                records.append(self.record(trial, 1 << FLAG_CUT_SKIP))
                self.open[trial] = False
            else:
                self.sticky[trial] = True
        self.depth[:] = 0
        return records

    def apply_restart(self):
        records = []
        for trial in numpy.flatnonzero(self.open):
            records.append(self.record(int(trial), 1 << FLAG_CUT_REBASE))
        self.open[:] = False
        self.depth[:] = 0
        self.sticky[:] = False
        return records
