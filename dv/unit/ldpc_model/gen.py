#!/usr/bin/env python3
# ============================================================================
# gen.py : clean and lightly corrupted BG2 code blocks
# ============================================================================

import os
import shutil
import sys

import numpy as np
import py3gpp.codes

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "gen"))

import rbd_burst  # noqa: E402

SEED = 20261
CH_LLR_MAX = 31
NORM_FACTOR = 6
ITER_CAP = 20

# ============================================================================
# Cases: payload bytes, Qm, rate index, kind
# ============================================================================
# clean    channel LLRs of the right sign, untransmitted positions filled
#          with wrong-sign values that the decoder must ignore
# flipped  as clean, with a few weak wrong-sign LLRs to correct
# random   random LLRs, which must not converge
# strong   as clean, every LLR at the limit, at the normalization given last
# erased   zero LLRs, which carry no decision and must not converge

CASES = [
    (32, 2, 2, "clean"),
    (32, 4, 6, "clean"),
    (32, 3, 8, "clean"),
    (60, 2, 0, "clean"),
    (78, 2, 4, "clean"),
    (79, 3, 3, "clean"),
    (100, 4, 6, "clean"),
    (150, 2, 2, "clean"),
    (192, 2, 2, "clean"),
    (192, 4, 6, "clean"),
    (192, 2, 0, "flipped"),
    (40, 2, 2, "flipped"),
    (120, 2, 1, "flipped"),
    (64, 2, 2, "random"),
    (192, 4, 6, "random"),
    (60, 2, 0, "strong", 1),
    (79, 3, 3, "strong", 1),
    (100, 4, 6, "strong", 1),
    (100, 4, 6, "strong", 0),
    (64, 2, 2, "erased"),
    (192, 4, 6, "erased"),
]

# Repetition beyond Ncb: at rate index 0 the shortest payload wraps the buffer
REPEAT_CASES = [(32, 2, 0.15, "clean")]


def circular_llrs(codeword, params, rng, strong=False):
    """Channel LLRs by circular buffer position, with repetitions combined."""
    ncb = params["ncb"]
    e = params["e"]
    llr = np.zeros(ncb, dtype=int)
    positions = np.flatnonzero(codeword >= 0)
    for index in range(e):
        position = positions[index % len(positions)]
        magnitude = CH_LLR_MAX if strong else int(rng.integers(6, 20))
        value = magnitude if codeword[position] == 0 else -magnitude
        llr[position] = max(-CH_LLR_MAX, min(CH_LLR_MAX, llr[position] + value))

    # Wrong-sign garbage past the transmitted end
    end = e + params["filler"] if e + params["filler"] <= ncb else ncb
    for position in range(end, ncb):
        llr[position] = -CH_LLR_MAX if codeword[position] == 0 else CH_LLR_MAX
    return llr, end


def write_case(handle, rng, payload_bytes, qm, rate, kind, norm_factor=NORM_FACTOR):
    if isinstance(rate, float):
        data_symbols = int(np.ceil((8 * payload_bytes + 16) / (rate * qm)))
    else:
        data_symbols = rbd_burst.data_symbols_for(payload_bytes, rate, qm)
    params = rbd_burst.code_params(payload_bytes, data_symbols, qm)
    payload = rng.integers(0, 256, payload_bytes)
    block = rbd_burst.crc_attach(rbd_burst.payload_bits(payload))
    codeword = rbd_burst.ldpc_encode(block, params)
    llr, end = circular_llrs(codeword, params, rng, kind == "strong")

    # The written-out rate matching must agree with py3gpp where it applies
    if qm in (2, 4):
        ours = rbd_burst.rate_match(codeword, params["e"], qm)
        if not np.array_equal(ours, rbd_burst.rate_match_py3gpp(codeword, params["e"], qm)):
            raise RuntimeError(f"rate matching differs from py3gpp for Qm {qm}")

    if kind == "flipped":
        transmitted = [p for p in range(end) if codeword[p] >= 0]
        for position in rng.choice(transmitted, size=len(transmitted) // 50, replace=False):
            llr[position] = 3 if llr[position] < 0 else -3
    if kind == "random":
        llr = rng.integers(-CH_LLR_MAX, CH_LLR_MAX + 1, params["ncb"])
    if kind == "erased":
        llr[:end] = 0

    expect = 0 if kind in ("random", "erased") else 1
    handle.write(
        f"{params['zc']} {params['k_prime']} {params['e']} {params['rows']} "
        f"{norm_factor} {ITER_CAP} {expect}\n"
    )
    handle.write(" ".join(str(int(v)) for v in llr) + "\n")
    handle.write(" ".join(str(int(v)) for v in block) + "\n")


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    table = os.path.join(os.path.dirname(py3gpp.codes.__file__), "bg2.csv")
    shutil.copyfile(table, os.path.join(out, "bg2.csv"))

    rng = np.random.default_rng(SEED)
    cases = CASES + REPEAT_CASES
    with open(os.path.join(out, "blocks.txt"), "w") as handle:
        handle.write(f"{len(cases)}\n")
        for case in cases:
            write_case(handle, rng, *case)


if __name__ == "__main__":
    main()
