#!/usr/bin/env python3
# =============================================================================
# cpr_dd_detection.py : detection target of the search, in the model
# =============================================================================

import argparse
import sys
import time
from pathlib import Path

import numpy

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

from cpr_dd_arith import delays, normalize  # noqa: E402
from cpr_dd_search import Search, Settings  # noqa: E402

CHANNELS = 256
TRIALS = 64
WIDTHS = 6
KLIM = 480
HISTORY = (1 << (WIDTHS - 1)) - 1

# Noise: powers of A * T = 32 complex Gaussian samples per channel and bin,
# detected with PSHIFT and normalized with one gain
SAMPLES = 32
SAMPLE_SIGMA = 100.0
PSHIFT = 8
NSHIFT = 8
MEAN_RATE = 8
GAIN = 19

# Figures are 16 units per standard deviation of the boxcar sum
FIGURE_UNITS = 16
THRESHOLD = 8
PULSE_SNR = 12
RUN_MAX = 32

# Pulses every SPACING outputs, after a warm-up of the means and histories
SPACING = 200
WARM_UP = 600
NOISE_OUTPUTS = 100_000


def sigma_x():
    """Standard deviation of a normalized value: the power's, scaled by the
    gain."""
    power_sigma = SAMPLE_SIGMA ** 2 * 2 * numpy.sqrt(SAMPLES) / (1 << PSHIFT)
    return power_sigma * GAIN / (1 << NSHIFT)


def scales():
    """K_w for figures of FIGURE_UNITS per standard deviation of B_w."""
    sigma = sigma_x() * numpy.sqrt(CHANNELS)
    return tuple(int(round(FIGURE_UNITS * 65536 / (sigma * numpy.sqrt(1 << w))))
                 for w in range(WIDTHS))


def slopes():
    """Cold-plasma dispersion over the band, channel 0 the lowest frequency:
    two bins per trial step at the bottom of the band, none at the top."""
    frequency = 1.2 + 0.3 * (numpy.arange(CHANNELS) + 0.5) / CHANNELS
    spread = frequency ** -2 - frequency[-1] ** -2
    return numpy.round(2 * 4096 * spread / spread[0]).astype(numpy.int64)


def noise_values(rng, bins):
    """Normalized values of bins x channels, through the model's power
    detection and normalization arithmetic."""
    chi = rng.chisquare(2 * SAMPLES, size=(bins, CHANNELS))
    power = numpy.floor(chi * SAMPLE_SIGMA ** 2 / (1 << PSHIFT)).astype(numpy.int64)
    mean = numpy.zeros(CHANNELS, dtype=numpy.int64)
    primed = numpy.zeros(CHANNELS, dtype=bool)
    gain = numpy.full(CHANNELS, GAIN, dtype=numpy.int64)
    restart = numpy.zeros(CHANNELS, dtype=bool)
    values = numpy.empty((bins, CHANNELS), dtype=numpy.int64)
    for t in range(bins):
        values[t], mean, _ = normalize(power[t], mean, primed, gain, restart, NSHIFT, MEAN_RATE)
        primed[:] = True
    return values


def dedisperse(values, k):
    """S[t][d] = sum over c of x[c][t + k(d, c)], for every t whose bins are
    all present."""
    outputs = values.shape[0] - KLIM
    rows = numpy.ascontiguousarray(values.T)
    sums = numpy.zeros((TRIALS, outputs), dtype=numpy.int64)
    for d in range(TRIALS):
        total = sums[d]
        for c in range(CHANNELS):
            start = int(k[d, c])
            total += rows[c, start:start + outputs]
    return numpy.ascontiguousarray(sums.T)


def search(sums, settings, first=0):
    engine = Search(TRIALS, WIDTHS)
    clamped = numpy.zeros(TRIALS, dtype=bool)
    records = []
    for t in range(sums.shape[0]):
        records.extend(engine.apply_pass(first + t, sums[t], 0, False, clamped, settings))
    return records


