# ============================================================================
# gen.py : demapper stimulus and max-log reference model
# ============================================================================
import sys
import numpy as np

out = sys.argv[1]
rng = np.random.default_rng(2026)

UNIQUE_WORD = 0x2707_8790_D841_9FFB_11FE_9868_2C47_F16F
PREAMBLE = 64
SYMBOL_RMS = 512
LLR_MAX = 31
LLR_STEP = 2  # LLR units per nat
SAMPLE_MAX = 2047

# ============================================================================
# Constellations, labels as integers with b0 the most significant bit
# ============================================================================


def qpsk():
    return {b: ((1 - 2 * (b >> 1)) + 1j * (1 - 2 * (b & 1))) / np.sqrt(2) for b in range(4)}


def psk8():
    points = {}
    for m in range(8):
        points[m ^ (m >> 1)] = np.exp(1j * (2 * m + 1) * np.pi / 8)
    return points


def apsk16(ratio_code):
    gamma = ratio_code / 32
    r1 = np.sqrt(16 / (4 + 12 * gamma**2))
    r2 = gamma * r1
    inner = {0b1100: 1, 0b1110: 3, 0b1111: 5, 0b1101: 7}
    outer = [0b0100, 0b0000, 0b1000, 0b1010, 0b0010, 0b0110,
             0b0111, 0b0011, 0b1011, 0b1001, 0b0001, 0b0101]
    points = {label: r1 * np.exp(1j * k * np.pi / 4) for label, k in inner.items()}
    for n, label in enumerate(outer):
        points[label] = r2 * np.exp(1j * (2 * n + 1) * np.pi / 12)
    return points


def constellation(mod, ratio_code):
    return [qpsk, psk8, lambda: apsk16(ratio_code)][mod]()


QM = [2, 3, 4]


def preamble_symbol(k):
    q = (UNIQUE_WORD >> (2 * k)) & 3
    return np.exp(1j * (np.pi / 4 + q * np.pi / 2))


# ============================================================================
# Bursts
# ============================================================================

# (modulation, ring ratio code, Es/N0 dB, power offset dB, data symbols)
plans = [
    (0, 0, 40.0, 0.0, 64),    # every QPSK label, saturated
    (1, 0, 40.0, 0.0, 64),    # every 8PSK label, saturated
    (2, 88, 40.0, 0.0, 96),   # every 16APSK label, ratio 2.75
    (0, 0, 2.0, -1.0, 200),
    (1, 0, 8.0, 0.5, 200),
    (2, 90, 12.0, 0.0, 200),
    (2, 72, 9.0, -2.0, 20),   # one pilot block
    (0, 0, -2.0, 0.0, 300),
    (0, 0, 0.0, 0.0, 160),
    (1, 0, 4.0, 0.0, 120),
    (0, 0, 6.0, 1.0, 150),
    (1, 0, 14.0, 0.0, 120),
    (2, 85, 18.0, 0.0, 161),
    (0, 0, 5.0, 0.0, 80),     # killed part way
]
SEGMENT = 32
ESTIMATE_BLOCKS = 5
KILLED = len(plans) - 1


def quantize(value):
    return int(np.clip(np.round(value), -SAMPLE_MAX - 1, SAMPLE_MAX))


