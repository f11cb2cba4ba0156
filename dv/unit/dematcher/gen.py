# ============================================================================
# gen.py : dematcher cases and expected circular buffers
# ============================================================================

import sys

import numpy as np
from py3gpp import nrRateMatchLDPC

LLR_MAX = 31
WINDOW_NONE, WINDOW_CORRUPT, WINDOW_KILL = 0, 1, 2
LOAD_LLRS = 32
CHUNK_LLRS = 8
REGION_LLRS = 8192


# ============================================================================
# Rate matching model (3GPP TS 38.212, sections 5.4.2.1 and 5.4.2.2)
# ============================================================================

def code_params(zc, k_prime, qm, data_len):
    k = 10 * zc
    filler = k - k_prime
    ncb = 50 * zc
    e = qm * data_len
    return k, filler, ncb, e


def circular_buffer(zc, k_prime):
    k = 10 * zc
    buffer = np.arange(50 * zc)
    buffer[k_prime - 2 * zc:k - 2 * zc] = -1
    return buffer


def positions_nr(zc, k_prime, qm, data_len):
    """Position of symbol j bit i at index j * qm + i, written from the NR rule."""
    buffer = circular_buffer(zc, k_prime)
    e = qm * data_len
    selected = []
    while len(selected) < e:
        selected.extend(int(p) for p in buffer if p >= 0)
    selected = selected[:e]
    out = [0] * e
    for j in range(data_len):
        for i in range(qm):
            out[j * qm + i] = selected[i * data_len + j]
    return out


def positions_py3gpp(zc, k_prime, qm, data_len):
    buffer = circular_buffer(zc, k_prime).reshape(-1, 1)
    modulation = {2: 'QPSK', 4: '16QAM'}[qm]
    return [int(p) for p in nrRateMatchLDPC(buffer, qm * data_len, 0, modulation, 1)]


def positions(zc, k_prime, qm, data_len):
    own = positions_nr(zc, k_prime, qm, data_len)
    if qm in (2, 4):
        reference = positions_py3gpp(zc, k_prime, qm, data_len)
        assert own == reference, 'NR rule and py3gpp disagree'
        return reference
    return own


