#!/usr/bin/env python3
# ============================================================================
# rbd_probe.py : stage quality of probed bursts against the sent symbols
# ============================================================================

import argparse
import ctypes
import json
import math
import os
import subprocess
import sys

import numpy as np

import rbd_burst
import rbd_load

# ============================================================================
# Settings
# ============================================================================

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

WINDOW_SYMBOLS     = 8
MODEL_MARGIN       = 40
MODEL_FIXED        = 0
STAGE_TIMED        = 0
STAGE_TRACKED      = 1
ISI_SPAN           = 8
LLR_PER_NAT        = 2.0
MODEL_LLR_PER_NAT  = 2.0
LLR_LIMIT          = 31
LLR_BITS           = 6
DETECT_FACTOR_UQ44 = 73
NORM_EIGHTHS       = 7
ITERATION_MAX      = 20
SEGMENT            = rbd_burst.SEGMENT_SYMBOLS + rbd_burst.PILOT_SYMBOLS

# ============================================================================
# Sent bursts
# ============================================================================


class Sent:
    """Symbols, kinds and rate-matched bits of one burst, rebuilt from its
    record in bursts.json."""

    def __init__(self, record):
        self.record = record
        self.terminal = record["terminal"]
        self.carrier = record["carrier"]
        self.modulation = record["modulation"]
        self.rate_index = record["rate_index"]
        self.data_symbols = record["data_symbols"]
        self.length = record["burst_length"]
        self.qm = rbd_burst.QM[self.modulation]
        params = record["params"]
        block = rbd_burst.crc_attach(rbd_burst.payload_bits(record["payload"]))
        codeword = rbd_burst.ldpc_encode(block, params)
        self.bits = rbd_burst.rate_match(codeword, params["e"], self.qm)
        self.data = rbd_burst.map_bits(self.bits, self.modulation, self.rate_index)
        self.symbols = rbd_burst.burst_symbols(self.data)
        self.kinds = rbd_burst.symbol_kinds(self.data_symbols)

    def label_bits(self):
        """Bit i of data symbol j, i = 0 the first label bit."""
        return self.bits.reshape(-1, self.qm)


def segments(length):
    """Preamble, then each data segment with its closing pilot block."""
    bounds = [(0, rbd_burst.PREAMBLE_SYMBOLS)]
    start = rbd_burst.PREAMBLE_SYMBOLS
    while start < length:
        bounds.append((start, min(length, start + SEGMENT)))
        start += SEGMENT
    return bounds


# ============================================================================
# Probe log
# ============================================================================


class Probed:
    def __init__(self):
        self.estimate = None
        self.timed = {}
        self.tracked = {0: [], 1: [], 2: []}
        self.llrs = []
        self.first_clock = None


def read_probe(path):
    bursts = {}

    def entry(terminal):
        return bursts.setdefault(terminal, Probed())

    with open(path) as handle:
        for line in handle:
            fields = line.split()
            kind = fields[0]
            if kind == "E":
                entry(int(fields[2])).estimate = {
                    "start_sample": int(fields[3]),
                    "start_frac": int(fields[4]),
                    "freq": signed(int(fields[5], 16), 16),
                    "phase": int(fields[6], 16),
                }
            elif kind == "S":
                entry(int(fields[2])).timed[int(fields[3])] = iq_word(int(fields[4], 16))
            elif kind == "T":
                entry(int(fields[2])).tracked[int(fields[3])].append(iq_word(int(fields[4], 16)))
            elif kind == "L":
                word = int(fields[3], 16)
                entry(int(fields[2])).llrs.append(
                    [signed((word >> (LLR_BITS * i)) & ((1 << LLR_BITS) - 1), LLR_BITS) for i in range(4)])
    return bursts


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def iq_word(word):
    """Symbol word with Q above I, 12 bits each."""
    mask = (1 << rbd_burst.SAMPLE_BITS) - 1
    return complex(signed(word & mask, rbd_burst.SAMPLE_BITS),
                   signed((word >> rbd_burst.SAMPLE_BITS) & mask, rbd_burst.SAMPLE_BITS))


