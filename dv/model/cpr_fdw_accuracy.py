#!/usr/bin/env python3
# =============================================================================
# cpr_fdw_accuracy.py : weight arithmetic against exact evaluation
# =============================================================================

import argparse
import random
import sys
from fractions import Fraction
from pathlib import Path

import mpmath
import numpy

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

from cpr_fdw_arith import (DELAY_MAX, DELAY_MIN, delay, phase, quarter_table,  # noqa: E402
                           signed, weigh_sample, weigh_words, weight)

mpmath.mp.dps = 40

# Bounds of the specification
DELAY_BOUND = Fraction(1)                              # units of 2^-52 s
PHASE_BOUND = Fraction(1, 1 << 22) + Fraction(1, 1 << 32)   # turns
WEIGHT_BOUND = 2                                       # LSB of 18 bits
FREQUENCY_LIMIT = 1 << 40                              # 2^30 Hz in units of 2^-10 Hz

def exact_delay(tau0, tau1, n0, n):
    """tau_exact in units of 2^-52 s."""
    delta = signed(n - n0, 32)
    return Fraction(tau0) + Fraction(tau1 * delta, 256)


def exact_turns(theta, f, tau_exact):
    """theta / 2^32 + f tau_exact, in turns, modulo 1."""
    turns = Fraction(theta, 1 << 32) + Fraction(f, 1 << 10) * tau_exact / (1 << 52)
    return turns - (turns.numerator // turns.denominator)


def turn_difference(a, b):
    """Signed a - b on the circle, in (-1/2, 1/2]."""
    difference = (a - b) % 1
    return difference - 1 if difference > Fraction(1, 2) else difference


def exact_weight(gain, turns):
    angle = 2 * mpmath.pi * mpmath.mpf(turns.numerator) / turns.denominator
    return 2 * gain * mpmath.cos(angle), -2 * gain * mpmath.sin(angle)


class Worst:
    def __init__(self, name):
        self.name = name
        self.value = Fraction(0)
        self.where = None

    def update(self, value, where):
        if value > self.value:
            self.value, self.where = value, where


# -----------------------------------------------------------------------------
# Sampling
# -----------------------------------------------------------------------------
def random_case(rng):
    """A model within the delay range. Delta is random over 32 bits in half
    the cases, with the rate scaled to stay within the range."""
    n0 = rng.getrandbits(32)
    if rng.random() < 0.5:
        delta = rng.randrange(-(1 << 31), 1 << 31)
    else:
        delta = rng.randrange(-(1 << 16), 1 << 16)
    limit = (1 << 31) - 1
    if delta:
        limit = min(limit, (1 << 51) // abs(delta))
    tau1 = rng.randrange(-limit, limit + 1)
    target = rng.randrange(DELAY_MIN, DELAY_MAX + 1)
    tau0 = target - (tau1 * delta) // 256
    tau0 = max(DELAY_MIN, min(DELAY_MAX, tau0))
    n = (n0 + delta) & 0xFFFFFFFF
    f = rng.randrange(-FREQUENCY_LIMIT, FREQUENCY_LIMIT + 1)
    if rng.random() < 0.3:
        f = rng.randrange(0, 1 << 40)
    theta = rng.getrandbits(32)
    gain = rng.randrange(0, 1 << 16)
    return tau0, tau1, n0, n, f, theta, gain


def measure(rng, cases, worst_delay, worst_phase, worst_weight):
    skipped = 0
    for _ in range(cases):
        tau0, tau1, n0, n, f, theta, gain = random_case(rng)
        tau, out_of_range = delay(tau0, tau1, n0, n)
        exact = exact_delay(tau0, tau1, n0, n)
        if out_of_range or not DELAY_MIN <= exact <= DELAY_MAX:
            skipped += 1
            continue
        worst_delay.update(abs(Fraction(tau) - exact), (tau0, tau1, n0, n))
        phi = phase(theta, f, tau)
        turns = exact_turns(theta, f, exact)
        if abs(f) <= FREQUENCY_LIMIT:
            error = abs(turn_difference(Fraction(phi, 1 << 32), turns))
            worst_phase.update(error, (theta, f, tau0, tau1, n0, n))
        w_re, w_im = weight(gain, phi)
        e_re, e_im = exact_weight(gain, turns)
        error = max(abs(mpmath.mpf(w_re) - e_re), abs(mpmath.mpf(w_im) - e_im))
        worst_weight.update(Fraction(str(mpmath.nstr(error, 20))), (gain, theta, f, tau))
    return skipped


def every_gain(rng, worst_weight, phases=2):
    """Every gain at random phases and at the worst interpolation points."""
    for gain in range(1 << 16):
        for _ in range(phases):
            phi = rng.getrandbits(32)
            if rng.random() < 0.5:
                phi |= 0xFFFFF >> rng.randrange(0, 4)
            w_re, w_im = weight(gain, phi)
            e_re, e_im = exact_weight(gain, Fraction(phi, 1 << 32))
            error = max(abs(w_re - e_re), abs(w_im - e_im))
            worst_weight.update(Fraction(str(mpmath.nstr(error, 20))), (gain, phi))


def every_segment(worst_weight):
    """Full gain over every table segment and residual corner."""
    for segment in range(4096):
        for residual in (0, 1, 0x7FFFF, 0x80000, 0xFFFFE, 0xFFFFF):
            phi = (segment << 20) | residual
            w_re, w_im = weight(0xFFFF, phi)
            e_re, e_im = exact_weight(0xFFFF, Fraction(phi, 1 << 32))
            error = max(abs(w_re - e_re), abs(w_im - e_im))
            worst_weight.update(Fraction(str(mpmath.nstr(error, 20))), (0xFFFF, phi))


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_table():
    table = quarter_table()
    wrong = []
    for k, value in enumerate(table):
        exact = 2 ** 17 * mpmath.sin(mpmath.pi * k / 2048)
        rounded = int(mpmath.floor(exact + mpmath.mpf(1) / 2))
        if value != rounded or abs(exact - mpmath.floor(exact) - mpmath.mpf(1) / 2) < 1e-9:
            wrong.append(k)
    return len(table) == 1025 and table[1024] == 131072 and not wrong, wrong


def check_paths(rng, count=4000):
    """The vectorised sample path against weigh_sample."""
    words = numpy.array([rng.getrandbits(32) for _ in range(8 * count)],
                        dtype=numpy.uint32).reshape(count, 8)
    w_re = [rng.randrange(-(1 << 17), 1 << 17) for _ in range(count)]
    w_im = [rng.randrange(-(1 << 17), 1 << 17) for _ in range(count)]
    mismatches = 0
    for shift in (0, 1, 15, 17, 31):
        out, saturated = weigh_words(words, w_re, w_im, shift)
        total = 0
        for beat in range(count):
            for lane in range(8):
                word = int(words[beat, lane])
                y_re, y_im, sat = weigh_sample(signed(word, 16), signed(word >> 16, 16),
                                               w_re[beat], w_im[beat], shift)
                total += sat
                mismatches += int(out[beat, lane]) != ((y_re & 0xFFFF) | ((y_im & 0xFFFF) << 16))
        mismatches += total != saturated
    return mismatches == 0, mismatches


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", type=int, default=40000)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    rng = random.Random(arguments.seed)
    passed = failed = 0

    def verdict(condition, text):
        nonlocal passed, failed
        print(("PASS " if condition else "FAIL ") + text)
        if condition:
            passed += 1
        else:
            failed += 1

    ok, wrong = check_table()
    verdict(ok, f"quarter table: 1,025 entries equal round(2^17 sin(pi k / 2048)), no entry "
                f"near a tie{'' if ok else f', wrong at {wrong[:8]}'}")
    ok, mismatches = check_paths(rng)
    verdict(ok, f"vectorised sample path equals weigh_sample on 32,000 samples at five shifts "
                f"({mismatches} mismatches)")

    worst_delay = Worst("delay")
    worst_phase = Worst("phase")
    worst_weight = Worst("weight")
    skipped = measure(rng, arguments.cases, worst_delay, worst_phase, worst_weight)
    every_gain(rng, worst_weight)
    every_segment(worst_weight)
    measured = arguments.cases - skipped
    print(f"cases: {arguments.cases} random models, {measured} within the delay range, every "
          f"gain at 2 random phases, 24,576 table corners at full gain")
    verdict(measured > arguments.cases // 2, f"{measured} cases measured within the delay range")
    delay_seconds = float(worst_delay.value) * 2.0 ** -52
    verdict(worst_delay.value < DELAY_BOUND,
            f"delay: worst |tau - tau_exact| {delay_seconds:.3e} s, bound 2^-52 s "
            f"({2.0 ** -52:.3e} s) at tau0, tau1, n0, n = {worst_delay.where}")
    verdict(worst_phase.value <= PHASE_BOUND,
            f"phase: worst error {float(worst_phase.value):.4e} turn, bound 2^-22 + 2^-32 turn "
            f"({float(PHASE_BOUND):.4e}) at theta, f, tau0, tau1, n0, n = {worst_phase.where}")
    verdict(worst_weight.value <= WEIGHT_BOUND,
            f"weight: worst part error {float(worst_weight.value):.4f} LSB, bound "
            f"{WEIGHT_BOUND} LSB at {worst_weight.where}")
    print(f"{passed} passed, {failed} failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
