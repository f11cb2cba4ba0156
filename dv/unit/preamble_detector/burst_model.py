# ============================================================================
# burst_model.py : burst, channel and detection reference model
# ============================================================================

import numpy as np

UNIQUE_WORD = 0x27078790D8419FFB11FE98682C47F16F
PREAMBLE = 64
SPS = 2
ROLLOFF = 0.25
SPAN = 12
EARLY = 8
LATE = 72
HYPOTHESES = 33
WINDOW_WORDS = 41
REF_SHIFT = 4

# ============================================================================
# Burst format
# ============================================================================


def uw_indices():
    return np.array([(UNIQUE_WORD >> (2 * k)) & 3 for k in range(PREAMBLE)])


def uw_symbols():
    return np.exp(1j * (np.pi / 4 + uw_indices() * np.pi / 2))


def apsk16_symbols(count, rng):
    # 4+12 rings with ratio 2.85, unit mean energy
    inner = np.exp(1j * (np.pi / 4 + np.arange(4) * np.pi / 2))
    outer = 2.85 * np.exp(1j * (np.pi / 12 + np.arange(12) * np.pi / 6))
    points = np.concatenate([inner, outer])
    points /= np.sqrt(np.mean(np.abs(points) ** 2))
    return points[rng.integers(0, 16, count)]


def qpsk_symbols(count, rng):
    return np.exp(1j * (np.pi / 4 + rng.integers(0, 4, count) * np.pi / 2))


def burst_symbols(data, rng, modulation="qpsk"):
    # Preamble, then segments of 32 data symbols each closed by two pilots
    make = apsk16_symbols if modulation == "16apsk" else qpsk_symbols
    pilot = np.exp(1j * np.pi / 4) * np.ones(2)
    parts = [uw_symbols()]
    left = data
    while left > 0:
        take = min(32, left)
        parts.append(make(take, rng))
        parts.append(pilot)
        left -= take
    return np.concatenate(parts)


# ============================================================================
# Pulses and channel
# ============================================================================


def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t)
    edge = np.abs(np.abs(2 * ROLLOFF * t) - 1) < 1e-9
    denom = np.where(edge, 1.0, 1 - (2 * ROLLOFF * t) ** 2)
    shape = np.where(edge, np.pi / 4, np.cos(np.pi * ROLLOFF * t) / denom)
    return out * shape


def root_raised_cosine(t):
    t = np.asarray(t, dtype=float)
    b = ROLLOFF
    out = np.empty_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            out[i] = 1 - b + 4 * b / np.pi
        elif abs(abs(4 * b * x) - 1) < 1e-9:
            out[i] = b / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b))
                                       + (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
        else:
            out[i] = (np.sin(np.pi * x * (1 - b)) + 4 * b * x * np.cos(np.pi * x * (1 + b))) \
                / (np.pi * x * (1 - (4 * b * x) ** 2))
    return out


NOISE_TAPS = root_raised_cosine(np.arange(-SPAN * SPS, SPAN * SPS + 1) / SPS)
NOISE_TAPS /= np.sqrt(np.sum(NOISE_TAPS ** 2))


def add_burst(signal, symbols, start, amplitude, freq, phase):
    """Adds the matched-filter output of a burst whose first on-time sample
    is at sample position start (fractional); freq in cycles per symbol and
    phase in radians at the preamble centre."""
    whole = int(np.floor(start))
    frac = start - whole
    taps = raised_cosine((np.arange(-SPAN * SPS, SPAN * SPS + 1) - frac) / SPS)
    upsampled = np.zeros(SPS * len(symbols), dtype=complex)
    upsampled[::SPS] = symbols
    wave = np.convolve(upsampled, taps)
    first = whole - SPAN * SPS
    t = first + np.arange(len(wave))
    keep = (t >= 0) & (t < len(signal))
    centre_time = start + SPS * (PREAMBLE - 1) / 2
    rotation = np.exp(1j * (2 * np.pi * freq * (t - centre_time) / SPS + phase))
    signal[t[keep]] += amplitude * (wave * rotation)[keep]


def noise(count, sigma, rng):
    white = (rng.standard_normal(count + len(NOISE_TAPS))
             + 1j * rng.standard_normal(count + len(NOISE_TAPS))) * sigma / np.sqrt(2)
    return np.convolve(white, NOISE_TAPS, mode="valid")[:count]


def quantize(signal):
    i = np.clip(np.round(signal.real), -2048, 2047).astype(int)
    q = np.clip(np.round(signal.imag), -2048, 2047).astype(int)
    return i, q


# ============================================================================
# Detection statistic, floating point
# ============================================================================


def diff_weights():
    q = uw_indices()
    return np.exp(-1j * (q[1:] - q[:-1]) * np.pi / 2)


def correlations(x, w0):
    """Differential correlation of every hypothesis, x indexed by sample."""
    z = x[2:] * np.conj(x[:-2])
    zz = np.concatenate([[0, 0], z])
    w = diff_weights()
    out = np.zeros(HYPOTHESES, dtype=complex)
    for h in range(HYPOTHESES):
        idx = w0 + h + 2 * np.arange(1, PREAMBLE)
        out[h] = np.sum(zz[idx] * w)
    return out