def tracked_in_order(probed, sent):
    """Tracker output at burst positions. Preamble, pilots and data each
    leave in burst order, so each kind is placed on its own positions."""
    out = np.full(sent.length, np.nan, dtype=complex)
    for kind in (0, 1, 2):
        places = np.nonzero(sent.kinds == kind)[0]
        values = probed.tracked[kind][: len(places)]
        out[places[: len(values)]] = values
    return out


# ============================================================================
# Figures
# ============================================================================


def pulse_slope(k, beta=rbd_burst.ROLL_OFF):
    """Slope of the raised-cosine pulse at integer k, per symbol."""
    if k == 0:
        return 0.0
    denominator = 1 - (2 * beta * k) ** 2
    shape = math.pi / 4 if abs(denominator) < 1e-12 else math.cos(math.pi * beta * k) / denominator
    return (-1) ** k / k * shape


def isi_term(symbols):
    """Sum of neighbour symbols weighted by the pulse slope, so that
    y = a s + a tau d for a small timing offset tau in symbols."""
    d = np.zeros(len(symbols), dtype=complex)
    for k in range(1, ISI_SPAN + 1):
        slope = pulse_slope(k)
        d[k:] += symbols[:-k] * slope
        d[:-k] += symbols[k:] * pulse_slope(-k)
    return d


def db(value):
    return 10 * math.log10(value) if value > 0 else float("-inf")


def segment_fit(received, sent, with_timing):
    """Per segment: phase of the fitted gain in degrees, timing offset in
    samples (with_timing) and SNR with that gain in dB."""
    rows = []
    isi = isi_term(sent.symbols)
    for start, end in segments(sent.length):
        y = received[start:end]
        s = sent.symbols[start:end]
        keep = ~np.isnan(y)
        y, s, d = y[keep], s[keep], isi[start:end][keep]
        if len(y) < 4:
            continue
        if with_timing:
            basis = np.stack([s, d], axis=1)
            (a, b), *_ = np.linalg.lstsq(basis, y, rcond=None)
            tau = (b / a).real * rbd_burst.SAMPLES_PER_SYMBOL
        else:
            a = np.vdot(s, y) / np.vdot(s, s)
            tau = float("nan")
        residual = np.angle(y * np.conj(s) / a)
        position = np.arange(start, end)[keep]
        slope = np.polyfit(position - position.mean(), residual, 1)[0]
        error = y - a * s
        rows.append({
            "slope": math.degrees(slope) * SEGMENT,
            "start": start,
            "phase": math.degrees(np.angle(a)),
            "timing": tau,
            "snr": db(abs(a) ** 2 * np.mean(abs(s) ** 2) / np.mean(abs(error) ** 2)),
            "gain": a,
            "signal": abs(a) ** 2 * np.sum(abs(s) ** 2),
            "noise": np.sum(abs(error) ** 2),
        })
    return rows


def burst_snr(received, sent, data_only=True):
    """SNR with one complex gain over the whole burst."""
    keep = ~np.isnan(received)
    if data_only:
        keep &= sent.kinds == 2
    y, s = received[keep], sent.symbols[keep]
    a = np.vdot(s, y) / np.vdot(s, s)
    return db(abs(a) ** 2 * np.mean(abs(s) ** 2) / np.mean(abs(y - a * s) ** 2)), a


def combined_snr(rows):
    return db(sum(r["signal"] for r in rows) / sum(r["noise"] for r in rows))


def phase_spread(rows):
    """Standard deviation and largest magnitude of the data segments' phases
    against their mean, degrees."""
    phases = np.array([r["phase"] for r in rows[1:]])
    if len(phases) == 0:
        return float("nan"), float("nan")
    reference = math.degrees(np.angle(np.sum(np.exp(1j * np.radians(phases)))))
    deviation = (phases - reference + 180) % 360 - 180
    return float(np.std(deviation)), float(np.max(abs(deviation)))


