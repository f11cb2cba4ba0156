# ============================================================================
# floor_bias.py : idle floor bias under the old and new hold rules
# ============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                "preamble_detector"))
import burst_model as bm  # noqa: E402

SHIFT = 8
SHIFT_MAX = 12
ACC_MASK = (1 << 28) - 1
COUNT_MAX = (1 << 14) - 1


def floor_run(power, held_at, restore_at):
    """Bit-exact floor of one carrier. held_at(n) tells whether sample n is
    excluded, and restore_at maps a sample index to the checkpoint index
    restored just before it. Returns the floor after every sample."""
    acc, depth, count = 0, 0, 0
    checkpoints = {}
    floors = np.zeros(len(power), dtype=np.int64)
    for n, p in enumerate(power):
        if n in restore_at:
            acc, depth, count = checkpoints[restore_at[n]]
        if n % 64 == 0:
            checkpoints[n] = (acc, depth, count)
        if not held_at[n]:
            count_next = min(count + 1, COUNT_MAX)
            base = acc
            new_depth = depth
            if depth < SHIFT and (count_next >> (depth + 1)) & 1:
                base, new_depth = acc << 1, depth + 1
            elif depth > SHIFT:
                base, new_depth = acc >> 1, depth - 1
            acc = (base + int(p) - (acc >> depth)) & ACC_MASK
            depth, count = new_depth, count_next
        floors[n] = (acc >> depth) & 0xFFFF
    return floors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slots", type=int, default=400)
    parser.add_argument("--esn0", type=float, default=0.0)
    parser.add_argument("--data", type=int, default=256)
    parser.add_argument("--empty", type=float, default=0.1)
    parser.add_argument("--unscheduled", type=float, default=0.2)
    parser.add_argument("--gap", type=int, default=24)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    sigma = 200.0
    length = 64 + args.data + 2 * ((args.data + 31) // 32)
    slot = 2 * (length + args.gap)
    total = slot * (args.slots + 2)
    x = bm.noise(total, sigma, rng)
    scheduled = rng.random(args.slots) >= args.unscheduled
    nominal = [slot * (k + 1) for k in range(args.slots) if scheduled[k]]
    present = rng.random(len(nominal)) >= args.empty
    starts = []
    for ns, here in zip(nominal, present):
        offset = float(rng.uniform(-16, 16))
        starts.append(ns + offset)
        if here:
            symbols = bm.burst_symbols(args.data, rng)
            amplitude = sigma * np.sqrt(10 ** (args.esn0 / 10))
            bm.add_burst(x, symbols, ns + offset, amplitude, float(rng.uniform(-0.05, 0.05)),
                         float(rng.uniform(0, 2 * np.pi)))
    i, q = bm.quantize(x)
    power = (i * i + q * q) >> 8
    true_floor = sigma * sigma / 256

    # Old rule: the floor stops at the window request near the nominal start
    # and takes samples again from the detected end, or from the no-burst
    # claim about 160 samples after the nominal start
    old_held = np.zeros(total, dtype=bool)
    for ns, here, start in zip(nominal, present, starts):
        stop = int(np.floor(start)) + 2 * length if here else ns + 160
        old_held[ns:stop] = True

    # New rule: restore the checkpoint at or before ns - 32 and hold to the
    # nominal end plus 32 samples
    new_held = np.zeros(total, dtype=bool)
    restore = {}
    points = []
    for ns in nominal:
        checkpoint = (ns - 32) & ~63
        new_held[checkpoint:ns + 2 * length + 32] = True
        restore[ns] = checkpoint
        points.append(checkpoint)

    old = floor_run(power, old_held, {})
    new = floor_run(power, new_held, restore)
    skip = 20
    old_ratio = np.array([old[ns - 1] for ns in nominal[skip:]]) / true_floor
    new_ratio = np.array([new[ns] for ns in nominal[skip:]]) / true_floor
    print(f"Es/N0 {args.esn0} dB, L {length}, gap {args.gap} symbols, {args.slots} slots, "
          f"{args.unscheduled:.0%} unscheduled, {args.empty:.0%} of the rest empty, shift {SHIFT}")
    print(f"old rule: floor / noise mean {old_ratio.mean():.4f}, rms spread {old_ratio.std():.4f}")
    print(f"new rule: floor / noise mean {new_ratio.mean():.4f}, rms spread {new_ratio.std():.4f}")


if __name__ == "__main__":
    main()
