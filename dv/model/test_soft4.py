"""The 4-bit soft-buffer format: quantizer, packing, stride, process format and reloads."""

import dataclasses
import pathlib
import sys
import unittest

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
from lymodel import block, load  # noqa: E402
from test_block import (CPL_BASE, LLR_BASE, OUT, SB_BASE, STATUS, UE, configure, completion_fields, descriptor,  # noqa: E402
                        post, record_fields, transmit_job, ue_reg)

FOUR = 1 << 16


class QuantizerTest(unittest.TestCase):
    def test_constants(self):
        self.assertEqual(len(load.THRESHOLDS), 7)
        self.assertEqual(len(load.LEVELS), 8)
        self.assertTrue(0 < load.THRESHOLDS[0] and all(a < b for a, b in zip(load.THRESHOLDS, load.THRESHOLDS[1:])))
        self.assertTrue(load.LEVELS[0] == 0 and all(a < b for a, b in zip(load.LEVELS, load.LEVELS[1:])))
        self.assertLessEqual(load.LEVELS[-1], load.SOFT_MAX)

    def test_levels_keep_their_index(self):
        for index, level in enumerate(load.LEVELS):
            self.assertEqual(int(load.quantize([level])[0]), index)
            self.assertEqual(int(load.quantize([-level])[0]), index | (8 if level else 0))
        values = np.arange(-127, 128)
        once = load.requantize(values)
        np.testing.assert_array_equal(load.requantize(once), once)

    def test_thresholds_and_sign(self):
        self.assertEqual(int(load.quantize([0])[0]), 0)
        for index, threshold in enumerate(load.THRESHOLDS, start=1):
            self.assertEqual(int(load.quantize([threshold])[0]), index)
            self.assertEqual(int(load.quantize([threshold - 1])[0]), index - 1)
            self.assertEqual(int(load.quantize([-threshold])[0]), 8 | index)
        self.assertEqual(int(load.quantize([127])[0]), 7)
        self.assertEqual(int(load.quantize([-127])[0]), 15)
        np.testing.assert_array_equal(load.dequantize([15, 7, 8, 0]), [-load.LEVELS[7], load.LEVELS[7], 0, 0])

    def test_packing(self):
        values = np.array([1, -127, 0, 20, -3])
        data = load.pack(values, load.FORMAT_4)
        self.assertEqual(len(data), 3)
        nibbles = load.quantize(values)
        self.assertEqual(data[0], int(nibbles[0]) | int(nibbles[1]) << 4)
        self.assertEqual(data[2] >> 4, 0)
        self.assertEqual(data[2] & 15, int(nibbles[4]))
        np.testing.assert_array_equal(load.unpack(data, 5, load.FORMAT_4), load.requantize(values))
        np.testing.assert_array_equal(load.unpack(load.pack(values, load.FORMAT_8), 5, load.FORMAT_8), values)

    def test_stride_and_extent(self):
        self.assertEqual(load.stride(25344, load.FORMAT_4), 396 * 32)
        self.assertEqual(load.stride(25344, load.FORMAT_8), 792 * 32)
        self.assertEqual(load.stride(65, load.FORMAT_4), 64)
        self.assertEqual(load.stride(64, load.FORMAT_4), 32)
        self.assertEqual(load.stride(65, load.FORMAT_8), 96)
        self.assertEqual((load.extent(65, load.FORMAT_4), load.extent(65, load.FORMAT_8)), (33, 65))


