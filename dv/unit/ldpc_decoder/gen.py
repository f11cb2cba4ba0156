#!/usr/bin/env python3
# ============================================================================
# gen.py : code blocks and channel LLRs for the decoder testbench
# ============================================================================
"""Writes jobs.txt and one .llr and .bits file per job into the build folder."""

import os
import shutil
import sys

import numpy as np
import py3gpp.codes
from py3gpp import nrCRCEncode, nrLDPCEncode
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph

# ============================================================================
# Code parameters
# ============================================================================

ZC_SIZES = [36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160]

# 3GPP TS 38.212, Table 5.3.2-1
LIFTING_SETS = [
    [2, 4, 8, 16, 32, 64, 128, 256],
    [3, 6, 12, 24, 48, 96, 192, 384],
    [5, 10, 20, 40, 80, 160, 320],
    [7, 14, 28, 56, 112, 224],
    [9, 18, 36, 72, 144, 288],
    [11, 22, 44, 88, 176, 352],
    [13, 26, 52, 104, 208],
    [15, 30, 60, 120, 240],
]
ALL_SIZES = sorted({z for sizes in LIFTING_SETS for z in sizes})

RSN_ITER_MAX = 1
RSN_ITER_BUDGET = 2
RSN_ITER_DEADLINE = 3

LLR_MIN = -32
LLR_MAX = 31
LLR_SCALE = 2.0
SPARSE_LLRS = 8

# Support of a weight-13 codeword of the 7-row code at Zc 64, which meets 14
# checks in exactly two bits and no other check. It is the difference between
# the sent block of the 2.5 dB zero-app configuration with seed 1071 and the
# codeword the fixed-point model stops on.
TWO_ZERO_BITS = [129, 207, 331, 374, 537, 782, 809, 846, 867, 969, 1012, 1042, 1063]


def set_index(zc):
    return next(i for i, sizes in enumerate(LIFTING_SETS) if zc in sizes)


def info_columns(k_prime):
    if k_prime > 640:
        return 10
    if k_prime > 560:
        return 9
    if k_prime > 192:
        return 8
    return 6


def lifting_size(k_prime):
    kb = info_columns(k_prime)
    return min(z for z in ALL_SIZES if kb * z >= k_prime)


