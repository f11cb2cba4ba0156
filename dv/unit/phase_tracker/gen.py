# ============================================================================
# gen.py : phase tracker bursts with offsets and a cycle slip
# ============================================================================
import sys
import numpy as np

out = sys.argv[1]
rng = np.random.default_rng(4242)

UNIQUE_WORD = 0x2707_8790_D841_9FFB_11FE_9868_2C47_F16F
PREAMBLE = 64
SEGMENT = 32
PILOTS = 2
LOOKAHEAD = 4
SYMBOL_RMS = 512
PHASE_ONE = 1 << 16


def preamble_symbol(k):
    q = (UNIQUE_WORD >> (2 * k)) & 3
    return np.exp(1j * (np.pi / 4 + q * np.pi / 2))


def constellation(mod):
    if mod == 0:
        return [((1 - 2 * (b >> 1)) + 1j * (1 - 2 * (b & 1))) / np.sqrt(2) for b in range(4)]
    return [np.exp(1j * (2 * m + 1) * np.pi / 8) for m in range(8)]


# (ctx, gen, modulation, data symbols, frequency turns/symbol, residual frequency,
#  phase turns, residual phase, slips as (symbol, jump in turns), killed)
# The residual frequencies stay near what the preamble estimator leaves at
# 15 dB (about 1.4e-4 turns per symbol rms), because the tracker weighs the
# preamble's frequency as eight blocks of pilot products and a larger
# residual bends the phase of the first blocks by design.
plans = [
    (5, 1, 0, 200, 0.013, 1.0e-4, 0.30, 0.04, [], False),
    (9, 2, 0, 256, -0.021, -1.0e-4, 0.71, -0.03, [(64 + 3 * 34 + 16, 0.25)], False),
    (12, 3, 1, 40, 0.002, 1.0e-4, 0.10, 0.02, [], False),
    (20, 4, 1, 300, -0.004, 0.0, 0.55, 0.0, [(64 + 5 * 34 + 16, -0.125)], False),
    (33, 5, 0, 150, 0.007, 0.0, 0.20, 0.0, [], True),
    # Ten 8PSK blocks with a residual frequency and no slip. The block step is
    # then steady and well inside the threshold, so a slip is only reported
    # if the drift estimate runs away from it.
    (40, 6, 1, 300, 0.009, 1.0e-4, 0.40, 0.01, [], False),
    # Slips at early, middle and late boundaries: boundaries 1, 19 and 37 of
    # a long burst, the last boundary of a three-block burst, which only the
    # last set-up job judges, and boundary 1 of a five-block burst
    (50, 7, 0, 1200, -0.011, 5.0e-5, 0.65, 0.02,
     [(64 + 1 * 34 + 16, 0.25), (64 + 19 * 34 + 16, -0.25), (64 + 37 * 34 + 8, 0.25)], False),
    (51, 8, 1, 70, 0.017, -5.0e-5, 0.05, -0.01, [(64 + 2 * 34 + 3, 0.125)], False),
    (52, 9, 0, 150, -0.003, 0.0, 0.90, 0.03, [(64 + 1 * 34 + 16, -0.25)], False),
]

# With "crowd", sixteen long QPSK bursts on other contexts, as on sixteen
# carriers at once
for n, ctx in enumerate([0, 1, 2, 3, 6, 7, 8, 10, 11, 13, 14, 15, 16, 17, 18, 19]):
    if len(sys.argv) < 3 or sys.argv[2] != "crowd":
        break
    plans.append((ctx, 10 + n % 5, 0, 2340, 0.001 * (n - 8), 4.0e-5 * ((n % 3) - 1), 0.06 * n, 0.01,
                  [], False))

bursts = []
for ctx, gen, mod, data, freq, dfreq, phase, dphase, slips, killed in plans:
    blocks = (data + SEGMENT - 1) // SEGMENT
    points = constellation(mod)
    ideal = []
    kinds = []
    for k in range(PREAMBLE):
        ideal.append(preamble_symbol(k))
        kinds.append(0)
    for j in range(blocks):
        length = min(SEGMENT, data - SEGMENT * j)
        for _ in range(length):
            ideal.append(points[rng.integers(0, len(points))])
            kinds.append(2)
        for _ in range(PILOTS):
            ideal.append(np.exp(1j * np.pi / 4))
            kinds.append(1)
    length_total = len(ideal)
    rx = []
    for n, s in enumerate(ideal):
        channel = phase + freq * (n - 31.5) + sum(jump for at, jump in slips if n >= at)
        y = SYMBOL_RMS * s * np.exp(2j * np.pi * channel)
        rx.append((int(np.round(y.real)), int(np.round(y.imag))))
    est_freq = int(np.round((freq - dfreq) * PHASE_ONE))
    est_phase = int(np.round((phase - dphase) * PHASE_ONE)) % PHASE_ONE

    # Emission order: preamble, first pilot blocks, then each segment's data
    # followed by the pilots of the block five ahead
    def pilot_positions(k):
        start = PREAMBLE + 34 * k + min(SEGMENT, data - SEGMENT * k)
        return [start, start + 1]

    order = list(range(PREAMBLE))
    for k in range(min(LOOKAHEAD + 1, blocks)):
        order += pilot_positions(k)
    for j in range(blocks):
        start = PREAMBLE + 34 * j
        order += list(range(start, start + min(SEGMENT, data - SEGMENT * j)))
        if j + LOOKAHEAD + 1 < blocks:
            order += pilot_positions(j + LOOKAHEAD + 1)
    bursts.append(dict(ctx=ctx, gen=gen, mod=mod, data=data, rx=rx, ideal=ideal, kinds=kinds,
                       order=order, slips=len(slips), killed=killed, est_freq=est_freq,
                       est_phase=est_phase, length=length_total))

with open(f"{out}/bursts.txt", "w") as f:
    for b in bursts:
        f.write(f"{b['ctx']} {b['gen']} {b['mod']} {b['data']} {b['length']} {b['est_freq']} "
                f"{b['est_phase']} {b['slips']} {int(b['killed'])}\n")
for b in bursts:
    with open(f"{out}/rx_{b['ctx']}.txt", "w") as f:
        for i, q in b["rx"]:
            f.write(f"{i} {q}\n")
    with open(f"{out}/expected_{b['ctx']}.txt", "w") as f:
        for n in b["order"]:
            s = SYMBOL_RMS * b["ideal"][n]
            f.write(f"{b['kinds'][n]} {s.real:.3f} {s.imag:.3f} {int(n == b['order'][-1])}\n")