def llr_figures(llrs, sent, per_nat):
    """Sign errors, zero LLRs, mean magnitude in nats and saturated share.
    A positive LLR favours bit 0."""
    bits = sent.label_bits()
    count = min(len(llrs), len(bits))
    values = np.asarray(llrs[:count], dtype=float)[:, : sent.qm]
    bits = bits[:count]
    wrong = ((values > 0) & (bits == 1)) | ((values < 0) & (bits == 0))
    zero = int(np.sum(values == 0))
    return {
        "count": values.size,
        "sign_errors": int(np.sum(wrong)),
        "wrong_mean_nats": float(np.mean(abs(values[wrong]))) / per_nat if np.any(wrong) else 0.0,
        "wrong_saturated": int(np.sum(wrong & (np.floor(abs(values) * LLR_PER_NAT / per_nat + 0.5) >= LLR_LIMIT))),
        "zero": zero,
        "mean_nats": float(np.mean(abs(values))) / per_nat,
        "saturated": float(np.mean(abs(values) >= LLR_LIMIT)),
    }


def hard_errors(received, sent):
    """Symbols whose nearest point is not the sent one, data only, after one
    complex gain over the burst."""
    _, a = burst_snr(received, sent)
    points = rbd_burst.constellation(sent.modulation, sent.rate_index)
    keep = (sent.kinds == 2) & ~np.isnan(received)
    y = received[keep] / a
    s = sent.symbols[keep]
    nearest = points[np.argmin(abs(y[:, None] - points[None, :]), axis=1)]
    return int(np.sum(abs(nearest - s) > 1e-6))


# ============================================================================
# Reference model chain
# ============================================================================


def read_stream(folder, carrier):
    with open(os.path.join(folder, f"carrier_{carrier}.txt")) as handle:
        count = int(handle.readline())
        return np.array([int(handle.readline(), 16) for _ in range(count)], dtype=np.int64)


def model_stages(model, stream, nominal, previous_end, sent):
    """Timed and tracked symbols and LLRs of the fixed twin for one burst."""
    start = nominal - 2 * WINDOW_SYMBOLS - MODEL_MARGIN
    count = min(rbd_load.MODEL_WINDOW, 2 * (sent.length + 2 * WINDOW_SYMBOLS) + 2 * MODEL_MARGIN)
    window = np.zeros(count, dtype=np.int32)
    for n in range(count):
        if 0 <= start + n < len(stream):
            window[n] = stream[start + n]
    payload = (ctypes.c_ubyte * 256)()
    outcome = ctypes.c_int()
    iterations = ctypes.c_int()
    metrics = (ctypes.c_double * 8)()
    status = model.rbd_model_rx_burst(
        MODEL_FIXED, window.ctypes.data_as(ctypes.POINTER(ctypes.c_int)), count, nominal - start,
        -1 if previous_end < 0 else previous_end - start, sent.data_symbols,
        rbd_burst.MODULATION_CODE[sent.modulation], sent.rate_index, sent.record["payload_bytes"],
        model.noise_power, DETECT_FACTOR_UQ44, NORM_EIGHTHS, ITERATION_MAX, payload, ctypes.byref(outcome),
        ctypes.byref(iterations), metrics)
    if status != 0:
        raise RuntimeError(f"model rejected terminal {sent.terminal}")
    stages = []
    for stage in (STAGE_TIMED, STAGE_TRACKED):
        re = (ctypes.c_double * rbd_burst.MAX_BURST_SYMBOLS)()
        im = (ctypes.c_double * rbd_burst.MAX_BURST_SYMBOLS)()
        length = model.rbd_model_last_symbols(stage, re, im, rbd_burst.MAX_BURST_SYMBOLS)
        stages.append(np.array([complex(re[n], im[n]) for n in range(length)]))
    e = sent.qm * sent.data_symbols
    values = (ctypes.c_double * e)()
    model.rbd_model_last_llrs(values, e)
    llr = np.array(values[:e]).reshape(sent.qm, sent.data_symbols).T
    return {"outcome": outcome.value, "iterations": iterations.value, "timed": stages[0],
            "tracked": stages[1], "llrs": llr, "library": model, "freq": metrics[0],
            "timing": metrics[1] + nominal}


