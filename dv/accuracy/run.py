#!/usr/bin/env python3
"""Frame error rate against Eb/N0, and the gap at FER 1e-2 between the model and the QSPA."""

import os

# One thread per process, because the machine runs several of them
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ[_name] = "1"

import argparse
import json
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(HERE))

from irbmodel.codes import load_table, mod_dmax, with_qam_dmax  # noqa: E402
from irbmodel.encoder import encode  # noqa: E402
from irbmodel.params import CHAN_AMP, MBITS, MOD_BPSK, MOD_QAM16, MOD_QAM64, SAMPLE_MAX, SAMPLE_MIN  # noqa: E402
from irbmodel.qspa import decode_qspa, sigma2_of  # noqa: E402
from irbmodel.ratematch import dim_snr_db, noisy_samples  # noqa: E402

import kernel  # noqa: E402
import variants  # noqa: E402

CODES = ("c64_142_small", "c256_106_large")
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.3
MODEL_ITERATIONS = 15
QSPA_ITERATIONS = 30
CHUNK = 200
SEED = 20261

# First Eb/N0 tried per code and decoder, in dB, and the grid step
START_DB = {
    ("c64_142_small", "qspa"): 1.6,
    ("c64_142_small", "model"): 2.2,
    ("c256_106_large", "qspa"): 1.6,
    ("c256_106_large", "model"): 2.2,
}
DEFAULT_START_DB = 2.0
STEP_DB = 0.2

# The QAM mode's code and modulation pairs, the dmax_b it uses unless told otherwise, and its first Eb/N0
QAM_MODS = {"c64_142_small": MOD_QAM64, "c256_106_large": MOD_QAM16}
QAM_DMAX = {"c64_142_small": 16, "c256_106_large": 64}
QAM_START_DB = {
    ("c64_142_small", "qspa"): 6.2,
    ("c64_142_small", "model"): 6.6,
    ("c256_106_large", "qspa"): 3.8,
    ("c256_106_large", "model"): 4.6,
}
MOD_NAMES = {MOD_BPSK: "BPSK", MOD_QAM16: "16-QAM", MOD_QAM64: "64-QAM"}

_tables = {}
_kernels = {}

# The modulation and the QAM dmax values of the run, per code, set in every process by the pool's initializer
_mods = {}


def set_modulation(mods, dmax):
    _mods.clear()
    _mods.update(mods)
    _tables.clear()
    for code, value in dmax.items():
        base = table_of(code)
        _tables[code] = with_qam_dmax(base, value, value)


def table_of(code):
    if code not in _tables:
        _tables[code] = load_table(ROOT / "dv" / "codes" / f"{code}.json")
    return _tables[code]


def mod_of(code):
    return _mods.get(code, MOD_BPSK)


def qam_frames(code, ebn0_db, chunk, mod):
    """CHUNK codewords and their quantized QAM samples (ratematch.noisy_samples), full-length transmission."""
    table = table_of(code)
    q, n, k = table.q, table.n, table.k
    rng = np.random.default_rng([SEED, CODES.index(code), int(round(ebn0_db * 1000)), chunk, mod])
    snr_db = dim_snr_db(table, 0, n, ebn0_db, mod)
    codewords = []
    samples = []
    for _ in range(CHUNK):
        cw = encode(table, [int(x) for x in rng.integers(0, q, k)])
        codewords.append(cw)
        samples.append(np.array(noisy_samples(cw, q, mod, rng, snr_db), dtype=np.int64).reshape(n, -1))
    return np.array(codewords), samples


