#!/usr/bin/env python3
# =============================================================================
# cpr_fdw_vectors.py : expected weights for the weight path unit test
# =============================================================================
"""Write the antenna models, descriptors and expected weights that the unit
testbench of the weight path reads. Every expected value comes from the
reference model's arithmetic."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cpr_fdw_model import delay, phase, sky_frequency, weight  # noqa: E402

MASK32 = 0xFFFFFFFF
ANTENNAS = 256
DELAY_MAX = (1 << 43) - 1
DELAY_MIN = -(1 << 43)
RATE_MAX = (1 << 31) - 1
RATE_MIN = -(1 << 31)
FREQUENCY_MAX = (1 << 40) - 1
STEP_MAX = (1 << 31) - 1
STEP_MIN = -(1 << 31)
GAIN_MAX = 0xFFFF
QUARTER = 1 << 30
RESIDUAL = 1 << 20


# -----------------------------------------------------------------------------
# Values to sweep
# -----------------------------------------------------------------------------
def corner_phases():
    values = [0, 1, MASK32]
    for quadrant in range(4):
        base = quadrant * QUARTER
        values += [base, base - 1, base + 1, base + RESIDUAL - 1, base + RESIDUAL,
                   base + QUARTER // 2, base + 1023 * RESIDUAL, base + 1023 * RESIDUAL + RESIDUAL - 1]
    return [v & MASK32 for v in values]


class Sweep:
    def __init__(self, seed):
        self.rng = random.Random(seed)

    def pick(self, corners, low, high):
        if self.rng.random() < 0.4:
            return self.rng.choice(corners)
        return self.rng.randint(low, high)

    def gain(self):
        return self.pick([0, 1, 0x8000, 0xFFFF, 0x7FFF], 0, GAIN_MAX)

    def theta(self):
        return self.rng.choice(corner_phases()) if self.rng.random() < 0.5 else \
            self.rng.randint(0, MASK32)

    def delay(self):
        if self.rng.random() < 0.5:
            return self.rng.randint(-(1 << 40), 1 << 40)
        return self.pick([0, 1, -1, DELAY_MAX, DELAY_MIN, DELAY_MAX - 255, DELAY_MIN + 255],
                         DELAY_MIN, DELAY_MAX)

    def rate(self):
        return self.pick([0, 1, -1, RATE_MAX, RATE_MIN, 255, -256], RATE_MIN, RATE_MAX)

    def frequency(self):
        return self.pick([0, 1, FREQUENCY_MAX, 1 << 39, 1 << 30],
                         0, FREQUENCY_MAX)

    def step(self):
        return self.pick([0, 1, -1, STEP_MAX, STEP_MIN], STEP_MIN, STEP_MAX)

    def seq(self):
        return self.pick([0, 1, MASK32, 1 << 31, (1 << 31) - 1], 0, MASK32)


# -----------------------------------------------------------------------------
# Sets: one layout, one channel step and one table, then packets
# -----------------------------------------------------------------------------
class Writer:
    def __init__(self, handle):
        self.handle = handle
        self.packets = 0
        self.beats = 0
        self.ranges = 0

    def line(self, text):
        self.handle.write(text + "\n")

    def set(self, size, antennas_log2, channels_log2, step, mode, models):
        self.line(f"set {size} {antennas_log2} {channels_log2} {step} {mode}")
        for (copy, antenna), model in sorted(models.items()):
            gain, theta, n0, tau1, tau0 = model
            self.line(f"entry {copy} {antenna} {gain} {theta} {n0} {tau1} {tau0}")

    def packet(self, size, antennas_log2, channels_log2, step, models, copy, seq, f0, a0):
        payload_log2 = 3 + size
        antennas = 1 << antennas_log2
        channels = 1 << channels_log2
        beats = []
        out_of_range = False
        for beat in range(1 << payload_log2):
            index = beat >> (payload_log2 - antennas_log2)
            channel = (beat >> (payload_log2 - antennas_log2 - channels_log2)) % channels
            antenna = a0 + index
            gain, theta, n0, tau1, tau0 = models[(copy, antenna)]
            tau, range_error = delay(tau0, tau1, n0, seq)
            out_of_range = out_of_range or range_error
            f = sky_frequency(f0, channel, step)
            w_re, w_im = weight(gain, phase(theta, f, tau))
            beats.append(f"beat {antenna} {channel} {w_re} {w_im}")
        assert antennas <= ANTENNAS - a0
        self.line(f"packet {copy} {seq} {f0} {a0} {int(out_of_range)}")
        for text in beats:
            self.line(text)
        self.packets += 1
        self.beats += len(beats)
        self.ranges += out_of_range


def layouts():
    for size in range(3):
        for antennas_log2 in range(0, 4 + size):
            for channels_log2 in range(0, 4 + size - antennas_log2):
                yield size, antennas_log2, channels_log2


def random_models(sweep, antennas):
    models = {}
    common = sweep.seq()
    for copy in range(2):
        for antenna in antennas:
            n0 = common if sweep.rng.random() < 0.8 else sweep.seq()
            models[(copy, antenna)] = (sweep.gain(), sweep.theta(), n0, sweep.rate(),
                                       sweep.delay())
    return models


def write_random_sets(writer, sweep, count):
    all_layouts = list(layouts())
    modes = ["spaced", "stream", "stall"]
    for number in range(count):
        size, antennas_log2, channels_log2 = all_layouts[number % len(all_layouts)]
        antennas = 1 << antennas_log2
        base = sweep.rng.randint(0, ANTENNAS - antennas)
        used = range(base, base + antennas)
        models = random_models(sweep, used)
        step = sweep.step()
        mode = modes[number % len(modes)]
        writer.set(size, antennas_log2, channels_log2, step, mode, models)
        for _ in range(3):
            copy = sweep.rng.randint(0, 1)
            # Most packets fall near the reference slice, so that the delay stays in range
            seq = sweep.seq()
            if sweep.rng.random() < 0.7:
                seq = (models[(copy, base)][2] + sweep.rng.randint(-4096, 4096)) & MASK32
            writer.packet(size, antennas_log2, channels_log2, step, models, copy, seq,
                          sweep.frequency(), base)


def write_directed_sets(writer, sweep):
    size, antennas_log2, channels_log2 = 1, 2, 1
    antennas = 1 << antennas_log2
    last = ANTENNAS - antennas

    # Phase offset over the quadrant and table boundaries, no delay
    phases = corner_phases()
    for first in range(0, len(phases), antennas):
        models = {(copy, last + i): (GAIN_MAX, phases[(first + i) % len(phases)], 0, 0, 0)
                  for copy in range(2) for i in range(antennas)}
        writer.set(size, antennas_log2, channels_log2, 0, "spaced", models)
        writer.packet(size, antennas_log2, channels_log2, 0, models, 0, 0, 0, last)
        writer.packet(size, antennas_log2, channels_log2, 0, models, 1, 5, 0, last)

    # Every row of the quarter-wave table, on both sides of each quadrant
    rows = 1024
    for first in range(0, rows, ANTENNAS):
        models = {}
        for antenna in range(ANTENNAS):
            row = first + antenna
            residual = sweep.rng.randint(0, RESIDUAL - 1)
            quadrant = row % 4
            models[(0, antenna)] = (GAIN_MAX, quadrant * QUARTER + row * RESIDUAL + residual, 0, 0, 0)
            models[(1, antenna)] = (0x8001, (quadrant * QUARTER - row * RESIDUAL - 1) & MASK32, 0,
                                    0, 0)
        writer.set(0, 3, 0, 0, "stream", models)
        for base in range(0, ANTENNAS, 8):
            for copy in range(2):
                writer.packet(0, 3, 0, 0, models, copy, sweep.seq(), sweep.frequency(), base)

    # Delta across the sequence wrap and to the ends of the signed range
    n0_values = [MASK32 - 2, 0, 1 << 31, (1 << 31) - 1]
    seq_values = [1, MASK32, 0x7FFFFFFF, 0x80000000, 0x80000001]
    for tau1 in (RATE_MAX, RATE_MIN, 12345, -777):
        models = {(copy, i): (0x9000 + i, 0x1234567 * (i + 1) & MASK32, n0_values[i], tau1,
                              DELAY_MAX // 3 * (i - 1))
                  for copy in range(2) for i in range(antennas)}
        writer.set(size, antennas_log2, channels_log2, STEP_MAX, "spaced", models)
        for seq in seq_values:
            writer.packet(size, antennas_log2, channels_log2, STEP_MAX, models, 0, seq,
                          FREQUENCY_MAX, 0)

    # Delay that leaves the range on either side, one antenna at a time
    for sign in (1, -1):
        models = {}
        for copy in range(2):
            for i in range(antennas):
                edge = DELAY_MAX if sign > 0 else DELAY_MIN
                models[(copy, i)] = (0xFFFF, 0, 100, sign * 4096 if i == 1 else 0, edge)
        writer.set(size, antennas_log2, channels_log2, -1000, "spaced", models)
        for seq in (100, 99, 101, 90, 200):
            writer.packet(size, antennas_log2, channels_log2, -1000, models, seq & 1, seq,
                          1 << 39, 0)

    # Masked antennas and the largest gains over every channel step corner
    for step in (0, 1, -1, STEP_MAX, STEP_MIN):
        models = {(copy, 64 + i): ((0, 1, 0x8000, 0xFFFF)[i], 0x40000000 * i, 7,
                                   (-1) ** i * 99999, (1 << 40) * (i - 2))
                  for copy in range(2) for i in range(antennas)}
        writer.set(size, antennas_log2, channels_log2, step, "stream", models)
        for copy in range(2):
            writer.packet(size, antennas_log2, channels_log2, step, models, copy, 3 + copy,
                          FREQUENCY_MAX - copy, 64)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sets", type=int, default=60)
    args = parser.parse_args()

    sweep = Sweep(args.seed)
    with open(args.out, "w") as handle:
        handle.write("# Written by dv/model/cpr_fdw_vectors.py from the reference model\n")
        writer = Writer(handle)
        write_directed_sets(writer, sweep)
        write_random_sets(writer, sweep, args.sets)
        writer.line("end")
    print(f"vectors: {writer.packets} packets, {writer.beats} beats, "
          f"{writer.ranges} with a range error")


if __name__ == "__main__":
    main()
