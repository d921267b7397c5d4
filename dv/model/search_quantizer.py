#!/usr/bin/env python3
"""Coarse search of the 4-bit quantizer's thresholds and levels on the two-transmission run's frames."""

import argparse
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import accuracy_retx  # noqa: E402
from lymodel import load  # noqa: E402

# One SNR a case, near its 8-bit curve's 10% to 20% BLER, where a loss shows as extra errors on common frames
POINTS = (-2.0, -6.3, -3.6, -8.8)

# Level sets tried besides the current one: linear to geometric steps, tops from 28 to 40
LEVEL_SETS = [
    (0, 1, 3, 5, 8, 12, 18, 28),
    (0, 1, 3, 6, 10, 15, 22, 31),
    (0, 2, 4, 7, 11, 16, 23, 32),
    (0, 2, 4, 6, 9, 13, 19, 28),
    (0, 1, 2, 4, 7, 11, 17, 26),
    (0, 2, 5, 8, 12, 17, 24, 34),
    (0, 1, 3, 5, 8, 13, 21, 34),
    (0, 2, 4, 7, 11, 17, 26, 40),
    (0, 1, 3, 6, 10, 16, 25, 40),
    (0, 3, 6, 10, 15, 21, 29, 40),
    (0, 2, 5, 9, 14, 20, 28, 40),
]


def thresholds_of(levels):
    """Midpoints between adjacent levels, rounded up, so every level keeps its index."""
    return tuple(-(-(low + high) // 2) for low, high in zip(levels, levels[1:]))


def errors(args):
    """8-bit error, then the 4-bit and reload errors of each candidate, on one frame."""
    case, seed, candidates = args
    graph, zc, kp, e, _, _ = accuracy_retx.CASES[case]
    frame = accuracy_retx.received(graph, zc, kp, e, POINTS[case], seed)
    found = list(accuracy_retx.decodes(*frame, *candidates[0], kinds=("eight",)))
    for thresholds, levels in candidates:
        found += accuracy_retx.decodes(*frame, thresholds, levels, kinds=("four", "reload"))
    return case, found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--frames", type=int, default=80)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    candidates = [(load.THRESHOLDS, load.LEVELS)] + [(thresholds_of(levels), levels) for levels in LEVEL_SETS]
    work = [(case, 3_000_000 * (case + 1) + seed, candidates) for seed in range(args.frames) for case in range(len(POINTS))]
    table = np.zeros((len(POINTS), 1 + 2 * len(candidates)), dtype=int)
    with multiprocessing.Pool(args.jobs) as pool:
        for done, (case, found) in enumerate(pool.imap_unordered(errors, work), start=1):
            table[case] += found
            if done % 40 == 0:
                print(f"{done} of {len(work)} frames", flush=True)

    # The loss counts the 4-bit and the reload decodes' errors beyond the 8-bit ones on the same frames
    print(f"{args.frames} frames a case at SNR {POINTS}; errors per case as 8-bit / 4-bit / reload")
    ranked = []
    for number, (thresholds, levels) in enumerate(candidates):
        four, reload = table[:, 1 + 2 * number], table[:, 2 + 2 * number]
        loss = int((four - table[:, 0]).sum() + (reload - table[:, 0]).sum())
        ranked.append((loss, thresholds, levels))
        cells = " ".join(f"{eight}/{f}/{r}" for eight, f, r in zip(table[:, 0], four, reload))
        print(f"t {' '.join(map(str, thresholds))} L {' '.join(map(str, levels))}: {cells} loss {loss}")
    loss, thresholds, levels = min(ranked)
    print(f"chosen thresholds {' '.join(map(str, thresholds))} levels {' '.join(map(str, levels))} loss {loss}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
