#!/usr/bin/env python3
"""Check rtl/ly_bg_pkg.sv against py3gpp's LDPC encoder (H * c = 0) and against its generator."""

import argparse
import importlib
import pathlib
import re
import subprocess
import sys
import tempfile

import numpy as np
from py3gpp import nrLDPCEncode

SETS = 8
SET_BASE = [2, 3, 5, 7, 9, 11, 13, 15]
ZC_MAX = 384
GRAPHS = {1: {"rows": 46, "cols": 68, "info": 22}, 2: {"rows": 42, "cols": 52, "info": 10}}
MESSAGES = 3
COL_W = 7
ZC_W = 9


class CheckError(Exception):
    pass


def evaluate(expression, names):
    expression = expression.strip()
    if re.fullmatch(r"\d+", expression):
        return int(expression)
    match = re.fullmatch(r"\$clog2\(\s*(\w+)\s*\+\s*1\s*\)", expression)
    if match and match.group(1) in names:
        return (names[match.group(1)]).bit_length()
    raise CheckError(f"unparsed expression {expression}")


def parse_package(path):
    text = path.read_text()
    lines = text.splitlines()
    if not lines or "generated" not in lines[0].lower() or "gen_bg_pkg.py" not in lines[0]:
        raise CheckError("first line does not name the generator")

    scalars = {}
    for name, expression in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
        scalars[name] = evaluate(expression, scalars)

    arrays = {}
    pattern = r"localparam\s+logic\s*\[[^\]]*\]\s*(\w+)\s*((?:\[[^\]]*\])+)\s*=\s*'\{(.*?)\};"
    for name, dims, body in re.findall(pattern, text, flags=re.S):
        groups = re.findall(r"'\{([^{}]*)\}", body)
        if not groups:
            groups = [body]
        values = []
        for group in groups:
            items = [item.strip() for item in group.split(",")]
            if not all(re.fullmatch(r"\d+", item) for item in items):
                raise CheckError(f"{name}: unparsed element in {items[:4]}")
            values.append([int(item) for item in items])
        arrays[name] = (dims, values)

    declared = len(re.findall(r"\blocalparam\b", text))
    if declared != len(scalars) + len(arrays):
        raise CheckError(f"parsed {len(scalars) + len(arrays)} of {declared} localparams")
    return scalars, arrays


def graph_from_package(scalars, arrays, graph):
    shape = GRAPHS[graph]
    name = f"BG{graph}"
    edges = scalars.get(f"{name}_EDGES")
    if edges is None:
        raise CheckError(f"{name}_EDGES missing")
    try:
        row_start = arrays[f"{name}_ROW_START"][1]
        col = arrays[f"{name}_COL"][1]
        shift = arrays[f"{name}_SHIFT"][1]
    except KeyError as missing:
        raise CheckError(f"array {missing} missing") from None

    widths = {"ROW_START": scalars.get("BG_EDGE_W", 0), "COL": COL_W, "SHIFT": ZC_W}
    for field, width in widths.items():
        dims = arrays[f"{name}_{field}"][0]
        largest = max(max(values) for values in arrays[f"{name}_{field}"][1])
        if largest >= 1 << width:
            raise CheckError(f"{name}_{field}: {largest} does not fit {width} bits")
        if field != "SHIFT" and not re.fullmatch(r"\[\s*\w+\s*\]", dims):
            raise CheckError(f"{name}_{field}: unexpected dimensions {dims}")

    if len(row_start) != 1 or len(row_start[0]) != shape["rows"] + 1:
        raise CheckError(f"{name}_ROW_START has the wrong length")
    if len(col) != 1 or len(col[0]) != edges:
        raise CheckError(f"{name}_COL has the wrong length")
    if len(shift) != SETS or any(len(values) != edges for values in shift):
        raise CheckError(f"{name}_SHIFT has the wrong shape")
    return edges, row_start[0], col[0], shift


def base_matrix(row_start, col, shift_values, graph, strict=True):
    shape = GRAPHS[graph]
    if strict and (row_start[0] != 0 or row_start[-1] != len(col)):
        raise CheckError(f"BG{graph}: row starts do not span the edges")
    matrix = -np.ones((shape["rows"], shape["cols"]), dtype=int)
    for row in range(shape["rows"]):
        first, last = row_start[row], row_start[row + 1]
        if last < first:
            raise CheckError(f"BG{graph} row {row}: row starts decrease")
        columns = col[first:last]
        if strict and len(set(columns)) != len(columns):
            raise CheckError(f"BG{graph} row {row}: a column appears twice")
        for edge in range(first, last):
            if col[edge] >= shape["cols"]:
                raise CheckError(f"BG{graph} row {row}: column {col[edge]} out of range")
            matrix[row, col[edge]] = shift_values[edge]
    return matrix


def syndrome_weight(matrix, zc, codeword):
    rows, cols = matrix.shape
    blocks = codeword.reshape(cols, zc)
    weight = 0
    for row in range(rows):
        parity = np.zeros(zc, dtype=np.uint8)
        for column in np.nonzero(matrix[row] >= 0)[0]:
            parity ^= np.roll(blocks[column], -(int(matrix[row, column]) % zc))
        weight += int(parity.sum())
    return weight


