"""Decoder against a per-row reference, the encoder and the cases named in the design review."""

import json
import pathlib
import sys
import unittest

import numpy as np
from py3gpp import nrLDPCEncode

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from lymodel import basegraph, decoder, load, transmit  # noqa: E402
import find_cap_flip  # noqa: E402


def reference_decode(app, graph, zc, layers, iter_cap):
    """Plain per-row layered offset min-sum; returns (terminated, iterations, weight, app, read weights)."""
    app = [int(v) for v in app]
    edges = basegraph.layer_edges(graph, zc)[:layers]
    messages = {}
    run = 0
    weights = []

    def row_values(layer, row):
        columns, shifts = edges[layer]
        return [c * zc + (row + int(s)) % zc for c, s in zip(columns, shifts)]

    def unsatisfied(values):
        return sum(v < 0 for v in values) % 2 == 1 or any(v == 0 for v in values)

    for iteration in range(1, iter_cap + 1):
        for layer in range(layers):
            weight = 0
            changed = False
            for row in range(zc):
                where = row_values(layer, row)
                values = [app[i] for i in where]
                weight += unsatisfied(values)
                old = messages.get((layer, row), [0] * len(where))
                v2c = [max(-127, min(127, q - r)) for q, r in zip(values, old)]
                size = [min(abs(v), 31) for v in v2c]
                first = min(size)
                index = size.index(first)
                second = min(size[:index] + size[index + 1:])
                parity = sum(v < 0 for v in v2c) % 2
                new = []
                for edge, v in enumerate(v2c):
                    magnitude = max((second if edge == index else first) - 1, 0)
                    negative = parity ^ (v < 0)
                    new.append(-magnitude if negative else magnitude)
                messages[(layer, row)] = new
                for i, v, r, q in zip(where, v2c, new, values):
                    app[i] = max(-127, min(127, v + r))
                    changed |= (app[i] < 0) != (q < 0)
            weights.append(weight)
            run = run + 1 if weight == 0 and not changed else 0
            if run >= layers:
                return True, iteration, 0, app, weights
    final = sum(unsatisfied([app[i] for i in row_values(layer, row)]) for layer in range(layers) for row in range(zc))
    return False, iter_cap, final, app, weights


def channel_app(rng, graph, zc, sigma, amplitude=12):
    """Initial APP of a random codeword over AWGN, full buffer, no filler."""
    info = basegraph.SHAPE[graph]["info"] * zc
    codeword = transmit.encode(rng.integers(0, 2, info), graph, zc)
    app = load.sat(np.round(np.where(codeword == 0, amplitude, -amplitude) + rng.normal(0, sigma, len(codeword))), 31)
    app[:2 * zc] = 0
    return codeword, app.astype(np.int16)


class ReferenceTest(unittest.TestCase):
    def test_matches_per_row_reference(self):
        rng = np.random.default_rng(31)
        for trial in range(12):
            graph = 1 + trial % 2
            zc = int(rng.choice([2, 3, 5, 6, 7, 9]))
            layers = int(rng.integers(4, basegraph.SHAPE[graph]["rows"] + 1))
            cap = int(rng.integers(1, 6))
            _, app = channel_app(rng, graph, zc, float(rng.uniform(4, 16)))
            app = app[:(basegraph.SHAPE[graph]["info"] + layers) * zc]
            got = decoder.decode(app, graph, zc, layers, cap)
            terminated, iterations, weight, final, weights = reference_decode(app, graph, zc, layers, cap)
            self.assertEqual((got.terminated, got.iterations, got.weight), (terminated, iterations, weight))
            np.testing.assert_array_equal(got.app.reshape(-1), final)
            self.assertEqual([layer.weight for layer in got.trace], weights)

    def test_tie_takes_first_edge_and_min2_equals_min1(self):
        values = np.array([[5], [-3], [3], [9]], dtype=np.int16)
        messages, updated = decoder._check_update(values, np.zeros_like(values))
        np.testing.assert_array_equal(messages.reshape(-1), [-2, 2, -2, -2])
        np.testing.assert_array_equal(updated.reshape(-1), [3, -1, 1, 7])


class BaseGraphTest(unittest.TestCase):
    def test_py3gpp_codewords_satisfy_graph(self):
        rng = np.random.default_rng(30)
        for graph in (1, 2):
            info = basegraph.SHAPE[graph]["info"]
            for zc in basegraph.lifting_sizes():
                # py3gpp's own set choice is wrong for BG2 at Zc of 64 and below
                if graph == 2 and zc <= 64:
                    continue
                message = rng.integers(0, 2, (info * zc, 1))
                codeword = np.concatenate([message[:2 * zc, 0], nrLDPCEncode(message, graph)[:, 0]])
                self.assertFalse(np.any(basegraph.syndrome(graph, zc, codeword)), (graph, zc))
                broken = codeword.copy()
                broken[rng.integers(0, len(codeword))] ^= 1
                self.assertTrue(np.any(basegraph.syndrome(graph, zc, broken)))


