# =============================================================================
# cpr_fdw_arith.py : weighting engine arithmetic, bit-exact
# =============================================================================

import math

import numpy

MASK32 = 0xFFFFFFFF
DELAY_MAX = (1 << 43) - 1
DELAY_MIN = -(1 << 43)
UNIT_LIMIT = 131071
TWO_PI_SCALED = 411775
SAMPLE_MAX = 32767
SAMPLE_MIN = -32768


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# -----------------------------------------------------------------------------
# Delay, frequency and phase
# -----------------------------------------------------------------------------
def delay(tau0, tau1, n0, n):
    delta = signed(n - n0, 32)
    total = tau0 * 256 + tau1 * delta
    tau = total >> 8
    if tau > DELAY_MAX:
        return DELAY_MAX, True
    if tau < DELAY_MIN:
        return DELAY_MIN, True
    return tau, False


def sky_frequency(f0, channel, step):
    return f0 + channel * step


def phase(theta, f, tau):
    turns = (f * tau) % (1 << 62)
    return (theta + (turns >> 30)) & MASK32


# -----------------------------------------------------------------------------
# Unit vector and weight
# -----------------------------------------------------------------------------
def _quarter_entry(k):
    # The table holds no ties, so the double value rounds the same as the
    # exact one (the accuracy script checks every entry against mpmath).
    if k == 1024:
        return 131072
    return math.floor(131072.0 * math.sin(math.pi * k / 2048.0) + 0.5)


_QUARTER = [_quarter_entry(k) for k in range(1025)]


def quarter_table():
    return list(_QUARTER)


def unit_vector(phi):
    quadrant = (phi >> 30) & 3
    index = (phi >> 20) & 0x3FF
    residual = phi & 0xFFFFF
    rho = (residual * TWO_PI_SCALED) >> 20
    s0 = _QUARTER[index]
    c0 = _QUARTER[1024 - index]
    sa = s0 + ((c0 * rho + (1 << 27)) >> 28)
    ca = c0 - ((s0 * rho + (1 << 27)) >> 28)
    if quadrant == 0:
        cu, su = ca, sa
    elif quadrant == 1:
        cu, su = -sa, ca
    elif quadrant == 2:
        cu, su = -ca, -sa
    else:
        cu, su = sa, -ca
    cu = max(-UNIT_LIMIT, min(UNIT_LIMIT, cu))
    su = max(-UNIT_LIMIT, min(UNIT_LIMIT, su))
    return cu, su


def weight(gain, phi):
    cu, su = unit_vector(phi)
    w_re = (gain * cu + (1 << 15)) >> 16
    w_im = (-gain * su + (1 << 15)) >> 16
    return w_re, w_im


# -----------------------------------------------------------------------------
# Samples
# -----------------------------------------------------------------------------
def round_half_even(value, shift):
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def weigh_sample(i, q, w_re, w_im, shift):
    y_re = round_half_even(i * w_re - q * w_im, shift)
    y_im = round_half_even(i * w_im + q * w_re, shift)
    saturated = False
    if y_re > SAMPLE_MAX or y_re < SAMPLE_MIN:
        y_re = SAMPLE_MAX if y_re > 0 else SAMPLE_MIN
        saturated = True
    if y_im > SAMPLE_MAX or y_im < SAMPLE_MIN:
        y_im = SAMPLE_MAX if y_im > 0 else SAMPLE_MIN
        saturated = True
    return y_re, y_im, saturated


# -----------------------------------------------------------------------------
# Vectorised payload
# -----------------------------------------------------------------------------
def weigh_words(words, w_re, w_im, shift):
    """Weighted 32-bit sample words and the saturated-sample count.

    words is a uint32 array of shape (beats, 8); w_re and w_im hold one weight
    part per beat. Same steps as weigh_sample, in int64."""
    data = words.astype(numpy.int64)
    i = ((data & 0xFFFF) ^ 0x8000) - 0x8000
    q = (((data >> 16) & 0xFFFF) ^ 0x8000) - 0x8000
    wr = numpy.asarray(w_re, dtype=numpy.int64)[:, None]
    wi = numpy.asarray(w_im, dtype=numpy.int64)[:, None]
    y_re = i * wr - q * wi
    y_im = i * wi + q * wr
    if shift:
        half = numpy.int64(1 << (shift - 1))
        parts = []
        for value in (y_re, y_im):
            quotient = value >> shift
            remainder = value - (quotient << shift)
            up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
            parts.append(quotient + up)
        y_re, y_im = parts
    saturated = ((y_re > SAMPLE_MAX) | (y_re < SAMPLE_MIN) |
                 (y_im > SAMPLE_MAX) | (y_im < SAMPLE_MIN))
    y_re = numpy.clip(y_re, SAMPLE_MIN, SAMPLE_MAX)
    y_im = numpy.clip(y_im, SAMPLE_MIN, SAMPLE_MAX)
    out = (y_re & 0xFFFF) | ((y_im & 0xFFFF) << 16)
    return out.astype(numpy.uint32), int(saturated.sum())
