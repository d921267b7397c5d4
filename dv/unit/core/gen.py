#!/usr/bin/env python3
"""Code blocks, initial APP words and expected results for the decoding-core testbench."""

import json
import pathlib
import sys

import numpy as np
from py3gpp.nrLDPCEncode import _encode_thangaraj, nrLDPCEncode

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from lymodel import basegraph, crc, decoder, load  # noqa: E402

BUILDS = {"large": {"lanes": 384, "contexts": 4, "fold_max": 1}, "small": {"lanes": 96, "contexts": 2, "fold_max": 4}}
KIND_NORMAL = 0
KIND_ABORT = 1
KIND_EVICT = 2
KIND_FIRST = 3
KIND_CAP_FLIP = 4
KIND_ABORT_FIRST = 5
LLR_STEP = 4.0
SHORT_SNR_DB = 2.5

# Utilization table: E in columns of Zc, lowest and highest rate of each graph
TABLE_SIZES = (384, 96, 16)
TABLE_COLUMNS = {1: (66, 24), 2: (50, 15)}
TABLE_BLOCKS = 4
# First SNR step tried for (graph, Zc, E in columns)
TABLE_SNR_START = {
    (1, 384, 66): 9.5, (1, 384, 24): 8.5, (1, 96, 66): 2.5, (1, 96, 24): 8.0, (1, 16, 66): 2.0, (1, 16, 24): 7.5,
    (2, 384, 50): 0.0, (2, 384, 15): 7.0, (2, 96, 50): 0.0, (2, 96, 15): 5.0, (2, 16, 50): 0.0, (2, 16, 15): 5.0,
}


def fold_of(zc, lanes):
    if zc <= lanes:
        return 1
    if zc <= 2 * lanes:
        return 2
    if zc <= 3 * lanes and basegraph.set_index(zc) in (1, 4, 7):
        return 3
    return 4


def encode(graph, zc, info):
    """Full codeword (punctured columns included) through py3gpp, checked against H."""
    columns = basegraph.SHAPE[graph]["cols"]
    codeword = None
    try:
        coded = nrLDPCEncode(info.reshape(-1, 1).astype(np.int8), graph)[:, 0]
        codeword = np.concatenate([info[: 2 * zc], coded]).astype(np.uint8)
    except ValueError:
        pass
    if codeword is None or basegraph.syndrome(graph, zc, codeword).any():
        # nrLDPCEncode picks the wrong set index for BG2 below K = 640, so we
        # call its encoder core with the matrix of the right set instead
        matrix = basegraph.base_matrix(graph, basegraph.set_index(zc)).astype(float)
        codeword = np.asarray(_encode_thangaraj(matrix, zc, info), dtype=np.uint8)[: columns * zc]
    if basegraph.syndrome(graph, zc, codeword).any():
        raise RuntimeError(f"encoder gave no codeword for BG{graph} Zc {zc}")
    return codeword


def crc_bits(bits, name):
    length = crc.GENERATORS[name][0]
    value = crc.crc(bits, name)
    return np.array([(value >> (length - 1 - i)) & 1 for i in range(length)], dtype=np.uint8)


