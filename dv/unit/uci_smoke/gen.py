#!/usr/bin/env python3
"""Random UCI jobs for the ly_uci smoke test: record, grid, code-block sizes and
the expected LLRs of each code block and UCI area, from the bit-exact model."""

import importlib.util
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from lymodel import uci  # noqa: E402

# The walker test's record helpers
_spec = importlib.util.spec_from_file_location("uci_walk_gen", ROOT / "dv" / "unit" / "uci" / "gen.py")
walk_gen = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(walk_gen)

BEAT = 32
SEEDS = {"large": 71, "small": 72}
# NL * Qm as (Qm, layers)
Q_FORMS = {1: (1, 1), 2: (2, 1), 3: (1, 3), 4: (4, 1), 6: (6, 1), 8: (8, 1), 12: (6, 2), 16: (8, 2), 18: (6, 3), 24: (8, 3), 32: (8, 4)}


def write_case(out, index, record, q, grid_beat, origin, sizes, reloads, ready, rng, read_error=False, stop=False):
    grid = rng.integers(-31, 32, size=q * record.grid_res()).astype(np.int8)
    es = [q * s for s in sizes]
    errors = []
    if read_error:
        block = int(rng.integers(0, len(sizes)))
        errors.append((block, int(rng.choice(list(uci.block_ranges(record, q, es, llr_addr=origin)[block].beats)))))
    result = uci.outcome(record, grid, q, es, llr_addr=origin, read_errors=errors)
    streams, _ = uci.extract(record, grid, q, es)
    area = result.output
    qm, layers = Q_FORMS[q]
    words = np.frombuffer(uci.pack_record(record), dtype="<u4")
    lines = [f"P {index} {qm} {layers} {grid_beat} {origin} {len(sizes)} {len(reloads)} {ready}",
             "R " + " ".join(f"{int(w):08x}" for w in words),
             f"G {len(grid)} " + " ".join(f"{int(v) & 0xFF:02x}" for v in grid)]
    for block, stream in enumerate(streams):
        lines.append(f"B {block} {es[block]} " + " ".join(f"{int(v) & 0xFF:02x}" for v in stream))
    lines.append(f"U {len(area)} " + " ".join(f"{v:02x}" for v in area))
    for block in reloads:
        lines.append(f"L {block}")
    for block, beat in errors:
        lines.append(f"E {block} {beat} " + " ".join(f"{int(v) & 0xFF:02x}" for v in result.streams[block]))
    lines.append("F " + " ".join(["1" if block in result.failed else "0" for block in range(len(sizes))]))
    lines.append(f"C {int(result.complete)}")
    # A deadline stop after some of a block's beats; the job's later blocks stop before any
    if stop:
        block = int(rng.integers(0, len(sizes)))
        beats = len(uci.block_ranges(record, q, es, llr_addr=origin)[block].beats)
        lines.append(f"S {block} {int(rng.integers(0, beats))}")
    (out / f"case_{index:03d}.txt").write_text("\n".join(lines) + "\n")


def main():
    out = pathlib.Path(sys.argv[1])
    build = sys.argv[2] if len(sys.argv) > 2 else "large"
    out.mkdir(parents=True, exist_ok=True)
    for old in out.glob("case_*.txt"):
        old.unlink()
    rng = np.random.default_rng(SEEDS.get(build, 71))
    index = 0

    # Every Q in both HARQ-ACK forms, with and without hopping
    for q in Q_FORMS:
        for small_ack in (False, True):
            hopping = bool(rng.random() < 0.5)
            symbols = int(rng.integers(4 if hopping else 2, 15))
            dmrs, data_res = walk_gen.random_layout(rng, symbols, double=bool(rng.random() < 0.3), data_range=(4, 60))
            record = walk_gen.make_record(symbols, dmrs, data_res, hopping, small_ack, [(0, 0, 0, 0)] * 2)
            record = walk_gen.make_record(symbols, dmrs, data_res, hopping, small_ack, walk_gen.random_counts(rng, record, 0.6))
            record.out_addr = 0x40000 + 0x8000 * index
            walk_gen.check_fit(record)
            sizes = walk_gen.block_sizes(record, q, rng, int(rng.integers(1, 5)), walk_gen.special_cuts(record, q, rng))
            stop = bool(rng.random() < 0.3)
            reloads = [int(rng.integers(0, len(sizes)))] if rng.random() < 0.5 and not stop else []
            write_case(out, index, record, q, int(rng.integers(0, 128)), int(rng.integers(0, BEAT)), sizes, reloads,
                       int(rng.choice([100, 70, 40])), rng, read_error=bool(rng.random() < 0.4), stop=stop)
            index += 1

    # Dense UCI over long symbols, so that bursts wait for room in the write buffer
    for q in (2, 18, 32):
        data_res = [300, 200, 200, 300, 17, 1, 250]
        record = walk_gen.make_record(7, [0], data_res, False, True, [(0, 0, 0, 0)])
        from_l1, total = walk_gen.capacities(record, 0)
        record = walk_gen.make_record(7, [0], data_res, False, True, [(from_l1 // 3, from_l1 // 5, 3, total - from_l1 // 3 - 3 - 40)])
        record.out_addr = 0x40000 + 0x8000 * index + 0x20 * int(rng.integers(0, 64))
        sizes = walk_gen.block_sizes(record, q, rng, 3, walk_gen.special_cuts(record, q, rng))
        write_case(out, index, record, q, int(rng.integers(0, 128)), int(rng.integers(0, BEAT)), sizes, [1], 100, rng)
        index += 1
    print(f"{index} cases")


if __name__ == "__main__":
    main()
