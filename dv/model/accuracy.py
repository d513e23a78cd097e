#!/usr/bin/env python3
"""Gap of the fixed-point decoder to floating-point normalized min-sum at FER 1e-2 (target 3)."""

import argparse
import math
import os
import sys
import time
import zlib
from multiprocessing import get_context
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from nh_model import channel, codes, fixed, floatnms  # noqa: E402

TARGET_FER = 1e-2
TARGET_GAP_DB = 0.25
STEP_DB = 0.05
CHUNK = 250
SCAN_WORDS = 1000
TUNE_SCALES = [0.75, 1.0, 1.25, 1.5, 2.0]

_code = None


def grid(index):
    return round(index * STEP_DB, 4)


def _init(z):
    global _code
    _code = codes.r81(z)


def _chunk(task):
    """Frame errors and iterations of one decoder on one chunk of codewords.

    The codewords and the noise depend only on the seed name, the grid point
    and the chunk number, so both decoders see the same channel at a point.
    """
    decoder, seed_name, index, chunk, count, iters, scale = task
    rng = np.random.default_rng([zlib.crc32(seed_name.encode()), index, chunk])
    info = channel.random_info(rng, _code, batch=count)
    cw = _code.encode(info)
    llr = channel.bpsk_awgn(rng, cw, grid(index), _code.k / _code.n)
    if decoder == "fixed":
        result = fixed.decode_batch(_code, channel.quantize(llr, scale), iters)
    else:
        result = floatnms.decode_batch(_code, llr, iters)
    errors = int(np.any(result.bits[:, :_code.k] != info, axis=1).sum())
    return errors, int(result.iters.sum()), count


class Bench:
    def __init__(self, pool, iters, scale):
        self.pool = pool
        self.iters = iters
        self.scale = scale

    def run(self, decoder, index, words, seed_name):
        tasks = [(decoder, seed_name, index, c, min(CHUNK, words - c * CHUNK), self.iters, self.scale)
                 for c in range(math.ceil(words / CHUNK))]
        parts = self.pool.map(_chunk, tasks)
        errors = sum(p[0] for p in parts)
        return {"ebn0": grid(index), "index": index, "words": words, "errors": errors,
                "fer": errors / words, "iters": sum(p[1] for p in parts) / words}


def crossing(low, high):
    """Eb/N0 where log10(FER) interpolated linearly between two points hits the target."""
    y0, y1 = math.log10(low["fer"]), math.log10(high["fer"])
    t = (math.log10(TARGET_FER) - y0) / (y1 - y0)
    return low["ebn0"] + t * (high["ebn0"] - low["ebn0"])


def scan(bench, decoder, start_index, log):
    """Coarse walk up in 0.1 dB until the FER falls below the target."""
    points = []
    index = start_index
    while True:
        point = bench.run(decoder, index, SCAN_WORDS, "accuracy-scan")
        points.append(point)
        log(f"  scan {decoder:5s} {point['ebn0']:5.2f} dB  FER {point['fer']:.4f}")
        if point["fer"] < TARGET_FER:
            break
        index += 2
        if grid(index) > 8.0:
            raise RuntimeError(f"{decoder} decoder never reached FER {TARGET_FER} up to 8 dB")
    if len(points) == 1:
        raise RuntimeError(f"{decoder} decoder is below FER {TARGET_FER} at the scan start, lower --start")
    low, high = points[-2], points[-1]
    if high["errors"] == 0:
        return low["index"] + 1
    return math.floor(crossing(low, high) / STEP_DB + 1e-9)