bursts = []
for number, (mod, ratio, esn0_db, offset_db, data) in enumerate(plans):
    ctx = (7 * number + 3) % 64
    gen = number % 16
    amplitude = int(rng.integers(200, 4000))  # UQ12.4, reported only
    points = constellation(mod, ratio)
    gain = SYMBOL_RMS * 10 ** (offset_db / 20)
    sigma = gain * 10 ** (-esn0_db / 20)
    labels = [n % (1 << QM[mod]) for n in range(data)] if esn0_db >= 40 else \
        list(rng.integers(0, 1 << QM[mod], data))
    # Tracker order: preamble, pilots of the first five blocks, then each
    # segment's data followed by the pilots of the block five segments on
    blocks = -(-data // SEGMENT)
    pilot = np.exp(1j * np.pi / 4)
    refs = [("pre", preamble_symbol(k)) for k in range(PREAMBLE)]
    refs += [("pil", pilot)] * (2 * min(blocks, ESTIMATE_BLOCKS))
    symbols = [(kind, s, None) for kind, s in refs]
    for segment in range(blocks):
        for label in labels[SEGMENT * segment:SEGMENT * (segment + 1)]:
            symbols.append(("dat", points[label], label))
        if segment + ESTIMATE_BLOCKS < blocks:
            symbols += [("pil", pilot, None)] * 2
    rx = []
    for kind, s, label in symbols:
        noise = sigma / np.sqrt(2) * (rng.standard_normal() + 1j * rng.standard_normal())
        y = gain * s + noise
        rx.append((kind, quantize(y.real), quantize(y.imag), label))
    bursts.append(dict(ctx=ctx, gen=gen, mod=mod, ratio=ratio, amplitude=amplitude,
                       esn0=esn0_db, rx=rx, points=points, refs=refs))

# ============================================================================
# Reference model
# ============================================================================


def model(burst):
    known = [(complex(i, q), s) for (kind, i, q, _), (_, s) in zip(burst["rx"], burst["refs"])]
    n = len(known)
    amp = sum((y * np.conj(s)).real for y, s in known) / n
    power = sum(abs(y) ** 2 for y, _ in known) / n
    noise = max(power - amp**2, 1e-9)
    llrs = []
    for kind, i, q, label in burst["rx"]:
        if kind != "dat":
            continue
        y = complex(i, q)
        dist = {lab: abs(y - amp * p) ** 2 for lab, p in burst["points"].items()}
        qm = QM[burst["mod"]]
        row = []
        for b in range(qm):
            bit = qm - 1 - b
            d0 = min(d for lab, d in dist.items() if not (lab >> bit) & 1)
            d1 = min(d for lab, d in dist.items() if (lab >> bit) & 1)
            row.append((d1 - d0) / noise * LLR_STEP)
        llrs.append(row + [0.0] * (4 - qm))
    esn0 = 10 * np.log10(amp**2 / noise)
    power_db = 10 * np.log10(amp**2 / SYMBOL_RMS**2)
    noise_in = noise * (burst["amplitude"] / 16) ** 2 / SYMBOL_RMS**2 / 256
    return llrs, esn0, power_db, noise_in


# ============================================================================
# Interleaved stream and expected outputs
# ============================================================================

cursor = [0] * len(bursts)
kill_at = len(bursts[KILLED]["rx"]) - 30
stream = []
expected_llr = []
expected_metric = []
models = [model(b) for b in bursts]
emitted = [0] * len(bursts)
started = [False] * len(bursts)
killed = False
while True:
    open_bursts = [n for n in range(len(bursts))
                   if cursor[n] < len(bursts[n]["rx"]) and not (n == KILLED and killed)]
    if not open_bursts:
        break
    n = int(rng.choice(open_bursts))
    run = int(rng.integers(1, 12))
    for _ in range(run):
        b = bursts[n]
        if cursor[n] >= len(b["rx"]):
            break
        if n == KILLED and cursor[n] == kill_at:
            stream.append(f"K {b['ctx']} {b['gen']}")
            killed = True
            break
        kind, i, q, label = b["rx"][cursor[n]]
        last = int(cursor[n] == len(b["rx"]) - 1)
        code = {"pre": 0, "pil": 1, "dat": 2}[kind]
        stream.append(f"S {b['ctx']} {b['gen']} {code} {i} {q} {last}")
        if kind == "dat" and n != KILLED:
            if not started[n]:
                started[n] = True
                llrs, esn0, power_db, noise_in = models[n]
                expected_metric.append(f"{b['ctx']} {b['gen']} {esn0:.4f} {power_db:.4f} "
                                       f"{noise_in:.4f} {b['esn0']:.4f} {len(b['refs'])}")
            row = models[n][0][emitted[n]]
            emitted[n] += 1
            expected_llr.append(f"{b['ctx']} {b['gen']} {QM[b['mod']]} "
                                + " ".join(f"{v:.4f}" for v in row) + f" {last}")
        cursor[n] += 1


# ============================================================================
# Phases with symbols in consecutive clocks, kills and state RAM errors
# ============================================================================

# Each phase line is one of: A ctx gen mod ratio amp (allocate), S ctx gen
# kind i q last (symbol), K ctx gen (kill), M gaps (0 none, 1 random), R mode
# (LLR ready 0 always, 1 random, 2 never), W clocks (wait), T on (stall
# check), F ctx count bit... (flip stored bits of a context's state word),
# C ctx gen (uncorrectable word expected), L ready (memory event port) and
# E (end of phase).
phase_bursts = []


def new_burst(ctx, gen, mod, ratio, esn0_db, offset_db, data):
    amplitude = int(rng.integers(200, 4000))
    points = constellation(mod, ratio)
    gain = SYMBOL_RMS * 10 ** (offset_db / 20)
    sigma = gain * 10 ** (-esn0_db / 20)
    labels = list(rng.integers(0, 1 << QM[mod], data))
    blocks = -(-data // SEGMENT)
    pilot = np.exp(1j * np.pi / 4)
    refs = [("pre", preamble_symbol(k)) for k in range(PREAMBLE)]
    refs += [("pil", pilot)] * (2 * min(blocks, ESTIMATE_BLOCKS))
    symbols = [(kind, value, None) for kind, value in refs]
    for segment in range(blocks):
        for label in labels[SEGMENT * segment:SEGMENT * (segment + 1)]:
            symbols.append(("dat", points[label], label))
        if segment + ESTIMATE_BLOCKS < blocks:
            symbols += [("pil", pilot, None)] * 2
    rx = []
    for kind, value, label in symbols:
        noise = sigma / np.sqrt(2) * (rng.standard_normal() + 1j * rng.standard_normal())
        y = gain * value + noise
        rx.append((kind, quantize(y.real), quantize(y.imag), label))
    burst = dict(ctx=ctx, gen=gen, mod=mod, ratio=ratio, amplitude=amplitude, esn0=esn0_db,
                 rx=rx, points=points, refs=refs, sent=0, rows=True)
    phase_bursts.append(burst)
    return burst


phase_lines = []
phase_llr = []
phase_metric = []


def allocate(burst):
    phase_lines.append(f"A {burst['ctx']} {burst['gen']} {burst['mod']} {burst['ratio']} "
                       f"{burst['amplitude']}")


def send(burst):
    """Queues the burst's next symbol; returns False when none is left."""
    if burst["sent"] >= len(burst["rx"]):
        return False
    kind, i, q, _ = burst["rx"][burst["sent"]]
    last = int(burst["sent"] == len(burst["rx"]) - 1)
    code = {"pre": 0, "pil": 1, "dat": 2}[kind]
    phase_lines.append(f"S {burst['ctx']} {burst['gen']} {code} {i} {q} {last}")
    burst["sent"] += 1
    return True


def first_data(burst):
    return next(n for n, (kind, _, _, _) in enumerate(burst["rx"]) if kind == "dat")


def in_turn(bursts, until=None):
    """Sends the bursts' symbols in turn, one each, until every burst is
    done or until() holds."""
    while True:
        if until is not None and until():
            return
        progress = False
        for burst in bursts:
            progress = send(burst) or progress
        if not progress:
            return


def started(bursts, extra):
    return lambda: all(b["sent"] >= first_data(b) + extra for b in bursts)


def phase_end():
    phase_lines.append("T 0")
    phase_lines.append("E")


# One context back to back, with the LLR output always ready, then with
# random back-pressure
solo = new_burst(1, 3, 2, 88, 12.0, 0.0, 150)
allocate(solo)
phase_lines += ["M 0", "R 0"]
in_turn([solo], started([solo], 8))
phase_lines.append("T 1")
in_turn([solo])
phase_end()

solo = new_burst(4, 5, 0, 0, 3.0, 0.0, 120)
allocate(solo)
phase_lines += ["M 0", "R 1"]
in_turn([solo])
phase_end()

# Two and three contexts in turn
pair = [new_burst(5, 1, 1, 0, 9.0, 0.0, 100), new_burst(6, 2, 2, 80, 14.0, 0.5, 90)]
for burst in pair:
    allocate(burst)
phase_lines += ["M 0", "R 0"]
in_turn(pair, started(pair, 8))
phase_lines.append("T 1")
in_turn(pair)
phase_end()

trio = [new_burst(7, 9, 0, 0, 1.0, 0.0, 130), new_burst(8, 4, 1, 0, 7.0, -0.5, 70),
        new_burst(11, 6, 2, 96, 16.0, 0.0, 110)]
for burst in trio:
    allocate(burst)
phase_lines += ["M 0", "R 0"]
in_turn(trio, started(trio, 8))
phase_lines.append("T 1")
in_turn(trio)
phase_end()

trio = [new_burst(12, 2, 2, 72, 11.0, 0.0, 80), new_burst(13, 7, 0, 0, 4.0, 0.0, 100),
        new_burst(14, 1, 1, 0, 10.0, 0.0, 60)]
phase_lines += ["M 0", "R 1"]
allocate(trio[0])
allocate(trio[1])
# The third context is allocated while the first two stream
in_turn(trio[:2], lambda: trio[0]["sent"] >= 20)
allocate(trio[2])
in_turn(trio, lambda: trio[1]["sent"] >= first_data(trio[1]) + 30)
# A kill while the output holds the pipeline, with reads in flight
send(trio[1])
phase_lines += ["R 2", "K 13 7", "W 4", "R 1"]
trio[1]["rows"] = False
trio[1]["sent"] = len(trio[1]["rx"])
in_turn(trio)
phase_end()

# Kills while symbols of the context are between their read and their
# write: one at its first data symbol, while its estimate is formed, one in
# its data, and the second one's context allocated again at once
trio = [new_burst(15, 3, 0, 0, 6.0, 0.0, 90), new_burst(18, 8, 2, 88, 13.0, 0.0, 120),
        new_burst(19, 11, 1, 0, 8.0, 0.0, 100)]
for burst in trio:
    allocate(burst)
    burst["rows"] = burst["ctx"] == 19
phase_lines += ["M 0", "R 0"]
in_turn(trio, lambda: trio[0]["sent"] > first_data(trio[0]))
phase_lines.append("K 15 3")
trio[0]["sent"] = len(trio[0]["rx"])
in_turn(trio[1:], lambda: trio[1]["sent"] >= first_data(trio[1]) + 40)
phase_lines.append("K 18 8")
trio[1]["sent"] = len(trio[1]["rx"])
again = new_burst(18, 9, 1, 0, 12.0, 0.0, 50)
send(trio[2])
allocate(again)
in_turn([trio[2], again])
phase_end()

# Correctable errors, one in the known-symbol sums and one in the gains
STORED_BITS = 104
pair = [new_burst(20, 5, 2, 90, 15.0, 0.0, 100), new_burst(21, 12, 0, 0, 5.0, 0.0, 110)]
for burst in pair:
    allocate(burst)
phase_lines += ["M 0", "R 0"]
in_turn(pair, lambda: pair[0]["sent"] >= 30)
for _ in range(12):
    send(pair[1])
phase_lines.append(f"F 20 1 {int(rng.integers(0, STORED_BITS))}")
in_turn(pair, lambda: pair[1]["sent"] >= first_data(pair[1]) + 30)
for _ in range(12):
    send(pair[0])
# Its report finds the event port not ready and is counted as lost
phase_lines.append("L 0")
phase_lines.append(f"F 21 1 {int(rng.integers(0, STORED_BITS))}")
for _ in range(10):
    send(pair[0])
    send(pair[1])
phase_lines.append("L 1")
in_turn(pair)
phase_end()

# Uncorrectable errors, one in the data and one in the preamble, each ending
# its context alone. The kill follows after more of the context's symbols.
# Both flipped bits lie in one SECDED segment (72 stored bits, then 32).
SEGMENT_BITS = [(0, 72), (72, 104)]


def double_flip():
    low, high = SEGMENT_BITS[int(rng.integers(0, 2))]
    return rng.choice(np.arange(low, high), 2, replace=False)


quad = [new_burst(22, 4, 1, 0, 9.0, 0.0, 120), new_burst(25, 6, 2, 84, 14.0, 0.0, 120),
        new_burst(26, 2, 0, 0, 4.0, 0.0, 100), new_burst(27, 10, 0, 0, 7.0, 0.0, 90)]
for burst in quad:
    allocate(burst)
    burst["rows"] = burst["ctx"] == 22
phase_lines += ["M 0", "R 0"]
in_turn(quad, lambda: quad[2]["sent"] >= 20)
for _ in range(12):
    for burst in (quad[0], quad[1], quad[3]):
        send(burst)
pick = double_flip()
phase_lines.append(f"F 26 2 {pick[0]} {pick[1]}")
phase_lines.append("C 26 2")
in_turn(quad, lambda: quad[3]["sent"] >= first_data(quad[3]) + 20)
# Two contexts broken at once, so that the second word waits for the
# first claim
for _ in range(12):
    send(quad[0])
    send(quad[2])
for ctx, gen in ((25, 6), (27, 10)):
    pick = double_flip()
    phase_lines.append(f"F {ctx} 2 {pick[0]} {pick[1]}")
    phase_lines.append(f"C {ctx} {gen}")
in_turn(quad, lambda: quad[1]["sent"] >= first_data(quad[1]) + 60)
for ctx, gen in ((25, 6), (26, 2), (27, 10)):
    phase_lines.append(f"K {ctx} {gen}")
for burst in quad[1:]:
    burst["sent"] = len(burst["rx"])
in_turn(quad)
phase_end()

for burst in phase_bursts:
    if not burst["rows"]:
        continue
    llrs, esn0, power_db, noise_in = model(burst)
    expected_metric.append(f"{burst['ctx']} {burst['gen']} {esn0:.4f} {power_db:.4f} "
                           f"{noise_in:.4f} {burst['esn0']:.4f} {len(burst['refs'])}")
    for n, row in enumerate(llrs):
        last = int(n == len(llrs) - 1)
        expected_llr.append(f"{burst['ctx']} {burst['gen']} {QM[burst['mod']]} "
                            + " ".join(f"{v:.4f}" for v in row) + f" {last}")

with open(f"{out}/phases.txt", "w") as f:
    f.write("\n".join(phase_lines) + "\n")

with open(f"{out}/bursts.txt", "w") as f:
    for b in bursts:
        f.write(f"{b['ctx']} {b['gen']} {b['mod']} {b['ratio']} {b['amplitude']}\n")
with open(f"{out}/stream.txt", "w") as f:
    f.write("\n".join(stream) + "\nE\n")
with open(f"{out}/expected_llr.txt", "w") as f:
    f.write("\n".join(expected_llr) + "\n")
with open(f"{out}/expected_metric.txt", "w") as f:
    f.write("\n".join(expected_metric) + "\n")
with open(f"{out}/model_in.txt", "w") as f:
    for b in bursts + phase_bursts:
        codes = [{"pre": 0, "pil": 1, "dat": 2}[kind] for kind, _, _, _ in b["rx"]]
        data = codes.count(2)
        f.write(f"{b['ctx']} {b['gen']} {b['mod']} {b['ratio']} {b['amplitude']} {data} "
                f"{len(b['rx'])}\n")
        for code, (_, i, q, _) in zip(codes, b["rx"]):
            f.write(f"{code} {((q & 0xFFF) << 12) | (i & 0xFFF)}\n")
