#!/usr/bin/env python3
"""BLER of the fixed-point model against floating-point layered min-sum at 10% BLER."""

import argparse
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from lymodel import basegraph, decoder, load, transmit  # noqa: E402

TARGET_BLER = 0.1
LIMIT_DB = 0.3
ITER_CAP = 8
QM = 2
Z_95 = 1.96
BATCH = 100

# Fixed point: 8-bit LLRs with 16 steps per natural unit, scale shift 2, so 4 steps per unit in the decoder
LLR8_STEPS = 16
SCALE_SHIFT = 2
DECODER_STEPS = LLR8_STEPS >> SCALE_SHIFT

# Graph, Zc, K', E and the SNR range swept (Es/N0 in dB, both ends included). Every case takes its
# graph's largest code block, and the first is the throughput workload's.
CASES = [
    (1, 384, 8448, 9400, 3.30, 4.00),
    (1, 384, 8448, 16896, -1.50, -0.80),
    (1, 384, 8448, 25344, -3.70, -3.00),
    (2, 384, 3840, 19200, -6.15, -5.30),
    (2, 384, 3840, 11520, -3.70, -3.00),
    (2, 384, 3840, 5760, 0.25, 1.00),
]


def float_decode(app, graph, zc, layers, iter_cap, offset):
    """Floating-point layered offset min-sum with the engine's schedule; returns hard bits."""
    app = np.array(app, dtype=float)
    gather = decoder._gather_index(graph, zc)[:layers]
    messages = [np.zeros(index.shape) for index in gather]
    lanes = np.arange(zc)
    for _ in range(iter_cap):
        for layer, index in enumerate(gather):
            v2c = app[index] - messages[layer]
            magnitude = np.abs(v2c)
            position = magnitude.argmin(axis=0)
            min1 = magnitude[position, lanes]
            magnitude[position, lanes] = np.inf
            min2 = magnitude.min(axis=0)
            negative = v2c < 0
            flip = negative ^ np.logical_xor.reduce(negative, axis=0)
            size = np.where(np.arange(len(index))[:, None] == position, min2, min1) - offset
            np.maximum(size, 0.0, out=size)
            messages[layer] = np.where(flip, -size, size)
            app[index] = v2c + messages[layer]
        if not any(np.any(np.logical_xor.reduce(app[index] < 0, axis=0)) for index in gather):
            break
    return (app < 0).astype(np.uint8)


def frame(args):
    """One transmitted code block: (fixed-point error, floating-point error)."""
    graph, zc, kp, e, snr_db, seed = args
    rng = np.random.default_rng(seed)
    shape = load.CodeShape(graph, zc, kp, load.FULL_COLUMNS[graph] * zc)
    message = np.concatenate([rng.integers(0, 2, kp), -np.ones(shape.k - kp, dtype=np.int64)])
    codeword = transmit.encode(message, graph, zc)
    bits = transmit.rate_match(codeword, shape, 0, e, QM)

    # BPSK per bit over AWGN
    sigma2 = 10 ** (-snr_db / 10) / 2
    received = np.where(bits == 0, 1.0, -1.0) + rng.normal(0, np.sqrt(sigma2), e)
    natural = 2 * received / sigma2

    # Fixed point through the load path
    llr8 = np.clip(np.round(natural * LLR8_STEPS), -128, 127).astype(np.int8)
    staged = load.stage(shape, 0, load.scale(llr8, SCALE_SHIFT), QM)
    l_new = load.fill_end(shape, 0, e)
    layers = load.layer_count(graph, zc, l_new)
    app = load.app_columns(shape, load.combine(np.zeros(0, np.int8), staged, 0, l_new), l_new, layers)
    fixed = decoder.decode(app, graph, zc, layers, ITER_CAP).hard_bits()

    # Floating point from the same channel values
    soft = np.zeros(shape.ncb)
    np.add.at(soft, load.positions(shape, 0, e), load.deinterleave(natural, QM))
    columns = basegraph.SHAPE[graph]["info"] + layers
    app_float = np.zeros(columns * zc)
    length = min(l_new, (columns - 2) * zc)
    app_float[2 * zc: 2 * zc + length] = soft[:length]
    start, end = shape.filler_range
    app_float[2 * zc + start: 2 * zc + end] = 1e3
    floating = float_decode(app_float, graph, zc, layers, ITER_CAP, 1.0 / DECODER_STEPS)

    sent = message[:kp].astype(np.uint8)
    return bool(np.any(fixed[:kp] != sent)), bool(np.any(floating[:kp] != sent))