def decode_llrs(model, sent, llrs):
    """Fixed-point model decoder on one burst's channel LLRs, one row of qm
    values per data symbol. Returns (converged, iterations, bit errors)."""
    params = sent.record["params"]
    values = np.asarray(llrs, dtype=int)[: sent.data_symbols, : sent.qm].T.ravel()
    buffer = np.zeros(params["ncb"], dtype=np.int8)
    filler_start = params["k_prime"] - 2 * params["zc"]
    filler_end = params["k"] - 2 * params["zc"]
    position = 0
    for value in values:
        if position == filler_start:
            position = filler_end
        buffer[position] = max(-LLR_LIMIT, min(LLR_LIMIT, int(buffer[position]) + int(value)))
        position = (position + 1) % params["ncb"]
    bits = (ctypes.c_ubyte * params["k"])()
    iterations = ctypes.c_int()
    converged = ctypes.c_int()
    status = model.rbd_model_ldpc_decode(
        params["zc"], params["k_prime"], params["e"], params["rows"], NORM_EIGHTHS, ITERATION_MAX,
        buffer.ctypes.data_as(ctypes.POINTER(ctypes.c_byte)), bits, ctypes.byref(iterations),
        ctypes.byref(converged))
    if status != 0:
        raise RuntimeError(f"model decoder rejected terminal {sent.terminal}")
    block = rbd_burst.crc_attach(rbd_burst.payload_bits(sent.record["payload"]))
    errors = int(np.sum(np.array(bits[: params["k_prime"]]) != block))
    return bool(converged.value), iterations.value, errors


# ============================================================================
# Report
# ============================================================================


def derotate(timed, sent):
    """Timing engine output with the sent frequency removed."""
    n = np.arange(sent.length)
    return timed * np.exp(-2j * math.pi * sent.record["freq"] * n)


def applied_phase(sent, probed):
    """Phase the tracker removed from each symbol on top of the estimate's
    NCO, degrees."""
    estimate = probed.estimate
    n = np.arange(sent.length)
    timed = np.array([probed.timed.get(k, complex(np.nan, np.nan)) for k in range(sent.length)])
    nco_phase = 2 * math.pi * (estimate["phase"] / 65536 + estimate["freq"] / 65536 * (n - 31.5))
    derotated = timed * np.exp(-1j * nco_phase)
    return derotated, np.degrees(np.angle(derotated / tracked_in_order(probed, sent)))


def model_deviation(sent, probed, model_result, limit=10.0):
    """Largest difference per data segment between the phase the design
    applied and the phase the model's tracker applied. Returns the count of
    segments beyond limit degrees and the segment count."""
    _, applied = applied_phase(sent, probed)
    model_applied = np.degrees(np.angle(model_result["timed"] / model_result["tracked"]))
    offset = np.angle(np.mean(np.exp(1j * np.radians(applied[:64] - model_applied[:64]))), deg=True)
    deviation = (applied - model_applied - offset + 180) % 360 - 180
    worst = []
    for start, end in segments(sent.length)[1:]:
        data = [k for k in range(start, end) if sent.kinds[k] == 2]
        if data:
            worst.append(np.nanmax(abs(deviation[data])))
    return int(np.sum(np.array(worst) > limit)), len(worst)


