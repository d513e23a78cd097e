#!/usr/bin/env python3
"""Eb/N0 of target 1: the highest isolated iteration average of the burst mix that is not above the target."""

import argparse
import os
import sys
import time
import zlib
from multiprocessing import get_context
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parent)]

from nh_model import codes, fixed  # noqa: E402
from nh_model.channel import decoder_input  # noqa: E402
from nh_model.cut import cut  # noqa: E402
from tb.line import D64, build_burst, mixed_burst_words  # noqa: E402

TARGET_ITERATIONS = 8.0
CAP = 16
STEP_DB = 0.05
BATCH = 128
SEED_NAME = "target1-operating-point"

_code = None


def _init(z):
    global _code
    _code = codes.r81(z)


def burst_inputs(code, number, ebn0):
    """Decoder inputs of one burst of the mix, sent as test_target1_line_rate sends it.

    The burst length and the channel come from generators seeded by the burst
    number alone, so every grid point sees the same bursts and the same noise
    draws, only scaled to its Eb/N0.
    """
    seed = zlib.crc32(SEED_NAME.encode())
    words, _ = mixed_burst_words(np.random.default_rng([seed, number, 0]), code)
    layout = cut(code.n, code.k, 0, 0, words)
    image = build_burst(np.random.default_rng([seed, number, 1]), code, 0, 0, words, D64,
                        codeword_ebn0=[ebn0] * layout.count)
    head = image.preamble_bits + image.delim.length
    inputs = []
    for j in range(layout.count):
        first = head + layout.start(j)
        tx = image.llr[first:first + layout.length(j)]
        inputs.append(decoder_input(tx, code.n, code.k, 0, layout.shortening(j)))
    return inputs


def _point(task):
    """Isolated iterations of every codeword of the bursts at one Eb/N0, the cap when not converged."""
    ebn0, bursts, cap = task
    inputs = [llr for number in range(bursts) for llr in burst_inputs(_code, number, ebn0)]
    iterations = []
    for first in range(0, len(inputs), BATCH):
        result = fixed.decode_batch(_code, np.stack(inputs[first:first + BATCH]), cap)
        iterations.append(np.where(result.converged, result.iters, cap))
    iterations = np.concatenate(iterations)
    return ebn0, iterations


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--z", type=int, default=256, help="lifting size of the rate-0.81 code")
    ap.add_argument("--bursts", type=int, default=1000, help="bursts of the mix per grid point")
    ap.add_argument("--low", type=float, default=2.8, help="lowest Eb/N0 of the grid in dB")
    ap.add_argument("--high", type=float, default=3.3, help="highest Eb/N0 of the grid in dB")
    ap.add_argument("--cap", type=int, default=CAP, help="iteration cap, SC_CAP")
    ap.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    args = ap.parse_args()

    grid = [round(args.low + i * STEP_DB, 2) for i in range(round((args.high - args.low) / STEP_DB) + 1)]
    started = time.time()
    with get_context("fork").Pool(args.jobs, initializer=_init, initargs=(args.z,)) as pool:
        points = dict(pool.map(_point, [(ebn0, args.bursts, args.cap) for ebn0 in grid]))

    code = codes.r81(args.z)
    print(f"Isolated decode of the target 1 burst mix, r81 code at z={args.z} (N={code.n}, K={code.k}), "
          f"{args.bursts} bursts, cap {args.cap}, an unconverged codeword counted at the cap")
    print(f"{'Eb/N0 dB':>8s} {'codewords':>9s} {'average':>8s} {'std err':>8s} {'at cap':>7s}")
    for ebn0 in grid:
        iterations = points[ebn0]
        spread = iterations.std(ddof=1) / np.sqrt(len(iterations))
        print(f"{ebn0:8.2f} {len(iterations):9d} {iterations.mean():8.3f} {spread:8.3f} "
              f"{int(np.sum(iterations >= args.cap)):7d}")

    below = [ebn0 for ebn0 in grid if points[ebn0].mean() <= TARGET_ITERATIONS]
    if not below or len(below) == len(grid):
        print(f"the grid does not bracket an average of {TARGET_ITERATIONS}, widen --low or --high")
        return 1
    best = max(below, key=lambda ebn0: points[ebn0].mean())
    print(f"operating point {best:.2f} dB, average {points[best].mean():.3f} iterations "
          f"({time.time() - started:.0f} s on {args.jobs} processes)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
