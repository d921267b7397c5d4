#!/usr/bin/env python3
"""BLER after two transmissions with 8-bit and 4-bit soft buffers, and of a reloaded second transmission."""

import argparse
import multiprocessing
import pathlib
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from accuracy import DECODER_STEPS, ITER_CAP, LLR8_STEPS, QM, SCALE_SHIFT, TARGET_BLER, curve, grid, wilson  # noqa: E402
from lymodel import decoder, load, transmit  # noqa: E402

LIMIT_DB = 0.2
RELOAD_LIMIT_DB = 0.3
BATCH = 100
RVS = (0, 2)

# Graph, Zc, K', E of each transmission, and the SNR range swept (Es/N0 in dB, both ends included)
CASES = [
    (1, 384, 8448, 9400, -2.30, -1.20),
    (1, 384, 8448, 25344, -6.60, -5.60),
    (2, 384, 3840, 5760, -3.90, -2.90),
    (2, 384, 3840, 19200, -9.20, -8.10),
]

# Decodes of a frame: 8-bit soft buffer, 4-bit soft buffer, and the reload from the 4-bit copy
KINDS = ("eight", "four", "reload")


def received(graph, zc, kp, e, snr_db, seed):
    """Message bits and the staged values of both transmissions of one code block."""
    rng = np.random.default_rng(seed)
    shape = load.CodeShape(graph, zc, kp, load.FULL_COLUMNS[graph] * zc)
    message = np.concatenate([rng.integers(0, 2, kp), -np.ones(shape.k - kp, dtype=np.int64)])
    codeword = transmit.encode(message, graph, zc)
    sigma2 = 10 ** (-snr_db / 10) / 2
    staged, ends = [], []
    for rv in RVS:
        bits = transmit.rate_match(codeword, shape, rv, e, QM)
        natural = 2 * (np.where(bits == 0, 1.0, -1.0) + rng.normal(0, np.sqrt(sigma2), e)) / sigma2
        llr8 = np.clip(np.round(natural * LLR8_STEPS), -128, 127).astype(np.int8)
        start = load.k0(graph, rv, shape.ncb, zc)
        staged.append(load.stage(shape, start, load.scale(llr8, SCALE_SHIFT), QM))
        ends.append(load.fill_end(shape, start, e))
    return shape, message[:kp].astype(np.uint8), staged, ends


def decodes(shape, sent, staged, ends, thresholds, levels, kinds=KINDS):
    """Error of each kind of decode of the second transmission."""
    l_first = ends[0]
    l_new = max(ends)
    layers = load.layer_count(shape.graph, shape.zc, l_new)
    first = load.combine(np.zeros(0, np.int8), staged[0], 0, l_first)
    eight = load.combine(first, staged[1], l_first, l_new)
    four = load.combine(load.requantize(first, thresholds, levels), staged[1], l_first, l_new)
    buffers = {"eight": eight, "four": four, "reload": load.requantize(four, thresholds, levels)}
    errors = []
    for kind in kinds:
        app = load.app_columns(shape, buffers[kind], l_new, layers)
        bits = decoder.decode(app, shape.graph, shape.zc, layers, ITER_CAP).hard_bits()
        errors.append(bool(np.any(bits[:shape.kp] != sent)))
    return tuple(errors)


def frame(args):
    graph, zc, kp, e, snr_db, seed, thresholds, levels = args
    return decodes(*received(graph, zc, kp, e, snr_db, seed), thresholds, levels)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=1000)
    parser.add_argument("--errors", type=int, default=100)
    parser.add_argument("--step", type=float, default=0.05)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()
    started = time.monotonic()
    constants = (load.THRESHOLDS, load.LEVELS)

    # As in the single-transmission run: common seeds over a case's points, a point ends at the batch that
    # brings every kind to the error count, a case once every upper bound is below the target
    def run_case(number, pool):
        graph, zc, kp, e, low, high = CASES[number]
        points = []
        for snr in grid(low, high, args.step):
            errors = [0] * len(KINDS)
            frames = 0
            while frames < args.frames and min(errors) < args.errors:
                seeds = range(frames, min(frames + BATCH, args.frames))
                work = [(graph, zc, kp, e, snr, 2_000_000 * (number + 1) + i) + constants for i in seeds]
                for outcome in pool.map(frame, work, chunksize=5):
                    errors = [count + error for count, error in zip(errors, outcome)]
                frames += len(work)
            points.append((snr, frames, *errors))
            print(f"BG{graph} Zc {zc} E {e} SNR {snr:6.2f}: " + ", ".join(
                f"{kind} {count:5d}" for kind, count in zip(KINDS, errors)) +
                f" errors of {frames:5d}, {(time.monotonic() - started) / 60:.1f} min", file=sys.stderr, flush=True)
            if max(wilson(count, frames)[1] for count in errors) < TARGET_BLER:
                break
        return points

    # The cases run side by side on one pool of processes, so that the pool stays busy while one
    # case waits for its last batch
    with multiprocessing.Pool(args.jobs) as pool, ThreadPoolExecutor(len(CASES)) as cases:
        counts = list(cases.map(lambda number: run_case(number, pool), range(len(CASES))))

    print(f"Two transmissions, RV {RVS[0]} then RV {RVS[1]} at the same SNR. Up to {args.frames} frames a point, "
          f"or {args.errors} errors of each decode, step {args.step} dB, cap {ITER_CAP}, BPSK over AWGN, SNR as Es/N0 in dB")
    print(f"4-bit thresholds {' '.join(map(str, load.THRESHOLDS))}, levels {' '.join(map(str, load.LEVELS))}")
    print(f"{'graph':>5} {'Zc':>4} {'rate':>6} {'E':>6} {'8-bit':>7} {'4-bit':>7} {'gap':>6} {'95% gap':>14}  "
          f"{'reload':>7} {'gap':>6} {'95% gap':>14}  result")
    failed = False
    for (graph, zc, kp, e, low, high), points in zip(CASES, counts):
        snrs, frames = [p[0] for p in points], [p[1] for p in points]
        curves = {kind: curve(snrs, [p[2 + n] for p in points], frames) for n, kind in enumerate(KINDS)}
        label = f"BG{graph:<3} {zc:4d} {kp / e:6.3f} {e:6d}"
        if any(end is None for ends in curves.values() for end in ends):
            failed = True
            print(f"{label}  10% BLER not bracketed in {low} to {high} dB for every decode")
            continue

        # Bounds of a gap from the two curves' own bounds, which ignores that they share frames
        eight_db, eight_low, eight_high = curves["eight"]
        columns = []
        verdicts = []
        for kind, limit in (("four", LIMIT_DB), ("reload", RELOAD_LIMIT_DB)):
            db, low_db, high_db = curves[kind]
            gap, gap_low, gap_high = db - eight_db, low_db - eight_high, high_db - eight_low
            verdicts.append(-limit <= gap_low and gap_high <= limit)
            columns.append(f"{db:7.2f} {gap:6.2f} {gap_low:6.2f} to {gap_high:4.2f}")
        verdict = "pass" if all(verdicts) else "FAIL"
        failed |= verdict != "pass"
        print(f"{label} {eight_db:7.2f} {columns[0]}  {columns[1]}  {verdict}")

    print(f"run time {(time.monotonic() - started) / 60:.1f} min on {args.jobs} processes")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
