#!/usr/bin/env python3
# ============================================================================
# gen.py : CRC framer cases from the py3gpp CRC encoder
# ============================================================================
import sys
from pathlib import Path

import numpy as np
from py3gpp import nrCRCEncode

# ============================================================================
# Case mix
# ============================================================================
NUM_CASES = 160
SLOT_BEATS = 32
SLOT_BYTES = 192
KIND_DECODED, KIND_CRC_FAIL, KIND_NOT_CONVERGED = 0, 1, 2
KILL_NONE, KILL_IN_BEATS, KILL_CLAIM_WAIT, KILL_AT_CLAIM = 0, 1, 2, 3
REASONS_NOT_CONVERGED = (1, 2, 3)
EDGE_BYTES = (32, 33, 39, 40, 191, 192)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(20261)

    info, beats, payload = [], [], []
    for index in range(NUM_CASES):
        size = EDGE_BYTES[index] if index < len(EDGE_BYTES) else int(rng.integers(32, 193))
        draw = rng.random()
        kind = KIND_DECODED if draw < 0.55 else KIND_CRC_FAIL if draw < 0.8 else KIND_NOT_CONVERGED
        reason = int(rng.choice(REASONS_NOT_CONVERGED)) if kind == KIND_NOT_CONVERGED else 0
        kill = KILL_NONE
        if index >= len(EDGE_BYTES) and rng.random() < 0.18:
            kill = int(rng.integers(1, 4))

        # Payload and codeword bits
        bits = rng.integers(0, 2, 8 * size)
        word = nrCRCEncode(bits, "16").reshape(-1).astype(np.uint8)
        if kind == KIND_CRC_FAIL:
            flips = rng.choice(word.size, size=int(rng.integers(1, 4)), replace=False)
            word[flips] ^= 1
        elif kind == KIND_NOT_CONVERGED and rng.random() < 0.5:
            word[int(rng.integers(0, word.size))] ^= 1
        k_prime = word.size
        num_beats = (k_prime + 63) // 64
        # Kill beat 0 puts the kill in the clock of the first beat
        kill_beat = 0
        if kill == KILL_IN_BEATS and rng.random() < 0.6:
            kill_beat = int(rng.integers(1, num_beats))

        info.append(size | (kind << 8) | (reason << 10) | (kill << 16) | (kill_beat << 18))

        # Beats, first bit in bit 63, unused tail bits random
        padded = np.concatenate([word, rng.integers(0, 2, num_beats * 64 - k_prime)])
        for beat in range(SLOT_BEATS):
            if beat < num_beats:
                value = int("".join(str(b) for b in padded[64 * beat:64 * beat + 64]), 2)
            else:
                value = 0
            beats.append(value)

        # Expected bytes, a_0 as the MSB of byte 0
        packed = np.packbits(bits.astype(np.uint8)).tolist()
        payload.extend(packed + [0] * (SLOT_BYTES - len(packed)))

    (out / "info.hex").write_text("".join(f"{v:08x}\n" for v in info))
    (out / "beats.hex").write_text("".join(f"{v:016x}\n" for v in beats))
    (out / "payload.hex").write_text("".join(f"{v:02x}\n" for v in payload))


if __name__ == "__main__":
    main()
