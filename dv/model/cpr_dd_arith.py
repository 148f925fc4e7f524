# =============================================================================
# cpr_dd_arith.py : dedispersion engine arithmetic, bit-exact
# =============================================================================

import numpy

MASK32 = 0xFFFFFFFF
POWER_MAX = MASK32
MEAN_FRACTION = 8
MEAN_MASK = (1 << 40) - 1
VALUE_MIN = -32768
VALUE_MAX = 32767
SLOPE_FRACTION = 12
SCALE_SHIFT = 16


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def serial(a, b):
    return signed(a - b, 32)


def sat16(values):
    return numpy.clip(values, VALUE_MIN, VALUE_MAX)


# -----------------------------------------------------------------------------
# Power detection
# -----------------------------------------------------------------------------
def packet_powers(words, beats_log2, inputs_log2, channels_log2, power_shift):
    """Channel powers of one packet from its payload words (P x 8 uint32).
    Returns (power[C] int64, saturated[C] bool)."""
    words = numpy.asarray(words, dtype=numpy.uint32)
    i = (words & 0xFFFF).astype(numpy.int16).astype(numpy.int64)
    q = (words >> 16).astype(numpy.int16).astype(numpy.int64)
    beat_power = (i * i + q * q).sum(axis=1)
    beats = numpy.arange(words.shape[0])
    channels = 1 << channels_log2
    channel = (beats >> (beats_log2 - inputs_log2 - channels_log2)) % channels
    sums = numpy.zeros(channels, dtype=numpy.int64)
    numpy.add.at(sums, channel, beat_power)
    shifted = sums >> power_shift
    saturated = shifted > POWER_MAX
    return numpy.minimum(shifted, POWER_MAX), saturated


# -----------------------------------------------------------------------------
# Normalization, vectorized over channels
# -----------------------------------------------------------------------------
def normalize(power, mean, primed, gain, restart, norm_shift, mean_rate):
    """One value per channel. power, mean (40-bit), gain are int64 arrays,
    primed and restart bool arrays (restart: the mean restarts here).
    Returns (x, new_mean, clipped)."""
    scaled = power.astype(numpy.int64) << MEAN_FRACTION
    fresh = ~primed | restart
    mean = numpy.where(fresh, scaled, mean)
    deviation = scaled - mean
    total = deviation * gain.astype(numpy.int64) + (1 << (norm_shift + 7))
    raw = total >> (norm_shift + 8)
    x = sat16(raw)
    clipped = raw != x
    mean = mean + (deviation >> mean_rate)
    return x.astype(numpy.int64), mean, clipped


# -----------------------------------------------------------------------------
# Delays and sums
# -----------------------------------------------------------------------------
def delays(slopes, first_trial, trials, klim):
    """Delay per trial and channel (trials x channels) and the clamp flag
    per trial."""
    index = first_trial + numpy.arange(trials, dtype=numpy.int64)
    rounded = (numpy.asarray(slopes, dtype=numpy.int64)[None, :] * index[:, None]
               + (1 << (SLOPE_FRACTION - 1))) >> SLOPE_FRACTION
    clamped = (rounded > klim).any(axis=1)
    return numpy.minimum(rounded, klim), clamped


def figures(boxcars, scales):
    """F_w = sat16((B_w K_w) >>> 16) for boxcars (..., widths) and scales
    (widths)."""
    product = boxcars * numpy.asarray(scales, dtype=numpy.int64)
    return sat16(product >> SCALE_SHIFT)