def analyse(sent, probed, model_result):
    timed = np.array([probed.timed.get(n, complex(np.nan, np.nan)) for n in range(sent.length)])
    timing_rows = segment_fit(derotate(timed, sent), sent, True)
    tracked = tracked_in_order(probed, sent)
    tracked_rows = segment_fit(tracked, sent, False)
    tracked_snr, tracked_gain = burst_snr(tracked, sent)
    first = sent.record["first_sample"]
    estimate = probed.estimate
    freq_error = float("nan")
    start_error = float("nan")
    if estimate is not None:
        freq_error = estimate["freq"] / 65536 - sent.record["freq"]
        start_error = estimate["start_sample"] + estimate["start_frac"] / 256 - first
    out = {
        "freq_error": freq_error,
        "start_error": start_error,
        "terminal": sent.terminal,
        "carrier": sent.carrier,
        "mode": f"{sent.modulation} {sent.rate_index}",
        "length": sent.length,
        "written": len(probed.timed),
        "timing_snr": combined_snr(timing_rows),
        "timing_rms": float(np.sqrt(np.mean([r["timing"] ** 2 for r in timing_rows]))),
        "timing_worst": float(max(abs(r["timing"]) for r in timing_rows)),
        "tracker_segment_snr": combined_snr(tracked_rows),
        "tracker_burst_snr": tracked_snr,
        "tracker_phase": phase_spread(tracked_rows),
        "tracker_amplitude": abs(tracked_gain),
        "hard_errors": hard_errors(tracked, sent),
        "llr": llr_figures(probed.llrs, sent, LLR_PER_NAT),
        "timing_rows": timing_rows,
        "tracked_rows": tracked_rows,
    }
    if model_result is not None:
        library = model_result["library"]
        out["llr"]["decoded"] = decode_llrs(library, sent, probed.llrs)
        out["llr"]["decoded_half"] = decode_llrs(library, sent, np.trunc(np.asarray(probed.llrs) / 2))
        model_fixed = np.clip(np.floor(model_result["llrs"] * MODEL_LLR_PER_NAT + 0.5), -LLR_LIMIT, LLR_LIMIT)
        model_design_scale = np.clip(np.floor(model_result["llrs"] * LLR_PER_NAT + 0.5), -LLR_LIMIT, LLR_LIMIT)
        model_timed = segment_fit(model_result["timed"], sent, True)
        model_tracked = segment_fit(model_result["tracked"], sent, False)
        model_snr, _ = burst_snr(model_result["tracked"], sent)
        out["off_model"] = model_deviation(sent, probed, model_result)
        out["model"] = {
            "freq_error": model_result["freq"] - sent.record["freq"],
            "start_error": model_result["timing"] - first,
            "outcome": model_result["outcome"],
            "iterations": model_result["iterations"],
            "timing_snr": combined_snr(model_timed),
            "timing_rms": float(np.sqrt(np.mean([r["timing"] ** 2 for r in model_timed]))),
            "tracker_segment_snr": combined_snr(model_tracked),
            "tracker_burst_snr": model_snr,
            "tracker_phase": phase_spread(model_tracked),
            "hard_errors": hard_errors(model_result["tracked"], sent),
            "llr": llr_figures(model_result["llrs"], sent, 1.0),
            "decoded": decode_llrs(library, sent, model_fixed),
            "decoded_design_scale": decode_llrs(library, sent, model_design_scale),
        }
    return out