def inject(values, k, trial, width, start, rng):
    """A pulse of the given width at output start of a trial, with a total
    that gives a matched S/N of PULSE_SNR against the noise of B_width."""
    total = PULSE_SNR * sigma_x() * numpy.sqrt(CHANNELS * width)
    cells = CHANNELS * width
    share = numpy.full(cells, int(total // cells), dtype=numpy.int64)
    share[rng.permutation(cells)[:int(round(total)) - share.sum()]] += 1
    share = share.reshape(width, CHANNELS)
    for step in range(width):
        values[start + step + k[trial], numpy.arange(CHANNELS)] += share[step]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--noise", type=int, default=NOISE_OUTPUTS)
    parser.add_argument("--name", default="dd_detection")
    arguments = parser.parse_args()
    rng = numpy.random.default_rng(arguments.seed)
    begin = time.time()
    passed = failed = 0
    k, clamped = delays(slopes(), 0, TRIALS, KLIM)
    settings = Settings(THRESHOLD * FIGURE_UNITS, RUN_MAX, scales())
    print(f"sigma_x {sigma_x():.2f}, scales {settings.scales}, threshold {settings.thresh}, "
          f"largest delay {int(k.max())} bins")
    if clamped.any():
        print("FAIL delays clamped at KLIM")
        failed += 1

    # Pulses over every trial and width level
    pulses = [(trial, 1 << level) for trial in range(TRIALS) for level in range(WIDTHS)]
    order = rng.permutation(len(pulses))
    outputs = WARM_UP + SPACING * len(pulses)
    values = noise_values(rng, outputs + KLIM)
    measured = values[WARM_UP:].std()
    if abs(measured / sigma_x() - 1) < 0.03:
        passed += 1
    else:
        failed += 1
        print(f"FAIL measured sigma_x {measured:.2f} differs from {sigma_x():.2f}")
    starts = {}
    for slot, index in enumerate(order):
        trial, width = pulses[index]
        start = WARM_UP + SPACING * slot + SPACING // 2
        inject(values, k, trial, width, start, rng)
        starts[(trial, width)] = start
    values = numpy.clip(values, -32768, 32767)
    records = search(dedisperse(values, k), settings)
    found = 0
    for (trial, width), start in sorted(starts.items()):
        level = width.bit_length() - 1
        window = [record for record in records
                  if start - HISTORY <= record.output_time < start + width + HISTORY + 8]
        good = [record for record in window
                if abs(record.trial - trial) <= 1 and abs(record.width_code - level) <= 1
                and start <= record.output_time <= start + width - 1]
        if good:
            found += 1
            passed += 1
        else:
            failed += 1
            best = max(window, key=lambda record: record.figure, default=None)
            print(f"FAIL pulse trial {trial} width {width} at output {start} not found"
                  + (f"; strongest record {best.text()}" if best else "; no record near it"))
    print(f"pulses found {found} of {len(pulses)}")
    strays = [record for record in records
              if not any(start - 2 * SPACING // 5 <= record.output_time
                         <= start + 2 * SPACING // 5 for start in starts.values())]
    if strays:
        failed += 1
        print(f"FAIL {len(strays)} records away from every pulse, first {strays[0].text()}")
    else:
        passed += 1

    # Pure noise at the same threshold
    noise = noise_values(rng, arguments.noise + WARM_UP + KLIM)
    records = search(dedisperse(noise, k), settings)
    records = [record for record in records if record.output_time >= WARM_UP]
    if records:
        failed += 1
        top = max(records, key=lambda record: record.figure)
        print(f"FAIL {len(records)} records in {arguments.noise} outputs of noise, strongest "
              f"{top.text()}")
    else:
        passed += 1
    print(f"noise outputs {arguments.noise}: {len(records)} records at threshold {THRESHOLD}")
    print(f"run time {time.time() - begin:.0f} s")
    print(f"{arguments.name}: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