def frames(code, ebn0_db, chunk):
    """CHUNK codewords and their quantized BPSK samples, the same for every decoder.

    The draws match ratematch.received_symbols for a full-length transmission
    (information symbols, then one normal draw per code bit).
    """
    if mod_of(code) != MOD_BPSK:
        return qam_frames(code, ebn0_db, chunk, mod_of(code))
    table = table_of(code)
    q, n, k = table.q, table.n, table.k
    m = MBITS[q]
    rng = np.random.default_rng([SEED, CODES.index(code), int(round(ebn0_db * 1000)), chunk])
    esn0_db = ebn0_db + 10.0 * math.log10(k / n)
    sigma = math.sqrt(1.0 / (2.0 * 10.0 ** (esn0_db / 10.0)))
    codewords = []
    samples = []
    for _ in range(CHUNK):
        cw = encode(table, [int(x) for x in rng.integers(0, q, k)])
        bits = (np.array(cw)[:, None] >> np.arange(m)) & 1
        rx = 2.0 * bits.reshape(-1) - 1.0 + sigma * rng.standard_normal(n * m)
        quantized = np.clip(np.rint(rx * CHAN_AMP), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)
        codewords.append(cw)
        samples.append(quantized.reshape(n, m))
    return np.array(codewords), samples


def as_sym_samples(sums):
    return [(list(map(int, row)), 1, False) for row in sums]


def run_chunk(task):
    code, decoder, ebn0_db, chunk = task
    table = table_of(code)
    codewords, samples = frames(code, ebn0_db, chunk)
    mod = mod_of(code)
    if decoder == "qspa":
        decisions, done = decode_qspa(table, [as_sym_samples(s) for s in samples],
                                      sigma2_of(table, ebn0_db, mod), QSPA_ITERATIONS, mod)
        errors = int((decisions != codewords).any(axis=1).sum())
        iterations = int(np.where(done > 0, done, QSPA_ITERATIONS).sum())
        return errors, iterations
    if code not in _kernels:
        _kernels[code] = kernel.Kernel(table)
    decoder_kernel = _kernels[code]
    options = variants.variant(decoder, table)
    if mod != MOD_BPSK:
        assert decoder == "model", "the QAM mode runs the model and the QSPA only"
        options.dmax = mod_dmax(table, mod)
    errors = 0
    iterations = 0
    for cw, sums in zip(codewords, samples):
        if mod != MOD_BPSK:
            result = decoder_kernel.decode_mod(as_sym_samples(sums), MODEL_ITERATIONS, options, mod)
        else:
            result = decoder_kernel.decode_arrays(sums, MODEL_ITERATIONS, options)
        errors += int(result.decisions != list(cw))
        iterations += result.iterations
    return errors, iterations


def measure_point(pool, processes, code, decoder, ebn0_db, min_errors, max_frames):
    """Chunks in index order until min_errors frame errors, so the count never depends on timing."""
    frames_run = errors = iterations = 0
    chunk = 0
    while errors < min_errors and frames_run < max_frames:
        wave = [(code, decoder, ebn0_db, chunk + i) for i in range(processes)]
        for found, used in pool.map(run_chunk, wave):
            if errors >= min_errors or frames_run >= max_frames:
                break
            frames_run += CHUNK
            errors += found
            iterations += used
            chunk += 1
    return {"ebn0_db": round(ebn0_db, 3), "frames": frames_run, "errors": errors,
            "fer": errors / frames_run, "mean_iterations": iterations / frames_run,
            "enough_errors": errors >= min_errors}


def crossing(points):
    """Eb/N0 at TARGET_FER by log-linear interpolation between the bracketing points."""
    ordered = sorted(points, key=lambda point: point["ebn0_db"])
    for low, high in zip(ordered, ordered[1:]):
        if low["fer"] > TARGET_FER >= high["fer"] and high["errors"] > 0:
            fraction = (math.log10(low["fer"]) - math.log10(TARGET_FER)) / (
                math.log10(low["fer"]) - math.log10(high["fer"]))
            return low["ebn0_db"] + fraction * (high["ebn0_db"] - low["ebn0_db"])
    return None


def curve(pool, processes, code, decoder, min_errors, max_frames, log, start=None, qam=False):
    """Grid points from the start value, up or down, until two of them bracket TARGET_FER."""
    if start is None:
        start = (QAM_START_DB if qam else START_DB).get((code, decoder), DEFAULT_START_DB)
    points = {}
    ebn0_db = start
    for _ in range(20):
        key = round(ebn0_db, 3)
        if key not in points:
            began = time.time()
            points[key] = measure_point(pool, processes, code, decoder, key, min_errors, max_frames)
            point = points[key]
            log(f"  {code} {decoder:20s} {key:5.2f} dB  {point['errors']:5d}/{point['frames']:7d}  "
                f"FER {point['fer']:.2e}  it {point['mean_iterations']:.2f}  {time.time() - began:6.0f} s")
        if crossing(points.values()) is not None:
            break
        ebn0_db += STEP_DB if points[key]["fer"] > TARGET_FER else -STEP_DB
    return sorted(points.values(), key=lambda point: point["ebn0_db"])