def lifting_sizes(set_index):
    sizes = []
    zc = SET_BASE[set_index]
    while zc <= ZC_MAX:
        sizes.append(zc)
        zc *= 2
    return sizes


def test_sizes(graph, set_index, rng):
    sizes = lifting_sizes(set_index)
    # py3gpp picks the set index from a reduced K_b when a BG2 block is short,
    # which can differ from the set of Zc, so BG2 is encoded above Zc = 64 only.
    if graph == 2:
        sizes = [zc for zc in sizes if zc > 64]
    chosen = {sizes[0], sizes[-1], sizes[rng.integers(len(sizes))]}
    return sorted(chosen)


def codewords(graph, zc, rng):
    info = GRAPHS[graph]["info"] * zc
    messages = rng.integers(0, 2, size=(info, MESSAGES)).astype(np.int8)
    encoded = np.asarray(nrLDPCEncode(messages, graph)).astype(np.int64)
    full = np.concatenate([messages[:2 * zc].astype(np.int64), encoded], axis=0)
    if full.shape[0] != GRAPHS[graph]["cols"] * zc or np.any((full != 0) & (full != 1)):
        raise CheckError(f"BG{graph} Zc {zc}: unexpected encoder output")
    return [full[:, index].astype(np.uint8) for index in range(MESSAGES)]


def main():
    root = pathlib.Path(__file__).resolve().parents[2]
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("package", type=pathlib.Path, nargs="?", default=root / "rtl" / "ly_bg_pkg.sv")
    parser.add_argument("--seed", type=int, default=5312)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    scalars, arrays = parse_package(args.package)
    encoder = importlib.import_module("py3gpp.nrLDPCEncode")
    checks = 0
    caught = 0

    for graph in GRAPHS:
        edges, row_start, col, shift = graph_from_package(scalars, arrays, graph)

        # Parity checks on encoded words
        for set_index in range(SETS):
            matrix = base_matrix(row_start, col, shift[set_index], graph)
            sizes = test_sizes(graph, set_index, rng)
            for zc in sizes:
                words = codewords(graph, zc, rng)
                for word in words:
                    weight = syndrome_weight(matrix, zc, word)
                    if weight != 0:
                        raise CheckError(f"BG{graph} set {set_index} Zc {zc}: syndrome weight {weight}")
                    checks += 1

                # Corrupted copies must fail. A Zc of 2 or 3 can miss by chance, so use the largest.
                if zc != max(sizes):
                    print(f"BG{graph} set {set_index} Zc {zc}: {len(words)} codewords, H*c = 0")
                    continue
                edge = int(rng.integers(edges))
                row = int(np.searchsorted(row_start, edge, side="right")) - 1
                bad_shift = list(shift[set_index])
                bad_shift[edge] += 1
                bad_col = list(col)
                used = col[row_start[row]:row_start[row + 1]]
                free = [c for c in range(GRAPHS[graph]["cols"]) if c not in used]
                bad_col[edge] = free[int(rng.integers(len(free)))]
                bad_start = list(row_start)
                bad_start[min(row + 1, len(row_start) - 2)] -= 1
                mutants = {
                    "shift": (row_start, col, bad_shift),
                    "column": (row_start, bad_col, shift[set_index]),
                    "row start": (bad_start, col, shift[set_index]),
                }
                for kind, (starts, columns, shifts) in mutants.items():
                    mutant = base_matrix(starts, columns, shifts, graph, strict=False)
                    if all(syndrome_weight(mutant, zc, word) == 0 for word in words):
                        raise CheckError(f"BG{graph} set {set_index} Zc {zc}: corrupted {kind} at edge {edge} not caught")
                    caught += 1
                print(f"BG{graph} set {set_index} Zc {zc}: {len(words)} codewords, H*c = 0")

        # Edge counts and values as py3gpp holds them
        for set_index in range(SETS):
            reference = encoder._load_basegraph(set_index, graph).astype(int)
            if int((reference >= 0).sum()) != edges:
                raise CheckError(f"BG{graph}: {edges} edges, py3gpp has {int((reference >= 0).sum())}")
            if not np.array_equal(base_matrix(row_start, col, shift[set_index], graph), reference):
                raise CheckError(f"BG{graph} set {set_index}: table differs from py3gpp")

    # The committed table is the generator's current output
    generator = root / "dv" / "tools" / "gen_bg_pkg.py"
    with tempfile.TemporaryDirectory() as scratch:
        fresh = pathlib.Path(scratch) / "ly_bg_pkg.sv"
        subprocess.run([sys.executable, str(generator), str(fresh)], check=True)
        if fresh.read_text() != args.package.read_text():
            raise CheckError(f"{args.package.name} differs from the output of {generator.name}")

    print(f"{checks} codewords checked, {caught} corrupted tables caught, table matches its generator")
    print("PASS")


if __name__ == "__main__":
    try:
        main()
    except CheckError as error:
        print(f"FAIL: {error}")
        sys.exit(1)