def summary_line(result):
    llr = result["llr"]
    def decoded(figure):
        converged, iterations, errors = figure
        return f"{'converged' if converged else 'not converged'} in {iterations}, {errors} bit errors"

    line = (f"terminal {result['terminal']:4d} carrier {result['carrier']:2d} {result['mode']:9s} "
            f"L {result['length']:4d} | estimate error {1e4 * result['freq_error']:6.2f}e-4 turns per symbol, "
            f"{result['start_error']:6.3f} samples | timing SNR {result['timing_snr']:6.2f} dB, error rms "
            f"{result['timing_rms']:.3f} worst {result['timing_worst']:.3f} samples | tracker SNR "
            f"{result['tracker_segment_snr']:6.2f} dB per segment, {result['tracker_burst_snr']:6.2f} dB "
            f"per burst, phase std {result['tracker_phase'][0]:5.1f} worst {result['tracker_phase'][1]:5.1f} "
            f"deg, {result['hard_errors']} symbol errors | LLR {llr['sign_errors']}/{llr['count']} "
            f"wrong ({llr['wrong_saturated']} saturated, mean {llr['wrong_mean_nats']:.2f} nats), "
            f"{llr['zero']} zero, mean {llr['mean_nats']:.2f} nats, {100 * llr['saturated']:.1f}% saturated")
    if "decoded" in llr:
        line += (f"\n    model decoder on these LLRs: {decoded(llr['decoded'])}; halved: "
                 f"{decoded(llr['decoded_half'])}")
    if "off_model" in result:
        line += (f"\n    segments more than 10 deg from the model's tracker: {result['off_model'][0]} of "
                 f"{result['off_model'][1]}")
    if "model" in result:
        model = result["model"]
        mllr = model["llr"]
        line += (f"\n    model outcome {model['outcome']} in {model['iterations']} iterations | estimate error "
                 f"{1e4 * model['freq_error']:6.2f}e-4, {model['start_error']:6.3f} samples | timing SNR "
                 f"{model['timing_snr']:6.2f} dB, error rms {model['timing_rms']:.3f} | tracker SNR "
                 f"{model['tracker_segment_snr']:6.2f} / {model['tracker_burst_snr']:6.2f} dB, phase std "
                 f"{model['tracker_phase'][0]:5.1f} worst {model['tracker_phase'][1]:5.1f} deg, "
                 f"{model['hard_errors']} symbol errors | LLR {mllr['sign_errors']}/{mllr['count']} wrong, "
                 f"({mllr['wrong_saturated']} beyond the design's limit), mean {mllr['mean_nats']:.2f} nats"
                 f"\n    model decoder on model LLRs at {MODEL_LLR_PER_NAT:g} per nat: {decoded(model['decoded'])}; "
                 f"at the design's {LLR_PER_NAT:g} per nat: {decoded(model['decoded_design_scale'])}")
    return line


def segment_lines(result):
    lines = ["    segment  start  timing  channel deg  SNR dB | tracker phase deg  slope deg  SNR dB"]
    reference = result["timing_rows"][0]["phase"]
    for index, (timing, tracked) in enumerate(zip(result["timing_rows"], result["tracked_rows"])):
        channel = (timing["phase"] - reference + 180) % 360 - 180
        lines.append(f"    {index:7d} {timing['start']:6d} {timing['timing']:7.3f} {channel:12.1f} "
                     f"{timing['snr']:7.2f} | {tracked['phase']:17.1f} {tracked['slope']:10.1f} "
                     f"{tracked['snr']:7.2f}")
    return lines


def block_lines(sent, probed):
    """Phase of each pilot block after the estimate's NCO, and the phase
    the tracker applied over the segment that the block closes."""
    derotated, applied = applied_phase(sent, probed)
    pilots = np.nonzero(sent.kinds == 1)[0].reshape(-1, rbd_burst.PILOT_SYMBOLS)
    preamble = np.angle(np.vdot(sent.symbols[:64], derotated[:64]), deg=True)
    lines = [f"    preamble phase {preamble:7.1f} deg", "    block  position  measured deg  applied from  to"]
    start = rbd_burst.PREAMBLE_SYMBOLS
    for block, pilot in enumerate(pilots):
        measured = np.angle(np.vdot(sent.symbols[pilot], derotated[pilot]), deg=True)
        lines.append(f"    {block:5d} {pilot[0]:9d} {measured:13.1f} {applied[start]:13.1f} "
                     f"{applied[pilot[0] - 1]:7.1f}")
        start = pilot[-1] + 1
    return lines


# ============================================================================
# Command line
# ============================================================================


def run_test(name, folder, probe):
    """Builds and runs a test as make test does, then runs its binary again
    with the probe on."""
    found = [os.path.join(ROOT, kind, name) for kind in ("dv/top", "dv/long")
             if os.path.isdir(os.path.join(ROOT, kind, name))]
    if not found:
        raise SystemExit(f"no test {name}")
    folder = os.path.abspath(folder)
    subprocess.run([os.path.join(ROOT, "scripts", "sim.sh"), found[0], folder], check=False)
    simulator = os.path.join(folder, "top", "obj", "sim")
    if not os.path.exists(simulator):
        raise SystemExit(f"{name} did not build, see {folder}/top/build.log")

    # Same seed as scripts/sim.sh
    checksum = subprocess.run(["cksum"], input=name.encode(), capture_output=True, check=True)
    seed = int(checksum.stdout.split()[0]) % 100000 + 1
    with open(os.path.join(folder, "probe_run.log"), "w") as log:
        subprocess.run([simulator, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+CASE_DIR={folder}",
                        f"+ROOT={ROOT}", f"+PROBE={os.path.abspath(probe)}", f"+TEST={name}"],
                       cwd=folder, stdout=log, stderr=subprocess.STDOUT, check=False)