def wilson(errors, frames):
    """95% Wilson interval of a BLER."""
    p = errors / frames
    scale = 1 + Z_95 ** 2 / frames
    centre = (p + Z_95 ** 2 / (2 * frames)) / scale
    half = Z_95 * math.sqrt(p * (1 - p) / frames + Z_95 ** 2 / (4 * frames ** 2)) / scale
    return max(centre - half, 0.0), min(centre + half, 1.0)


def crossing(snrs, blers):
    """First SNR where BLER falls through the target, interpolated in log BLER; None when not bracketed."""
    points = list(zip(snrs, blers))
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= TARGET_BLER > b1:
            l0, l1 = np.log10(max(b0, 1e-4)), np.log10(max(b1, 1e-4))
            return s0 + (np.log10(TARGET_BLER) - l0) * (s1 - s0) / (l1 - l0)
    return None


def curve(snrs, errors, frames):
    """Crossing of the measured BLER and of its 95% lower and upper bounds."""
    bounds = [wilson(count, total) for count, total in zip(errors, frames)]
    return (crossing(snrs, [count / total for count, total in zip(errors, frames)]),
            crossing(snrs, [low for low, _ in bounds]),
            crossing(snrs, [high for _, high in bounds]))


def grid(low, high, step):
    return [round(low + n * step, 3) for n in range(int(round((high - low) / step)) + 1)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=1000)
    parser.add_argument("--errors", type=int, default=100)
    parser.add_argument("--step", type=float, default=0.05)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    started = time.monotonic()

    # Every SNR point of a case reuses the same seeds, so its curve is smooth. A point stops at the batch
    # that brings both decoders to the error count. A case stops once the upper bounds of both curves are
    # below the target, because later points cannot move a crossing.
    counts = []
    with multiprocessing.Pool(args.jobs) as pool:
        for number, (graph, zc, kp, e, low, high) in enumerate(CASES):
            points = []
            for snr in grid(low, high, args.step):
                fixed_errors = float_errors = frames = 0
                while frames < args.frames and min(fixed_errors, float_errors) < args.errors:
                    seeds = range(frames, min(frames + BATCH, args.frames))
                    work = [(graph, zc, kp, e, snr, 1_000_000 * (number + 1) + i) for i in seeds]
                    outcomes = pool.map(frame, work, chunksize=10)
                    fixed_errors += sum(fixed for fixed, _ in outcomes)
                    float_errors += sum(floating for _, floating in outcomes)
                    frames += len(work)
                points.append((snr, frames, fixed_errors, float_errors))
                print(f"BG{graph} Zc {zc} E {e} SNR {snr:6.2f}: fixed {fixed_errors:5d}, float {float_errors:5d} "
                      f"errors of {frames:5d}, {(time.monotonic() - started) / 60:.1f} min", file=sys.stderr, flush=True)
                if max(wilson(fixed_errors, frames)[1], wilson(float_errors, frames)[1]) < TARGET_BLER:
                    break
            counts.append(points)

    print(f"Up to {args.frames} frames a point, or {args.errors} errors of each decoder, step {args.step} dB, "
          f"cap {ITER_CAP}, BPSK over AWGN, SNR as Es/N0 in dB")
    kprime = "K'"
    print(f"{'graph':>5} {'Zc':>4} {'rate':>6} {kprime:>5} {'E':>6} {'fixed':>7} {'float':>7} {'gap':>6} "
          f"{'95% gap':>14}  result")
    failed = False
    for (graph, zc, kp, e, low, high), points in zip(CASES, counts):
        snrs, frames, fixed_errors, float_errors = zip(*points)
        fixed_db, fixed_low, fixed_high = curve(snrs, fixed_errors, frames)
        float_db, float_low, float_high = curve(snrs, float_errors, frames)
        ends = (fixed_db, fixed_low, fixed_high, float_db, float_low, float_high)
        label = f"BG{graph:<3} {zc:4d} {kp / e:6.3f} {kp:5d} {e:6d}"
        if any(end is None for end in ends):
            failed = True
            print(f"{label} {'-':>7} {'-':>7} {'-':>6} {'-':>14}  10% BLER not bracketed in {low} to {high} dB")
            continue

        # Bounds of the gap from the two curves' own bounds, which ignores that they share frames
        gap = fixed_db - float_db
        gap_low, gap_high = fixed_low - float_high, fixed_high - float_low
        verdict = "pass" if -LIMIT_DB <= gap_low and gap_high <= LIMIT_DB else "FAIL"
        failed |= verdict != "pass"
        print(f"{label} {fixed_db:7.2f} {float_db:7.2f} {gap:6.2f} {gap_low:6.2f} to {gap_high:4.2f}  {verdict}")

    print(f"run time {(time.monotonic() - started) / 60:.1f} min on {args.jobs} processes")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