class FormatJobTest(unittest.TestCase):
    def setUp(self):
        self.rng = np.random.default_rng(43)
        self.model = block.Block("small")
        configure(self.model)

    def set_format(self, form, model=None):
        model = model or self.model
        model.write_reg(ue_reg(0x04), FOUR if form else 0)

    def test_format_field_reads_back(self):
        self.set_format(1)
        self.assertEqual(self.model.read_reg(ue_reg(0x04))[0], FOUR)
        self.assertEqual(self.model.ues[UE].snapshot()["sb_format"], 1)

    def test_new_data_decodes_as_in_eight_bits(self):
        d = descriptor(e_rest=240, iter_cap=3)
        _, llrs = transmit_job(self.rng, d, sigma=20.0)
        models = []
        for form in (0, 1):
            model = block.Block("small")
            configure(model)
            self.set_format(form, model)
            post(model, d, llrs)
            model.run(cycle=100)
            models.append(model)
        eight, four = models
        self.assertEqual(eight.memory.read(STATUS, 8), four.memory.read(STATUS, 8))
        self.assertEqual(eight.memory.read(OUT, 18), four.memory.read(OUT, 18))
        self.assertEqual(four.reload_variants, [])

        # The 4-bit copy packs the same combined values, with a zero upper nibble past an odd length
        l_new = four.ues[UE].harq[0].length
        values = np.frombuffer(eight.memory.read(SB_BASE, l_new), dtype=np.int8)
        stored = four.memory.read(SB_BASE, load.extent(l_new, 1))
        self.assertEqual(stored, load.pack(values, load.FORMAT_4))
        regions = four.expected.regions()
        self.assertEqual(len(regions[SB_BASE][0]), load.extent(l_new, 1))
        self.assertEqual(four.ues[UE].harq[0].form, 1)

    def test_odd_length_written_with_zero_upper_nibble(self):
        # E of 241 BPSK LLRs in one layer fills an odd length
        d = descriptor(qm=1, e_rest=241)
        _, llrs = transmit_job(self.rng, d)
        self.set_format(1)
        post(self.model, d, llrs)
        self.model.run(cycle=100)
        l_new = self.model.ues[UE].harq[0].length
        self.assertEqual(l_new % 2, 1)
        last = self.model.memory.read(SB_BASE + l_new // 2, 1)[0]
        self.assertEqual(last >> 4, 0)
        self.assertEqual(len(self.model.expected.regions()[SB_BASE][0]), (l_new + 1) // 2)

    def retransmission(self, form, sigma=25.0):
        self.set_format(form)
        d = descriptor(e_rest=240, iter_cap=4)
        tb, llrs = transmit_job(self.rng, d, sigma=sigma)
        post(self.model, d, llrs)
        self.model.run(cycle=100)
        l_first = self.model.ues[UE].harq[0].length
        first = load.unpack(self.model.memory.read(SB_BASE, load.extent(l_first, form)), l_first, form)
        again = dataclasses.replace(d, rv=2, e_rest=400, llr_addr=LLR_BASE + 0x1000, out_addr=OUT + 0x100,
                                    status_addr=STATUS + 0x100, sw_tag=2)
        _, llrs2 = transmit_job(self.rng, again, sigma=sigma, tb=tb)
        return again, llrs2, first, l_first

    def test_retransmission_combines_levels(self):
        again, llrs2, first, l_first = self.retransmission(1)
        post(self.model, again, llrs2)
        self.model.run(cycle=200)
        shape = load.CodeShape(2, 16, 144, 800)
        start = load.k0(2, 2, 800, 16)
        staged = load.stage(shape, start, load.scale(np.frombuffer(llrs2, dtype=np.int8), 0), 2)
        l_new = self.model.ues[UE].harq[0].length
        soft = np.zeros(800, dtype=int)
        soft[:l_first] = first
        combined = np.clip(soft + staged, -127, 127)[:l_new]
        self.assertEqual(self.model.memory.read(SB_BASE, load.extent(l_new, 1)), load.pack(combined, load.FORMAT_4))
        self.assertTrue(set(np.abs(first)) <= set(load.LEVELS))
        record = record_fields(self.model.memory.read(STATUS + 0x100, 8))
        self.assertEqual((record["combined"], record["flush"]), (1, 0))
        self.assertEqual(self.model.memory.read(STATUS + 0x100, 1)[0] >> 4 & 1, 0)

        # Its reloaded outcome is offered against the record's flag
        flags = {flag for flag, _, _, _ in self.model.reload_variants}
        self.assertEqual(flags, {STATUS + 0x100})
        record_variant = [v for v in self.model.reload_variants if v[1] == STATUS + 0x100][0]
        self.assertEqual(record_variant[2][0] >> 4 & 1, 1)

    def test_forced_reload_decodes_from_levels(self):
        again, llrs2, _, _ = self.retransmission(1, sigma=40.0)
        post(self.model, again, llrs2)
        self.model.run(cycle=200, events={("reload", UE, 1, 0): True})
        record = self.model.records[(UE, 1)][0]
        self.assertTrue(record.reloaded)
        self.assertEqual(self.model.memory.read(STATUS + 0x100, 1)[0] >> 4 & 1, 1)
        self.assertEqual(self.model.reload_variants, [])

        # The same decode by hand from the levels of the written copy
        l_new = self.model.ues[UE].harq[0].length
        levels = load.unpack(self.model.memory.read(SB_BASE, load.extent(l_new, 1)), l_new, 1)
        shape = load.CodeShape(2, 16, 144, 800)
        layers = load.layer_count(2, 16, l_new)
        from lymodel import decoder
        outcome = decoder.decode(load.app_columns(shape, levels, l_new, layers), 2, 16, layers, again.iter_cap)
        self.assertEqual(record.iterations, outcome.iterations)
        self.assertEqual(record.weight, outcome.weight)

    def test_eight_bit_retransmission_has_no_variant(self):
        again, llrs2, _, _ = self.retransmission(0)
        post(self.model, again, llrs2)
        self.model.run(cycle=200, events={("reload", UE, 1, 0): True})
        self.assertFalse(self.model.records[(UE, 1)][0].reloaded)
        self.assertEqual(self.model.reload_variants, [])

    def test_format_change_flushes(self):
        again, llrs2, _, _ = self.retransmission(0)
        self.set_format(1)
        post(self.model, again, llrs2)
        self.model.run(cycle=200)
        record = record_fields(self.model.memory.read(STATUS + 0x100, 8))
        self.assertEqual((record["combined"], record["flush"]), (0, 1))
        entry = self.model.ues[UE].harq[0]
        self.assertEqual(entry.form, 1)
        self.assertEqual(self.model.reload_variants, [])
        shape = load.CodeShape(2, 16, 144, 800)
        self.assertEqual(entry.length, load.fill_end(shape, load.k0(2, 2, 800, 16), 400))

    def test_window_fits_only_four_bits(self):
        d = descriptor(ncb=800, c=1, sb_offset=0)
        _, llrs = transmit_job(self.rng, d)
        for form, error in ((1, block.ERR_NONE), (0, block.ERR_SB_RANGE)):
            model = block.Block("small")
            configure(model)
            model.write_reg(ue_reg(0x40), SB_BASE + load.stride(800, 1))
            self.set_format(form, model)
            post(model, d, llrs)
            done = model.run(cycle=100)
            self.assertEqual(done[0].error, error)
            self.assertEqual(done[0].rejected, error != block.ERR_NONE)

    def test_completion_left_open_where_outcomes_differ(self):
        self.rng = np.random.default_rng(58)
        again, llrs2, _, _ = self.retransmission(1, sigma=14.0)
        post(self.model, again, llrs2)
        done = self.model.run(cycle=200)
        record = self.model.records[(UE, 1)][0]
        _, _, other_data, _ = [v for v in self.model.reload_variants if v[1] == STATUS + 0x100][0]
        other = record_fields(other_data)
        self.assertNotEqual((other["iterations"], other["pass"]), (record.iterations, record.passed))
        _, mask = done[0].pack()
        words = np.frombuffer(mask, dtype="<u4")
        self.assertEqual(words[3] == 0, other["iterations"] != record.iterations)
        self.assertEqual(words[1] & 0x2 == 0, other["pass"] != record.passed)
        entry = completion_fields(self.model.memory.read(CPL_BASE + 32, 32))
        self.assertEqual(entry["iterations"], record.iterations)


if __name__ == "__main__":
    unittest.main()