def loaded_rows(zc, k_prime, qm, data_len):
    k, filler, ncb, e = code_params(zc, k_prime, qm, data_len)
    last = e + filler - 1 if e + filler <= ncb else ncb - 1
    rows = min(42, max(4, last // zc - 7))
    load_end = (rows + 8) * zc
    return (load_end + LOAD_LLRS - 1) // LOAD_LLRS


# ============================================================================
# Burst
# ============================================================================

class Burst:
    def __init__(self, rng, ctx, gen, qm, data_len, zc, k_prime, region,
                 kill_at=-1, inject=False, blocked=False, waits=False, window=WINDOW_NONE):
        self.ctx, self.gen, self.qm, self.data_len = ctx, gen, qm, data_len
        self.zc, self.k_prime, self.region = zc, k_prime, region
        self.kill_at, self.inject, self.blocked = kill_at, inject, blocked
        self.waits, self.window = waits, window
        k, filler, ncb, e = code_params(zc, k_prime, qm, data_len)
        assert data_len + CHUNK_LLRS < ncb - filler
        where = positions(zc, k_prime, qm, data_len)

        # Values of one position share a sign, so saturating sums do not
        # depend on the order of the additions
        sign = rng.choice([-1, 1], size=ncb)
        self.llr = []
        buffer = np.zeros(REGION_LLRS, dtype=int)
        for index, position in enumerate(where):
            value = int(sign[position] * rng.integers(0, LLR_MAX + 1))
            self.llr.append(value)
            buffer[position] = max(-LLR_MAX, min(LLR_MAX, buffer[position] + value))

        self.rows = loaded_rows(zc, k_prime, qm, data_len)
        self.expect = [int(v) for v in buffer[:self.rows * LOAD_LLRS]]

        # Words of the free region to corrupt: first chunk, first chunk of
        # stream 1, the filler and the last loaded row
        self.inject_chunks = []
        if inject:
            last_chunk = self.rows * LOAD_LLRS // CHUNK_LLRS - 1
            self.inject_chunks = sorted({0, where[1] // CHUNK_LLRS,
                                         (k_prime - 2 * zc) // CHUNK_LLRS, last_chunk})

    def lines(self):
        k, filler, ncb, e = code_params(self.zc, self.k_prime, self.qm, self.data_len)
        out = [f'{self.ctx} {self.gen} {self.qm} {self.data_len} {self.zc} {self.k_prime} '
               f'{self.region} {self.kill_at} {len(self.inject_chunks)} {self.rows} '
               f'{int(self.blocked)} {int(self.waits)} {self.window}']
        out.append(' '.join(str(c) for c in self.inject_chunks) or '-1')
        out.append(' '.join(str(v) for v in self.llr))
        out.append(' '.join(str(v) for v in self.expect))
        return out


def main():
    out_dir = sys.argv[1]
    rng = np.random.default_rng(20261220)
    phases = []

    # Concurrent bursts: QPSK 1/3 and 16APSK 2/3 reference codes, 8PSK, and
    # repetition past Ncb for every Qm
    phases.append((0, [
        Burst(rng, 1, 3, 2, 2328, 160, 1552, 4),
        Burst(rng, 2, 5, 4, 102, 36, 272, 5),
        Burst(rng, 3, 1, 3, 352, 72, 528, 6),
        Burst(rng, 40, 7, 2, 1000, 36, 272, 7),
        Burst(rng, 63, 15, 4, 600, 36, 272, 8),
        Burst(rng, 0, 0, 3, 700, 36, 272, 9),
    ]))

    # Region 4 again after the long burst, a corrupted free region, a killed
    # burst, very short streams that share chunks, and a region that the
    # pool's owner table never gives to its burst
    phases.append((0, [
        Burst(rng, 1, 4, 4, 102, 36, 272, 4),
        Burst(rng, 10, 2, 2, 420, 52, 400, 11, inject=True),
        Burst(rng, 11, 9, 3, 300, 44, 336, 12, kill_at=120),
        Burst(rng, 12, 6, 3, 13, 36, 272, 13, inject=True),
        Burst(rng, 13, 1, 4, 5, 36, 272, 14),
        Burst(rng, 14, 3, 2, 200, 36, 272, 15, blocked=True),
    ]))

    # Reset under traffic, then a burst started in the first clock after it
    phases.append((1, [
        Burst(rng, 20, 1, 2, 800, 64, 496, 20),
        Burst(rng, 21, 2, 4, 300, 80, 800, 21),
    ]))

    # A short burst whose region is granted only after the others have
    # finished, so its chunks and its tail must let theirs pass
    phases.append((0, [
        Burst(rng, 30, 2, 2, 5, 36, 272, 16, waits=True),
        Burst(rng, 31, 1, 4, 300, 44, 336, 17),
        Burst(rng, 32, 3, 2, 600, 52, 400, 18),
        Burst(rng, 33, 5, 3, 200, 36, 272, 19),
    ]))

    # Merge reads of the second pass past Ncb start at beat 712. One burst
    # has chunk 0 corrupted after its first write, so that merge read is
    # uncorrectable, and one is killed at its first merge read from beat 720.
    phases.append((0, [
        Burst(rng, 5, 2, 2, 1000, 36, 272, 22, window=WINDOW_CORRUPT),
        Burst(rng, 6, 3, 2, 1000, 36, 272, 23, kill_at=720, window=WINDOW_KILL),
        Burst(rng, 7, 1, 4, 300, 44, 336, 24),
    ]))

    with open(f'{out_dir}/cases.txt', 'w') as handle:
        handle.write(f'{len(phases)}\n')
        for reset, bursts in phases:
            handle.write(f'{len(bursts)} {reset}\n')
            for burst in bursts:
                handle.write('\n'.join(burst.lines()) + '\n')


if __name__ == '__main__':
    main()
