"""Rate recovery and HARQ rules against py3gpp's rate matching."""

import pathlib
import sys
import unittest

import numpy as np
from py3gpp import nrRateMatchLDPC
from py3gpp.nrRateMatchLDPC import _rateMatch

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from lymodel import basegraph, load, transmit  # noqa: E402

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def labelled_buffer(shape):
    """Codeword after puncturing with each bit replaced by its own position, filler -1."""
    full = load.FULL_COLUMNS[shape.graph] * shape.zc
    labels = np.arange(full)
    start, end = shape.filler_range
    labels[start:end] = -1
    return labels


def py3gpp_positions(shape, rv, e, qm):
    """Buffer position of every bit py3gpp transmits, in transmit order."""
    labels = labelled_buffer(shape)
    if shape.ncb == len(labels):
        return np.asarray(nrRateMatchLDPC(labels[:, None], e, rv, MODULATION[qm], 1))
    return np.asarray(_rateMatch(labels[:shape.ncb], e, load.k0(shape.graph, rv, shape.ncb, shape.zc), shape.ncb, qm))


def rate_matching_sum(shape, start, stream, qm):
    """Staging sums taken in rate-matching order, bit e_0 first."""
    ordered = load.deinterleave(np.asarray(stream), qm)
    staged = np.zeros(shape.ncb, dtype=np.int32)
    for position, value in zip(load.positions(shape, start, len(ordered)), ordered):
        staged[position] = max(-127, min(127, staged[position] + int(value)))
    return staged


def small_shape(rng, zc):
    """Legal code-block shape (C = 1) at a small lifting size."""
    graph = int(rng.integers(1, 3))
    info = basegraph.SHAPE[graph]["info"]
    kp = int(rng.choice(range(8, info * zc + 1, 8)))
    full = load.FULL_COLUMNS[graph] * zc
    ncb = int(rng.integers((info + 2) * zc, full + 1))
    return load.CodeShape(graph, zc, kp, ncb)


