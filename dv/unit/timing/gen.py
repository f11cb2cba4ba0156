# ============================================================================
# gen.py : timing engine stimulus and Farrow reference
# ============================================================================
import sys
import numpy as np

out = sys.argv[1]
rng = np.random.default_rng(77)

ROLL_OFF = 0.25
SPAN = 10  # symbols either side
SYMBOL_RMS = 512
SAMPLE_MAX = 2047
LEAD = 60  # samples before the burst start


def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * ROLL_OFF * t)
    denominator = 1 - (2 * ROLL_OFF * t) ** 2
    edge = np.abs(denominator) < 1e-9
    safe = np.where(edge, 1.0, denominator)
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * ROLL_OFF)), out / safe)


def burst(symbols, amplitude, start, drift, samples):
    """Matched-filter output at 2 samples a symbol; symbol k at sample
    start + 2k(1 + drift)."""
    n = np.arange(samples)
    t = (n - start) / (2 * (1 + drift))
    x = np.zeros(samples, dtype=complex)
    for k, s in enumerate(symbols):
        near = np.abs(t - k) < SPAN
        x[near] += s * raised_cosine(t[near] - k)
    x *= amplitude
    return np.clip(np.round(x.real), -SAMPLE_MAX - 1, SAMPLE_MAX), \
        np.clip(np.round(x.imag), -SAMPLE_MAX - 1, SAMPLE_MAX)


def cubic(xs, position, end):
    """Cubic Lagrange through samples m-1 .. m+2 at m + mu, with samples
    from the burst end on taken as zero."""
    m = int(np.floor(position))
    mu = position - m
    h = [-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
         -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6]
    return sum(h[j] * xs[m - 1 + j] for j in range(4) if m - 1 + j < end)


# (name, symbols, amplitude, true start, estimate error, drift, kp shift,
#  ki shift). The stop case ends its burst in the middle of a ring word.
cases = [
    ("farrow", 300, 300.0, LEAD + 154 / 256, 0.0, 0.0, 15, 15),
    ("drift", 400, 700.0, LEAD + 77 / 256, 0.3, 1.5e-3, 3, 7),
    ("stop", 200, 500.0, LEAD + 1 + 200 / 256, 0.1, -1.0e-3, 3, 7),
]

with open(f"{out}/cases.txt", "w") as index:
    for name, count, amplitude, start, error, drift, kp, ki in cases:
        qpsk = ((1 - 2 * rng.integers(0, 2, count)) + 1j * (1 - 2 * rng.integers(0, 2, count))) \
            / np.sqrt(2)
        samples = LEAD + int(2 * count * (1 + drift)) + 4 * SPAN
        xi, xq = burst(qpsk, amplitude, start, drift, samples)
        estimate = start + error
        est_sample = int(np.floor(estimate))
        est_frac = int(np.round((estimate - est_sample) * 256))
        end = est_sample + 2 * count
        amplitude_code = int(np.round(amplitude * 16))
        index.write(f"{name} {count} {samples} {est_sample} {est_frac} {amplitude_code} {kp} {ki}\n")
        with open(f"{out}/{name}_samples.txt", "w") as f:
            for i, q in zip(xi, xq):
                f.write(f"{int(i)} {int(q)}\n")
        gain = SYMBOL_RMS / amplitude
        with open(f"{out}/{name}_expected.txt", "w") as f:
            for k in range(count):
                ideal = SYMBOL_RMS * qpsk[k]
                if drift == 0.0 and error == 0.0:
                    position = est_sample + est_frac / 256 + 2 * k
                    value = gain * complex(cubic(xi, position, end), cubic(xq, position, end))
                else:
                    value = ideal
                f.write(f"{value.real:.3f} {value.imag:.3f}\n")