def main(argv):
    parser = argparse.ArgumentParser(description="Stage quality of probed bursts.")
    parser.add_argument("folder", help="test build folder with bursts.json, expect.txt and the carrier files")
    parser.add_argument("probe", help="probe log written with +PROBE=<file>")
    parser.add_argument("--terminals", type=int, nargs="*", help="terminals to report, default every one")
    parser.add_argument("--model", action="store_true", help="run the fixed twin on the same samples")
    parser.add_argument("--segments", action="store_true", help="print the figures of every segment")
    parser.add_argument("--run", metavar="TEST", help="build and run this test into the folder first")
    parser.add_argument("--blocks", action="store_true", help="print the pilot block phases and applied phases")
    parser.add_argument("--json", help="write the figures to this file")
    args = parser.parse_args(argv)

    if args.run:
        run_test(args.run, args.folder, args.probe)
    with open(os.path.join(args.folder, "bursts.json")) as handle:
        records = json.load(handle)["bursts"]
    probe = read_probe(args.probe)
    wanted = set(args.terminals) if args.terminals else {r["terminal"] for r in records}

    model = None
    streams = {}
    nominal = {}
    with open(os.path.join(args.folder, "expect.txt")) as handle:
        count = int(handle.readline())
        for _ in range(count):
            fields = handle.readline().split()
            handle.readline()
            nominal[int(fields[1])] = int(fields[8])
    first_samples = {r["terminal"]: nominal[r["terminal"]] + rbd_burst.SAMPLES_PER_SYMBOL * r["timing"]
                     for r in records}
    if args.model:
        model = rbd_load.load_model(os.path.join(args.folder, "probe_model"))
        with open(os.path.join(args.folder, "carriers.txt")) as handle:
            handle.readline()
            slot_samples = {}
            for _ in range(int(handle.readline())):
                number, _, slot_symbols = (int(field) for field in handle.readline().split())
                slot_samples[number] = rbd_burst.SAMPLES_PER_SYMBOL * slot_symbols

    results = []
    for record in sorted(records, key=lambda r: r["terminal"]):
        if record["terminal"] not in wanted or record["terminal"] not in probe:
            continue
        record["first_sample"] = first_samples[record["terminal"]]
        sent = Sent(record)
        model_result = None
        if model is not None:
            carrier = record["carrier"]
            if carrier not in streams:
                streams[carrier] = read_stream(args.folder, carrier)
                idle = streams[carrier][: slot_samples[carrier]]
                i = ((idle & 0xFFF) ^ 0x800) - 0x800
                q = (((idle >> 12) & 0xFFF) ^ 0x800) - 0x800
                model.noise_power = max(1, int(round(np.mean(i.astype(float) ** 2 + q.astype(float) ** 2))))
            earlier = [r for r in records if r["carrier"] == carrier and nominal[r["terminal"]] < nominal[sent.terminal]]
            previous_end = -1
            if earlier:
                last = max(earlier, key=lambda r: nominal[r["terminal"]])
                previous_end = nominal[last["terminal"]] + int(round(2 * last["timing"])) + 2 * last["burst_length"]
            model_result = model_stages(model, streams[carrier], nominal[sent.terminal], previous_end, sent)
        result = analyse(sent, probe[record["terminal"]], model_result)
        results.append(result)
        print(summary_line(result))
        if args.segments:
            print("\n".join(segment_lines(result)))
        if args.blocks:
            print("\n".join(block_lines(sent, probe[record["terminal"]])))

    if args.json:
        for result in results:
            for key in ("timing_rows", "tracked_rows"):
                for row in result[key]:
                    row.pop("gain")
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