class Block:
    """One code block: its load image and the model's decode of it."""

    def __init__(self, rng, graph, zc, code_blocks, e, snr_db, iter_cap, llr_mode="awgn", tbcrc24=True, filler=None, punctured_zero=False):
        info_cols = basegraph.SHAPE[graph]["info"]
        k = info_cols * zc
        if k < 40:
            code_blocks = 1
        crc24b = code_blocks > 1
        filler_max = k - 24 * crc24b - 8
        if filler is None:
            filler = int(rng.integers(0, min(filler_max, 3 * zc) // 8 + 1)) * 8
        kp = k - filler
        kp -= kp % 8
        filler = k - kp
        payload = rng.integers(0, 2, kp - 24 * crc24b).astype(np.uint8)
        if punctured_zero:
            # Punctured columns then keep their hard decisions when first written
            payload[: 2 * zc] = 0
        bits = np.concatenate([payload, crc_bits(payload, "24B")]) if crc24b else payload
        info = np.concatenate([bits, np.zeros(filler, dtype=np.uint8)])
        codeword = encode(graph, zc, info)

        full = basegraph.SHAPE[graph]["cols"] - 2
        ncb = full * zc
        shape = load.CodeShape(graph, zc, kp, ncb)
        positions = load.positions(shape, 0, e)
        sent = codeword[2 * zc + positions]
        if llr_mode == "awgn":
            sigma = 10 ** (-snr_db / 20)
            received = (1 - 2 * sent.astype(float)) + sigma * rng.standard_normal(e)
            llr = np.clip(np.round(2 * received / sigma**2 * LLR_STEP), -127, 127)
        elif llr_mode == "zero":
            llr = np.zeros(e)
        elif llr_mode == "wrong":
            llr = np.where(sent == 0, -127, 127)
        else:
            llr = np.where(sent == 0, 127, -127)
        channel = load.scale(llr.astype(np.int8), 0)
        staged = load.stage(shape, 0, channel, 1)
        self.l_new = load.fill_end(shape, 0, e)
        self.layers = load.layer_count(graph, zc, self.l_new)
        buffer = load.combine(np.zeros(ncb, dtype=np.int8), staged, 0, self.l_new)
        self.app = load.app_columns(shape, buffer, self.l_new, self.layers)
        self.graph, self.zc, self.kp, self.filler = graph, zc, kp, filler
        self.code_blocks, self.crc24b, self.tbcrc24, self.iter_cap = code_blocks, crc24b, tbcrc24, iter_cap
        self.columns = info_cols + self.layers

    @classmethod
    def from_file(cls, path):
        """A block given by its initial APP values, as stored with a model-found case."""
        case = json.loads(path.read_text())
        block = cls.__new__(cls)
        block.graph, block.zc, block.kp, block.filler = case["graph"], case["zc"], case["kp"], case["filler"]
        block.layers, block.iter_cap, block.tbcrc24 = case["layers"], case["iter_cap"], bool(case["tbcrc24"])
        block.code_blocks, block.crc24b = 1, False
        block.l_new = case["l_new"]
        block.app = np.array([int(value) for value in case["app"].split()], dtype=np.int16)
        block.columns = basegraph.SHAPE[block.graph]["info"] + block.layers
        block.expected = case["expected"]
        return block

    def decode(self, abort_after=None):
        result = decoder.decode(self.app, self.graph, self.zc, self.layers, self.iter_cap, abort_after)
        return result, decoder.finish(result, self.kp, self.code_blocks, self.tbcrc24)

    def words(self, lanes, fold_max):
        """(address, hex word) of every APP word the loader writes."""
        fold = fold_of(self.zc, lanes)
        lanes_used = self.zc // fold
        rows = []
        app = self.app.reshape(-1, self.zc)
        for column in range(self.columns):
            for part in range(fold):
                values = np.zeros(lanes, dtype=np.int64)
                values[:lanes_used] = app[column, part::fold]
                word = 0
                for lane in range(lanes - 1, -1, -1):
                    word = (word << 8) | (int(values[lane]) & 0xFF)
                rows.append((column * fold_max + part, f"{word:0{lanes * 2}x}"))
        return fold, rows


def expected_lines(outcome):
    final = outcome[1]
    payload = np.asarray(final.payload, dtype=np.uint8)
    data = np.packbits(payload).tolist()
    error = 0x20 if final.aborted else 0
    # A block with no iteration reports no CRC24B result
    crc24b_ok = final.crc24b_ok and final.iterations > 0
    head = f"{int(final.passed)} {int(crc24b_ok)} {final.iterations} {final.weight} {error} {final.partial_crc} {len(data)}"
    return [head] + [f"{byte:02x}" for byte in data]


def write_case(out, index, block, kind, trigger, lanes, fold_max, manifest):
    fold, rows = block.words(lanes, fold_max)
    with open(out / f"app_{index}.hex", "w") as handle:
        for _, word in rows:
            handle.write(f"{word}\n")
    normal = block.decode()
    (out / f"exp_{index}.txt").write_text("\n".join(expected_lines(normal)) + "\n")
    layers_run = len(normal[0].trace)
    if not normal[0].terminated:
        layers_run += block.layers
    if kind in (KIND_ABORT, KIND_ABORT_FIRST):
        for stop in range(max(trigger - 1, 0), trigger + 10):
            outcome = block.decode(abort_after=stop)
            (out / f"exp_{index}_{stop}.txt").write_text("\n".join(expected_lines(outcome)) + "\n")
    manifest.append(
        f"{index} {int(block.graph == 2)} {block.zc} {fold - 1} {block.layers} {block.iter_cap} {block.kp} {block.filler} "
        f"{block.code_blocks} {int(block.crc24b)} {int(block.tbcrc24)} {kind} {trigger} {len(rows)} {layers_run}"
    )
    return normal


def find_late_flip(rng, graph, zc):
    """A cap stop whose last iteration flips a decision in a layer that was satisfied when read.

    A block whose whole last iteration reads satisfied is preferred, but it is rare
    with these sizes, so the search settles for the first block of the weaker kind
    once it has tried a few hundred.
    """
    fallback = None
    for attempt in range(1500):
        block = Block(rng, graph, zc, 1, int(zc * rng.integers(14, 30)), float(rng.uniform(-1.0, 2.0)), int(rng.integers(2, 6)))
        result, _ = block.decode()
        if result.terminated:
            continue
        last = [t for t in result.trace if t.iteration == block.iter_cap]
        if not any(t.weight == 0 and t.decisions_changed for t in last):
            continue
        if all(t.weight == 0 for t in last):
            return block, True
        if fallback is None:
            fallback = block
        if attempt >= 300:
            break
    return fallback, False


def main():
    out = pathlib.Path(sys.argv[1])
    build = BUILDS[sys.argv[2]]
    out.mkdir(parents=True, exist_ok=True)
    lanes, fold_max, contexts = build["lanes"], build["fold_max"], build["contexts"]
    rng = np.random.default_rng(20261220)
    manifest = []

    # Circulants per row of each graph, for the layer cost check
    sizes_text = ""
    for graph in (1, 2):
        degrees = [int(np.count_nonzero(row >= 0)) for row in basegraph.base_matrix(graph, 0)]
        sizes_text += f"{len(degrees)} " + " ".join(str(degree) for degree in degrees) + "\n"
    (out / "row_sizes.txt").write_text(sizes_text)

    index = 0

    def add(block, kind=KIND_NORMAL, trigger=0, target=manifest):
        nonlocal index
        write_case(out, index, block, kind, trigger, lanes, fold_max, target)
        index += 1

    # Every fold size and a spread of lifting sizes on both graphs
    sizes = (2, 3, 5, 15, 36, 64, 96, 104, 192, 208, 240, 288, 384)
    for zc in sizes:
        for graph in (1, 2):
            info = basegraph.SHAPE[graph]["info"]
            e = int(zc * info * rng.uniform(1.15, 1.6)) + 8
            add(Block(rng, graph, zc, int(rng.integers(1, 3)), e, float(rng.uniform(2.0, 6.0)), 8, tbcrc24=bool(rng.integers(0, 2))))

    # SNR sweep at one size per graph
    for snr in (0.5, 1.5, 2.5, 4.0, 8.0):
        add(Block(rng, 1, 64, 2, 64 * 27, snr, 6))
        add(Block(rng, 2, 52, 1, 52 * 14, snr, 6, tbcrc24=False))

    # All-zero and saturated wrong-sign LLRs fail at the cap, clean LLRs stop early
    add(Block(rng, 1, 36, 2, 36 * 30, 0.0, 4, llr_mode="zero"))
    add(Block(rng, 2, 104, 1, 104 * 16, 0.0, 3, llr_mode="wrong"))
    add(Block(rng, 1, 208, 2, 208 * 25, 0.0, 8, llr_mode="clean"))
    add(Block(rng, 2, 7, 1, 7 * 30, 0.0, 8, llr_mode="clean"))

    flip, whole = find_late_flip(rng, 2, 10)
    if flip is None:
        print("FAIL no block found whose last capped iteration flips a decision")
        return 1
    print("late flip block: " + ("every layer of the last iteration satisfied" if whole else "a satisfied layer of the last iteration flips"))
    add(flip)

    # The stored cap case: every layer of the last iteration is satisfied when
    # read and the last write-back flips a decision, so the block must fail
    capped = Block.from_file(ROOT / "dv" / "tests" / "cases" / "ldpc_cap_flip.json")
    result, _ = capped.decode()
    last = [t for t in result.trace if t.iteration == capped.iter_cap]
    if result.terminated or not all(t.weight == 0 for t in last) or not last[-1].decisions_changed:
        print("FAIL the stored cap case no longer flips a decision in its last write-back")
        return 1
    if (result.iterations, result.weight) != (capped.expected["iterations"], capped.expected["weight"]):
        print("FAIL the stored cap case disagrees with its recorded outcome")
        return 1
    add(capped, KIND_CAP_FLIP)

    # Early termination at the first layer the rule allows. Layers 0 to 2 of the
    # first iteration always read a zero punctured value, so the earliest run
    # starts at layer 3 and ends at layer 2 of the second iteration. E fills
    # whole columns, so no row reads a zero beyond the fill length.
    for graph, zc, e in ((2, 16, 16 * 14), (1, 384, 384 * 25), (2, 104, 104 * 20), (1, 36, 36 * 40)):
        block = Block(rng, graph, zc, 2, e, 0.0, 8, llr_mode="clean", filler=0, punctured_zero=True)
        result, _ = block.decode()
        if not result.terminated or result.iterations != 2 or len(result.trace) != block.layers + 3:
            print(f"FAIL BG{graph} Zc {zc} does not terminate at the first possible layer in the model")
            return 1
        add(block, KIND_FIRST)

    # Deadline aborts and evictions at several points of a layer
    for zc, graph, trigger in ((48, 1, 3), (120, 2, 6), (384, 1, 9), (20, 2, 1), (96, 1, 14)):
        add(Block(rng, graph, zc, 2, zc * (30 if graph == 1 else 16), 1.0, 6), KIND_ABORT, trigger)
    for zc, graph, trigger in ((64, 2, 2), (160, 1, 5), (384, 1, 3)):
        add(Block(rng, graph, zc, 1, zc * (28 if graph == 1 else 14), 2.0, 8), KIND_EVICT, trigger)

    (out / "cases.txt").write_text(f"{len(manifest)}\n" + "\n".join(manifest) + "\n")

    # Utilization: BG1, Zc 384, E about 9,400, from a generator of its own so that
    # other cases don't change the blocks measured
    util_rng = np.random.default_rng(20261221)
    util = []
    iterations = []
    for _ in range(12 * contexts // 2):
        block = Block(util_rng, 1, 384, 2, 9400, 8.0, 8, filler=0)
        iterations.append(block.decode()[0].iterations)
        add(block, target=util)
    (out / "util.txt").write_text(f"{len(util)}\n" + "\n".join(util) + "\n")
    print(f"cases {len(manifest)}, utilization blocks {len(util)} with {np.mean(iterations):.2f} iterations on average")

    # Utilization of short BG2 layers: Zc 96 at rate 1/3, measured in the small build
    short = []
    if lanes == 96:
        short_iterations = []
        for _ in range(4):
            block = Block(util_rng, 2, 96, 2, 3 * 960, SHORT_SNR_DB, 8, filler=0)
            short_iterations.append(block.decode()[0].iterations)
            add(block, target=short)
        print(f"BG2 Zc 96 rate 1/3 blocks {len(short)} with {np.mean(short_iterations):.2f} iterations on average")
    (out / "util_short.txt").write_text(f"{len(short)}\n" + "\n".join(short) + ("\n" if short else ""))

    # Utilization table: each graph at three lifting sizes and at its lowest and
    # highest rate, four blocks a row, at the lowest SNR step where every block
    # terminates early and the model averages four iterations or fewer
    groups = []
    for graph in (1, 2):
        for zc in TABLE_SIZES:
            for columns in TABLE_COLUMNS[graph]:
                snr = TABLE_SNR_START[(graph, zc, columns)]
                while True:
                    table_rng = np.random.default_rng([20261222, graph, zc, columns, round(snr * 2) + 100])
                    blocks = [Block(table_rng, graph, zc, 2, columns * zc, snr, 8, filler=0) for _ in range(TABLE_BLOCKS)]
                    results = [block.decode()[0] for block in blocks]
                    if all(result.terminated for result in results) and np.mean([result.iterations for result in results]) <= 4:
                        break
                    snr += 0.5
                    if snr > 12:
                        print(f"FAIL no SNR step decodes BG{graph} Zc {zc} with E = {columns} Zc")
                        return 1
                rows = []
                for block in blocks:
                    add(block, target=rows)
                rate = basegraph.SHAPE[graph]["info"] / columns
                groups.append(f"{graph} {zc} {round(rate * 1000)} {len(rows)}\n" + "\n".join(rows))
                print(f"table BG{graph} Zc {zc} rate {rate:.3f}: SNR {snr:.1f} dB, {np.mean([r.iterations for r in results]):.2f} iterations")
    (out / "util_table.txt").write_text(f"{len(groups)}\n" + "\n".join(groups) + "\n")

    # Context switch as a syndrome reaches zero: a block that terminates at the
    # first possible layer beside one in the read-only pass after its only iteration
    pair_rng = np.random.default_rng(20261223)
    pair = []
    first = Block(pair_rng, 2, 16, 1, 16 * 14, 0.0, 8, llr_mode="clean", filler=0, punctured_zero=True)
    result, _ = first.decode()
    if not result.terminated or result.iterations != 2 or len(result.trace) != first.layers + 3:
        print("FAIL the zero-switch block does not terminate at the first possible layer in the model")
        return 1
    add(first, KIND_FIRST, target=pair)
    add(Block(pair_rng, 2, 16, 1, 16 * 50, 0.0, 1, llr_mode="zero"), target=pair)
    (out / "zero_switch.txt").write_text(f"{len(pair)}\n" + "\n".join(pair) + "\n")

    # Engine share: the held block and the free block
    hold_rng = np.random.default_rng(20261224)
    held = []
    for _ in range(2):
        add(Block(hold_rng, 1, 96, 2, 96 * 40, 1.5, 8, filler=0), target=held)
    (out / "hold.txt").write_text(f"{len(held)}\n" + "\n".join(held) + "\n")

    # Three layers in flight: BG2 blocks, whose last rows are short and often
    # share a column only with the row three before, beside BG1 blocks, whose
    # long rows back up the write-back. All run to their cap.
    deep_rng = np.random.default_rng(20261225)
    deep = []
    for graph, columns in ((2, 50), (1, 66), (2, 46), (1, 60), (2, 50), (1, 52), (2, 42), (1, 66))[: 2 * contexts]:
        add(Block(deep_rng, graph, 96, 2, columns * 96, -3.0, 8, filler=0), target=deep)
    (out / "deep.txt").write_text(f"{len(deep)}\n" + "\n".join(deep) + "\n")

    # Deadline stop before the first layer: a long block keeps the engine busy
    # while the stopped block waits for its first turn
    first_rng = np.random.default_rng(20261225)
    early = []
    add(Block(first_rng, 1, 96, 2, 96 * 40, 1.5, 8, filler=0), target=early)
    add(Block(first_rng, 2, 52, 2, 52 * 16, 1.0, 6), KIND_ABORT_FIRST, 0, target=early)
    (out / "abort_first.txt").write_text(f"{len(early)}\n" + "\n".join(early) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