def code_params(payload, qm, data_symbols):
    k_prime = payload + 16
    zc = lifting_size(k_prime)
    k = 10 * zc
    ncb = 50 * zc
    e = qm * data_symbols
    filler = k - k_prime
    end = min(e + filler, ncb)
    rows = min(42, max(4, -(-end // zc) - 8))
    return dict(zc=zc, zc_index=ZC_SIZES.index(zc), k_prime=k_prime, k=k, filler=filler,
                ncb=ncb, e=e, rows=rows)


# ============================================================================
# Encoding
# ============================================================================

GRAPHS = {}
CROSS_CHECKED = set()


def syndrome_zero(graph, zc, codeword):
    columns = codeword.reshape(-1, zc)
    for row in graph:
        total = np.zeros(zc, dtype=np.int64)
        for column in np.nonzero(row >= 0)[0]:
            total ^= np.roll(columns[column], -int(row[column]))
        if total.any():
            return False
    return True


# nrLDPCEncode takes the set index from K = 10 Zc instead of from the lifting
# size, which picks the wrong shift table below Zc 72. The encoder core is
# called with the set index of Zc instead, every codeword is checked against
# the base graph, and each size from 72 up is compared once with nrLDPCEncode.
def encode(rng, code):
    zc = code["zc"]
    payload = rng.integers(0, 2, code["k_prime"] - 16)
    block = nrCRCEncode(payload.reshape(-1, 1).astype(np.int64), "16")[:, 0]
    message = np.concatenate([block, np.zeros(code["filler"])])
    index = set_index(zc)
    if index not in GRAPHS:
        GRAPHS[index] = _load_basegraph(index, 2)
    graph = GRAPHS[index]
    codeword = _encode_thangaraj(graph, zc, message).astype(np.int64)
    assert syndrome_zero(graph, zc, codeword)
    if zc >= 72 and zc not in CROSS_CHECKED:
        CROSS_CHECKED.add(zc)
        marked = np.concatenate([block, -np.ones(code["filler"])]).reshape(-1, 1)
        reference = nrLDPCEncode(marked, 2)[:, 0]
        assert np.array_equal(np.where(reference < 0, 0, reference), codeword[2 * zc:])
    return block.astype(np.int64), codeword


def write_values(path, values):
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(str(int(v)) for v in values) + "\n")


def channel(rng, code, codeword, ebn0_db):
    """BPSK-equivalent AWGN LLRs in circular-buffer order, 6-bit. Instead of
    an Eb/N0, None gives clean LLRs at half the limit, "strong" clean LLRs at
    the limit, "erased" zero LLRs, "sparse" zero LLRs but for a few clean
    ones at the limit and "two-zero" LLRs of the all-zero codeword at the
    limit but for zeros on TWO_ZERO_BITS."""
    zc = code["zc"]
    ncb = code["ncb"]
    bits = codeword[2 * zc:2 * zc + ncb]
    end = min(code["e"] + code["filler"], ncb)
    llr = rng.integers(LLR_MIN, LLR_MAX + 1, ncb)
    if ebn0_db is None:
        clean = np.where(bits[:end] == 0, LLR_MAX // 2, -(LLR_MAX // 2))
        llr[:end] = clean
    elif ebn0_db == "strong":
        llr[:end] = np.where(bits[:end] == 0, LLR_MAX, -LLR_MAX)
    elif ebn0_db == "erased":
        llr[:end] = 0
    elif ebn0_db == "two-zero":
        llr[:end] = LLR_MAX
        llr[np.array(TWO_ZERO_BITS) - 2 * zc] = 0
    elif ebn0_db == "sparse":
        # Strong LLRs go on bits of value 0 only. Read as bit 0, the zero APPs
        # then satisfy every parity, so only the zero count can keep it running.
        llr[:end] = 0
        sent = np.r_[0:code["k_prime"] - 2 * zc, code["k"] - 2 * zc:end]
        sent = sent[bits[sent] == 0]
        llr[rng.choice(sent, SPARSE_LLRS, replace=False)] = LLR_MAX
    else:
        rate = code["k_prime"] / code["e"]
        sigma2 = 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))
        symbol = 1.0 - 2.0 * bits[:end]
        received = symbol + rng.normal(0.0, np.sqrt(sigma2), end)
        value = np.round(LLR_SCALE * 2.0 * received / sigma2)
        llr[:end] = np.clip(value, LLR_MIN, LLR_MAX).astype(np.int64)
    # Filler and untransmitted positions hold junk the decoder must ignore
    return llr


# ============================================================================
# Scenarios
# ============================================================================

FIELDS = ["phase", "zc", "zc_index", "k_prime", "k", "filler", "ncb", "e", "rows", "iter_cap",
          "norm", "cap_reason", "group", "noisy", "error_row", "kill_delay", "label"]


def payload_for(zc, pick):
    sizes = [a for a in range(256, 1537, 8) if lifting_size(a + 16) == zc]
    return sizes[0] if pick == 0 else sizes[-1]


def main():
    out = sys.argv[1]
    table = os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv")
    shutil.copyfile(table, os.path.join(out, "bg2.csv"))
    rng = np.random.default_rng(20261220)
    jobs = []

    def add(phase, payload, qm, data_symbols, ebn0, label, iter_cap=20, norm=6,
            cap_reason=RSN_ITER_MAX, group=0, error_row=-1, kill_delay=-1, source=None):
        code = code_params(payload, qm, data_symbols)
        source = rng if source is None else source
        block, codeword = encode(source, code)
        llr = channel(source, code, codeword, ebn0)
        job = dict(code, phase=phase, iter_cap=iter_cap, norm=norm, cap_reason=cap_reason,
                   group=group, noisy=int(ebn0 not in (None, "strong")), error_row=error_row,
                   kill_delay=kill_delay, label=label)
        number = len(jobs)
        write_values(os.path.join(out, f"job{number}.llr"), llr)
        write_values(os.path.join(out, f"job{number}.bits"), block)
        jobs.append(job)

    # Phase 0: reference configurations, one job at a time
    add(0, 256, 4, 102, None, "16APSK-2/3-256")
    add(0, 1536, 4, 582, None, "16APSK-2/3-1536")
    add(0, 1536, 2, 2328, None, "QPSK-1/3-1536")
    add(0, 256, 4, 102, 3.0, "16APSK-2/3-256")
    add(0, 1536, 4, 582, 2.4, "16APSK-2/3-1536")
    add(0, 1536, 2, 2328, 1.2, "QPSK-1/3-1536")

    # Phase 1: every lifting size, clean and noisy, rates from 1/5 to 4/5
    for number, zc in enumerate(ZC_SIZES):
        payload = payload_for(zc, number % 2)
        qm = [2, 3, 4][number % 3]
        rate = [1 / 3, 1 / 2, 2 / 3, 1 / 5, 4 / 5][number % 5]
        symbols = int(np.ceil((payload + 16) / rate / qm))
        norm = [6, 8, 5, 7][number % 4]
        add(1, payload, qm, symbols, None, f"zc{zc}", norm=norm)
        add(1, payload, qm, symbols, 2.0 + rate * 2.0, f"zc{zc}", norm=norm)

    # Phase 2: two paired jobs in flight
    for number in range(4):
        add(2, [704, 784, 560, 712][number], 2, [1100, 1000, 1300, 900][number], 2.0,
            "pair", group=2 * (number % 2))

    # Phase 3: four single-group jobs in flight, then four more behind them
    for number in range(8):
        add(3, [256, 272, 280, 304][number % 4], 4, 110, 2.6, "single", group=number % 4)

    # Phase 4: mixed sizes through the group-free handshake
    for number in range(10):
        payload = int(rng.choice([256, 304, 560, 784, 1024, 1536]))
        qm = 2
        symbols = int(np.ceil((payload + 16) * 1.6 / qm))
        add(4, payload, qm, symbols, 2.4, "mixed", group=int(rng.integers(0, 4)))

    # Phase 5: caps, LLR memory error, kill
    add(5, 1536, 2, 2328, -1.0, "cap-budget", iter_cap=3, cap_reason=RSN_ITER_BUDGET)
    add(5, 256, 4, 102, -1.0, "cap-deadline", iter_cap=1, cap_reason=RSN_ITER_DEADLINE)
    add(5, 784, 2, 1000, 2.0, "llr-error", group=2, error_row=5)
    add(5, 1536, 2, 2328, 1.2, "kill", kill_delay=300)
    add(5, 256, 4, 102, 3.0, "decoder-ecc", group=1)
    add(5, 256, 4, 102, 3.0, "after-kill", group=1)
    add(5, 1536, 2, 2328, 1.2, "kill-load", kill_delay=4)
    add(5, 256, 4, 102, 3.0, "kill-output", group=2)
    add(5, 256, 4, 102, 3.0, "check-ecc", group=3)
    add(5, 256, 4, 102, 3.0, "output-ecc", group=2)
    add(5, 704, 2, 1100, 2.0, "pair-ecc", group=2)
    add(5, 256, 4, 102, 3.0, "kill-start", group=1)

    # Phase 6: reset under traffic, then jobs right after reset
    add(6, 1536, 2, 2328, 1.2, "reset")
    add(6, 304, 4, 110, 2.6, "reset", group=3)
    add(7, 256, 4, 102, 3.0, "after-reset")
    add(7, 1536, 4, 582, 2.4, "after-reset")

    # Phase 8: corrected errors with the event queue stalled
    add(8, 256, 4, 102, 1.5, "lost-events", group=0)

    # Phases 9 to 13: two and four bad words in one read, on each group alone
    # and on a job ganged across all four
    for group in range(4):
        add(9 + group, 256, 4, 102, 1.5, "bad-words", group=group)
    add(13, 1536, 4, 582, 2.0, "bad-words-gang")

    # Phase 14: erased blocks, which must run to the cap without converging
    add(14, 256, 4, 102, "erased", "erased", norm=7)
    add(14, 1536, 2, 2328, "erased", "erased", norm=7, group=2)
    add(14, 560, 3, 280, "erased", "erased", norm=1)

    # Phase 15: clean blocks at the limit at every normalization, 8 for 8/8,
    # QPSK to 16APSK at rates 0.3 to 0.7
    for number, norm in enumerate([1, 2, 3, 4, 5, 6, 7, 8, 1, 1]):
        payload = [256, 304, 400, 480, 568, 256, 352, 448, 400, 568][number]
        qm = [2, 3, 4][number % 3]
        rate = [0.3, 0.4, 0.5, 0.6, 0.7][number % 5]
        symbols = int(np.ceil((payload + 16) / rate / qm))
        add(15, payload, qm, symbols, "strong", f"norm{norm}", norm=norm, group=number % 4)

    # Phase 16: zero APPs at the stop rule, from generators of their own so
    # that the jobs above keep their data. The zero-app block converges in 13
    # iterations with codeword bit 996 (column 15, one check) at exactly zero,
    # where its channel LLR of -6 and its check message cancel.
    add(16, 560, 3, 280, 2.5, "zero-app", source=np.random.default_rng(5997))
    add(16, 256, 4, 102, "sparse", "sparse", source=np.random.default_rng(20261223))

    # Only the 14 checks with two zero APPs keep the two-zero block running
    add(16, 560, 3, 280, "two-zero", "two-zero", source=np.random.default_rng(1))

    with open(os.path.join(out, "jobs.txt"), "w", encoding="ascii") as handle:
        for job in jobs:
            handle.write(" ".join(str(job[name]) for name in FIELDS) + "\n")


if __name__ == "__main__":
    main()
