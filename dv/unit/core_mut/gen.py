#!/usr/bin/env python3
"""Code blocks and expected results for the decoding-core reset testbench."""

import importlib.util
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]

# Block building and the model's expected lines are shared with the core testbench
_spec = importlib.util.spec_from_file_location("core_gen", ROOT / "dv" / "unit" / "core" / "gen.py")
core_gen = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(core_gen)

ROUNDS = 6


def write_block(out, index, block, lanes, fold_max, manifest):
    fold, rows = block.words(lanes, fold_max)
    with open(out / f"app_{index}.hex", "w") as handle:
        for _, word in rows:
            handle.write(f"{word}\n")
    outcome = block.decode()
    (out / f"exp_{index}.txt").write_text("\n".join(core_gen.expected_lines(outcome)) + "\n")
    manifest.append(f"{index} {int(block.graph == 2)} {block.zc} {fold - 1} {block.layers} {block.iter_cap} {block.kp} "
                    f"{block.filler} {block.code_blocks} {int(block.crc24b)} {int(block.tbcrc24)} {len(rows)} "
                    f"{int(outcome[0].terminated)}")
    return outcome[0]


def capped(rng, graph, zc, cap):
    """A low-SNR block that the model runs to its cap with rows still unsatisfied."""
    info = 22 if graph == 1 else 10
    for _ in range(200):
        block = core_gen.Block(rng, graph, zc, int(rng.integers(1, 3)), int(zc * info * rng.uniform(1.2, 1.6)) + 8,
                               float(rng.uniform(-1.0, 0.5)), cap)
        result, _ = block.decode()
        if not result.terminated and result.weight not in (0, 0xFFFF):
            return block
    raise RuntimeError(f"no capped BG{graph} Zc {zc} block found")


def main():
    out = pathlib.Path(sys.argv[1])
    build = core_gen.BUILDS[sys.argv[2]]
    out.mkdir(parents=True, exist_ok=True)
    lanes, fold_max, contexts = build["lanes"], build["fold_max"], build["contexts"]
    rng = np.random.default_rng(20261230)
    index = 0

    def add(block, target):
        nonlocal index
        write_block(out, index, block, lanes, fold_max, target)
        index += 1

    # Traffic in flight at each reset: blocks that reach their cap with every row
    # unsatisfied (all-zero LLRs) or some, so every read-only pass has a weight
    before = []
    sizes = ((1, 36), (2, 52), (1, 64), (2, 120), (1, 104), (2, 96))
    for round_index in range(ROUNDS):
        for slot in range(contexts):
            graph, zc = sizes[(round_index + slot) % len(sizes)]
            if slot % 2 == 0:
                info = 22 if graph == 1 else 10
                add(core_gen.Block(rng, graph, zc, 2, zc * (info + 8), 0.0, int(rng.integers(1, 3)), llr_mode="zero"), before)
            else:
                add(capped(rng, graph, zc, int(rng.integers(1, 3))), before)

    # After each reset: a capped block for the context named by the engine's last
    # pass, and one block of normal traffic for each other context
    after = []
    for round_index in range(ROUNDS):
        graph, zc = sizes[(round_index + 3) % len(sizes)]
        add(capped(rng, graph, zc, int(rng.integers(2, 4))), after)
        for _ in range(contexts - 1):
            graph, zc = sizes[int(rng.integers(0, len(sizes)))]
            info = 22 if graph == 1 else 10
            add(core_gen.Block(rng, graph, zc, int(rng.integers(1, 3)), int(zc * info * rng.uniform(1.2, 1.6)) + 8,
                               float(rng.uniform(2.0, 6.0)), 6), after)

    (out / "before.txt").write_text(f"{len(before)}\n" + "\n".join(before) + "\n")
    (out / "after.txt").write_text(f"{len(after)}\n" + "\n".join(after) + "\n")
    print(f"rounds {ROUNDS}, {len(before)} blocks before the resets, {len(after)} after")
    return 0


if __name__ == "__main__":
    sys.exit(main())