def fixed_point(args, log, initargs=None):
    """FER of every decoder on one fixed set of frames, which gives no crossing and so never passes."""
    began = time.time()
    chunks = -(-args.frames // CHUNK)
    results = {"processes": args.processes, "ebn0_db": args.fixed_db, "frames": chunks * CHUNK, "codes": {}}
    log(f"fixed-point comparison: {chunks * CHUNK} frames at {args.fixed_db:.2f} dB, not a FER 1e-2 crossing")
    if initargs is not None:
        results["qam_dmax"] = initargs[1]
    initializer = set_modulation if initargs is not None else None
    with multiprocessing.Pool(args.processes, initializer=initializer, initargs=initargs or ()) as pool:
        for code in args.codes:
            results["codes"][code] = {}
            for decoder in args.decoders:
                tasks = [(code, decoder, args.fixed_db, chunk) for chunk in range(chunks)]
                counts = pool.map(run_chunk, tasks)
                errors = sum(found for found, _ in counts)
                iterations = sum(used for _, used in counts)
                frames_run = chunks * CHUNK
                results["codes"][code][decoder] = {"errors": errors, "fer": errors / frames_run,
                                                   "mean_iterations": iterations / frames_run}
                log(f"  {code} {decoder:22s} {errors:5d}/{frames_run:6d}  FER {errors / frames_run:.2e}  "
                    f"it {iterations / frames_run:.2f}")
    results["seconds"] = round(time.time() - began)
    log(f"{results['seconds']} s on {args.processes} processes")
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(json.dumps(results, indent=1))
    return 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--codes", nargs="+", default=list(CODES), choices=CODES)
    parser.add_argument("--decoders", nargs="+", default=["qspa", "model"])
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--start-db", type=float, help="first Eb/N0 tried for every decoder")
    parser.add_argument("--fixed-db", type=float,
                        help="measure every decoder at this Eb/N0 on the same --frames frames instead")
    parser.add_argument("--frames", type=int, default=1000)
    parser.add_argument("--min-errors", type=int, default=50)
    parser.add_argument("--max-frames", type=int, default=400000)
    parser.add_argument("--output", type=pathlib.Path, help="results file, build/accuracy/results.json "
                        "(qam-results.json with --qam)")
    parser.add_argument("--qam", action="store_true",
                        help="C64[142,71] on 64-QAM and C256[106,53] on 16-QAM, measured without a target")
    parser.add_argument("--qam-dmax", nargs="+", default=[], metavar="CODE=DMAX",
                        help="dmax_b of a code's QAM modulation in the QAM mode")
    args = parser.parse_args()
    if args.output is None:
        args.output = ROOT / "build" / "accuracy" / ("qam-results.json" if args.qam else "results.json")

    kernel.build()
    began = time.time()
    results = {"processes": args.processes, "min_errors": args.min_errors, "codes": {}}

    def log(text):
        print(text, flush=True)

    if args.qam:
        return qam_mode(args, log, began, results)

    if args.fixed_db is not None:
        return fixed_point(args, log)

    screening = args.min_errors < 50
    if screening:
        log(f"screening run: {args.min_errors} frame errors per point, below the required 50")
    with multiprocessing.Pool(args.processes) as pool:
        for code in args.codes:
            per_code = {}
            for decoder in args.decoders:
                points = curve(pool, args.processes, code, decoder, args.min_errors, args.max_frames, log,
                               args.start_db)
                per_code[decoder] = {"points": points, "ebn0_at_target": crossing(points)}
            results["codes"][code] = per_code

    # Summary
    log("")
    log(f"{'code':16s} {'decoder':20s} {'Eb/N0 at FER 1e-2':>18s} {'gap to QSPA':>12s}")
    for code, per_code in results["codes"].items():
        reference = per_code.get("qspa", {}).get("ebn0_at_target")
        for decoder, entry in per_code.items():
            value = entry["ebn0_at_target"]
            gap = value - reference if value is not None and reference is not None else None
            entry["gap_db"] = gap
            shown = f"{value:.3f} dB" if value is not None else "not bracketed"
            shown_gap = f"{gap:+.3f} dB" if gap is not None and decoder != "qspa" else ""
            log(f"{code:16s} {decoder:20s} {shown:>18s} {shown_gap:>12s}")
    results["seconds"] = round(time.time() - began)
    log(f"{results['seconds']} s on {args.processes} processes")

    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(json.dumps(results, indent=1))

    # Every point needs its errors and every decoder its crossing, and the model must meet the target
    complete = all(entry["ebn0_at_target"] is not None and all(p["enough_errors"] for p in entry["points"])
                   for per_code in results["codes"].values() for entry in per_code.values())
    gaps = [per_code["model"]["gap_db"] for per_code in results["codes"].values() if "model" in per_code]
    met = bool(gaps) and all(gap is not None and gap <= TARGET_GAP_DB for gap in gaps)
    if not complete:
        log("incomplete: a point lacks its frame errors or a decoder has no crossing")
    log(f"target of {TARGET_GAP_DB} dB for the model: {'met' if met else 'missed'}")
    return 0 if complete and met and not screening else 1


def qam_mode(args, log, began, results):
    """FER 1e-2 crossings of the model and the QSPA on QAM. There is no target, so a complete run passes."""
    mods = {code: QAM_MODS[code] for code in args.codes}
    dmax = dict(QAM_DMAX)
    for item in args.qam_dmax:
        code, value = item.split("=")
        dmax[code] = int(value)
    dmax = {code: dmax[code] for code in args.codes}
    set_modulation(mods, dmax)
    if args.fixed_db is not None:
        for code in args.codes:
            log(f"{code} on {MOD_NAMES[mods[code]]}, dmax_b {dmax[code]}")
        return fixed_point(args, log, (mods, dmax))
    results["qam_dmax"] = dmax
    if args.min_errors < 50:
        log(f"screening run: {args.min_errors} frame errors per point, below the required 50")
    with multiprocessing.Pool(args.processes, initializer=set_modulation, initargs=(mods, dmax)) as pool:
        for code in args.codes:
            log(f"{code} on {MOD_NAMES[mods[code]]}, dmax_b {dmax[code]}")
            per_code = {"modulation": MOD_NAMES[mods[code]], "dmax_b": dmax[code]}
            for decoder in args.decoders:
                points = curve(pool, args.processes, code, decoder, args.min_errors, args.max_frames, log,
                               args.start_db, qam=True)
                per_code[decoder] = {"points": points, "ebn0_at_target": crossing(points)}
            results["codes"][code] = per_code

    log("")
    log(f"{'code':16s} {'modulation':10s} {'decoder':10s} {'Eb/N0 at FER 1e-2':>18s} {'gap to QSPA':>12s}")
    complete = True
    for code, per_code in results["codes"].items():
        reference = per_code.get("qspa", {}).get("ebn0_at_target")
        for decoder in args.decoders:
            entry = per_code[decoder]
            value = entry["ebn0_at_target"]
            gap = value - reference if value is not None and reference is not None else None
            entry["gap_db"] = gap
            complete &= value is not None and all(p["enough_errors"] for p in entry["points"])
            shown = f"{value:.3f} dB" if value is not None else "not bracketed"
            shown_gap = f"{gap:+.3f} dB" if gap is not None and decoder != "qspa" else ""
            log(f"{code:16s} {per_code['modulation']:10s} {decoder:10s} {shown:>18s} {shown_gap:>12s}")
    results["seconds"] = round(time.time() - began)
    log(f"{results['seconds']} s on {args.processes} processes")
    args.output.parent.mkdir(parents=True, exist_ok=True)
    args.output.write_text(json.dumps(results, indent=1))
    if not complete:
        log("incomplete: a point lacks its frame errors or a decoder has no crossing")
    return 0 if complete and args.min_errors >= 50 else 1


if __name__ == "__main__":
    sys.exit(main())
