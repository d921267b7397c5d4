"""Transmitter side for tests: py3gpp CRC, LDPC encoding and rate matching."""

import dataclasses
import functools

import numpy as np
from py3gpp import nrCRCEncode
from py3gpp.nrLDPCEncode import _encode, _gen_submat
from py3gpp.nrRateMatchLDPC import _rateMatch

from . import basegraph, load, uci


@functools.lru_cache(maxsize=16)
def _submatrices(graph, zc):
    matrix = basegraph.base_matrix(graph, basegraph.set_index(zc)).astype(float)
    return _gen_submat(matrix, basegraph.SHAPE[graph]["info"], zc, graph)


def encode(message, graph, zc):
    """Full codeword (punctured columns included) of K message bits, filler given as -1."""
    # py3gpp's nrLDPCEncode picks the set index from K and a reduced Kb, which is
    # wrong for BG2 at Zc of 64 and below, so we call its encoder core directly.
    bits = np.where(np.asarray(message) < 0, 0, message).astype(np.int64)
    codeword = np.asarray(_encode(bits, *_submatrices(graph, zc))).reshape(-1).astype(np.int8)
    filler = np.asarray(message) < 0
    codeword[: len(filler)][filler] = -1
    return codeword


def rate_match(codeword, shape, rv, e, qm):
    """Rate-matched, interleaved bits of one code block (NR Multiplexing and channel coding, section 5.4.2)."""
    buffer = np.asarray(codeword[2 * shape.zc: 2 * shape.zc + shape.ncb])
    return np.asarray(_rateMatch(buffer, e, load.k0(shape.graph, rv, shape.ncb, shape.zc), shape.ncb, qm)).astype(np.int8)


@dataclasses.dataclass
class TransportBlock:
    bits: np.ndarray
    payloads: list
    codewords: list


def transport_block(rng, graph, zc, kp, code_blocks, tbcrc24):
    """Random transport block, its per-CB payloads (TB CRC included) and codewords."""
    payload_bits = kp - 24 * (code_blocks > 1)
    crc_bits = 24 if tbcrc24 else 16
    bits = rng.integers(0, 2, code_blocks * payload_bits - crc_bits)
    with_crc = nrCRCEncode(bits, "24A" if tbcrc24 else "16").reshape(-1)
    filler = basegraph.SHAPE[graph]["info"] * zc - kp
    payloads, codewords = [], []
    for index in range(code_blocks):
        payload = with_crc[index * payload_bits: (index + 1) * payload_bits]
        block = nrCRCEncode(payload, "24B").reshape(-1) if code_blocks > 1 else payload
        message = np.concatenate([block, -np.ones(filler, dtype=np.int64)])
        payloads.append(payload.astype(np.uint8))
        codewords.append(encode(message, graph, zc))
    return TransportBlock(bits.astype(np.uint8), payloads, codewords)


def llrs(rng, bits, amplitude, sigma):
    """8-bit LLRs of bits over an AWGN channel (positive means 0)."""
    clean = np.where(np.asarray(bits) == 0, amplitude, -amplitude).astype(float)
    noisy = clean + rng.normal(0.0, sigma, len(clean)) if sigma else clean
    return np.clip(np.round(noisy), -128, 127).astype(np.int8)


@dataclasses.dataclass
class UciGrid:
    """Grid LLR bytes, and for each byte of the UCI output area its coded bit and the grid byte that carries it
    (-1 for a CSI part 2 bit that HARQ-ACK punctured)."""
    llrs: bytes
    uci_bits: np.ndarray
    sources: np.ndarray


def uci_grid(rng, desc, record, codewords, amplitude=10.0, sigma=0.0):
    """A PUSCH grid as the demapper writes it: the job's rate-matched code blocks and random UCI coded bits placed
    by the record (NR Multiplexing and channel coding, section 6.2.7), Q LLRs to an RE."""
    q = desc.layers * desc.qm
    shape = load.CodeShape(desc.graph, desc.zc, desc.kp, desc.ncb)
    blocks = [rate_match(codeword, shape, desc.rv, desc.e_of(index), desc.qm)
              for index, codeword in enumerate(codewords)]
    counts = {uci.ACK: sum(record.harq_res(hop) for hop in range(2)), uci.CSI1: sum(record.csi1),
              uci.CSI2: sum(record.csi2)}
    coded = {name: rng.integers(0, 2, q * count).astype(np.int8) for name, count in counts.items()}
    grid, _, owner = uci._placement(record)
    ack_class = "A" if record.small_ack else "R"

    # Each class's coded bits fill its REs in output order: its hop-0 count, then its hop-1 count
    places = {name: [] for name in counts}
    offset = 0
    for symbol, row in enumerate(grid):
        for re, label in enumerate(row):
            hops = owner.get((symbol, re), {})
            if label in uci.ACK_LABELS:
                places[uci.ACK].append((hops[ack_class], offset))
            if label in uci.CSI2_LABELS:
                places[uci.CSI2].append((hops["2"], offset))
            if label == uci.CSI1:
                places[uci.CSI1].append((hops["1"], offset))
            offset += q
    flat = [label for row in grid for label in row]
    bits_at = {}
    sources = {name: [] for name in counts}
    for name, spots in places.items():
        for index, (_, start) in enumerate(sorted(spots)):
            if name == uci.CSI2 and flat[start // q] == uci.ACK_ON_CSI2:
                sources[name] += [-1] * q
                continue
            bits_at[start] = coded[name][index * q:(index + 1) * q]
            sources[name] += range(start, start + q)

    sent = []
    block, used = 0, 0
    offset = 0
    for row in grid:
        for label in row:
            # A UL-SCH RE under HARQ-ACK still uses up its Q bits of the code block
            if label in uci.BLOCK_LABELS:
                while used == len(blocks[block]):
                    block, used = block + 1, 0
                bits = blocks[block][used:used + q]
                used += q
            if label != uci.ULSCH:
                bits = bits_at[offset]
            sent.append(bits)
            offset += q

    if block != len(blocks) - 1 or used != len(blocks[-1]):
        raise ValueError("the code blocks do not fill the grid's UL-SCH REs")
    grid_bits = np.concatenate(sent) if sent else np.zeros(0, np.int8)
    values = np.clip(llrs(rng, grid_bits, amplitude, sigma).astype(np.int16), -127, 127).astype(np.int8)
    order = (uci.ACK, uci.CSI1, uci.CSI2)
    return UciGrid(values.tobytes(), np.concatenate([coded[name] for name in order]),
                   np.array([source for name in order for source in sources[name]], dtype=np.int64))
