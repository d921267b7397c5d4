"""Layered offset min-sum decoder, bit-exact to the engine."""

import dataclasses
import functools

import numpy as np

from . import basegraph, crc

APP_MAX = 127
CN_MAG_MAX = 31
CN_OFFSET = 1
WEIGHT_NONE = 0xFFFF


@dataclasses.dataclass
class LayerTrace:
    iteration: int
    layer: int
    weight: int
    decisions_changed: bool
    run: int


@dataclasses.dataclass
class DecodeResult:
    terminated: bool
    aborted: bool
    iterations: int
    weight: int
    app: np.ndarray
    trace: list

    def hard_bits(self):
        """Hard decision of every codeword bit (1 where APP < 0)."""
        return (self.app < 0).astype(np.uint8).reshape(-1)


@functools.lru_cache(maxsize=None)
def _gather_index(graph, zc):
    """Per row: flat APP index of each rotated read, shape (degree, zc)."""
    lanes = np.arange(zc)
    tables = []
    for columns, shifts in basegraph.layer_edges(graph, zc):
        tables.append(columns[:, None] * zc + (lanes[None, :] + shifts[:, None]) % zc)
    return tuple(tables)


def _read_weight(values):
    """Unsatisfied rows of one layer: odd parity or any APP exactly zero."""
    parity = np.bitwise_xor.reduce(values < 0, axis=0)
    return int(np.count_nonzero(parity | np.any(values == 0, axis=0)))


def _check_update(values, old):
    """One layer's min-sum update: returns new check messages and new APP values."""
    v2c = np.clip(values - old, -APP_MAX, APP_MAX)
    magnitude = np.minimum(np.abs(v2c), CN_MAG_MAX)
    lanes = np.arange(v2c.shape[1])

    position = np.argmin(magnitude, axis=0)
    min1 = magnitude[position, lanes]
    rest = magnitude.copy()
    rest[position, lanes] = CN_MAG_MAX + 1
    min2 = rest.min(axis=0)

    negative = v2c < 0
    row_sign = np.bitwise_xor.reduce(negative, axis=0)
    chosen = np.where(np.arange(v2c.shape[0])[:, None] == position[None, :], min2, min1)
    size = np.maximum(chosen - CN_OFFSET, 0)
    c2v = np.where(negative ^ row_sign, -size, size)
    return c2v, np.clip(v2c + c2v, -APP_MAX, APP_MAX)


def decode(app, graph, zc, layers, iter_cap, abort_after=None):
    """Decode one code block from its initial APP values; abort_after counts layer boundaries."""
    app = np.array(app, dtype=np.int16).reshape(-1)
    gather = _gather_index(graph, zc)[:layers]
    messages = [np.zeros(index.shape, dtype=np.int16) for index in gather]
    layer_weights = [None] * layers
    last_full = None
    run = 0
    boundaries = 0
    trace = []

    for iteration in range(1, iter_cap + 1):
        for layer in range(layers):
            if abort_after is not None and boundaries >= abort_after:
                return DecodeResult(False, True, iteration - (layer == 0), _full_or_none(last_full), _shape(app, zc), trace)
            index = gather[layer]
            values = app[index]
            weight = _read_weight(values)
            messages[layer], updated = _check_update(values, messages[layer])
            changed = bool(np.any((values < 0) != (updated < 0)))
            app[index] = updated
            boundaries += 1
            layer_weights[layer] = weight
            run = run + 1 if weight == 0 and not changed else 0
            trace.append(LayerTrace(iteration, layer, weight, changed, run))
            if run >= layers:
                return DecodeResult(True, False, iteration, 0, _shape(app, zc), trace)
        last_full = sum(layer_weights)

    # Read-only pass at the cap
    total = 0
    for layer in range(layers):
        if abort_after is not None and boundaries >= abort_after:
            return DecodeResult(False, True, iter_cap, _full_or_none(last_full), _shape(app, zc), trace)
        total += _read_weight(app[gather[layer]])
        boundaries += 1
    return DecodeResult(False, False, iter_cap, total, _shape(app, zc), trace)


def _full_or_none(weight):
    return WEIGHT_NONE if weight is None else weight


def _shape(app, zc):
    return app.reshape(-1, zc)


@dataclasses.dataclass
class CodeBlockResult:
    passed: bool
    crc24b_ok: bool
    iterations: int
    weight: int
    aborted: bool
    payload: np.ndarray
    partial_crc: int


def finish(result, kp, code_blocks, tbcrc24):
    """Pass flag, CRC24B check, payload bits and partial TB CRC of a decoded code block."""
    bits = result.hard_bits()[:kp]
    crc24b_ok = code_blocks > 1 and crc.check(bits, "24B")
    payload = bits[: kp - 24] if code_blocks > 1 else bits
    partial = crc.crc(payload, "24A" if tbcrc24 else "16")
    syndrome_ok = result.terminated or (not result.aborted and result.weight == 0)
    passed = syndrome_ok and (code_blocks == 1 or crc24b_ok) and not result.aborted
    return CodeBlockResult(passed, crc24b_ok, result.iterations, result.weight, result.aborted, payload, partial)