class SanityTest(unittest.TestCase):
    def test_high_snr_decodes_to_codeword(self):
        rng = np.random.default_rng(32)
        for graph, zc in ((1, 384), (2, 384), (1, 104), (2, 36), (2, 9)):
            codeword, app = channel_app(rng, graph, zc, 5.0)
            rows = basegraph.SHAPE[graph]["rows"]
            result = decoder.decode(app, graph, zc, rows, 8)
            self.assertTrue(result.terminated, (graph, zc))
            self.assertEqual(result.weight, 0)
            self.assertLessEqual(result.iterations, 8)
            np.testing.assert_array_equal(result.hard_bits(), codeword.astype(np.uint8))

    def test_all_zero_fails_at_cap(self):
        for graph, zc, layers in ((1, 384, 46), (2, 384, 42), (1, 16, 4), (2, 10, 9)):
            app = np.zeros((basegraph.SHAPE[graph]["info"] + layers) * zc, dtype=np.int16)
            result = decoder.decode(app, graph, zc, layers, 5)
            self.assertFalse(result.terminated)
            self.assertEqual(result.iterations, 5)
            self.assertEqual(result.weight, layers * zc)
            verdict = decoder.finish(result, basegraph.SHAPE[graph]["info"] * zc - 8, 1, 0)
            self.assertFalse(verdict.passed)

    def test_saturated_wrong_sign_fails(self):
        rng = np.random.default_rng(33)
        for graph, zc in ((1, 64), (2, 64)):
            info = basegraph.SHAPE[graph]["info"] * zc
            codeword, _ = channel_app(rng, graph, zc, 0)
            app = np.where(codeword == 0, -31, 31).astype(np.int16)
            app[:2 * zc] = 0
            for blocks in (1, 2):
                result = decoder.decode(app, graph, zc, basegraph.SHAPE[graph]["rows"], 8)
                verdict = decoder.finish(result, info, blocks, 1)
                self.assertFalse(verdict.passed, (graph, blocks))
                self.assertFalse(np.array_equal(result.hard_bits(), codeword.astype(np.uint8)))

    def test_abort_reports_last_full_iteration(self):
        rng = np.random.default_rng(34)
        _, app = channel_app(rng, 1, 16, 40.0)
        layers = 46
        full = decoder.decode(app, 1, 16, layers, 6)
        self.assertFalse(full.terminated)

        none = decoder.decode(app, 1, 16, layers, 6, abort_after=0)
        self.assertEqual((none.aborted, none.iterations, none.weight), (True, 0, decoder.WEIGHT_NONE))
        partial = decoder.decode(app, 1, 16, layers, 6, abort_after=layers - 1)
        self.assertEqual((partial.iterations, partial.weight), (1, decoder.WEIGHT_NONE))
        stopped = decoder.decode(app, 1, 16, layers, 6, abort_after=2 * layers + 3)
        second = sum(layer.weight for layer in full.trace if layer.iteration == 2)
        self.assertEqual((stopped.aborted, stopped.iterations, stopped.weight), (True, 3, second))
        in_final_pass = decoder.decode(app, 1, 16, layers, 6, abort_after=6 * layers + 2)
        sixth = sum(layer.weight for layer in full.trace if layer.iteration == 6)
        self.assertEqual((in_final_pass.aborted, in_final_pass.weight), (True, sixth))
        late = decoder.decode(app, 1, 16, layers, 6, abort_after=7 * layers)
        self.assertEqual((late.aborted, late.weight), (False, full.weight))

    def test_early_termination_run_crosses_iterations(self):
        rng = np.random.default_rng(35)
        crossing = 0
        for _ in range(20):
            _, app = channel_app(rng, 2, 16, 9.0)
            result = decoder.decode(app, 2, 16, 42, 10)
            if not result.terminated:
                continue
            tail = result.trace[-42:]
            self.assertTrue(all(layer.weight == 0 and not layer.decisions_changed for layer in tail))
            before = result.trace[-43]
            self.assertFalse(before.weight == 0 and not before.decisions_changed)
            self.assertEqual(result.iterations, result.trace[-1].iteration)
            crossing += tail[0].layer > 0
        self.assertGreater(crossing, 0)


class CapFlipCaseTest(unittest.TestCase):
    def test_saved_case_reproduces(self):
        case = json.loads((HERE.parent / "tests" / "cases" / "ldpc_cap_flip.json").read_text())
        built = find_cap_flip.build_case(case["seed"])
        self.assertEqual(built["llr_hex"], case["llr_hex"])
        self.assertEqual(built["app"], case["app"])
        outcome = built["outcome"]
        self.assertTrue(find_cap_flip.is_cap_flip(outcome, case["iter_cap"]))
        last = [layer for layer in outcome.trace if layer.iteration == case["iter_cap"]]
        self.assertTrue(any(layer.decisions_changed for layer in last))
        self.assertEqual(sum(layer.weight for layer in last), 0)
        self.assertEqual(outcome.weight, case["expected"]["weight"])
        self.assertGreater(outcome.weight, 0)
        verdict = decoder.finish(outcome, case["kp"], 1, case["tbcrc24"])
        self.assertFalse(verdict.passed)
        self.assertNotEqual(verdict.partial_crc, 0)


if __name__ == "__main__":
    unittest.main()