def random_shape(rng):
    graph = int(rng.integers(1, 3))
    zc = int(rng.choice([6, 16, 36, 40, 104, 208, 384]))
    info = basegraph.SHAPE[graph]["info"]
    full = load.FULL_COLUMNS[graph] * zc
    filler = int(rng.integers(0, min(info * zc // 3, 300) + 1))
    ncb = full if rng.random() < 0.5 else int(rng.integers((info + 2) * zc, full + 1))
    return load.CodeShape(graph, zc, info * zc - filler, ncb)


class ScaleTest(unittest.TestCase):
    def test_every_value_and_shift(self):
        values = np.arange(-128, 128)
        for shift in range(8):
            got = load.scale(values.astype(np.int8), shift)
            for x, y in zip(values, got):
                expected = x if shift == 0 else int(np.floor((x + 2 ** (shift - 1)) / 2 ** shift))
                self.assertEqual(y, max(-31, min(31, expected)), (x, shift))
        self.assertEqual(load.scale(np.array([-128], np.int8), 0)[0], -31)


class RateRecoveryTest(unittest.TestCase):
    def test_positions_match_py3gpp(self):
        rng = np.random.default_rng(21)
        for _ in range(150):
            shape = random_shape(rng)
            rv = int(rng.integers(0, 4))
            qm = int(rng.choice([1, 2, 4, 6, 8]))
            e = qm * int(rng.integers(1, 3 * shape.ncb // qm))
            sent = py3gpp_positions(shape, rv, e, qm)
            recovered = load.positions(shape, load.k0(shape.graph, rv, shape.ncb, shape.zc), e)
            np.testing.assert_array_equal(load.deinterleave(sent, qm), recovered, err_msg=str((shape, rv, qm, e)))

    def test_staged_signs_and_counts(self):
        rng = np.random.default_rng(22)
        for _ in range(40):
            shape = random_shape(rng)
            rv = int(rng.integers(0, 4))
            qm = int(rng.choice([1, 2, 4, 6, 8]))
            e = qm * int(rng.integers(1, 3 * shape.ncb // qm))
            message = rng.integers(0, 2, shape.k)
            message[shape.kp:] = -1
            codeword = transmit.encode(message, shape.graph, shape.zc)
            sent = transmit.rate_match(codeword, shape, rv, e, qm)
            amplitude = int(rng.integers(1, 32))
            staged = load.stage(shape, load.k0(shape.graph, rv, shape.ncb, shape.zc),
                                np.where(sent == 0, amplitude, -amplitude), qm)

            counts = np.bincount(py3gpp_positions(shape, rv, e, qm), minlength=shape.ncb)
            bits = codeword[2 * shape.zc: 2 * shape.zc + shape.ncb]
            expected = np.where(bits == 1, -1, 1) * np.minimum(counts * amplitude, 127)
            expected[counts == 0] = 0
            np.testing.assert_array_equal(staged, expected, err_msg=str((shape, rv, qm, e)))

    def test_k0_against_py3gpp(self):
        for graph in (1, 2):
            zc = 16
            full = load.FULL_COLUMNS[graph] * zc
            shape = load.CodeShape(graph, zc, basegraph.SHAPE[graph]["info"] * zc, full)
            for rv in range(4):
                first = py3gpp_positions(shape, rv, 1, 1)[0]
                self.assertEqual(load.k0(graph, rv, full, zc), first)

    def test_fill_end(self):
        rng = np.random.default_rng(23)
        for _ in range(200):
            shape = random_shape(rng)
            rv = int(rng.integers(0, 4))
            start = load.k0(shape.graph, rv, shape.ncb, shape.zc)
            e = int(rng.integers(1, 2 * shape.ncb))
            sent = py3gpp_positions(shape, rv, e, 1)
            wrapped = np.any(np.diff(sent) < 0) or sent[-1] == shape.ncb - 1
            self.assertEqual(load.fill_end(shape, start, e), shape.ncb if wrapped else sent[-1] + 1,
                             (shape, rv, e))

    def test_qpsk_repetition_of_whole_buffer(self):
        shape = load.CodeShape(2, 16, 150, 800)
        start_f, end_f = shape.filler_range
        e = 2 * (shape.ncb - (end_f - start_f))
        stream = np.full(e, 5)
        staged = load.stage(shape, 0, stream, 2)
        expected = np.full(shape.ncb, 10)
        expected[start_f:end_f] = 0
        np.testing.assert_array_equal(staged, expected)

    def test_rv3_wrap_through_filler(self):
        shape = load.CodeShape(1, 16, 22 * 16 - 40, 66 * 16)
        start = load.k0(1, 3, shape.ncb, shape.zc)
        e = shape.ncb - start + 400
        sent = py3gpp_positions(shape, 3, e, 2)
        recovered = load.positions(shape, start, e)
        np.testing.assert_array_equal(load.deinterleave(sent, 2), recovered)
        start_f, end_f = shape.filler_range
        after_wrap = recovered[shape.ncb - start:]
        self.assertIn(start_f - 1, after_wrap)
        self.assertIn(end_f, after_wrap)
        self.assertFalse(np.any((recovered >= start_f) & (recovered < end_f)))
        self.assertEqual(load.fill_end(shape, start, e), shape.ncb)

    def test_saturating_accumulation(self):
        shape = load.CodeShape(2, 2, 20, 44)
        stream = np.full(44 * 6, 31)
        staged = load.stage(shape, 0, stream, 1)
        self.assertEqual(staged.max(), 127)
        self.assertEqual(load.stage(shape, 0, -stream, 1).min(), -127)


class RepetitionOrderTest(unittest.TestCase):
    def test_every_llr_lands_once_at_its_bit_position(self):
        rng = np.random.default_rng(24)
        for _ in range(120):
            shape = random_shape(rng) if rng.random() < 0.5 else small_shape(rng, int(rng.choice([2, 3, 4])))
            rv = int(rng.integers(0, 4))
            qm = int(rng.choice([1, 2, 4, 6, 8]))
            e = qm * int(rng.integers(1, 4 * (shape.ncb - shape.k + shape.kp) // qm + 2))
            start = load.k0(shape.graph, rv, shape.ncb, shape.zc)
            words = load.handoff(shape, start, e, qm)
            llrs = np.concatenate([word.llrs for word in words])
            placed = np.concatenate([word.positions for word in words])
            np.testing.assert_array_equal(np.sort(llrs), np.arange(e))

            # Bit e_k of LLR n is the one the rate matcher read from that position
            n = np.arange(e)
            k = (n % qm) * (e // qm) + n // qm
            expected = load.positions(shape, start, e)[k]
            np.testing.assert_array_equal(placed[np.argsort(llrs)], expected, err_msg=str((shape, rv, qm, e)))

            for word in words:
                self.assertEqual(len(set(word.positions)), len(word.positions))
                self.assertTrue(all(p // 32 == word.index for p in word.positions))
                self.assertTrue(all(n % qm == word.substream for n in word.llrs))

            # Each sub-stream's LLRs reach the staging buffer in stream order
            for r in range(qm):
                own = np.concatenate([word.llrs for word in words if word.substream == r])
                np.testing.assert_array_equal(own, np.arange(r, e, qm))

    def test_both_orders_add_the_same_values(self):
        rng = np.random.default_rng(25)
        for _ in range(60):
            shape = small_shape(rng, int(rng.choice([2, 3, 4])))
            rv = int(rng.integers(0, 4))
            qm = int(rng.choice([2, 4]))
            e = qm * ((shape.ncb - shape.k + shape.kp) * int(rng.integers(3, 9)) // qm)
            start = load.k0(shape.graph, rv, shape.ncb, shape.zc)
            stream = rng.integers(-31, 32, e)
            by_handoff = [[] for _ in range(shape.ncb)]
            for word in load.handoff(shape, start, e, qm):
                for position, index in zip(word.positions, word.llrs):
                    by_handoff[position].append(int(stream[index]))
            by_rate_matching = [[] for _ in range(shape.ncb)]
            ordered = load.deinterleave(stream, qm)
            for position, value in zip(load.positions(shape, start, e), ordered):
                by_rate_matching[position].append(int(value))
            self.assertEqual([sorted(v) for v in by_handoff], [sorted(v) for v in by_rate_matching])

    def test_handoff_with_filler_and_two_substreams(self):
        # BG2, Zc 4, K' 32: regions [0, 24) and [32, 48); sub-stream 1 starts at 40
        shape = load.CodeShape(2, 4, 32, 48)
        words = load.handoff(shape, 0, 64, 2)
        got = [(w.substream, w.index, w.positions, w.llrs) for w in words]
        expected = [
            (1, 1, list(range(40, 48)), list(range(1, 17, 2))),
            (0, 0, list(range(0, 24)), list(range(0, 48, 2))),
            (1, 0, list(range(0, 24)), list(range(17, 64, 2))),
            (0, 1, list(range(32, 40)), list(range(48, 64, 2))),
        ]
        self.assertEqual(got, expected)

    def test_handoff_leaves_second_word_over(self):
        # No filler, Ncb 56, RV1 starts at 12; the last placement spills into word 1
        shape = load.CodeShape(2, 4, 40, 56)
        start = load.k0(2, 1, 56, 4)
        self.assertEqual(start, 12)
        words = load.handoff(shape, start, 96, 1)
        got = [(w.index, w.positions, w.llrs) for w in words]
        expected = [
            (0, list(range(12, 32)), list(range(0, 20))),
            (1, list(range(32, 56)), list(range(20, 44))),
            (0, list(range(0, 32)), list(range(44, 76))),
            (1, list(range(32, 52)), list(range(76, 96))),
        ]
        self.assertEqual(got, expected)

    def test_deep_mixed_sign_repetition_in_lockstep(self):
        # Every sub-stream starts at k0 and walks the buffer in step with the others,
        # so each position takes one value of every sub-stream per lap.
        rng = np.random.default_rng(26)
        laps = 5
        for zc in (2, 3, 4):
            for qm, signs, old in ((2, (1, -1), -28), (4, (1, 1, -1, -1), -127)):
                shape = small_shape(rng, zc)
                rv = int(rng.integers(0, 4))
                start = load.k0(shape.graph, rv, shape.ncb, shape.zc)
                length = shape.ncb - shape.k + shape.kp
                e = qm * laps * length
                stream = 31 * np.array(signs)[np.arange(e) % qm]
                staged = load.stage(shape, start, stream, qm)
                reference = rate_matching_sum(shape, start, stream, qm)
                filler = shape.is_filler(np.arange(shape.ncb))
                context = str((shape, rv, qm))
                np.testing.assert_array_equal(staged, np.zeros(shape.ncb), err_msg=context)
                np.testing.assert_array_equal(reference[~filler], old, err_msg=context)
                self.assertFalse(np.any(reference[filler]), context)

    def test_deep_mixed_sign_repetition_order_matters(self):
        rng = np.random.default_rng(27)
        differing = 0
        for trial in range(36):
            zc = 2 + trial % 3
            qm = (2, 4)[trial // 3 % 2]
            shape = small_shape(rng, zc)
            rv = int(rng.integers(0, 4))
            start = load.k0(shape.graph, rv, shape.ncb, shape.zc)
            e = qm * ((shape.ncb - shape.k + shape.kp) * int(rng.integers(4, 9)) // qm)
            stream = np.where(rng.random(e) < 0.5, -1, 1) * rng.integers(24, 32, e)
            staged = load.stage(shape, start, stream, qm)
            reference = rate_matching_sum(shape, start, stream, qm)
            filler = shape.is_filler(np.arange(shape.ncb))
            self.assertFalse(np.any(staged[filler]))
            self.assertTrue(np.all(np.abs(staged) <= 127))
            differing += bool(np.any(staged != reference))
        self.assertGreaterEqual(differing, 12)


class HarqTest(unittest.TestCase):
    def test_lookup_rules(self):
        key = (0, 16, 1, 800, 0)
        empty = load.HarqEntry()
        self.assertEqual(load.harq_lookup(empty, 0, key), (0, False, False))
        stored = load.HarqEntry(True, 1, key, 500)
        self.assertEqual(load.harq_lookup(stored, 1, key), (500, True, False))
        self.assertEqual(load.harq_lookup(stored, 0, key), (0, False, False))
        self.assertEqual(load.harq_lookup(stored, 1, (0, 16, 2, 800, 0)), (0, False, True))
        self.assertEqual(load.harq_lookup(stored, 0, (0, 16, 2, 800, 0)), (0, False, False))
        self.assertEqual(load.harq_lookup(load.HarqEntry(False, 1, key, 500), 1, (1, 16, 1, 800, 0)), (0, False, False))
        self.assertEqual(load.harq_lookup(load.HarqEntry(True, 1, key, 0), 1, key), (0, False, False))

    def test_combine_saturates_and_zeroes_beyond_old_length(self):
        soft = np.array([100, -100, 50, 7], dtype=np.int8)
        staged = np.array([100, -100, -60, 3, 9], dtype=np.int32)
        np.testing.assert_array_equal(load.combine(soft, staged, 3, 5), [127, -127, -10, 3, 9])

    def test_filler_is_known_beyond_fill_length(self):
        shape = load.CodeShape(2, 8, 70, 400)
        start, end = shape.filler_range
        layers = load.layer_count(2, 8, 30)
        buffer = np.full(30, -9)
        app = load.app_columns(shape, buffer, 30, layers)
        self.assertLess(30, start)
        np.testing.assert_array_equal(app[16:46], -9)
        self.assertFalse(np.any(app[46:16 + start]))
        np.testing.assert_array_equal(app[16 + start:16 + end], 127)
        self.assertFalse(np.any(app[16 + end:]))

    def test_app_columns(self):
        shape = load.CodeShape(2, 8, 70, 400)
        buffer = np.arange(1, 201) % 50 - 25
        layers = load.layer_count(2, 8, 200)
        app = load.app_columns(shape, buffer, 200, layers)
        self.assertEqual(len(app), (10 + layers) * 8)
        self.assertFalse(np.any(app[:16]))
        np.testing.assert_array_equal(app[16 + 70 - 16: 16 + 80 - 16], 127)
        self.assertFalse(np.any(app[16 + 200:]))
        np.testing.assert_array_equal(app[16:16 + 54], buffer[:54])

    def test_layer_count(self):
        self.assertEqual(load.layer_count(1, 384, 66 * 384), 46)
        self.assertEqual(load.layer_count(2, 384, 50 * 384), 42)
        self.assertEqual(load.layer_count(1, 384, 20 * 384), 4)
        self.assertEqual(load.layer_count(1, 384, 25 * 384 + 1), 6)
        self.assertEqual(load.layer_count(2, 10, 150), 7)


if __name__ == "__main__":
    unittest.main()