def measure(bench, decoder, words, first_index, log):
    """Points of `words` codewords until two adjacent ones straddle the target FER."""
    points = {}

    def at(index):
        if index not in points:
            points[index] = bench.run(decoder, index, words, "accuracy-measure")
            p = points[index]
            log(f"  {decoder:5s} {p['ebn0']:5.2f} dB  {p['errors']:5d} / {p['words']}  "
                f"FER {p['fer']:.5f}  mean iterations {p['iters']:.2f}")
        return points[index]

    # first point above and below the target from the scan estimate
    index = first_index
    while at(index)["fer"] < TARGET_FER:
        index -= 1
    while at(index + 1)["fer"] >= TARGET_FER:
        index += 1
    low, high = at(index), at(index + 1)
    if high["errors"] == 0:
        raise RuntimeError(f"{decoder}: no frame error at {high['ebn0']} dB, cannot interpolate")
    return crossing(low, high), sorted(points.values(), key=lambda p: p["ebn0"])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--z", type=int, default=256, help="lifting size of the rate-0.81 code")
    parser.add_argument("--words", type=int, default=20000, help="codewords per measuring point")
    parser.add_argument("--iters", type=int, default=16, help="maximum iterations of both decoders")
    parser.add_argument("--scale", type=float, default=channel.SCALE, help="quantizer steps per unit LLR")
    parser.add_argument("--start", type=float, default=2.5, help="Eb/N0 in dB where the scan starts")
    parser.add_argument("--jobs", type=int, default=min(8, os.cpu_count() or 1))
    parser.add_argument("--tune", type=float, metavar="EBN0",
                        help="compare quantizer scales at this Eb/N0 instead of measuring")
    parser.add_argument("--report", type=Path, help="also write the report to this file")
    args = parser.parse_args()

    lines = []

    def log(text):
        print(text, flush=True)
        lines.append(text)

    started = time.time()
    with get_context("fork").Pool(args.jobs, initializer=_init, initargs=(args.z,)) as pool:
        if args.tune is not None:
            index = round(args.tune / STEP_DB)
            log(f"Quantizer scales, r81 z={args.z}, {grid(index)} dB, {args.words} codewords, "
                f"{args.iters} iterations")
            for scale in TUNE_SCALES:
                p = Bench(pool, args.iters, scale).run("fixed", index, args.words, "accuracy-tune")
                log(f"  scale {scale:4.2f}  FER {p['fer']:.5f}  mean iterations {p['iters']:.2f}")
            return 0

        bench = Bench(pool, args.iters, args.scale)
        log(f"Accuracy of the fixed-point decoder, r81 code at z={args.z} "
            f"(N={64 * args.z}, K={52 * args.z}), BPSK on AWGN")
        log(f"Both decoders run layered, rows 0 to 11, at most {args.iters} iterations. The "
            f"fixed-point input is round(LLR * {args.scale}) saturated to -8..7, and the "
            f"floating-point decoder uses alpha {floatnms.ALPHA}.")
        start = round(args.start / STEP_DB)
        result = {}
        tables = {}
        for decoder in ("float", "fixed"):
            guess = scan(bench, decoder, start, log)
            result[decoder], tables[decoder] = measure(bench, decoder, args.words, guess, log)

    log("")
    log(f"{'decoder':8s} {'Eb/N0 dB':>8s} {'codewords':>9s} {'errors':>7s} {'FER':>9s} {'iters':>6s}")
    for decoder in ("float", "fixed"):
        for p in tables[decoder]:
            log(f"{decoder:8s} {p['ebn0']:8.2f} {p['words']:9d} {p['errors']:7d} {p['fer']:9.5f} "
                f"{p['iters']:6.2f}")
    gap = result["fixed"] - result["float"]
    log("")
    log(f"FER {TARGET_FER:g} reached at {result['float']:.3f} dB (floating point) and "
        f"{result['fixed']:.3f} dB (fixed point)")
    verdict = "met" if gap <= TARGET_GAP_DB else "missed"
    log(f"Gap {gap:.3f} dB against the target of {TARGET_GAP_DB} dB: {verdict}")
    log(f"Run time {time.time() - started:.0f} s on {args.jobs} processes")
    if args.report:
        args.report.parent.mkdir(parents=True, exist_ok=True)
        args.report.write_text("\n".join(lines) + "\n")
    return 0 if gap <= TARGET_GAP_DB else 1


if __name__ == "__main__":
    sys.exit(main())
