#!/usr/bin/env python3
"""BLER of the fixed-point model against floating-point layered min-sum at 10% BLER."""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from lymodel import basegraph, decoder, load, transmit  # noqa: E402

TARGET_BLER = 0.1
LIMIT_DB = 0.3
ITER_CAP = 8
# Fixed point: 8-bit LLRs with 16 steps per natural unit, scale shift 2, so 4 steps per unit in the decoder
LLR8_STEPS = 16
SCALE_SHIFT = 2
DECODER_STEPS = LLR8_STEPS >> SCALE_SHIFT
CONFIGS = [(1, 1 / 3), (1, 1 / 2), (1, 8 / 9), (2, 1 / 5), (2, 1 / 3), (2, 2 / 3)]


def float_decode(app, graph, zc, layers, iter_cap, offset):
    """Floating-point layered offset min-sum with the engine's schedule; returns hard bits."""
    app = np.array(app, dtype=float)
    gather = decoder._gather_index(graph, zc)[:layers]
    messages = [np.zeros(index.shape) for index in gather]
    for _ in range(iter_cap):
        for layer, index in enumerate(gather):
            v2c = app[index] - messages[layer]
            magnitude = np.abs(v2c)
            lanes = np.arange(zc)
            position = np.argmin(magnitude, axis=0)
            min1 = magnitude[position, lanes]
            rest = magnitude.copy()
            rest[position, lanes] = np.inf
            min2 = rest.min(axis=0)
            negative = v2c < 0
            sign = np.bitwise_xor.reduce(negative, axis=0) ^ negative
            chosen = np.where(np.arange(len(index))[:, None] == position[None, :], min2, min1)
            messages[layer] = np.where(sign, -1.0, 1.0) * np.maximum(chosen - offset, 0.0)
            app[index] = v2c + messages[layer]
        if not any(np.any(np.bitwise_xor.reduce(app[index] < 0, axis=0)) for index in gather):
            break
    return (app < 0).astype(np.uint8)


def frame(args):
    """One transmitted code block: (fixed-point error, floating-point error)."""
    graph, zc, kp, e, snr_db, seed = args
    rng = np.random.default_rng(seed)
    shape = load.CodeShape(graph, zc, kp, load.FULL_COLUMNS[graph] * zc)
    message = np.concatenate([rng.integers(0, 2, kp), -np.ones(shape.k - kp, dtype=np.int64)])
    codeword = transmit.encode(message, graph, zc)
    bits = transmit.rate_match(codeword, shape, 0, e, 2)

    # BPSK per bit over AWGN, Es/N0 in dB
    sigma2 = 10 ** (-snr_db / 10) / 2
    received = np.where(bits == 0, 1.0, -1.0) + rng.normal(0, np.sqrt(sigma2), e)
    natural = 2 * received / sigma2

    # Fixed point through the load path
    llr8 = np.clip(np.round(natural * LLR8_STEPS), -128, 127).astype(np.int8)
    staged = load.stage(shape, 0, load.scale(llr8, SCALE_SHIFT), 2)
    l_new = load.fill_end(shape, 0, e)
    layers = load.layer_count(graph, zc, l_new)
    app = load.app_columns(shape, load.combine(np.zeros(0, np.int8), staged, 0, l_new), l_new, layers)
    fixed = decoder.decode(app, graph, zc, layers, ITER_CAP).hard_bits()

    # Floating point from the same channel values
    soft = np.zeros(shape.ncb)
    np.add.at(soft, load.positions(shape, 0, e), load.deinterleave(natural, 2))
    columns = basegraph.SHAPE[graph]["info"] + layers
    app_float = np.zeros(columns * zc)
    length = min(l_new, (columns - 2) * zc)
    app_float[2 * zc: 2 * zc + length] = soft[:length]
    start, end = shape.filler_range
    app_float[2 * zc + start: 2 * zc + end] = 1e3
    floating = float_decode(app_float, graph, zc, layers, ITER_CAP, 1.0 / DECODER_STEPS)

    sent = message[:kp].astype(np.uint8)
    return bool(np.any(fixed[:kp] != sent)), bool(np.any(floating[:kp] != sent))


def bler(pool, graph, zc, kp, e, snr_db, frames, seed):
    results = pool.map(frame, [(graph, zc, kp, e, snr_db, seed + i) for i in range(frames)], chunksize=4)
    return np.mean([r[0] for r in results]), np.mean([r[1] for r in results])


def crossing(points):
    """SNR where BLER crosses the target, interpolated in log BLER; None when not bracketed."""
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= TARGET_BLER > b1:
            l0, l1 = np.log10(max(b0, 1e-4)), np.log10(max(b1, 1e-4))
            return s0 + (np.log10(TARGET_BLER) - l0) * (s1 - s0) / (l1 - l0)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--zc", type=int, default=64)
    parser.add_argument("--frames", type=int, default=400)
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--jobs", type=int, default=multiprocessing.cpu_count())
    args = parser.parse_args()

    rows = []
    with multiprocessing.Pool(args.jobs) as pool:
        for number, (graph, rate) in enumerate(CONFIGS):
            info = basegraph.SHAPE[graph]["info"] * args.zc
            kp = (info - 16) // 8 * 8
            e = int(round(kp / rate / 2)) * 2
            seed = 1_000_000 * (number + 1)

            # Coarse search on the fixed-point model, then a fine sweep of both
            snr = -6.0
            while snr < 20 and bler(pool, graph, args.zc, kp, e, snr, 40, seed)[0] > 0.3:
                snr += 1.0
            grid = np.arange(snr - 2.0, snr + 2.0 + 1e-9, args.step)
            fixed_points, float_points = [], []
            for point in grid:
                fixed_bler, float_bler = bler(pool, graph, args.zc, kp, e, point, args.frames, seed + 7919)
                fixed_points.append((point, fixed_bler))
                float_points.append((point, float_bler))
            fixed_db, float_db = crossing(fixed_points), crossing(float_points)
            gap = None if fixed_db is None or float_db is None else fixed_db - float_db
            rows.append((graph, rate, kp, e, fixed_db, float_db, gap))
            print(f"BG{graph} rate {rate:.3f}: fixed {fixed_points}, float {float_points}", file=sys.stderr, flush=True)

    print(f"Zc {args.zc}, {args.frames} frames a point, cap {ITER_CAP}, BPSK over AWGN, SNR as Es/N0")
    print(f"{'graph':>5} {'rate':>6} {'K':>6} {'E':>6} {'fixed dB':>9} {'float dB':>9} {'gap dB':>7}  result")
    failed = False
    for graph, rate, kp, e, fixed_db, float_db, gap in rows:
        verdict = "not bracketed" if gap is None else ("pass" if gap <= LIMIT_DB else "FAIL")
        failed |= verdict != "pass"
        text = lambda value: f"{value:9.2f}" if value is not None else f"{'-':>9}"
        print(f"BG{graph:>3} {rate:6.3f} {kp:6d} {e:6d} {text(fixed_db)} {text(float_db)} "
              f"{(f'{gap:7.2f}' if gap is not None else '      -')}  {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
